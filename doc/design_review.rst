Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it and worked concrete cases through it (DR1 to DR14). A second review of
the plan added the rows R1 to R6, and analysis of the design, its protocol
models and its random tests later added R7 to R12, a check of the
specification against the RTL added R13, and a case of two snoops to one
write-back buffer added R14. The revised
reconfiguration, which starts the way walk at the write of a change, was
reviewed in the same way and added DR15 to DR19. A review of the landed
design found that snoop answers ran late while the L2 side held the outbound
channels (DR20), and a review of the revised snoop rules added DR21 to DR25. Each row gives the failing
case, its severity, the fix now in the design or the reason for none, and the
test or run that covers it. Test names are those of the top-level testbench
(``hsb_tb --list``) unless a unit testbench is named. Proofs are tasks of
``make formal`` and model runs are configurations of ``make model``. A row
whose covering test is a known failure says so.

.. list-table::
   :header-rows: 1
   :widths: 6 40 10 28 16

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR1
     - Lines P and R share a rank. Stores P, Q, P form one tentative group;
       R takes its own entry; a second store to Q merges into Q's entry. If
       the rank check started at Q the joined group would hold P and R, and
       two harts building mirror groups would park each other's snoops. Nine
       lines of one set in one group would also leave a fill with no way.
     - deadlock
     - The joined group starts at the first entry of the merged entry's
       tentative group, and the rank and line-count check covers that entry
       through the tail.
     - hsb_sb unit test ``dr1_rank_conflict``; assertions ``a_group_rank``
       in the SB checker and ``a_group_ranks`` in the sequencer checker;
       proof ``sb-rank``; top-level ``dr1_rank_tie``
   * - DR2
     - A group holds every lock with a snoop parked on each line. After the
       unlock the next group wins the pipeline before the replays, locks a
       line, and a new snoop to it needs a slot that does not exist.
     - deadlock, snoop latency
     - A lock phase and an AMO start only with the parking buffer empty.
     - top-level ``dr2_park_full``; parking-overflow assertion in the snoop
       checker
   * - DR3
     - A lock op reads a line held in S, merges it, then fails. Another hart
       writes the line before the Upgrade is granted with data; the stale
       merged byte overwrites its store.
     - data corruption
     - Only the operation that sets the lock supplies merge data; data of a
       failed lock is never sent.
     - top-level ``dr3_merge_race``; final-memory check on every random run
   * - DR4
     - A line in S has an Upgrade outstanding; a load fill evicts it; the
       dataless grant then has no data to upgrade.
     - data corruption
     - Prefetches always ask for data. An ordered Upgrade pins its way until
       the grant, and replacement skips pinned ways.
     - top-level ``dr4_upgrade_pin``; pinned-victim assertion in the L1
       checker
   * - DR5
     - A load joins the MSHR of a prefetch that is then Nacked; the MSHR
       closes without data and the load waits for ever.
     - hang
     - Every load waiting on a transaction that ends without data is
       answered with a replay.
     - top-level ``dr5_nack_replay``; cycle watchdog on every run
   * - DR6
     - Firmware lowers the modulus on one hart only, so two harts order the
       same two lines oppositely. A hart reset alone would come up with the
       larger modulus.
     - deadlock
     - Firmware sets the cap on every hart first. A block leaves reset in
       narrow mode until firmware writes COMMIT.
     - top-level ``dr6_firmware_cap``, ``narrow_mode``, ``firmware_modulus``,
       ``firmware_way_disable`` and ``commit_withheld``
   * - DR7
     - A block is reset while one of its snoops is parked; the home never
       gets an answer and the other harts hang. Grants in flight arrive with
       ids the block no longer knows.
     - deadlock, data loss unspecified
     - The specification defines block reset, what the L2 side closes on the
       block's behalf, and that lost bytes are unknown until rewritten.
     - top-level ``reset_all``, ``reset_one`` and ``dr7_reset_parked``, each
       with an access in the first cycle after reset
   * - DR8
     - Firmware disables seven dirty ways at once; the walk needs more
       outbound beats than the change budget allows.
     - target missed
     - A write that newly disables more than one way is refused.
     - register tests ``apb_errors`` and ``apb_reconfig_errors``; the change
       time is measured on one-way disables in ``reconfig_time_1`` to ``_3``
   * - DR9
     - The home sends a snoop every cycle; snoops take every maintenance slot
       and either starve the walk or, if the walk gets slots, miss their
       latency, and a walk step waiting inside the pipeline for a buffer
       blocks the snoop that would free it.
     - target missed, deadlock
     - One fixed acceptance rule (three in four cycles, none above the
       outbound-queue threshold); no operation waits inside the pipeline.
     - top-level ``dr9_snoop_rate`` at the highest accepted snoop rate;
       answer-time check of the snoop answer checker on every run;
       ``dr9_walk_snoops`` during walks; model run ``maint_walk_old`` fails
       its liveness property when a walk step may wait inside the pipeline,
       and ``maint_walk`` passes with the reservation rule
   * - DR10
     - Harts share many lines; each lock phase misses line after line on the
       one reserved MSHR and the drain takes too long.
     - target missed
     - After a failed lock the sequencer prefetches the remaining unowned
       lines again on ordinary MSHRs; the reserved MSHR has its own
       write-back buffer.
     - ``reconfig_time_1`` to ``_3`` with harts that share lines (worst
       change time is the test's figure). Under stress traffic the drain
       still runs past 2,000 cycles with 15 to 20 ordered requests
       (``stress_reconfig_1``, ``stress_reconfig_2`` and ``stress_reset_3``
       in the large build, known failures)
   * - DR11
     - Stores that each touch a different line need one lock and one write
       apiece, so the drain runs at about one line a cycle.
     - target definition
     - None in the design; the throughput target is measured on copy, log
       and spill streams and the distinct-line figure is reported beside it.
     - ``throughput_distinct_lines`` on both builds
   * - DR12
     - If commit meant retire for an AMO, the first AMO would wait for its
       own retirement.
     - specification gap
     - For an AMO, commit means oldest unretired and allowed to perform; the
       core retires it after the response.
     - top-level ``dr12_amo_commit`` and ``amo_ops`` with younger loads and
       stores waiting
   * - DR13
     - A drain timer below the line-fill time or a low watermark seals the
       four-line stream too early and misses the write target.
     - target missed
     - Reset values of 64 cycles and three quarters of the SB.
     - hsb_sb unit test ``four_line_stream``; top-level
       ``write_count_groups``, which runs at the reset values
   * - DR14
     - The small build's banks match no macro, and both builds exceed one
       layout run.
     - budget
     - The RAM wrapper stacks two 64 x 256 macros; layout runs unit by unit.
     - ``make synth SYN_UNIT=l1 SYN_BUILD=small`` maps each bank to two
       stacked macros; ``make pnr`` lays out units and submodules one at a
       time (the layout chapter lists the runs and which have finished)
   * - DR15
     - The cap is already 512 and way 7 is disabled, so M does not change. A
       fill exception keyed on a power-of-two number of old ways lets an
       old-epoch line into way 7 after the walk has passed its set, done is
       reported before the drain, and the line is written and lost when the
       way is powered off.
     - data loss
     - Only an old-epoch ordered fill may take the way being disabled, and
       only when every other enabled way of its set is locked or pinned. Every
       change waits for its drain, and a set that takes such a fill is walked
       again after the drain.
     - top-level ``dr15_exception_fill`` (cap ``L1_SETS x 8``, the fill
       takes the way behind the walk) and ``dr15_no_exception`` (cap
       ``L1_SETS x 4``, it never does); assertions ``a_walk_fill_exception``
       and ``a_disabled_way_empty`` in the L1 checker, cover points
       ``c_walk_exception_fill`` and ``c_walk_revisit``; model runs
       ``maint_no_exception``, ``maint_no_fill_revisit`` and
       ``maint_early_done`` find the failure when the exception, the revisit
       or the wait for the drain is taken away
   * - DR16
     - A change that keeps M reports done before the drain. Repeated changes
       wrap the two-bit epoch, an old group reads as new and locks under
       another M while a second hart locks the same two lines in the opposite
       order.
     - deadlock
     - Every change waits for the drain of its old epoch, so at most two
       epochs are live among the SB entries.
     - top-level ``dr16_back_to_back``; assertion ``a_two_epochs`` in the
       SB checker and its proof (``make formal``, task ``sb-live``)
   * - DR17
     - A block reset in the middle of a cap change comes up at its reset M in
       narrow mode, and the commit of the procedure ends narrow mode with an M
       that differs from the other harts, so lines 100 and 600 lock in
       opposite orders.
     - deadlock
     - COMMIT is refused until RANK_CAP has been written since reset.
     - top-level ``dr17_commit_before_cap``; assertion and cover point
       ``c_commit_before_cap`` in the cfg checker
   * - DR18
     - With the walk overlapped and holding every write-back buffer, prefetch
       fills over dirty victims complete without allocating and the walk
       strips prefetched old-epoch lines, so each lock misses in series on the
       reserved MSHR.
     - target missed
     - The walk holds at most ``WB_BUFFERS - 3`` ordinary buffers, and only
       while a dirty line that it can step on remains in the way. It passes
       over locked, pinned and head- or next-group lines and visits them
       again after the drain.
     - top-level ``dr18_dr19_change_time_1`` and ``_2``, which report the
       ordered requests of each change; assertions ``a_walk_take_free`` and
       ``a_walk_claim_first`` in the MSHR checker, cover points
       ``c_walk_pass_over`` and ``c_walk_revisit``
   * - DR19
     - The budget took the longer of drain and walk, but snoops may take
       three slots and three outbound beats in four, so a walk of 128 dirty
       lines takes about 1,000 cycles, and a way disable at a cap of 1024 is
       two changes in series.
     - budget
     - The budget is stated per change with the walk's share of slots and
       beats, and the 2,000-cycle limit applies to each change.
     - top-level ``dr18_dr19_change_time_1`` and ``_2``, with the limit on
       each change and its drain, walk and revisit cycles. The stress tests
       ``stress_reconfig_1``, ``stress_reconfig_2`` and ``stress_reset_3``
       still exceed the limit in the large build, and are known failures
   * - DR20
     - The L2 side holds ``m_srsp_ready`` low during full snoop traffic.
       Up to eight responses queue in order and the last leaves 20 to 46
       cycles after its snoop's acceptance. The last data beat of a
       SnpRespData could also leave after the response, and was not counted.
       Acceptance counted snoops, not the responses and beats owed ahead of
       a new one.
     - target missed
     - The answer ends with the response and the last data beat, and a
       cycle in which the L2 side refuses a transfer on a channel where the
       snoop still waits is not counted. A snoop is accepted only when its
       response and two beats fit within 12 counted cycles behind the work
       owed on each channel, and at most one write-back line passes a queued
       snoop line.
     - answer checker on every top-level test of both builds; top-level
       ``stall_both_stretches``, ``snoop_behind_writeback``; no test is a
       known failure for its answer figure
   * - DR21
     - Dirty snoops accepted at cycles 0, 1, 2, 4, 5, 6, 8, 9 and 10, six
       cycles from acceptance to data, one beat a cycle. Counting only work
       already owed, the snoop at cycle 10 is accepted and its last beat
       leaves 13 cycles later.
     - target missed
     - Every snoop without a result is charged as owing two beats (four
       while a write-back is in flight), on top of the latest arrival of its
       line, and a replay is charged like a new snoop.
     - top-level ``snoop_all_dirty`` and ``snoop_all_dirty_stretches``; the
       worked case in the microarchitecture chapter; proof of the owed
       counters (``make formal``, task ``snp``)
   * - DR22
     - A group of 16 lines unlocks with 16 parked snoops, each owing data,
       while dirty snoops arrive at the full rate. New snoops always win the
       outbound room, so the replays never run, the parking buffer never
       empties, and no lock phase starts.
     - deadlock
     - ``m_snp_ready`` is low while a parked snoop waits to replay, so the
       replays go first. The interface specification states the longest
       wait of a new snoop at the port.
     - top-level ``park_full_unlock``, which measures the wait at the port
       and the start of the next lock phase, and ``snoop_offer_unlock`` and
       ``snoop_offer_unlock_wb``, which time a new snoop from its offer and
       are known failures against the 12 cycles of the requirement
   * - DR23
     - If any refused transfer were left out of the answer, a block that
       holds back a clean response while the L2 side refuses write-back
       beats on the other channel would never be late.
     - spec gap
     - Only refusals on a channel where the snoop's own response or beat
       still waits are left out, and a snoop without data owes nothing on
       ``m_wdat``.
     - answer checker; top-level ``stall_srsp_only`` and ``stall_wdat_only``
   * - DR24
     - After a stall the owed work sits at the limit. The L2 side offers
       snoop Y and takes the next response only after Y is accepted, so
       neither side moves. A fill that needs a CompAck slot closes the same
       loop on the inbound side.
     - deadlock
     - The L2 side takes responses, CompAcks and outbound beats without
       waiting on the block. ``m_rsp_ready`` and ``m_rdat_ready`` stay high
       and every MSHR keeps its own CompAck, so no grant waits on ``m_srsp``.
     - checks in the home model that neither side refuses while waiting on
       the other, on every top-level test; stall tests above
   * - DR25
     - The block's SnpRespData for X is taken, the first beat is refused,
       and the block is reset alone. The home waits for the data forever and
       keeps X serialized. A write-back between its go-ahead and last beat
       is stranded the same way.
     - deadlock
     - On a block reset the L2 side completes such a snoop as SnpResp I
       without data and such a write-back as cancelled, and the reference
       model treats the bytes as unknown.
     - top-level ``dr25_reset_snoop_data`` and ``dr25_reset_writeback_data``
       (each hangs the home without the duty)
   * - R1
     - The modulus counts the snoop filter's ways. Two harts each lock one
       line of a two-way filter set and each need a third entry there; the
       back-invalidation is parked at the other hart.
     - deadlock
     - The firmware cap is at most the filter's number of sets, so a group
       holds at most one line per filter set.
     - model run ``protocol_cap`` finds the deadlock with the cap at filter
       sets x ways, and ``protocol`` finds none with the cap rule; top-level
       ``filter_set_cap``, ``filter_set_cap_2`` and ``filter_set_cap_3``
   * - R2
     - Each hart's locked fill evicts a dirty line into its reserved
       write-back buffer, then each requests the other's victim line; both
       buffers wait on the other hart's completion and neither fill can
       install.
     - deadlock
     - The reserved MSHR sends an ordered request only while the reserved
       write-back buffer is free and keeps it for the fill until it
       installs.
     - top-level ``wb_reserved_cross``
   * - R3
     - A load reads a line's tag, a snoop invalidates the line and its notice
       goes out, then the load returns the old value after the notice and
       escapes the load queue's squash.
     - TSO violation
     - Every load to a line whose notice is raised while the load is between
       its tag read and its response is replayed; a non-allocating fill sends
       its load data before its notice.
     - top-level ``snoop_during_load``; notice check in the load pipeline
       checker (``hsb_fwd_checker``)
   * - R4
     - A load younger than an AMO to the same address reads the L1 before the
       AMO performs and keeps the old value.
     - wrong load value
     - Loads younger than an AMO that has not written replay.
     - top-level ``amo_then_load``
   * - R5
     - The way walk shares one write-back buffer; with every line of the way
       dirty and a long go-ahead latency it cannot finish within the change
       budget.
     - target missed
     - The walk takes several write-back buffers, one at a time, from the
       lowest ``WB_BUFFERS - 3`` (the share that DR18 set), and the
       specification bounds the go-ahead latency at 40 cycles.
     - ``reconfig_time_1`` to ``_3``
   * - R6
     - A load executes while an older store has no address, reads the L1 and
       completes; the store then turns out to write the same byte.
     - wrong load value
     - Loads replay while any older SQ store has no address.
     - top-level ``store_address_unknown``
   * - R7
     - An ordinary fill with a dirty victim waits outside the pipeline for a
       free write-back buffer. Two blocks fill every ordinary buffer with
       write-backs whose go-ahead the home holds until the other block sends
       a completion acknowledgement, and each block's acknowledgement waits
       on a fill that waits for a buffer.
     - deadlock
     - A fill never waits for a buffer: with a dirty victim and no free
       buffer it takes a clean or invalid way, or completes without
       allocating.
     - top-level ``fill_no_wb_buffer`` (hangs on the old rule, passes on the
       new one); model run ``protocol_dirty_old`` finds the deadlock with the
       old rule, and ``protocol_dirty`` none with the new one
   * - R8
     - A grant finds its line already present: a prefetch left for a line
       that a load fill installed after the probe, and the group then locked
       and wrote the line. Writing the grant data in place loses the group's
       bytes.
     - data corruption
     - A clean copy takes the grant data and state in place, and no second
       way is used. A dirty or locked copy is kept, the grant data is
       dropped and the protocol error (STATUS bit 3) is raised, because no
       line is locked or written while a request for data is open on it.
     - top-level ``fill_line_present``; assertions ``a_grant_not_kept`` and
       ``a_keep_error`` in the L1 checker; model run ``protocol_race``; proof
       ``mshr`` (one transaction per line) and proof ``l1_keep``; top-level
       ``stray_grant_held_lines``
   * - R9
     - A lock fails on a line held in S, and the ordered Upgrade waits while
       another transaction of the block on the line is outstanding. A snoop
       takes the line and the block's own prefetch brings it back in E. The
       stale Upgrade then gets a dataless grant for a line that is not at the
       pinned way.
     - data corruption
     - The request leaves as ReadUnique when a fill of its line entered the
       pipeline after the failed lock, and hsb_mshr keeps the ordered request
       waiting until the sequencer has seen that fill.
     - hsb_grp unit test ``ordered_stale_result``; assertion ``a_ord_fresh``;
       top-level ``dr7_reset_parked`` reached the stale grant before the fix
   * - R10
     - A locked fill that finds no way reports a failure; the sequencer
       flipped its squash pass while the L1 kept its own, so every later lock
       of the group was squashed.
     - hang
     - The pass does not flip for that result.
     - hsb_grp unit test ``ordered_stale_result``
   * - R11
     - A failed lock pins its way, and the ordered ReadUnique that follows
       installs the line in another way, so the pin stays and a set can end
       with every way pinned.
     - hang
     - Every pin clears with the unlock, as the locks do; no ordered request
       is outstanding then.
     - top-level ``opposite_groups``, ``dr2_park_full`` and
       ``dr3_merge_race`` (small build) hung without it
   * - R12
     - A line is installed by a fill, written by a group and then evicted or
       walked while its MSHR still waits to send CompAck, so a WriteBack
       leaves while that transaction is open.
     - protocol error
     - A victim's write-back buffer waits for every MSHR open on its line to
       close before it sends WriteBack.
     - top-level ``stress_reconfig_1``, ``_3`` and ``stress_reset_1``
       (small build), ``stress_reconfig_3`` and ``stress_reset_3`` (large
       build) failed without it. ``stress_reconfig_1`` and ``stress_reset_3``
       are known failures for their change time in the large build, not for
       this case
   * - R13
     - The L2 side answers an ordered ReadUnique with a data grant in S. The
       fill installs the line locked in E whatever the granted state (and a
       ReadUniquePrefetch granted S installs S), and no error is raised, so
       the block holds in E a line that the home node records as shared.
     - undetected protocol error
     - A data grant in S to any request other than ReadShared sets STATUS
       bit 3. The grant is still installed, so its MSHR closes and the block
       cannot hang on it.
     - top-level ``grant_s_ordered`` (fails without the check)
   * - R14
     - Every way of a set is dirty and a fill evicts line X, whose WriteBack
       waits for its go-ahead. A SnpShared takes X's data from the
       write-back buffer with final state I, and the L2 side gives X to
       another hart, which writes it. A SnpUnique to X before the go-ahead
       is answered SnpRespData I again with the data that the first snoop
       took, so an L2 side that trusts the answer replaces the newer line
       with stale data.
     - data corruption
     - Once a snoop has taken a buffer's data, later snoops to its line are
       answered SnpResp I and take nothing. The buffers report the taken
       flag to the maintenance pipeline.
     - top-level ``snoop_after_take``, which fails without the fix, and the
       mshr checker assertion ``a_take_once``; model run ``protocol_taken``
       passes, and ``protocol_taken_old`` finds the lost write with the old
       rule
