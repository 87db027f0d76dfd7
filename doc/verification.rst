Verification
============

The top-level testbench runs four ``hsb_top`` instances on one clock in
Verilator, each with a C++ model of its core pipeline, load queue and private
L2 channels, and all four on one C++ home node. The home node keeps memory,
the per-line serialization and an inclusive snoop filter. The reference is a
transaction-level TSO memory model that checks every run at the end. The
testbench and the model are written from the interface specification alone,
and where they disagree with the design the specification decides.

The bound SystemVerilog checkers in ``dv/checkers`` are compiled into every
top-level build, and each unit testbench takes its unit's checker. All run
with ``--assert``, and a failed design assertion fails the test.

Harness
-------

.. list-table::
   :header-rows: 1

   * - file
     - contents
   * - ``dv/tb/hsb_tb.h``
     - build constants, the core, home node, checker, firmware and harness
       classes
   * - ``dv/tb/hsb_bits.h``
     - field access on Verilated ports of any width, including ``VlWide``
       ports, so one source serves both builds
   * - ``dv/tb/hsb_core.cpp``
     - core pipeline and load queue
   * - ``dv/tb/hsb_home.cpp``
     - L2 channels, home node and snoop filter
   * - ``dv/tb/hsb_checker.cpp``
     - TSO reference model and final-memory check
   * - ``dv/tb/hsb_harness.cpp``
     - clocking, reset schedule, APB firmware, change clock, run phases and
       watchdog
   * - ``dv/tb/hsb_tests.cpp``
     - the random and directed tests, and the list that gathers every test
   * - ``dv/tb/hsb_stream_tests.cpp``
     - throughput and write-count streams
   * - ``dv/tb/hsb_register_tests.cpp``
     - register reset values and refused accesses
   * - ``dv/tb/hsb_reconfig_tests.cpp``
     - reconfiguration tests and their firmware model
   * - ``dv/tb/hsb_main.cpp``
     - runner: one named test, a list, or all tests, each in its own process
   * - ``dv/tb/hsb_path_tests.cpp``
     - store-path tests on cold lines, full write-back buffers and grants to
       lines that are still held
   * - ``dv/tb/hsb_lock_tests.cpp``
     - fills into a set whose enabled ways are all locked, and prefetches
       that meet the head group's lines
   * - ``dv/tb/hsb_stress_tests.cpp``
     - random reconfiguration, refused register accesses and resets under
       full snoop traffic, with their own firmware model
   * - ``dv/tb/hsb_snoop_stall_tests.cpp``
     - snoop traffic at the highest accepted rate under stalled outbound
       channels, dirty snoops, write-back data and a full parking buffer
   * - ``dv/tb/hsb_reset_snoop_tests.cpp``
     - block resets while snoop or write-back data is owed
   * - ``dv/tb/hsb_fill_keep_tests.cpp``
     - grants that name no open request while the block holds its lines
   * - ``dv/tb/hsb_grant_state_tests.cpp``
     - data grants in S to ReadUnique and ReadUniquePrefetch requests
   * - ``dv/tb/hsb_spec_l2_tests.cpp``
     - tests of the L2-side rules of the interface specification: snoop
       outcomes and acceptance, CompAck passing, protocol errors, notices
       and short resets
   * - ``dv/tb/hsb_mutant_tests.cpp``
     - tests written for mutant rows that no other test caught
   * - ``dv/tb/hsb_spec_core_tests.cpp``
     - tests that drive core 0 cycle by cycle at its ports while the other
       cores run random traffic. Each access of its firmware has random
       ``s_apb_pstrb`` and ``s_apb_pprot``. At the end CNT_NACK of every core
       must equal the SnpNack responses that the home node took from it, and
       in the tests without AMOs CNT_COMMIT of core 0 must equal its
       committed stores
   * - ``dv/tb/hsb_seed_tests.cpp``
     - random tests kept on a failing seed found by the seed sweep
   * - ``dv/tb/hsb_snoop_offer.cpp``
     - time of each snoop from its offer at the port to its answer

The build constants are selected by the compiler define ``HSB_SMALL_BUILD``,
which is given together with the small build's ``-G`` values.

Core model
~~~~~~~~~~

Each core keeps a reorder buffer of up to 48 instructions drawn from a test
generator. Stores, fences and AMOs are allocated in order, up to
``COMMIT_WIDTH`` a cycle while ``s_alloc_ready`` is high, and take their
index from ``s_alloc_index``. Address and data writes follow in random order
after random delays. Every load carries the index of the next queue entry at
its dispatch as ``s_load_sq_bound``, a tag that is not reused before its
response, and is issued again after any replay. Loads behind a fence wait for
that fence's ``s_fence_done``. Instructions retire in order: a store commits
once both writes are in, a fence commits at the head, and an AMO commits only
as the oldest instruction and retires after its response. A mispredict flush
removes a random uncommitted tail of the reorder buffer, possibly in the same
cycle as commits, and names its oldest queue entry on ``s_flush_index``.

The load queue squashes every completed but unretired load whose line
appears on ``s_notice_line`` in that cycle or later, which models TSO
load-load speculation.

Home node
~~~~~~~~~

The home node serializes each line. It snoops the owner for ReadShared and
every other holder for ReadUnique, Upgrade and ReadUniquePrefetch, forwards a
SnpNack as the Nack of a prefetch, answers an Upgrade with data when the
requester no longer holds the line, waits for CompAck before the next
transaction on a line, and sends the write-back go-ahead only when the line
is free. A ReadUnique or Upgrade waits for as long as the owner keeps its
snoop parked.

The snoop filter has configurable sets and ways. Requests that need a filter
entry get one in arrival order within each set. Every cycle the home node
visits the lines with waiting requests in the order of their oldest waiting
request, and once a request has been refused an entry, no younger request of
the same set gets one in that cycle. A request that finds its set full starts
a back-invalidation, a SnpUnique to every holder of a victim line of the set.
The victim is an idle line of the set if there is one. Otherwise the
back-invalidation is queued behind the transactions of the line with the
shortest queue, so the set still frees an entry while its lines stay busy.
One back-invalidation runs per set at a time, and the entry that it frees
goes to the oldest request of the set that is still waiting.

Every channel gets random latency, random ready on ``m_req_ready``,
``m_srsp_ready`` and ``m_wdat_ready``, and random gaps on responses, data and
snoops. Messages from one block reach the home node in the order the block
sent them. A test may also ask the home node for snoops of its own, at a
random rate or as many as the block accepts.

A test can make the home node hold the go-aheads of one core's WriteBacks
for as long as another named core owes a CompAck. The interface allows this,
because it bounds the go-ahead latency only for reconfiguration. A block that
makes a fill wait for a write-back buffer can then hang with another block,
each waiting for the other's CompAck.

A test can also delay every write-back go-ahead by a fixed number of cycles.

A test can also name lines whose ownership grants come late by a fixed number
of cycles: the data grants of ReadUnique and ReadUniquePrefetch and both kinds
of Upgrade grant. ReadShared grants are not delayed.

The home node also records, for each block, the lines that a completed grant
installed and that no notice, snoop answered with final state I or WriteBack
has removed since. A line counts as installed at the CompAck of its grant,
unless a notice for it came between the grant and the CompAck. A data grant
delivered for such a line, with no such event up to its CompAck, is a fill
that found its line present, and every log counts it under the cover point
"fill to a line already present" with the request that it answered.

A test can also have the home node hold the grants of named lines until the
test releases them, and Nack every ReadUniquePrefetch of named lines, as the
interface allows. It can hold the WriteBacks of named lines at the home node,
so that transactions that reach the line meanwhile go ahead of them, and keep
``m_req_ready`` low at named blocks. The hold of a WriteBack counts towards
its go-ahead latency.

When a block is reset, the home node first takes in the messages already
accepted from it, answers its open snoops as SnpResp I, ends its requests and
write-backs, drops everything queued for it and removes it from the snoop
filter. A snoop whose SnpRespData was taken before both of its data beats is
closed as SnpResp I without data, and a write-back that has had its go-ahead
but not its second beat ends as cancelled, so a first beat already taken is
dropped. Each log counts these under the cover points "snoop with data owed
closed at a block reset" and "write-back with data owed cancelled at a block
reset".

The home node also checks that neither side waits on the other. It fails the
test when it has refused ``m_srsp`` or ``m_wdat`` for 1,000 cycles in a row
while the block refused one of its snoops, responses or data beats, which no
configured stall stretch reaches, so only a home node that waits on the block
can. It fails the test when the block refuses a grant (a beat on ``m_rdat`` or
a dataless grant on ``m_rsp``) while ``m_srsp`` is stalled and fewer CompAcks
are owed than the block has MSHRs, because every MSHR keeps its own CompAck.
In the first ``make test`` on the merged design (see Status) a grant was
offered with ``m_srsp`` stalled in 21,054 cycles of the large build and 16,184
of the small one, and none was refused.

Firmware
~~~~~~~~

After every reset each block's APB sequencer reads ID and BUILD, checks that
STATUS shows narrow mode and no error, writes RANK_CAP with the log2 of the
smaller of ``L1_SETS x L1_WAYS`` and the snoop filter's sets, reads STATUS
until the change is done, reads RANK_CAP back, checks the effective modulus,
done and narrow mode in STATUS, writes CONTROL.COMMIT and checks that narrow
mode has ended. A narrow-mode test leaves out the commit, and a mode test
then writes MODE and reads it back. Refused register writes are checked by
the register tests, ``dr6_firmware_cap`` and ``dr17_commit_before_cap``, not
at every boot. Cores start once the firmware of every block
is done. The register tests replace this sequence with their own.

Reference model and checks
--------------------------

Addresses belong to one of three pools.

.. list-table::
   :header-rows: 1

   * - pool
     - accesses
     - check
   * - shared
     - 8-byte stores with values unique per word, loads of every size
     - TSO happens-before graph and coherence order
   * - private to one core
     - stores and loads of every size, AMOs of every operation
     - exact per-byte value in program order, final memory
   * - AMO
     - 64-bit AMO add of 1 from every core
     - old values all distinct, final value is the initial value plus the
       number of adds

Shared-word values are built from four 16-bit fields, each a bijection of the
store's number within its word, so a load of 2, 4 or 8 bytes names its store
exactly. A 1-byte load names it only when one store matches; otherwise only
its value is checked.

The home node reports every dirty line it receives, and it takes the data of
every SnpRespData as the line's newest value, also from a block that it
records as I, so stale snoop data reaches these checks. Each changed word must
carry a committed, unflushed store of the block that sent it and must not go
back to an older value. The order of these values is the coherence order of
the word. A store that never reached the home node is placed just before the
next store of its core to that word that did. A committed store with no such
successor fails the run unless its core was reset after the commit.

A store that never reached the home node and was committed before a reset of
its block may have been lost in that reset. When that reset also comes before
the commit of the next store of the core that did reach the home node, or
when no such store exists, the store is left out of the coherence order,
because no observation places it there. This also covers a store that became
visible in its own block and was lost with the dirty line, since a later load
of the value that the home node holds cannot be told apart from a load of the
lost bytes. A load of the same core whose latest earlier store to the word is
such a store must read exactly that store, and a load of that core after the
reset must never read it. Each log counts these stores under the cover point
"store lost in a reset".

At the end the checker builds a graph from program order without the
store-to-load pairs (fences and AMOs keep every order), reads-from between
cores, coherence order and from-reads, and fails the run on a cycle, which it
prints. It also fails a load that reads a younger store of its own core, a
flushed store, a store of another core that never reached the home node, or
a value older than the core's own latest earlier store to that word.

Bytes lost by a block reset are whatever the home node holds afterwards, which
is the last value it received. The private image of the reset core is reloaded
from the home node, and AMO-pool checks are turned off in tests with resets.
A home write that carries a store committed before a later reset of the block
that sent it fails the run, because that reset lost the store and no transfer
from before a reset may arrive after it. No test has made this check fire.

The following are checked in every run:

* valid and payload stable until ready on every block output channel, two
  data beats with ``m_wdat_last`` on the second, the same kind, id and cancel
  on both beats
* request ids in range (MSHR ids for reads, write-back buffer ids for
  WriteBack), not reused before the end of their transaction, and at most
  one transaction per line
* snoop responses only for accepted snoops, SnpNack only for
  SnpUniquePrefetch, final state I for SnpUnique and SnpUniquePrefetch,
  SnpRespData I for a snoop to a line waiting for write-back and SnpResp I
  once an earlier snoop has taken that line's data, snoop data only with
  SnpRespData, dirty data only from the line's owner, CompAck only after a
  grant
* write-back data only after the go-ahead, cancelled exactly when a snoop
  took the data
* at most three snoops accepted in any four cycles
* one response per load, right-aligned data with zero upper bits, one
  ``s_fence_done`` per committed fence, one AMO response per committed AMO
* every ready and valid output low while ``rst`` is high (from the first
  clock edge), every ready high in the first cycle after reset
* APB ready in the first access cycle, PSLVERR exactly where expected, STATUS
  bit 3 clear at the end of every test
* a watchdog: a run fails when no instruction retires and no firmware access
  completes for 20,000 cycles

Snoop answer time
~~~~~~~~~~~~~~~~~

``hsb_snp_answer_checker``, bound to ``hsb_top``, measures the answer time of
every snoop as the interface specification defines it (Snoop answer time). It
follows each snoop id from acceptance to the later of its response transfer on
``m_srsp`` and, for a SnpRespData, the transfer of its second data beat on
``m_wdat``. It keeps two counts of cycles to leave out: those in which
``m_srsp`` refused a transfer before the snoop's response had left, and those
in which that happened or ``m_wdat`` refused a transfer while the snoop still
had a beat to send. The response opcode chooses the count, so a refused
``m_wdat`` is never left out for a snoop answered without data. Every other
cycle is counted, including cycles in which CompAcks, write-back beats and
earlier responses leave ahead of the snoop. It keeps the lines locked in the
L1 from the lock updates of the maintenance pipeline and ``grp_l1_unlock``, so
it knows whether a snoop's line was locked when the snoop was accepted, or
had a lock operation in ``m0`` or ``m1`` then.

Only a snoop that is parked or Nacked is left out, and such a snoop must have
met a line locked in that sense, or the assertion ``a_lock_order`` fails the
test. Every other snoop is measured, whatever its line's state at acceptance.

A late answer does not stop the simulation. The checker counts a snoop as late
once, either when its answer ends after more than 12 cycles or when the
pipeline has answered it and more than 12 cycles have passed without the end
of its answer, counted with the larger of the two counts, so a lost response
or beat is counted too. Each test returns with its result the largest answer
time, the number of snoops measured, the number accepted, the numbers
parked and Nacked and the number late, for example ``snoop answer max 9
cycles (7 with outbound channels ready) over 812 of 2046 snoops (120 parked,
105 nacked), 0 late``. The second figure covers the snoops that saw no low
``m_srsp_ready`` or ``m_wdat_ready`` between their acceptance and the end of
their answer. A snoop still open when the test ends, or lost to a block reset,
is only in the accepted count.

The runner fails a test whose largest answer time is above 12, that has a late
snoop or whose result lacks the figure. A test that is listed in the known
failures with a reason that begins with ``snoop-answer:`` is reported as known
only when every other check of the test passed and only the answer figure
failed. Any other failure of such a test is a failure. Other listed tests are
reported as known whatever made them fail. Above the count line the runner
prints both largest times over the run, the test that gave the first, the
totals, the number of late snoops and of tests with one, and the number of
tests without a figure.

The plusarg ``+snoop_trace`` prints the acceptance, pipeline results,
response and data transfers of every snoop, and every lock update and unlock,
with the block and the cycle. Every late snoop is printed with its id and
time.

The answer time starts at the acceptance, so it leaves out the wait of a
snoop at the port. ``snoop_offer_unlock``, ``snoop_offer_unlock_wb`` and
``snoop_offer_walk`` measure the time from the offer of each snoop to a line
that no block holds (the first cycle in which ``m_snp_valid`` is high with it)
to its answer, with the same cycles left out, and hold it to the 12-cycle
limit of the requirement. ``SnoopOffers`` in ``dv/tb/hsb_snoop_offer.cpp``
takes these times at the pins.

The home node also prints, for every run, the largest time from acceptance to
the first cycle in which a SnpResp or SnpRespData is offered, parked snoops
included, and the largest among snoops whose outbound channels stayed ready,
with the core, line and acceptance cycle of that snoop. These two figures are
for diagnosis and are not held to the limit.

Tests
-----

Every test has a fixed seed and runs from random initial state with
``+verilator+rand+reset+2``. Each prints one PASS or FAIL line with its
reason, and the runner ends with the line ``N passed, N failed``. A test
named in ``dv/tests/cases/known_failures.txt``, with a reason on its line, is
reported as known and not counted. A line may name a build after the test
(``large`` or ``small``) and then holds only for that build. A reason that
starts with ``change-time:`` covers only a change that took longer than the
2,000-cycle limit, which the reconfiguration and stress tests report only
after every other check of the test has passed. One that starts with
``snoop-answer:`` covers only a late snoop answer in a test that passed
otherwise, and one that holds a quoted text covers only a first failure
that contains that text. Any other failure of a listed test fails.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - builds
   * - ``random_mixed_1`` to ``_3``
     - four cores, shared pool with rank ties and set conflicts, private
       pools, AMOs, fences, store bursts that build groups, flushes, home
       snoops, backpressure everywhere
     - both
   * - ``random_no_amo``
     - as above without AMOs
     - both
   * - ``random_stall_heavy``
     - ready at 30 percent on every channel, long latencies
     - both
   * - ``abc_pattern``
     - stores a, b, c with c in a's line; readers load c then b, so c without
       b is a graph cycle
     - both
   * - ``opposite_groups``
     - two cores build groups over the same two lines in opposite order
     - both
   * - ``partial_overlap``
     - loads over a coalesced SB entry and an older queued store with late
       data; requires replays on partial cover and on data pending
     - both
   * - ``partial_queue_and_buffer``
     - after a fence, a lone byte in the SB and an older queued store without
       data cover parts of one load, so its search finds bytes in both and
       the rest in the L1 (cover point ``c_partial_queue_and_buffer``, which
       ``partial_overlap`` reaches only by timing)
     - both
   * - ``fences``
     - store-buffering and message-passing patterns with fences on four cores
     - both
   * - ``amo_ops``
     - every AMO operation in 32 and 64 bits with younger loads and stores;
       requires replays behind an AMO
     - both
   * - ``dr12_amo_commit``
     - the same with late AMO addresses and three cores of random traffic
     - both
   * - ``amo_then_load``
     - a load younger than an AMO to the same address reads its result
     - both
   * - ``store_address_unknown``
     - loads while an older store has no address; requires replays with
       reason 3
     - both
   * - ``snoop_during_load``
     - message passing with home snoops on both lines; requires notices
     - both
   * - ``dr1_rank_tie``
     - the DR1 sequence P, Q, P, R, Q with P and R of one rank, mirrored on a
       second core
     - both
   * - ``dr2_park_full``
     - one core writes groups of ``GROUP_LINES`` lines while three others
       read and write them; requires parked snoops
     - both
   * - ``park_full_locked_set``
     - core 0 alone writes groups of ``GROUP_LINES`` lines, eight of which
       share one set, and groups of eight more lines of that set, and loads
       two further lines of the set. The home node keeps two snoops queued
       for core 0 on the lines of the first groups, every message takes one
       or two cycles, and the grants of their line of highest rank are 80
       cycles late. Requires parked snoops
     - both
   * - ``dr3_merge_race``
     - a lock on a line held in S races a remote store to the same line
     - both
   * - ``dr4_upgrade_pin``
     - the set is filled by loads while an Upgrade waits 150 extra cycles;
       requires a dataless grant
     - both
   * - ``dr5_nack_replay``, ``_2``
     - core 1 writes groups over four lines L and a line of higher rank that
       core 2 keeps taking, so its lock phase holds L while it waits. Cores 0
       and 3 write groups that start with a line of lower rank that core 2
       also takes, so their lock fails and they prefetch L, and they load
       L with staggered delays. Home latency 8 to 24 cycles, seeds 35 and 5.
       Requires a Nack and a load, accepted between a prefetch of its line
       and the Nack, that gets reason 7 on the miss-return lanes
     - both
   * - ``dr6_firmware_cap``
     - random traffic, one block reset alone; its firmware checks narrow mode
       until COMMIT, the reset values of WAY_ENABLE and EPOCH, a refused
       RANK_CAP write below the range, the new epoch and the modulus in
       STATUS
     - both
   * - ``dr7_reset_parked``
     - a block with parked snoops is reset four times, with a store and a
       load in the first cycle after each reset
     - both
   * - ``dr9_snoop_rate``
     - the home node keeps a snoop ready for core 0 in every cycle during
       random traffic
     - both
   * - ``stall_both_stretches``
     - random traffic with store bursts on four cores while the home node
       keeps eight snoops queued for every block, weighted to the shared
       lines. ``m_srsp_ready`` and ``m_wdat_ready`` are low about half of the
       time in stretches of up to 200 cycles. Requires a snoop answered with
       data and a stretch of at least 100 cycles on each channel
     - both
   * - ``stall_srsp_only``, ``stall_wdat_only``
     - as ``stall_both_stretches`` with only ``m_srsp_ready`` or only
       ``m_wdat_ready`` stalled. The other channel must never be refused
     - both
   * - ``snoop_all_dirty``
     - each core stores to batches of its own lines, each batch closed by a
       fence, and the test snoops only lines that the block holds in M, in
       bursts that keep the snoop port busy. Every message takes 1 to 4
       cycles and the outbound channels are ready. Every such snoop must be
       answered with data
     - both
   * - ``snoop_all_dirty_stretches``
     - as ``snoop_all_dirty`` with both outbound channels stalled in
       stretches as in ``stall_both_stretches``
     - both
   * - ``snoop_behind_writeback``
     - core 0 stores to a region of one and a half caches, so every way is
       dirty, and then keeps storing to the evicted first lines of the
       region, so victims keep leaving. Snoops at the highest accepted rate
       go to those lines, and way 5 of core 0 is disabled by the firmware
       procedure. Requires a WriteBack during the way disable and
       write-back beats on ``m_wdat`` while a snoop owes data
     - both
   * - ``park_full_unlock``
     - in six rounds core 0 locks a group of ``GROUP_LINES`` lines of one
       bank pair whose last grant the home node holds, and the home node
       snoops every locked line. On the grant's release it snoops dirty lines
       of the same bank pair and the last line. The next group is one line
       whose prefetch is Nacked. Requires a full parking buffer at an unlock
       in at least one round, and no snoop may wait at the port after an
       unlock longer than the limit of the interface specification (62
       cycles large, 30 small)
     - both
   * - ``filter_set_cap``, ``_2``, ``_3``
     - snoop filter of 16 sets and 2 ways, cap 16, traffic on lines of two
       filter sets, seeds 39, 2 and 6; requires back-invalidation
     - both
   * - ``wb_reserved_cross``
     - lines {0, sets+1} and {1, sets} as crossing groups on two cores after
       filling both sets with dirty lines
     - both
   * - ``reset_all``
     - all four blocks and the home node reset in mid-traffic, a store, a
       load and a snoop in the first cycle after
     - both
   * - ``reset_one``
     - one block reset twice while the others run
     - both
   * - ``dr25_reset_snoop_data``
     - core 1 is reset alone three times, each in the cycle after its
       SnpRespData was taken and the first beat of that snoop refused on
       ``m_wdat`` (``m_wdat_ready`` lowered to 0.3 on every block while it
       waits), with a store and a load to the snooped line in the first cycle
       after each reset. The home transaction that waited for the data must
       end within 2,000 cycles of the reset
     - both
   * - ``dr25_reset_writeback_data``
     - as ``dr25_reset_snoop_data`` for core 2, reset after the go-ahead of a
       write-back with its first beat refused. Core 2 cycles through twelve
       dirty lines of one set, four of them shared
     - both
   * - ``narrow_mode``
     - core 0 never gets COMMIT; it must take exactly one lock per group
     - both
   * - ``mode_0_random``, ``mode_1_random``, ``mode_2_random``
     - random traffic without AMOs and with more store bursts, every block in
       one coalescing mode from boot. Modes 0 and 1 must take one lock per
       group, mode 0 must merge nothing, modes 1 and 2 must merge, and mode 2
       must lock a group of more than one line
     - both
   * - ``mode_changes``
     - the same traffic with MODE written on each block every 300 cycles or
       so, to a random other mode, and read back; requires every one of the
       six changes
     - both
   * - ``throughput_sequential``
     - store throughput on sequential 8-byte stores over 256 owned lines
     - both
   * - ``throughput_four_lines``
     - store throughput on 8-byte stores cycling over four owned lines
     - both
   * - ``throughput_stack_spill``
     - store throughput on spills of 4 to 16 consecutive 8-byte stores, each
       at a random frame of an owned 512-byte stack
     - both
   * - ``throughput_distinct_lines``
     - store throughput on 8-byte stores that each touch the next of 256 owned
       lines; reported, no target
     - both
   * - ``write_count_groups``
     - line writes on the four-line stream in group mode
     - both
   * - ``write_count_mode0``, ``write_count_mode1``
     - the same stream in modes 0 and 1; every store must be one line write
       and no store may merge, and the ratio is reported
     - both
   * - ``apb_errors``
     - reset value of every register, then every refused access of the
       register table with a read-back showing that nothing changed, accepted
       writes at the limits, the epoch after each accepted change, and after
       COMMIT a rewrite of RANK_CAP that runs a change without narrow mode.
       STATUS bit 3 must be set by an injected go-ahead for an idle
       write-back buffer and cleared only by a write of 1
     - both
   * - ``apb_reset``
     - reset values at power-on and after a block reset in mid-traffic, with
       MODE, DRAIN_TIMER and WATERMARK changed before it; an APB read started
       during each reset must complete in the first cycle after it, and
       ``s_apb_pready`` must stay low while ``rst`` is high
     - both
   * - ``copy_stream_cold``
     - each core copies a warm ring of 64 source lines into 1,000 destination
       lines of its own that no block holds, one 8-byte load and one 8-byte
       store a word, with every home message 20 cycles late and no
       backpressure. The home node records by which request each destination
       line was first installed in E at its block (a grant whose CompAck no
       notice preceded). Fails if more than half of the lines came by
       ordered ReadUnique or Upgrade. Reports the split and the committed
       stores a cycle (from the 1,000th to the 7,000th store, lowest core)
     - both
   * - ``fill_no_wb_buffer``
     - cores 0 and 1 each repeat six rounds over four sets. A round stores
       to four new lines of every set and then loads four other new lines of
       every set, so the loads evict the dirty lines of the round before. The
       home node holds the go-aheads of each of the two cores while the other
       owes a CompAck, and every message takes 16 cycles. Cores 2 and 3 run
       store buffering on two shared lines. Requires a held go-ahead and, on
       both cores, every ordinary write-back buffer busy at once
     - both
   * - ``fill_line_present``
     - core 0 builds groups over four shared lines and loads their other
       words, cores 1 and 2 store to the same lines, core 3 reads them, and
       half of the ReadShared grants are in S. Requires a data grant to a line
       that the block still holds, and reports the count per request
     - both
   * - ``stray_grant_held_lines``
     - core 0 stores to and loads four shared lines in a loop and locks them
       group after group, while the home node sends 13 data grants whose id
       names no open request (alternately an id past the write-back buffers
       and a write-back buffer id). STATUS bit 3 must be set, clear on a
       write of 1 and stay clear on the other cores, and the loaded bytes are
       checked by the TSO checker
     - both
   * - ``grant_s_ordered``
     - core 0 builds groups over six shared lines that cores 1 to 3 load
       and store at random. From cycle 1,500 the home node grants four
       ReadUnique and four ReadUniquePrefetch requests of core 0 in S and
       records core 0 as the owner, as for E. STATUS bit 3 of core 0 must be
       clear before, set after the last such grant, clear on a write of 1 and
       stay clear on the other cores, and the run must drain with every load
       checked by the TSO checker as for legal grants
     - both
   * - ``commit_counter``
     - core 0 alone stores to eight owned lines with a fence after every
       third store, so commits come one and two a cycle; CNT_COMMIT read at
       cycle 6,000 must equal the stores the core has committed
     - both
   * - ``refill_after_group``
     - core 0 alone writes eight lines of one set as groups, then loads
       eight other lines of that set 20 times. Once 16 loads have completed,
       at most 40 more L2 transactions may follow, because the groups have
       unlocked and no way is pinned
     - both
   * - ``snoop_after_group``
     - core 0 groups two owned lines, then loads eight lines of one set, all
       granted in S. Core 1 stores to four of them, so core 0 is snooped and
       loses them. In 20 rounds of loads over the eight lines core 0 may send
       at most six requests, because the four freed ways take the four lines
       back
     - both
   * - ``fill_all_locked``
     - core 0 runs six rounds at the largest cap. A round first stores to a
       line N of set 0 and waits for a fence. It then stores once to the
       eight lines of set 0 of rank 0, ``L1_SETS``, up to 7 x ``L1_SETS``, to
       six lines of lower rank in other sets, and last to a line W of rank
       M - 1. Core 1 keeps loading W, so core 0 holds W in S at most, and
       every grant of W is 300 cycles late. When core 0 sends its ordered
       request for W, which follows every lower lock, core 0 loads N. In at
       least one round the grant of N must arrive while that request still
       waits. Such a round must also bring a notice for N, and the first load
       of N after the group has been written must send a new ReadShared. No
       notice for N may come while a load of N waits for its data. Every
       message takes one cycle. In the small build a group has room for
       the lines of set 0 only, so W is the one of them with the highest rank
     - both
   * - ``fill_all_locked_one_way``
     - the same rounds after firmware has lowered RANK_CAP to log2
       ``L1_SETS`` on every core and then disabled seven ways of core 0, one
       change at a time. M is then ``L1_SETS``, and the group's line of set 0
       fills its set
     - both
   * - ``prefetch_head_group``
     - core 0 runs in narrow mode from reset with seven ways enabled and the
       cap at ``L1_SETS`` x 4, the cap of every core. In each round it
       stores to five lines of one set, then stores once to each of four
       other lines of that set with loads of the five before each store, and
       ends with a fence. Core 1 stores to the four lines and core 2 loads
       them, and half of the ReadShared grants are in S. Fails when core 0
       sends more than two ReadUnique, Upgrade and ReadUniquePrefetch
       requests together for one of the four lines within a round
     - both
   * - ``prefetch_head_group_change``
     - the same traffic in group mode at the largest cap, after core 0 has
       stored to eight lines of every set. Firmware then lowers RANK_CAP on
       every core, disables one way of core 0, and once that change is done
       writes COMMIT on the other cores only. Core 0 goes on in narrow mode
       with seven ways while the walk writes back the dirty lines of that
       way. Only the rounds that start after the RANK_CAP write are checked
     - both
   * - ``l2_snoop_outcomes``
     - core 0 brings 40 lines of its own into each state of the snoop
       outcome table (not present, S, E, M, and a clean line evicted without
       a message after its notice) and the home node sends it SnpShared,
       SnpUnique, SnpUniquePrefetch or the reserved opcode 3, which must be
       handled as SnpUnique, while cores 1 to 3 run random traffic. Each response must match the table, a line left in S
       must hit on the next load unless a notice came first, and a line left
       in I must bring a notice and a new request on the next load
     - both
   * - ``l2_unexpected_response``
     - a Nack, a go-ahead, a dataless grant, response opcode 3 or a single
       data beat with ``m_rdat_last`` high with the id of an open ReadShared
       whose grant the home node holds, a Nack, a dataless grant or
       data with the id of an open WriteBack before its go-ahead, and every
       response opcode and data with an idle MSHR id or an id past the
       write-back buffers. Each must set STATUS bit 3 and be dropped: the
       held load gets no answer until its real grant and then one with data,
       the WriteBack completes with its data, and a line that the idle MSHR
       fetched last is loaded and checked
     - both
   * - ``l2_parked_second_snoop``
     - core 0 locks the lower line of a two-line group whose other grant the
       home node holds. A SnpUniquePrefetch to the locked line must be
       Nacked within 12 cycles, and a SnpShared (opcode 3 in alternate
       rounds) to it must park until the grant is released. A second snoop to
       the parked line must set STATUS bit 3 and never be answered, and the
       parked snoop must be answered SnpRespData S (I for opcode 3) after the
       group write; four rounds
     - both
   * - ``l2_snoop_accept_rate``
     - a snoop to a line that no block holds offered in every cycle, with
       the outbound channels ready, first with core 0 idle and then while it
       stores to lines that it owns. Every four cycles in which a snoop was
       offered throughout must accept exactly three
     - both
   * - ``l2_ready_inputs``
     - random traffic on four cores with snoops queued for every block and
       stalls of both outbound channels. In every cycle the test flips every
       valid and ready input and the snoop payload without a clock edge:
       ``m_snp_ready`` must not change, and ``m_rsp_ready`` and
       ``m_rdat_ready`` must be high either way
     - both
   * - ``reset_one_cycle``
     - every reset lasts one cycle: at power-on from random state, one block
       twice with one cycle between, two blocks, all four, and all four with
       the home node, in random traffic with MODE, DRAIN_TIMER and WATERMARK
       changed and the cap below its reset value. A store, a load and a
       snoop arrive in the first cycle after each reset, and an APB read set
       up in the power-on reset cycle must complete in the next. The reset
       values must read back, and for 3,000 cycles a load may complete only
       on a line that the block has requested or stored to since the reset
     - both
   * - ``l2_unlock_wait``
     - in eight rounds core 0 locks every line of a group of ``GROUP_LINES``
       lines but the last, whose grant the home node holds, and the home node
       parks a SnpShared on each of them and on the last line after its
       grant, so each parked snoop owes data. From the unlock on, a snoop to a
       line that no block holds is kept at the port, with the outbound
       channels ready and no write-back in flight. After an unlock with every
       slot parked no snoop may wait at the port longer than the limit of the
       interface specification (29 cycles large, 15 small), and a snoop
       accepted after the first replayed answer must be answered after the
       last one, because replays go ahead of new snoops
     - both
   * - ``snoop_offer_unlock``
     - the rounds of ``l2_unlock_wait`` 13 times. In the first four a snoop
       to a line that no block holds is kept at the port from the acceptance
       of the last line's snoop, and in the others one such snoop is offered
       at 8 cycles before to 2 cycles after the group's ``s_fence_done`` (as
       timed in the first rounds, and no earlier than that acceptance). Each
       such snoop is timed from its offer to its answer, with the cycles that
       the answer time leaves out also left out. It must be answered within
       12 cycles of its acceptance, and after an unlock with every slot parked
       it may wait at the port no longer than the limit of the interface
       specification (33 cycles large, 17 small). Last, it must be answered
       within 12 cycles of its offer. Reports the longest time from offer to
       answer, wait at the port and answer time
     - both
   * - ``snoop_offer_unlock_wb``
     - as ``snoop_offer_unlock``, but before each group core 0 stores to
       eight lines of one other set and then loads a ninth, whose grant is
       released with the group's last grant, so the WriteBack of a dirty
       victim is in flight at the unlock. Every go-ahead leaves 36 cycles late
       and must arrive within 40 cycles of the request (Write-back budget). A
       WriteBack must be open at ``s_fence_done`` in at least one round, and
       the wait limit is 62 cycles large, 30 small
     - both
   * - ``snoop_offer_walk``
     - the traffic of ``snoop_behind_writeback`` with way 5 of core 0
       disabled by the firmware procedure, except that core 0 keeps to its own
       lines and the home node snoops it only on lines that no core touches,
       one kept at the port in every cycle. Each such snoop must be answered
       within 12 cycles of its acceptance and, last, of its offer. The
       interface specification gives no wait at the port during a walk, so
       none is checked. Reports the figures of ``snoop_offer_unlock``
       separately for snoops offered during the walk (from the write to the
       STATUS read that shows WALKED), in the rest of the change and outside
       it
     - both
   * - ``l2_compack_pass``
     - core 0 loads and stores over twelve lines in each of four sets while
       the home node keeps snoops to lines that no block holds at the port
       and stalls ``m_srsp_ready`` in stretches of up to 40 cycles. A CompAck
       that leaves while the response of a snoop accepted 12 or more
       cycles before is still waiting passes it, unless the CompAck was
       offered and refused before. Two passes must be at least 16 cycles
       apart, counting only cycles in which ``m_srsp`` refused nothing
     - both
   * - ``l2_eviction_notices``
     - four cores load and store over twelve lines in each of four sets, with
       shared lines in the same sets and home snoops. A line installed by a
       ReadShared that the block requests again must have been reported by
       a notice before its new copy is installed. Requires at least 100 such
       lines loaded again after their notice
     - both
   * - ``l2_snoop_writeback_buffer``
     - in twelve rounds core 0 fills a set with dirty lines and loads one
       more line of it. The home node snoops the victim as soon as its
       WriteBack is accepted, or, in half the rounds, while ``m_req_ready``
       holds the WriteBack at the port. Every opcode must be answered
       SnpRespData I, and the write-back data must then be cancelled
     - both
   * - ``snoop_after_take``
     - in nine rounds core 0 fills a set with dirty lines and loads one
       more line of it, and the home node keeps the victim's WriteBack from
       its go-ahead. A first snoop, answered SnpRespData I from the
       write-back buffer, hands the line to core 1, which stores to the
       same word, and the home node takes the line back from core 1. A
       second snoop to core 0, which the home node records as I, must then
       be answered SnpResp I without data beats, and the write-back data
       must be cancelled. The first snoop comes from core 1's request, from
       a home SnpShared, or from core 1's load while ``m_req_ready`` holds
       the WriteBack at the port, and the second snoop takes each of the
       three opcodes. The go-ahead must come within the 40 cycles of the
       write-back budget of the interface specification, counted from the
       WriteBack's acceptance. Stale data in the second answer would return
       the word to an older value at the home node, which the reference
       model fails
     - both
   * - ``reset_open_duty``
     - core 1 misses, writes back and shares lines with random traffic on
       the other cores, and is reset for two cycles twelve times, each in
       the cycle after a transfer that leaves a duty open: the first beat of
       a data grant taken, a grant taken before its CompAck, a CompAck
       offered and refused, and a go-ahead taken before the write-back
       data. A store and a load arrive in the first cycle after each reset,
       and no message of a transaction from before it may follow
     - both
   * - ``spec_sq_capacity_flush``
     - in four rounds core 0 fills the SQ with entries that get no execution
       writes, and ``s_alloc_ready`` must be high exactly while
       ``COMMIT_WIDTH`` entries are free. A flush of the youngest entry with
       ``COMMIT_WIDTH`` allocations in its cycle must free them all, and a
       flush in the cycle of the commits of the oldest entries and of new
       allocations must leave only the committed stores visible.
       ``s_alloc_index`` must advance by the allocations of every cycle
       without a flush
     - both
   * - ``spec_two_lanes_one_line``
     - core 0 commits 120 pairs of stores in one cycle each, to the same
       bytes, to one line or to two lines of one rank, and loads them. Every
       ten pairs two fences commit in one cycle and each must get its own
       ``s_fence_done``. Requires 100 pairs in one cycle in the large build
     - both
   * - ``spec_merge_counts``
     - core 0 stores to owned lines with DRAIN_TIMER 0xffff and WATERMARK at
       ``SB_ENTRIES``, and CNT_MERGE must rise by the merges that the rules
       give, CNT_LOCK and CNT_WRITE by the stores less the merges, and
       CNT_GROUP by the groups where the rules fix their number: lines of
       one rank, ``GROUP_LINES`` + 1 lines, WATERMARK 4, DRAIN_TIMER 200,
       MODE and RANK_CAP writes between stores, modes 0 and 1, narrow mode
       from a lower cap and after the cap is restored, and group mode after
       COMMIT. Merges of two stores committed in one cycle are reported
     - both
   * - ``spec_replay_other_line``
     - with DRAIN_TIMER 0xffff, a load of an owned line must get reason 3
       behind an older store to another line without address, reason 4
       behind an uncommitted AMO to another line, and none of reasons 1 to
       4 behind a store to another line without data. A load over a lone
       unsealed SB byte must replay with reason 1 and complete within 2,000
       cycles, and so must an AMO behind an unsealed store. In three rounds
       the AMO and a fence behind it are flushed instead, and neither may
       perform or answer
     - both
   * - ``spec_watermark_occupancy``
     - every home message takes 25 to 30 cycles, WATERMARK is 4 and
       DRAIN_TIMER 0xffff. After a round of stores d, e, d to owned lines
       alone, which must merge once, eight rounds store to three cold lines,
       seal them with a MODE write and store d, e, d, which must not merge,
       because the sealed entries count towards the occupancy. Requires that
       in half of the rounds no line was written by the commit of d, e, d
     - both
   * - ``spec_miss_capacity``
     - every home message takes 80 to 90 cycles and ``m_req_ready`` and
       ``m_srsp_ready`` are always high. In four rounds core 0 loads two
       words of each of ``MSHRS`` + 8 cold lines, again after every replay.
       No more than ``MSHRS`` - 1 lines may wait on misses at once, and that
       many must, no ReadShared or ReadUniquePrefetch may carry the last
       MSHR id, and no load may get reason 6 while another load of its line
       waits on a miss or while at most ``MSHRS`` - 3 read transactions were
       open from its issue to its answer
     - both
   * - ``spec_fence_visible``
     - every home message takes one cycle. In 150 rounds core 0 stores one
       to eight times to four lines and commits a fence, or in every fourth
       round an AMO, and in the cycle of its ``s_fence_done`` or AMO response
       the home node snoops about half of the lines (SnpShared, or SnpUnique
       in every third round). Once the snoops end, memory must hold every
       store before the fence and the AMO's result. Requires 200 snoops
     - both
   * - ``spec_bound_wrap``
     - every home message takes 20 to 30 cycles. In 24 rounds core 0 loads a
       cold line behind zero to three older stores, and while the load waits
       on its miss every younger entry is a store to the loaded bytes,
       either until the queue is full or with its indices flushed and
       allocated again. The load must return the value from before those
       stores. Requires both cases with data returned
     - both
   * - ``spec_forward_stream``
     - for 6,000 cycles core 0 stores to four lines in most cycles, some
       stores with late address, data or commit, and loads them on every
       load port while the home node snoops them. No store commits while an
       older load waits. Requires 1,000 loads with data, 50 from stores not
       yet committed and 100 from stores committed less than 12 cycles
       before, and replays with reasons 1, 2 and 3
     - both
   * - ``spec_forward_modes``
     - as ``spec_forward_stream`` with AMOs of every operation among the
       stores, while the firmware writes a random MODE, a DRAIN_TIMER of 1 to
       100 and a random WATERMARK every few hundred cycles. Requires every
       mode during the stream
     - both
   * - ``spec_change_holds_new_epoch``
     - RANK_CAP at ``L1_SETS x 4``. Core 0 dirties every way of every set, then
       way 0 and later way 7 are disabled, the second time with old-epoch
       groups of cold lines still in the SB. Stores, loads of missing lines and
       of 96 dirty lines of every way, and an AMO follow the write while
       STATUS, CNT_LOCK and CNT_WRITE are read in turn until done. The home
       node Nacks the prefetches of the new-epoch lines, so their ordered
       requests come from a lock phase. The AMO must answer and the first
       ordered request must come after the last read that shows busy, and where
       the SB was empty at the write neither counter may rise before it. Each
       STATUS read must show exactly one of busy and done. A load of a missing
       line and one of a dirty line must return data, and MODE and WATERMARK
       writes must be accepted, while busy. After done, eight lines of every
       fourth set are loaded and every set must miss, and STATUS must still
       show done and EPOCH the next epoch
     - both

Store streams
~~~~~~~~~~~~~

The throughput and write-count tests run one stream on each of the four
cores, each over lines of its own. Every core first stores once to each line
of its stream and waits for a fence, so every line is held in M and no other
core touches it afterwards. The core then reads MODE, DRAIN_TIMER and
WATERMARK (group mode and reset values unless the test sets a mode) and the
event counters, issues 8,000 stores and a fence, and reads the counters
again. During the stream the core model allocates, writes address and data
and commits ``COMMIT_WIDTH`` stores a cycle whenever the block lets it, with
no loads, flushes or execution delays. Throughput is the number of stream
stores committed from the cycle in which the 1,000th is committed to the
cycle in which the 7,000th is, divided by the cycles between them, and the
lowest of the four cores is the figure. The target is 1.9 stores a cycle in
the large build and 0.95 in the small one. The write ratio is the rise of
CNT_COMMIT over the rise of CNT_WRITE, summed over the cores. In the
write-count tests CNT_COMMIT must rise by exactly the 8,000 stores of each
stream. Each log also lists the
stores committed in every 500 cycles of each stream.

Reconfiguration tests
~~~~~~~~~~~~~~~~~~~~~

Every reconfiguration test runs on both builds. The reconfiguration tests
replace the boot sequence with a firmware model that follows the specification
(sections "Reconfiguration" and "Firmware procedure"). At boot each block's
firmware reads the reset values, writes RANK_CAP, reads STATUS until done is
set and writes COMMIT. A change is a write of WAY_ENABLE or RANK_CAP on one or
more blocks, followed by STATUS reads on each of them, back to back, until
done is set. The model keeps the expected way mask, cap, epoch and narrow bit
of every block. Every STATUS read during a change must show busy or done but
not both, the expected narrow bit and either the old or the new M. Once done
is set, STATUS must show the new M with DRAINED and WALKED set, and EPOCH,
WAY_ENABLE and RANK_CAP must read back the expected values.

Every change-time figure is printed as its total and its parts. The harness
watches every APB access of every block. An accepted write of WAY_ENABLE or
RANK_CAP opens a change record, and the STATUS reads that follow give the
first cycle at which DRAINED (bit 4), WALKED (bit 5) and done were read.

.. list-table::
   :header-rows: 1

   * - figure
     - cycles or count
   * - total
     - from the cycle in which the write completes to the first STATUS read
       that returns done
   * - drain
     - from the write to the first read with DRAINED
   * - walk
     - from the write to the first read with WALKED
   * - revisit
     - from the later of those two reads to done
   * - ordered requests
     - ReadUnique and Upgrade requests that the home node accepted from the
       block between the write and done

The firmware model reads STATUS back to back while a change runs, one read
every two cycles, so each figure exceeds the block's own time by at most two
cycles. A change cut short by a reset of its block is left out. Each test
prints, for each kind of change, the change that took longest, and its log
lists every change.

Every STATUS read of every test, the boot and register tests included, is also
checked against the rules for the two bits: done is never read without DRAINED
and WALKED, a change that disables no way shows WALKED at every read, neither
bit clears while its change runs, and both read zero after a reset until the
first change.

The model runs the firmware procedure in its order: a lower cap on all four
blocks, each read until done, then WAY_ENABLE on the blocks whose ways change,
then a higher cap on all four, and COMMIT last. The home node's snoop filter is
not repartitioned, so each test chooses its caps.

The traffic mixes 8-byte stores to 16 shared lines, which include rank ties
and set conflicts, with stores and loads of every size to lines of each core's
own, store bursts over two to six lines that build groups, flushes and fences.
Where a test needs dirty ways, each core first stores once to every line of a
region of ``L1_SETS x L1_WAYS`` lines, which fills every way of every set.
Under full snoop traffic the home node keeps up to eight snoops queued for a
block and presents one whenever ``m_snp_ready`` allows. A third of them go to
the shared lines, the only ones that are ever locked, and the rest to two lines
of every set of the block's region and to 16 lines that no core uses.

The time tests keep the bounds of "Write-back budget". Messages take 1 to 12
cycles in each direction and responses have no random gaps. The home node
measures every go-ahead from the acceptance of the WriteBack, less the time
that the line waited for earlier transactions, and a run whose largest
go-ahead exceeds 40 cycles fails, because its change times would not count.
Where ``m_srsp_ready`` and ``m_wdat_ready`` are random, neither stays low for
more than four cycles in a row.

.. list-table::
   :header-rows: 1

   * - test
     - what it checks
     - what it measures
   * - ``way_disable_locked``, ``_2``
     - Core 0 stores in turn to eight lines of one set, one for each way, so
       that every group holds all eight. SnpShared to the two lines of highest
       rank takes them to S, and the home node delays every ownership grant of
       the top line by 80 cycles, so a lock phase waits for it with the lower
       lines locked.
       WAY_ENABLE (way 3, way 6) is written on core 0 while a snoop to the line
       of rank 6 is parked. The change must complete with M halved and narrow
       mode on. The home node then takes the set's lines to I, and core 0
       loads seven lines of the set in rounds, which must
       cause no request after three rounds, and then all eight, which must
       cause at least one request a round. Cores 1 to 3 run mixed traffic.
     - change time, requests in the measured rounds
   * - ``firmware_modulus``
     - The cap is lowered by one, raised back, lowered by three and raised by
       one, each by the procedure on all four cores under traffic with many
       bursts. A group must be written while a change is busy, which shows an
       old-epoch group drained during the change.
     - change times
   * - ``firmware_way_disable``
     - By the procedure: the cap is lowered to ``L1_SETS x 4`` and way 7 is
       disabled on core 1; way 6 on core 1 and way 2 on core 2 are disabled in
       one step; way 7 on core 1 is enabled again; every way is enabled and
       the cap raised.
     - change times
   * - ``reconfig_time_1`` to ``_3``
     - Full store and snoop traffic on all four cores with every way dirty.
       The cap is lowered on all four cores, then one way is disabled on every
       core, then a second one, then every way is enabled and the cap raised.
       Each change must be done within 2,000 cycles. In ``_2``,
       ``m_srsp_ready`` and ``m_wdat_ready`` are high 70 percent of the time.
     - worst change time (the test's figure), largest go-ahead
   * - ``dr9_walk_snoops``
     - Core 0 fills its region and runs full snoop traffic while three way
       disables, each followed by an enable, run on it. Core 0 stores to its
       whole region again before each disable, because the snoops empty the
       L1 within a few hundred cycles and fills no longer enter the way after
       the write. Its snoops cover the whole region, so that some of them find
       lines that the walk writes back. The home node delays
       every ownership grant of a shared line by 30 cycles, so lock phases and
       drains are long. Snoops answered during
       the changes must include a dirty line, a clean line, a parked line and
       a line that the walk wrote back.
     - snoops of each kind during the changes
   * - ``apb_reconfig_errors``
     - Every refused write of the reconfiguration table, when idle and during
       a way walk over dirty lines, each followed by reads of MODE,
       DRAIN_TIMER, WATERMARK, WAY_ENABLE, RANK_CAP, EPOCH and STATUS. STATUS
       must show busy before and after the writes made during the walk.
       CONTROL with COMMIT clear and DRAIN_TIMER are accepted while busy. From
       a mask of 0x7F, 0x3E is refused and 0xBF is accepted, and the cap
       takes its lowest value. Enabling every way again restores the M of the
       last commit, and narrow mode must stay on until COMMIT.
     - none
   * - ``reset_in_change``
     - Core 0 is reset while a way disable that changes M drains (STATUS busy
       with the old M) and while its walk runs (busy with the new M), with a
       store, a load and an APB read in the first cycle after each reset. The
       reset values must read back, and the procedure for a hart reset alone
       must complete while the other cores run.
     - none
   * - ``commit_withheld``
     - The cap is lowered on all four cores and COMMIT is written on cores 1 to
       3 only. Core 0 stays in narrow mode for 8,000 cycles of traffic on
       lines that it shares with the others, with a 5,000-cycle watchdog, and
       its CNT_LOCK must rise exactly as much as its CNT_GROUP.
     - locks and groups of each core
   * - ``dr15_exception_fill``
     - The cap is ``L1_SETS x 8`` (1,024 large, 512 small). Way 7 of core 0
       is disabled while seven lines of one set are stored, so they take ways
       0 to 6, and enabled again, which leaves way 7 empty in every set. Core
       0 then stores once to every line of a region that fills all eight ways
       of every other set, and RANK_CAP is rewritten with its value on every
       core. Core 0 stores to the eight lines of the set as one group. The
       home node Nacks every prefetch of the last line and holds its grant.
       Once core 0 sends the ordered ReadUnique for that line, a SnpShared to
       the line below it must park, which shows the seven other lines locked.
       WAY_ENABLE then disables way 7 of core 0, and the grant goes out only
       after STATUS shows WALKED, so its fill can only take the disabled way,
       behind the walk. Core 0 has no other write-back while the change
       runs, so at most ``WB_BUFFERS - 3`` of its ordinary write-back buffers
       may be busy at once. No locked line may be written back before done, the
       first request for the last line after the grant must be its
       WriteBack, and a load of it after done must miss. Core 0 then loads
       every word of the set's lines and, of every region line, the word that
       it wrote and the next one. Last, the cap is lowered to
       ``L1_SETS x 4`` on every core before COMMIT.
     - change times, release of the grant after the write and after WALKED
   * - ``dr15_no_exception``
     - The same at a cap of ``L1_SETS x 4`` (512 large, 256 small), where a
       group holds at most four lines of a set. The group is the three lowest
       lines of the set and the last one, and the SnpShared goes to the
       third. The fill of the last line must evict one of the four unlocked
       lines (a WriteBack before done), and a load of it after done must hit.
     - as above
   * - ``dr16_back_to_back``
     - Mixed traffic with many store bursts and full snoop traffic on four
       cores. Each core writes WAY_ENABLE and RANK_CAP in turn with their
       current values, 16 writes, each as soon as a STATUS read shows the
       last change done, and reads EPOCH after each. M never changes, so
       narrow mode must stay off, and the epoch wraps four times.
     - change times
   * - ``dr17_commit_before_cap``
     - At power-on each core writes COMMIT, which must be refused with narrow
       mode kept, then WAY_ENABLE with its value and, after done, COMMIT
       again, which must still be refused, as it must after a refused
       RANK_CAP write of 3. After an accepted RANK_CAP write and done,
       COMMIT must be accepted. Later the cap is lowered on cores 0, 1 and 3,
       and core 2 is reset in the cycle after a STATUS read shows its own cap
       change busy, with a store and a load in the first cycle after the
       reset. Its firmware reads the reset values and writes COMMIT, which
       must be refused, then the new cap and, after done, COMMIT, which must
       be accepted. COMMIT is then written on the other cores.
     - change times
   * - ``dr18_dr19_change_time_1``, ``_2``
     - Stores only, on four cores, with every way of every set dirty, 40
       percent of the stores to the 16 shared lines, and snoops at the
       highest accepted rate. The procedure lowers the cap from
       ``L1_SETS x 8`` to ``L1_SETS x 4`` on every core, disables one way on
       each core and commits, and later enables every way and raises the cap.
       Each change must be done within 2,000 cycles. In ``_2``,
       ``m_srsp_ready`` and ``m_wdat_ready`` are high 70 percent of the time.
     - total, drain, walk and revisit cycles and ordered requests of each
       change, largest go-ahead

The worst change of each kind in the time tests of the first ``make test`` on
the merged design (see Status) is given below in cycles from the write to
done. Every change is held to the limit, while the figure that a
``reconfig_time`` test prints is the worse of its way disables and modulus
changes only.

.. list-table::
   :header-rows: 1

   * - test
     - build
     - modulus change
     - way disable
     - way enable
   * - ``reconfig_time_1``
     - large
     - 754
     - 1,252
     - 1,388
   * - ``reconfig_time_2``
     - large
     - 578
     - 1,156
     - 1,416
   * - ``reconfig_time_3``
     - large
     - 900
     - 1,324
     - 718
   * - ``dr18_dr19_change_time_1``
     - large
     - 1,474
     - 1,154
     - 560
   * - ``dr18_dr19_change_time_2``
     - large
     - 974
     - 864
     - 1,730
   * - ``reconfig_time_1``
     - small
     - 404
     - 698
     - 794
   * - ``reconfig_time_2``
     - small
     - 350
     - 568
     - 540
   * - ``reconfig_time_3``
     - small
     - 402
     - 1,096
     - 226
   * - ``dr18_dr19_change_time_1``
     - small
     - 684
     - 550
     - 940

The ``dr18_dr19_change_time_2`` row comes from a run of that test alone on
the large build's testbench (``hsb_tb dr18_dr19_change_time_2``), whose way
enable of 1,730 cycles is the largest of the two tests. The figures of this
test on the small build were not kept. In the ``make test`` of the
``.ci/run`` given in the README, no change of either test took more than 940
cycles on the small build.

In every change of the table the drain is nearly all of the total. The walks
of the way disables took 318 to 714 cycles and ended within the drain.

Outside the time tests the limit is not checked. In the same run the worst
way enable of ``dr9_walk_snoops`` took 1,836 cycles (large) and 966 (small),
and the worst change of ``dr16_back_to_back`` took 2,660 cycles (large) and
1,222 (small).

In an earlier run of the whole list, the grant of the last line in
``dr15_exception_fill`` went out 682 cycles after the way disable in the large
build and 350 in the small one, in the cycle in which WALKED was read, and the
change was done 34 and 44 cycles later. A run of that test alone on the
present large build (``hsb_tb dr15_exception_fill``) gave 712 cycles, again in
the cycle of the WALKED read, and done 32 cycles later. In all four runs of
the two exception tests, at most five ordinary write-back buffers
(``WB_BUFFERS - 3``) held walk write-backs at once, and the walk reached that
number. ``reconfig_time_2`` once missed the limit with 2,136 cycles for a way
disable on core 2, until a waiting CompAck got a turn on the snoop response
channel under backpressure, and again with 2,046 cycles on the small build
while the walk kept fills to two write-back buffers for the whole drain.

Stress tests
~~~~~~~~~~~~

The stress tests drive all four blocks at once with random traffic, a random
firmware and, in the reset tests, random resets. Each runs 30,000 cycles of
stimulus and then drains.

The firmware model starts a procedure 500 to 2,500 cycles after the last one
ended. It gives some blocks a new way mask, with at most one newly disabled
way per write and at least one way left on, and picks a cap between three
below the system limit and the limit itself. It then runs the steps of the
firmware procedure in order: a lower cap on every block, the way writes, a
higher cap, and COMMIT on every block. Each block is read back to back until
done, and STATUS, EPOCH, WAY_ENABLE and RANK_CAP are checked as in the
reconfiguration tests. The first procedure disables a way and the second
enables it again, so that every run has both. A procedure that would change
nothing writes the current value instead.

In about one cycle in 150 on each block whose firmware is idle, the model
makes one refused access and reads back what it could have changed:

* a read or write of an unmapped address
* a write to ID, BUILD, EPOCH or a counter (a counter must not go down)
* MODE 3, DRAIN_TIMER 0 and WATERMARK out of range
* WAY_ENABLE with no way, or with two of the enabled ways disabled
* RANK_CAP below 4 or above its largest value
* while a change is busy, WAY_ENABLE or RANK_CAP with the value of that change,
  and COMMIT once every write of the last change of a procedure has landed

The last three are refused only while the change runs, so a STATUS read just
before the write decides the outcome. If that read shows no change busy, the
write must be accepted. An accepted WAY_ENABLE or RANK_CAP write of the same
value then runs a change of its own.

Eight hot lines tie in rank under every modulus from 16 up and share sets.
Store bursts over them run in ascending line order on even cores and in
descending order on odd cores, so that groups of two cores meet in opposite
order. The traffic also uses the 16 shared lines of the reconfiguration
tests, 64 lines of each core's own, AMOs of every operation on own lines and
AMO adds on one line, fences and flushes. A fence follows one store in 100.
The home node keeps eight snoops queued for every block, weighted to the hot
lines. Outbound ready is 70 percent with at most four low cycles in a row and
no gaps on the inbound channels, which keeps the bounds of "Write-back budget".
``stress_reconfig_3`` has 50 percent with no bound.

The reset tests make four resets of 4 to 8 cycles: one block while no change
of its own is busy, one block in the cycle after a STATUS read showed its
change busy (twice), and every block at once without the home node. During
each reset an APB read of a register with a known reset value is started and
must complete in the first cycle after it. The counters are among them and
must read zero there. A store, a load and a snoop also arrive in that cycle.
The firmware then reads the reset value of every register, writes the system
cap, disables the block's ways one at a time and writes COMMIT, unless a
procedure is open, whose own COMMIT step then ends narrow mode. For 4,000
cycles after a reset, a load that completes on a line that the block has
neither requested nor stored to since the reset fails the run, because that
line must have been invalid.

A run also fails when a core retires nothing for 20,000 cycles or a change is
not done 20,000 cycles after its write, and a run whose outbound channels
keep to the bounds of "Write-back budget" fails on a change that takes more
than 2,000 cycles.

Each test reports its worst change time and the worst of each kind, counted
and broken down as in the reconfiguration tests (a refused access can sit
between two polls and add a few cycles), and
the store-to-visibility time. The latter is measured at every fence, from the
commit of the youngest store before it to its ``s_fence_done``. Stores become
visible in commit order, so this is the visibility time of that store. Stores
with no fence behind them are not measured. No target exists for it.

.. list-table::
   :header-rows: 1

   * - test
     - seed
     - resets
     - outbound ready
   * - ``stress_reconfig_1``, ``_2``
     - 101, 102
     - none
     - 70 percent, bounded
   * - ``stress_reconfig_3``
     - 103
     - none
     - 50 percent, unbounded
   * - ``stress_reset_1`` to ``_3``
     - 111 to 113
     - four
     - 70 percent, bounded

Before a victim's write-back buffer waited for the MSHRs open on its line
(design review row R12), four of the twelve runs stopped on the bound MSHR
checker's one-transaction-per-line assertion during a way disable, and in
three of them the home node also saw a WriteBack leave for a line whose
ReadUnique or ReadUniquePrefetch was still open.

The figures below come from the first ``make test`` on the merged design (see
Status). The worst change is given as total (drain, walk, revisit, ordered
requests).

.. list-table::
   :header-rows: 1

   * - test
     - large: worst change, worst store to visibility (cycles)
     - small: worst change, worst store to visibility (cycles)
   * - ``stress_reconfig_1``
     - 2,414 (2,404, 136, 10, 17), 3,680
     - 1,488 (1,486, 6, 2, 11), 1,964
   * - ``stress_reconfig_2``
     - 2,820 (2,818, 6, 2, 15), 5,053
     - 1,190 (1,188, 2, 2, 8), 2,465
   * - ``stress_reconfig_3``
     - 1,912 (1,910, 6, 2, 7), 3,815
     - 1,266 (1,266, 6, 0, 6), 3,432
   * - ``stress_reset_1``
     - 1,688 (1,686, 2, 2, 13), 4,475
     - 1,042 (1,040, 6, 2, 6), 2,173
   * - ``stress_reset_2``
     - 1,864 (1,864, 6, 0, 19), 4,164
     - 1,360 (1,358, 2, 2, 12), 2,119
   * - ``stress_reset_3``
     - 2,266 (2,264, 2, 2, 20), 4,408
     - 1,164 (1,162, 2, 2, 7), 1,835

The other nine runs passed. In the large build ``stress_reconfig_1``,
``stress_reconfig_2`` and ``stress_reset_3`` exceed the 2,000-cycle limit,
nearly all of it in the drain of the old-epoch groups, and are listed in
``dv/tests/cases/known_failures.txt`` for their change time. The drains grew
when snoop acceptance began to count the responses and data beats that the
block owes, and the cause within the drain has not been found.
``stress_reconfig_3`` is not held to the limit.

Seed sweep
~~~~~~~~~~

The runner option ``--seed N`` runs the named tests on seed N in place of
their own and leaves every other setting of the tests as it is. The random
tests were run this way on both builds, one test and seed per run and two runs
at a time, as ``hsb_tb <test> --seed N +verilator+rand+reset+2`` in the
binaries that ``make test`` builds. ``random_mixed_1``, ``random_no_amo``,
``random_stall_heavy``, ``mode_0_random`` to ``mode_2_random``,
``mode_changes``, ``stress_reconfig_1``, ``stress_reconfig_3`` and
``stress_reset_1`` to ``_3`` ran on seeds 1001 to 1031 (``random_mixed_2``,
``_3`` and ``stress_reconfig_2`` differ from ``random_mixed_1`` and
``stress_reconfig_1`` only in their seed). The other tests whose traffic is
drawn from the seed ran on seeds 1001 to 1005, and to 1006 on the small build
and in ``reconfig_time_1`` and ``_2``: the reconfiguration tests without
``reconfig_time_3``, the snoop stall tests, ``reset_all``, ``reset_one``,
``narrow_mode``, ``dr6_firmware_cap``, ``dr9_snoop_rate``, ``filter_set_cap``,
``amo_ops`` and ``dr12_amo_commit``. No run showed a TSO or final-memory
mismatch, a checker or assertion failure, a hang, an error at the home node or
a late snoop answer. Every failure but two was a change over the 2,000-cycle
limit in a run within the write-back budget, at least nine tenths of it drain.
The limit was also missed on the small build and by ``stress_reset_1``,
``stress_reset_2`` and ``reconfig_time_1``, which meet it on their own seeds.
The other two failures are cover points that the stimulus of a seed did not
reach on the small build: the way enable of ``stress_reset_2`` on seed 1016,
which a reset abandoned, and a load in the first cycle after reset in
``reset_in_change`` on seed 1003. Seven failing seeds are kept as tests of
their own in ``dv/tb/hsb_seed_tests.cpp`` and are listed in
``dv/tests/cases/known_failures.txt``. ``stress_reset_1_seed_1028``,
``stress_reset_2_seed_1010`` and ``reconfig_time_1_seed_1001`` fail on the
large build only, and ``stress_reset_2_seed_1016``,
``stress_reconfig_1_seed_1011``, ``stress_reset_3_seed_1026`` and
``reset_in_change_seed_1003`` on the small build only.

.. list-table::
   :header-rows: 1

   * - figure over the sweep
     - large
     - small
   * - runs
     - 529
     - 558
   * - runs of ``stress_reconfig_1`` and ``stress_reset_1`` to ``_3`` over
       the change limit
     - 47 of 124
     - 2 of 124
   * - worst change in those tests, cycles
     - 3,048 (``stress_reset_1``, seed 1028)
     - 2,180 (``stress_reconfig_1``, seed 1011)
   * - worst change in ``stress_reconfig_3``, cycles
     - 3,110
     - 2,390
   * - runs of ``reconfig_time_1``, ``_2`` and ``dr18_dr19_change_time_1``,
       ``_2`` over the change limit
     - 2 of 22
     - 0 of 24
   * - worst change in those tests, cycles
     - 2,380 (``reconfig_time_1``, seed 1001)
     - 1,408
   * - worst change in any other test, cycles
     - 3,142 (``dr16_back_to_back``)
     - 1,512 (``dr16_back_to_back``)
   * - largest snoop answer time, cycles, outbound channels ready or not
     - 12
     - 12
   * - the same, among snoops whose outbound channels stayed ready
     - 12
     - 12
   * - snoops measured of those accepted
     - 10,685,928 of 10,836,164
     - 10,261,270 of 10,395,473

Unit testbenches
----------------

hsb_sb and hsb_grp have testbenches of their own in ``dv/unit``. ``make
test`` builds each for both builds (the large build's parameters and those of
``G_sb_small`` and ``G_grp_small`` in the Makefile), with the unit's bound
checker, and runs all four binaries beside the top-level testbenches. Each
case prints a PASS or FAIL line, and each binary ends with ``N passed, N
failed``. The unit testbenches have no known-failure list and are not run
under coverage.

``tb_sb`` drives the committed transfers from the SQ on every lane, the
configuration inputs and seal requests of hsb_cfg, the forwarding searches
and seals of hsb_fwd, and the sequencer's lock-time merge and done. A C++
model of the SB (``dv/unit/sb/sb_model.h``), written from the coalescing
rules of the interface specification, predicts every merge and checks the
head item (kind, epoch, lines and the group rules), the next group, the data
of every line at the bulk read, the forwarding results and the old-epoch
flag. ``sb_sq_ready`` must be low in reset and never high on lane 1 without
lane 0. Every mismatch and every failed assertion fails the case.

.. list-table::
   :header-rows: 1

   * - case
     - what it checks
   * - ``dr1_rank_conflict``
     - the stores P, Q, P, R, Q with P and R of one rank (DR1). Only the
       second P merges, and no drained group holds both P and R
   * - ``same_line_one_cycle``
     - two stores to one line in one cycle (in two cycles on the one lane of
       the small build). The second merges into the entry that the first
       creates, a search sees the younger bytes, and one line drains
   * - ``four_line_stream``
     - 4,096 8-byte stores cycling over four lines at the reset drain timer
       and watermark. At most one line may drain per eight stores, and the
       ratio is reported
   * - ``sequential_at_watermark``
     - 1,024 sequential 8-byte stores while every done comes 60 cycles late,
       so the SB stays above the watermark. At most one line may drain per
       four stores, and groups must average at least two lines
   * - ``random_none_11`` to ``_13``, ``random_youngest_11`` to ``_13``,
       ``random_groups_11`` to ``_13``, ``random_narrow_11`` to ``_13``
     - random stores of every size, fences and AMOs on every lane over ten
       lines and four lines that tie with them in rank, with random seal requests, searches
       and done delays, in each mode (``narrow`` is group mode in narrow
       mode), at a modulus of 256 and seeds 11 to 13
   * - ``random_groups_rank4_11`` to ``_13``
     - the same in group mode at a modulus of 16, seeds 111 to 113
   * - ``amo_reused_slot``
     - AMOs, with stores between them, in entries that held full lines
       before
   * - ``mode_changes``
     - twelve random bursts, with the mode, the narrow bit and the epoch
       changed and a seal requested after each
   * - ``reset_mid_traffic``
     - a reset in mid-traffic. In the first cycle after it ``sb_sq_ready``
       is high, no head item is shown and a store is accepted
   * - ``epoch_no_merge_entry``, ``epoch_no_merge_acceptance``
     - a store that meets an epoch change in the entry stage or in the
       acceptance stage takes a new entry, and the next store of the line
       merges into that entry. The old-epoch flag must rise and then fall in
       the drain
   * - ``epoch_seal``
     - an epoch change seals the open region, which drains as one group, and
       no store merges across the change
   * - ``narrow_youngest_only``, ``youngest_mode_rule``,
       ``no_coalescing_rule``
     - the stores P, Q, P, P in narrow mode, in youngest-entry mode and
       without coalescing. Only the last store merges (none without
       coalescing), and every group holds one line
   * - ``change_sequence_groups``, ``change_sequence_youngest``,
       ``change_sequence_none``
     - random traffic with at least ten changes made as hsb_cfg makes them:
       a new epoch with a seal, narrow mode when the modulus moves, the new
       modulus once no old-epoch entry is left, and the commit later

``tb_grp`` drives hsb_grp with a model of the SB's items (groups, fences and
AMOs), of the L1 maintenance pipeline (probe and lock results, merge data,
installs of ordered fills, bulk-write grants) and of the MSHR, parking and
hold inputs. Lines come from a pool whose states the model keeps. The
testbench fails a case on a lock requested before every lower rank of the
group is held, a lock after a failed lock of the same pass, a lock phase
started under the hold, a probe of a line outside the head and next
items, a prefetch of an owned line, an ordered request of the wrong kind,
line or way, merge data other than that of the operation that set the lock,
a bulk write of a line that is not locked, twice or with data other than the
merged line, an unlock before every line is written, a fence or AMO
completion without done, an AMO result that differs from its own ALU model,
and 20,000 cycles without progress.

.. list-table::
   :header-rows: 1

   * - case
     - what it checks
   * - ``fence_stream``
     - fences only
   * - ``groups_all_owned``
     - groups whose lines are all owned, the pipeline always ready, every
       bulk write granted, the parking buffer always empty and no snoops
   * - ``groups_random``
     - groups over lines owned, shared or invalid, with snoops and remote
       writes to unlocked lines, Nacks and random ready
   * - ``groups_lock_failures``
     - mostly unowned lines of a pool of 24, a snoop or remote write to an
       unlocked line in a fifth of the cycles, 70 percent of prefetches
       Nacked and the parking buffer often busy
   * - ``groups_small_modulus``
     - a modulus of twice ``GROUP_LINES``, so rank ties are common
   * - ``groups_backpressure``
     - the pipeline ready 30 percent of the time, bulk writes granted 20
       percent, the prefetch and ordered request channels rarely ready,
       ordered fills 80 cycles late, and no entry with a full byte mask
   * - ``amo_corners``
     - AMOs of every operation on corner old values and operands
   * - ``amo_random``
     - random AMOs
   * - ``mixed_items``
     - groups, fences and AMOs mixed four to one to one
   * - ``reset_in_traffic``
     - the same with a reset about every 300 cycles
   * - ``lock_hold``
     - the same with epoch holds raised and released at random. Requires a
       prefetch of a held item
   * - ``prefetch_cold``
     - no line owned, a pool of 400 lines and prefetch fills 40 cycles late.
       At least 60 percent of the lines must lock at the first try after
       their prefetch, and a prefetch for the next group is required
   * - ``prefetch_nacked``
     - every prefetch Nacked
   * - ``ordered_stale_result``
     - the ordered request is refused while another transaction of the block
       has its line, which is snooped away and comes back owned, shared or
       not at all. Requires an ordered request for a line owned again and a
       failed locked fill

Formal
------

``make formal`` proves properties of single units with SymbiYosys at small
parameter sizes. Each proof in ``dv/formal`` is a wrapper that instantiates the
unit, drives its inputs freely within the assumptions below and checks
immediate assertions, because the Yosys front end takes no implication or
sequence. History that a property needs, such as the previous head item, the
rank of every lock of the phase or a reference queue, is kept in registers of
the wrapper. The same properties are asserted as concurrent SVA in the bound
checkers, so the unit and top-level tests check them in Verilator. The proofs
run ``JOBS`` at a time in ``$(BUILD)/formal``, each with a limit of 600 s. A
failed, undecided or timed-out proof fails the target. The five hsb_sb
properties are proved one a run, which takes less time than all of them
together.

.. list-table::
   :header-rows: 1

   * - property
     - unit and sizes
     - proof
     - checker assertion
   * - No two lines of the head group share a rank under the modulus of its
       epoch (DR1).
     - hsb_sb: 4 entries, 2 lanes, groups of up to 3 lines, 4 line addresses,
       modulus 1 or 2
     - abc pdr, full
     - ``a_group_rank``
   * - The head group holds 1 to ``GROUP_LINES`` lines.
     - hsb_sb: 4 entries, 2 lanes, groups of up to 3 lines, 8 line addresses,
       modulus 1 to 4
     - abc pdr, full
     - ``a_group_size``
   * - Every entry of the head group is valid, sealed, a line entry and of the
       group's epoch, so no store merges across epochs.
     - hsb_sb, as above
     - abc pdr, full
     - ``a_group_entries``
   * - The valid entries are exactly the accepted transfers that did not
       merge, less the entries that the drain freed (nothing lost or
       duplicated).
     - hsb_sb, as above
     - abc pdr, full
     - ``a_entries_balance``
   * - Every lock ranks above every earlier lock of the phase that was not
       squashed.
     - hsb_grp: 4 SB entries, groups of 2 lines, 4 line addresses, 4 ranks
     - abc bmc3, bounded, depth 16
     - ``a_lock_ascending``
   * - Every lock names a line of the head item, and the head item stays
       until the unlock, so one group holds locks.
     - hsb_grp, as above
     - abc bmc3, bounded, depth 16
     - ``a_lock_head_item``
   * - The first lock of a phase is presented only after a cycle with the
       parking buffer empty (DR2).
     - hsb_grp, as above
     - abc bmc3, bounded, depth 16
     - ``a_lock_park_empty``
   * - No lock phase starts for an item of the held epoch.
     - hsb_grp, as above
     - abc bmc3, bounded, depth 16
     - ``a_lock_hold``
   * - Entries move to the SB in program order, committed only, each once and
       never after a flush.
     - hsb_sq: 4 entries, 2 lanes
     - abc pdr, full
     - the transfer assertions of ``hsb_sq_checker``
   * - Exactly the entries from the head up to the tail are valid, including
       after a flush in the cycle of a commit or an allocation.
     - hsb_sq, as above
     - abc pdr, full
     - "valid entries differ from the queue window"
   * - Snoop lines leave the outbound queue whole, in push order and with
       their own data, and at most two write-back beats pass a queued snoop
       line.
     - hsb_mshr_obq: 4 lines
     - abc pdr, full
     - ``a_obq_order``, ``a_obq_whole_line``, ``a_obq_wb_ahead``
   * - hsb_mshr keeps at most one transaction per line, and a fill comes only
       from the entry that its id names, in its fill state, for its own line
       and with no other transaction on that line.
     - hsb_mshr: 4 MSHRs, 4 write-back buffers, one load port, 2-bit line
       addresses, outbound queue and miss-return unit as cut points
     - abc pdr, full
     - ``a_fill_own_line`` and the one-transaction-per-line assertion of
       ``hsb_mshr_checker``
   * - A data grant that finds its line dirty or locked raises the error in
       the next cycle and writes no data, state or tag, and the error is
       raised for no other reason.
     - hsb_l1_pipe, hsb_l1_state, hsb_l1_repl, hsb_l1_walk and
       hsb_l1_guard, sizes of the lock proof below
     - abc pdr, full
     - ``a_keep_error``, ``a_error_from_keep``
   * - A write answered with PSLVERR changes no register, starts no change and
       raises no seal request. A change in progress goes on by itself only.
     - hsb_cfg: small build
     - abc pdr, full
     - the refused-write assertions of ``hsb_cfg_checker``
   * - The victim is a candidate way (enabled, not locked, not pinned), one is
       found whenever a candidate exists, and an invalid candidate is taken
       first (DR4).
     - hsb_l1_repl: 8 ways, 2 sets
     - abc pdr, full
     - ``a_repl_candidate``, ``a_repl_found``, ``a_repl_invalid_first``
   * - A new snoop parks only with a free slot and never meets a parked line,
       so the parking buffer never overflows (DR2).
     - hsb_snp: 2 slots, 4 line addresses
     - smtbmc with yices, k-induction at depth 6, full
     - "parking buffer overflow", "a snoop met a parked line without a second
       snoop to it"
   * - A locked line is never evicted, downgraded or supplied. A tag write
       keeps the tag of every locked way, the state of a locked line stays E
       or M and never falls, and a snoop that meets a locked line in M1 is
       parked or Nacked.
     - hsb_l1_pipe, hsb_l1_state, hsb_l1_repl, hsb_l1_walk and
       hsb_l1_guard: 2 sets, 4 ways, 4-bit line addresses, 2 write-back
       buffers, 2 bulk ports
     - abc pdr, full
     - ``a_locked_line_kept``, ``a_locked_state_kept``,
       ``a_locked_snoop_held``, ``a_lock_owned``
   * - Every valid SB entry carries the current epoch or the one before, so
       at most two epochs are live among SB entries (DR16).
     - hsb_sb, as above
     - abc pdr, full
     - ``a_two_epochs``
   * - The epoch advances only after a cycle with ``sb_old_epoch`` low since
       the previous advance, or since reset.
     - hsb_cfg: small build
     - abc pdr, full
     - ``a_epoch_after_drain``

The hsb_snp proof closes by k-induction because its wrapper also asserts a
strengthening invariant (``snp_invariant``), which is proved with it. Every
outstanding snoop is in exactly one place (input queue, port, pipeline,
parking slot or response queue) and on a line that the home node holds, the
snoop counters and queue pointers agree with those places, and in a lock
phase every parked or parking snoop is on a locked line, so parked and
parking snoops never outnumber the locks. Without the invariant, abc pdr did
not finish within 600 s and the induction step failed from unreachable
states.

The hsb_grp proofs stay bounded. abc pdr did not finish them within 600 s,
and k-induction with smtbmc and yices at depth 20 failed its induction step
on ``grp_one_group`` from an unreachable state. A full proof needs a
strengthening invariant over the sequencer and the pipeline model of the
wrapper, which is not written.

Every proof passed in the ``make formal`` of the ``.ci/run`` that the README
describes, where the 14 proofs took about 3 minutes with ``JOBS=4``. Before
the hsb_mshr and keep proofs were added, ``make formal JOBS=4`` took 108 s on
a shared machine. The longest proof, the rank rule of hsb_sb, took 107 s of
it, the hsb_l1 lock proof 40 s and the hsb_snp proof 7 s. The hsb_mshr proof
takes 140 s and the keep proof 19 s.

Assumptions
~~~~~~~~~~~

Every proof starts in reset, and reset may come again at any time. The other
assumptions follow the unit interfaces of the microarchitecture and are the
only limits on the inputs.

hsb_sb:

* Lane 1 is valid only with lane 0. Kinds are store, fence and AMO.
* No transfer is offered while an AMO is in the SB, and an AMO on lane 0 has
  nothing beside it.
* ``grp_sb_done`` comes only with a head item, and the lock-time merge names
  an entry of the head item that is not a fence.
* ``cfg_mode`` is never 3. ``cfg_epoch`` advances by one, together with
  ``cfg_seal_req`` and only after a cycle without old-epoch entries. The
  hsb_cfg proof shows the hsb_cfg side of this rule, and because new entries
  take the current epoch, no old-epoch entry can appear after that cycle.
  ``cfg_narrow`` rises only with a new epoch, and ``cfg_rank_bits`` changes
  only while ``cfg_narrow`` is high in that cycle and the one before.
* Stores are 8 bytes with zero data, and the drain timer is below 4. Data and
  forwarding are outside these proofs.

hsb_grp:

* ``cfg_rank_bits`` keeps one value over the run, and items are line groups.
* A shown item has 1 to ``GROUP_LINES`` lines of distinct rank, which is the
  hsb_sb property above. The head item and the next group hold until
  ``grp_sb_done``, when the next group becomes the head, and their entries
  keep their lines.
* The maintenance pipeline is a model: a request reports two cycles after it
  is taken. A probe reports owned or not owned. A lock reports squashed while
  a failed lock of the same pass is in force, and otherwise locked, failed in
  S or failed in I. Merge data follows a lock that needs data, and an
  install, in the next cycle. An install or a failed install comes only for a
  taken ordered request, in a cycle in which the pipeline takes no request
  from hsb_grp.
* Ready, grants, fills, the L2 request and response channels, the hold and
  the parking state are free.

hsb_sq: allocation only with ``s_alloc_ready``, lane 1 only with lane 0 for
allocation, commit and SB ready, commits in order for allocated entries that
are not yet committed (a store or AMO only after both execution writes),
execution writes only for such entries, and a flush index at or after the
entries committed in that cycle and at or before the tail. Each allocation
writes a serial number as its address.

hsb_mshr_obq: lane b pushes only with lane a, the queue is pushed only with
room for the lines, and a write-back request holds until ``wb_done``.

hsb_mshr (the line addresses are narrowed by a definitions file of the proof
alone):

* One operation enters the L1 pipeline per cycle.
* A fill evicts a dirty line only into its own write-back buffer, and the
  way walk takes only its spare buffer.
* A victim is a line that the cache holds.
* A dirty victim never has a request for data open before its fill. The
  top-level tests check the consequence with ``a_grant_not_kept`` in the L1
  checker.

hsb_cfg: APB accesses follow a setup cycle and hold their request through the
access. ``sb_old_epoch``, ``l1_walk_done`` and the error inputs are free. The
SB leaves reset empty, so reset counts as the drained cycle before the first
change.

hsb_l1_repl: none.

hsb_l1 (lock invariant, and the keep proof, which uses the same wrapper):

* The maintenance tag copy is a register model with the behaviour of
  ``hsb_ram_sp`` (read data registered and held until the next read). Free
  tag data would let one line match two ways of a set, which the fill rules
  exclude. The data banks and load tag copies are left out, and the read
  data and the bulk-write grants are free.
* The way walk is not kept apart from lock phases. Lock requests may come
  in any cycle of a walk, and the walk may start inside a lock phase. The
  walk passes over a set whose walked way is locked or pinned and returns to
  it later, and the proof holds with no further rule on the walk.
* A fill with ``mshr_l1_fill_pinned`` is the ordered Upgrade of the last
  lock that failed in S. It has ``mshr_l1_fill_lock`` set, names the line of
  that lock and the way of its ``HSB_GRES_FAIL_S`` result, and comes once,
  before the next unlock.
* Bulk writes are granted only for locked lines.
* Snoops, other fills (prefetch fills included), probes and lock ops,
  write-back buffer contents, walk buffers, the way and fill enables, the
  walk request and walked way, ``cfg_old_epoch``, the head and next group
  lines and the unlock are free.

hsb_snp:

* The home node sends one snoop per line until it is answered, and the snoop
  id names the line.
* Locks are a set of at most ``GROUP_LINES`` lines, cleared by the unlock,
  and the first lock of a phase comes only with the parking buffer empty,
  which is the hsb_grp property above.
* The maintenance pipeline decides in M1 on the lock set and reports in M2. A
  snoop to a locked line parks, a SnpUniquePrefetch to one is Nacked, and
  other snoops are answered. No lock is taken in the cycle in which a snoop is
  in M1.
* ``m_srsp_ready`` is high and no CompAck is waiting, so responses leave at
  once.

Each proof fails on a one-line fault in a copy of its unit: the lane 0 rank
conflict tied low in hsb_sb (DR1 property, step 4), the seal request and the
configuration change left out of the early seal in hsb_sb (epoch property,
step 4), lane 1 left out of the entry count in hsb_sb (balance property,
step 4), the rank dropped from the lock choice in hsb_grp (step 4), the
parking test dropped from the first lock in hsb_grp (step 3), the flush left
out for entries allocated in its cycle in hsb_sq (step 2), the commit test
dropped from the transfer in hsb_sq (step 2), the head pointer wrapped one
entry early in hsb_mshr_obq (step 9), a refused write accepted in hsb_cfg
(step 5), the tree walk forced right in hsb_l1_repl, the in-flight park
result and the unlock dropped from ``snp_park_empty`` (step 5, on the
invariant), the lock test
dropped from ``snoop_acts`` in hsb_l1_pipe (downgraded, step 7), locked ways
left among the replacement candidates in hsb_l1_pipe (evicted, step 5), a
SnpShared or SnpUnique to a locked line answered with data instead of parked
in hsb_l1_pipe (supplied, step 5), ``sb_old_epoch`` taken from entry 0 alone
in hsb_sb (live epochs, step 6), and the ``sb_old_epoch`` test dropped from
the end of the drain in hsb_cfg (epoch advance, step 5).

Protocol model
--------------

The lock, park and Nack protocol is model-checked with rumur outside CI, in
the configurations of the chapter "Protocol models". ``make model`` runs all
of them, and ``make model-ranks`` runs the four-rank configuration alone.
Every checker runs under ``ulimit -v`` at ``MODEL_MEMORY`` (8 GB unless set),
because it keeps every state that it has seen and stops only when an
allocation fails.

The four-rank configuration has the size of the requirements: three blocks,
groups of two lines and four ranks. Its lines are at addresses 0, 5, 2 and 7
with ranks 0 to 3, so the pair 5 and 2 is crossed against address order. Each
block makes one operation, the snoop filter has four sets of one way, no
dirty line is evicted, and the cores are a scalarset.

.. list-table::
   :header-rows: 1

   * - configuration
     - states
     - rules fired
     - time
     - peak memory
     - result
   * - four ranks
     - 19,398,328
     - 85,552,744
     - 1,095 to 2,810 s, by machine load
     - 2.1 GB
     - no error

With the lines of a group locked in the order in which they were chosen
instead of rank order, a run of the same configuration with two blocks
deadlocks after 22 steps.

Running
-------

One binary serves each build (``<BUILD>/top-large/hsb_tb`` and
``<BUILD>/top-small/hsb_tb``). Test names on the command line select the
tests to run, and without them it runs every test, each in its own process,
``--jobs`` at a time. ``--list`` prints every test with its seed. ``--log``
names the folder that receives one log per test with the cover counts (and,
in the large build, its coverage data), ``--known`` names the known-failure
list and ``--timeout`` limits each test in seconds (900 unless given). A test
that runs out of time or crashes fails. ``make test`` passes
``+verilator+rand+reset+2``, ``--known`` and ``--log``, and
``dv/run_tests.py`` runs the six binaries at once, fails one that runs past
30 minutes or prints no count line, and prints the total count. With the
environment variable ``HSB_CONTINUE`` set, a run goes on past a design
assertion so that the end-to-end checks are seen too, and the test still
fails. ``HSB_TRACE`` prints the core-side port events to the log, and the
plusarg ``+snoop_trace`` prints the snoop events of every block.

Status
------

The first ``make test`` on the merged design ran before the seven snoop
stall tests were added, with the unit testbenches and every other top-level
test of both builds. The unit testbenches passed (``tb_sb`` 31 cases and
``tb_grp`` 14 on each build). Every snoop answer was within the limit, and no
test is listed as a known failure for its answer figure.

.. list-table::
   :header-rows: 1

   * - build
     - passed
     - failed
   * - large
     - 78
     - 3
   * - small
     - 81
     - 0

The three failures are ``stress_reconfig_1``, ``stress_reconfig_2`` and
``stress_reset_3`` on the large build, which exceed the change limit (see
Stress tests). They have since been listed in
``dv/tests/cases/known_failures.txt`` for their change time.

.. list-table::
   :header-rows: 1

   * - figure, over every top-level test of that run
     - large
     - small
   * - snoops accepted
     - 633,326
     - 531,978
   * - snoops measured (neither parked nor Nacked, answered before the test
       ended)
     - 620,551
     - 521,631
   * - parked, Nacked
     - 8,858, 3,861
     - 7,228, 3,056
   * - largest answer time, cycles (limit 12)
     - 12 (``random_mixed_2``)
     - 12 (``random_mixed_1``)
   * - largest among snoops whose outbound channels stayed ready
     - 12
     - 11
   * - snoops answered late
     - 0
     - 0

``make test`` then ran with every test of both builds, the seven snoop stall
tests, the specification tests and the kept sweep seeds among them, in the
``.ci/run`` of a clean clone of the present RTL that the README describes. It
passed, with ten known failures on the large build and seven on the small
one, and the snoop answer figures over every top-level test of that run are
below.

.. list-table::
   :header-rows: 1

   * - figure, over every top-level test of the ``.ci/run``
     - large
     - small
   * - snoops measured of those accepted
     - 1,078,615 of 1,099,450
     - 942,922 of 959,377
   * - largest answer time, cycles (limit 12)
     - 12
     - 12
   * - largest among snoops whose outbound channels stayed ready
     - 12
     - 11

The figures of the seven snoop stall tests below come from runs of those
tests alone (``hsb_tb`` with the test names) after the first ``make test``.

.. list-table::
   :header-rows: 1

   * - test
     - largest answer, large
     - largest answer, small
   * - ``stall_both_stretches``
     - 12
     - 12
   * - ``stall_srsp_only``
     - 9
     - 9
   * - ``stall_wdat_only``
     - 12
     - 12
   * - ``snoop_all_dirty``
     - 10
     - 10
   * - ``snoop_all_dirty_stretches``
     - 12
     - 12
   * - ``snoop_behind_writeback``
     - 10
     - 9
   * - ``park_full_unlock``
     - 10
     - 10

In its bursts ``snoop_all_dirty`` reaches 49 to 55 accepted snoops per 100
port cycles. In ``snoop_behind_writeback`` the way disable took 768 cycles
(large) and 426 (small), with 163 and 82 WriteBacks, and write-back data was
on ``m_wdat`` while snoop data was owed in 804 and 424 cycles.
``park_full_unlock`` filled every parking slot in 6 of its 6 rounds on the
large build and 4 of 6 on the small one. Its longest wait at the port after
an unlock was 33 cycles (limit 62) and 14 cycles (limit 30), the last replay
was answered 32 and 14 cycles after the unlock, and the next group's first
ordered request left 43 and 29 cycles after it.

The answer checker was also run on the design as it was before the current
acceptance rule. All seven stall tests failed on their answer figure there,
with largest answers of 16 to 23 cycles. With the current answer definition,
41 more tests of the large build and 37 more of the small one failed there on
the answer figure alone (largest 17).

Without the home node's duties at a block reset, the small build fails
``dr25_reset_snoop_data`` at cycle 5,333, where line 0x10700 still waits and
every core then queues on it, and ``dr25_reset_writeback_data`` at cycle
5,108, where the ReadShared after the reset waits behind the write-back for
ever.

The DR5 tests make prefetches meet locked lines on purpose, so that some are
Nacked and loads that joined them replay.

Before the home node granted filter entries in arrival order, the
``filter_set_cap`` traffic hung on both builds with most seeds, because the
lower lines of a busy filter set took every freed entry and the highest line
never got one. The three ``filter_set_cap`` tests and seeds 1 to 12 of the
same traffic now pass on both builds. In the small build ``reset_all`` used
to end with a committed store of core 0 that never reached the home node. The
cause was in the design: a load miss opened a second transaction on a line
whose ordered request was still installing, and its clean grant later
overwrote the line that the group had written. A load that cannot join the
open transaction of its line now replays, and ``reset_all`` passes on both
builds.

With the earlier rule, under which a fill with a dirty victim waited for a
free write-back buffer, ``fill_no_wb_buffer`` hung on both builds, and the
watchdog ended it at cycle 30,245 (large) and 30,189 (small). Every ordinary
write-back buffer of both blocks then held a WriteBack waiting for its
go-ahead, and each block had a granted fill waiting for a buffer, so neither
sent the CompAck that the other's go-aheads waited for. With the current rule
it passes on both builds, with all seven ordinary buffers of both blocks busy
and, in the first ``make test`` on the merged design, 699 (large) and 414
(small) go-aheads held back.

In the first ``make test`` on the merged design, 3,981 of the 4,000
destination lines of ``copy_stream_cold`` (large) and 3,957 (small) were first
installed by ReadUniquePrefetch and the rest by ordered ReadUnique.

In the same run ``fill_line_present`` reached a data grant to a line that the
block still holds 54 times in the large build (12 ordered ReadUnique, 42
ReadUniquePrefetch) and 57 times in the small one (15 and 42). Every log
gives the same count for its own test.

Measured figures
~~~~~~~~~~~~~~~~

Store throughput is the lowest of the four cores, in committed stores a
cycle. The write ratio is stores per data-array line write over the four
cores. Every figure comes from the first ``make test`` on the merged design.

.. list-table::
   :header-rows: 1

   * - test
     - target
     - large
     - small
   * - ``throughput_sequential``
     - 1.9 large, 0.95 small
     - 2.000
     - 1.000
   * - ``throughput_four_lines``
     - 1.9 large, 0.95 small
     - 2.000
     - 1.000
   * - ``throughput_stack_spill``
     - 1.9 large, 0.95 small
     - 2.000
     - 1.000
   * - ``throughput_distinct_lines``
     - none
     - 0.615
     - 0.500
   * - ``copy_stream_cold``
     - none
     - 0.944
     - 0.538
   * - ``write_count_groups``
     - at least 8 stores a write
     - 31.7
     - 16.0
   * - ``write_count_mode0``
     - none
     - 1.0
     - 1.0
   * - ``write_count_mode1``
     - none
     - 1.0
     - 1.0

Gate-level checks
-----------------

Every unit is run at gate level in the small build of the top-level
testbench, one unit at a time. The unit's netlist from ``make synth
SYN_BUILD=small SYN_UNIT=<unit>`` is compiled in place of its RTL, the other
units stay RTL, and one top-level test runs on the four blocks with every
harness check and the end-of-run TSO and final-memory checks on. The netlist
is the one that Yosys writes before placement, synthesized with the unit's
small-build parameters in ``syn/config.mk``.

``make netlist-test`` runs every unit in turn and fails when any unit fails
to build or to pass. ``NETLIST_UNIT`` names the units to run (``make
netlist-test NETLIST_UNIT=sq``). A netlist that is missing or older than the
RTL or ``syn/config.mk`` is first synthesized with the synthesis step of the
flow, so a change to any RTL file synthesizes and converts every unit again.
The target runs outside CI. Flops and nets start at random values
(``+verilator+rand+reset+2``), and the test passes only if the reset of the
netlist clears them. Verilator has two states and does not propagate unknown
values through the gates. The reset from X is checked separately (see Reset
from X below).

Netlist in the build
~~~~~~~~~~~~~~~~~~~~

The netlist module keeps the unit's name and ports but has no parameters.
The parameter overrides of ``hsb_top`` therefore only warn (PINNOTFOUND),
while a port that the netlist lacks or whose width differs stops the build.
A netlist synthesized with parameters other than those of the small build is
caught this way wherever a parameter sets a port width.

Hierarchical synthesis keeps large submodules as modules of their own, and
slang names each after the module and its instance
(``hsb_mshr_obq$hsb_mshr.u_obq``). These modules come with the netlist, and
the RTL file of every module that the netlist defines is left out of the
build.

Verilator does not read the UDP tables of the platform's cell views, so its
cell models are written by Yosys from the Liberty files that mapped the
netlist. The fakeram7 macros are replaced by the behavioural models in
``dv/netlist``. A model has one port and no write mask, as the macro has.
Its ``rd_out`` is unknown after a write and on a cycle without ``ce_in``,
because the macro leaves it unspecified there, and an unknown enable or
address on a possible write makes every row unknown.

Checkers
~~~~~~~~

The netlist keeps internal nets only as single bits under escaped names, so
a checker that is bound to the unit or reads nets inside it cannot be
elaborated and is left out. The run prints the checkers that it left out.
The port checker ``hsb_top_checker`` and the checkers of the other units
stay. Two units lose a second checker:

* ``hsb_l1_checker`` reads ``way_enable_reg`` inside ``hsb_cfg``, so it is
  left out of the ``cfg`` run.
* ``hsb_snp_answer_checker`` reads the lock update inside ``hsb_l1``, so it
  is left out of the ``l1`` run, which then reports no snoop answer figure.

Tests
~~~~~

Each unit has its own test, chosen for the traffic that the unit handles.
One test for all units would leave some unit nearly idle, because the
directed tests aim at one unit (``abc_pattern`` has no AMO, flush or
reconfiguration) and the random mixes make no reconfiguration. Every test
below runs in seconds at gate level.

.. list-table::
   :header-rows: 1

   * - unit
     - test
     - reason
   * - ``hsb_cfg``
     - ``firmware_way_disable``
     - eight modulus changes, three way disables and three way enables
       written over APB, each with its drain and walk
   * - ``hsb_fwd``
     - ``random_mixed_3``
     - loads on the queue and buffer with flushes and AMOs, six of the seven
       replay reasons
   * - ``hsb_snp``
     - ``dr2_park_full``
     - a full parking buffer, parked and replayed snoops, about 1,800 snoops
   * - ``hsb_grp``
     - ``random_mixed_2``
     - groups, ownership prefetches, fences and AMOs on four harts
   * - ``hsb_sq``
     - ``random_mixed_1``
     - about 850 flushes, some in the same cycle as a commit, with fences
       and AMOs
   * - ``hsb_mshr``
     - ``fill_no_wb_buffer``
     - load misses, victims with every write-back buffer busy, held
       go-aheads
   * - ``hsb_l1``
     - ``way_disable_locked``
     - a way disabled while a group holds a lock in it, the walk and its
       revisits, locks and snoops
   * - ``hsb_sb``
     - ``abc_pattern``
     - merging into an older entry and the atomic group of the entries
       between

Results
~~~~~~~

Cells are those of the unit's netlist as the synthesis report counts them,
macros included. Conversion is the wall-clock time that Verilator reports in
``convert.log`` for reading and converting the design, and the C++ build of
the model and the testbench follows it. Run time is wall-clock for the test
step alone. Every figure comes from the build and test steps of ``make
netlist-test NETLIST_UNIT=<unit>`` on a machine shared with other builds,
and every row is a run of the present RTL. The runs of hsb_cfg, hsb_snp and
hsb_l1 were not timed.

.. list-table::
   :header-rows: 1

   * - unit
     - RTL
     - cells
     - conversion
     - C++ build
     - test cycles
     - run time
     - result
   * - ``hsb_cfg``
     - present
     - 1,899
     - not timed
     - not timed
     - 8,713
     - not timed
     - pass
   * - ``hsb_fwd``
     - present
     - 1,980
     - 12 s
     - 236 s
     - 12,896
     - 7 s
     - pass
   * - ``hsb_snp``
     - present
     - 5,754
     - not timed
     - not timed
     - 13,700
     - not timed
     - pass
   * - ``hsb_grp``
     - present
     - 25,201
     - 54 s
     - 187 s
     - 13,220
     - 7 s
     - pass
   * - ``hsb_sq``
     - present
     - 34,596
     - 99 s
     - 250 s
     - 13,005
     - 4 s
     - pass
   * - ``hsb_mshr``
     - present
     - 95,559
     - 294 s
     - 220 s
     - 11,432
     - 6 s
     - pass
   * - ``hsb_l1``
     - present
     - 79,966
     - not timed
     - not timed
     - 3,352
     - not timed
     - pass
   * - ``hsb_sb``
     - present
     - 186,190
     - 867 s
     - 298 s
     - 10,555
     - 10 s
     - pass

The hsb_fwd, hsb_grp, hsb_sq and hsb_sb netlists have the same cell counts as
before the snoop acceptance rule and the L1 error path, which changed none of
their files. The test cycles of the first three differ from their
earlier runs because other units and the testbench have changed since. Each
of the four runs wrote the same log at gate level as the RTL of the small
build with the same seed, with the same notes, cover counts and core
counters, so these netlists ran cycle for cycle like their RTL. Every unit
did the same on the earlier RTL.

The runs of the other four units on the earlier RTL took the following
times.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - conversion
     - C++ build
     - test cycles
     - run time
   * - ``hsb_cfg``
     - 1,895
     - 16 s
     - 192 s
     - 8,509
     - 7 s
   * - ``hsb_snp``
     - 5,048
     - 23 s
     - 216 s
     - 13,739
     - 7 s
   * - ``hsb_mshr``
     - 121,142
     - 511 s
     - 508 s
     - 11,348
     - 13 s
   * - ``hsb_l1``
     - 80,032
     - 292 s
     - 460 s
     - 3,605
     - 4 s

Conversion time grows faster than the cell count, and the conversion of
hsb_sb (14 minutes and 4.7 GB, 22 minutes on the earlier run) is the longest
step. The earlier hsb_l1 build took the testbench objects from ccache
(``OBJCACHE=ccache``), so its C++ build is mostly the model.

Reset from X
~~~~~~~~~~~~

``make netlist-reset`` takes the netlist of the whole small build from
``make synth SYN_BUILD=small`` and runs it in Icarus Verilog with the
platform's RVT cell views and ``empty.v``. Every net and flop starts at X and
nothing is initialized. ``rst`` is held for five cycles with every valid
input low, every ready input high and every address and data input left
unknown. The test then checks that every control output is known after the
last reset edge, just after ``rst`` falls and after each of the next 200
edges:

* ``s_alloc_ready``, ``s_load_ready``, ``s_load_resp_valid``,
  ``s_mret_valid``, ``s_notice_valid``, ``s_fence_done`` and
  ``s_amo_resp_valid``
* ``s_apb_pready`` and ``s_apb_pslverr``
* ``m_req_valid``, ``m_rsp_ready``, ``m_rdat_ready``, ``m_snp_ready``,
  ``m_srsp_valid`` and ``m_wdat_valid``

The target reads the netlist that ``make synth SYN_BUILD=small`` writes to
the same build folder, which must therefore be run first. A netlist that is
missing or older than the RTL or ``syn/config.mk`` stops the target with an
error and is not synthesized, because synthesis of the whole small build
takes about a quarter of an hour.

.. list-table::
   :header-rows: 1

   * - target
     - RTL
     - cells
     - result
     - wall-clock time
     - peak memory
   * - ``make synth SYN_BUILD=small``
     - present
     - 426,242
     - no negative slack (431.8 ps setup at WC, 27.3 ps hold at BC)
     - 10 min 30 s wall-clock
     - 1.3 GB
   * - ``make netlist-reset``
     - present
     - 426,242
     - pass
     - 1 min 31 s
     - not measured
   * - ``make netlist-reset``
     - before the grant-state error of hsb_mshr
     - 426,263
     - pass
     - 1 min 34 s (48 s Icarus compile, 46 s simulation)
     - 4.7 GB (Icarus compile)
   * - ``make netlist-reset``
     - before the overlapped way walk
     - 453,270
     - pass
     - 8 min 49 s
     - 4.8 GB (Icarus compile)

The whole netlist of the present RTL is 26,896 cells smaller than the one
before the overlapped way walk. Over the same changes the standalone hsb_mshr netlist lost 26,025 cells
with its outbound queue of six lines instead of twelve. Icarus reports that
it does not support three ``ifnone`` paths of zero delay in the specify block
of a sequential cell view and skips them, which changes no logic value.

The check detects X. On the present netlist, a copy of the testbench that
never asserts ``rst``, compiled with the same ``iverilog`` command, fails on
202 cycles with unknown control outputs (``s_alloc_ready`` among them). On
the earlier RTL the reset test also passed on the RTL of the small build in
Icarus. Verilator was still converting this whole netlist after 75
minutes, before any C++ was compiled, which is why the top-level test runs
one unit's netlist at a time.

Coverage
--------

The large build's top-level testbench is built with Verilator line and user
coverage (``--coverage-line --coverage-user``), so every test that ``make
test`` runs on it writes its coverage data next to its log. ``make coverage``,
run after ``make test``, merges those files into
``<BUILD>/coverage/coverage.dat`` with ``verilator_coverage`` and fails when
there are none. Annotated sources are written to
``<BUILD>/coverage/annotated``. ``dv/coverage/report.py`` then prints line and
branch coverage by RTL file, by unit and in total, the hits of every cover
point of the checkers, and each line and branch arm of the RTL that no test
reached. The small build and the unit testbenches are not run under coverage.

Verilator places line points on the statements of ``always`` blocks, where
one point spans every line of a straight run of statements, and branch points
on each arm of an ``if``, a ``case`` and a conditional operator. Continuous
assignments carry no point. A source line counts as hit when every line point
that spans it was hit. The points of a module count once over all its
instances, its parameter sets and the four cores. Only files in ``rtl/`` are
counted. The RAM wrapper and the byte-mask include are counted with the unit
that uses them (``hsb_l1`` and ``hsb_sb``).

The goal is 90 percent of the lines and 90 percent of the branch arms in
total, and a hit on every cover point. A miss fails the target unless it is
named in ``dv/coverage/known_misses.txt`` with its figure and reason, and the
figure measured is not below the one listed. The target also fails when the
data holds a line that the script cannot read, when a labelled cover point of
the checkers is missing from the data, and when an exclusion names a line
without a point or code that a test reached.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` holds one row per excluded range: the file, the
source lines and the reason. Only code that cannot be reached by design or is
not part of the product is excluded. The ranges are line numbers, so a row
must move with its code.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - reason
   * - ``rtl/hsb_mshr_entries.v``
     - 302 to 303
     - default arm of the MSHR state case, whose register is reset and is
       written only with the nine listed states
   * - ``rtl/hsb_mshr_wb.v``
     - 240 to 241
     - default arm of the write-back buffer state case, whose register is
       reset and is written only with the six listed states

Results
~~~~~~~

Measured by ``make coverage`` on the data of an earlier run of the large
build's 78 top-level tests, on the RTL before the L1 error path and the snoop
acceptance rule, which changed ``hsb_cfg.v``, ``hsb_l1.v``,
``hsb_l1_pipe.v``, ``hsb_mshr.v``, ``hsb_mshr_obq.v``, ``hsb_snp.v`` and
``hsb_top.v``. The tests added since, the snoop stall tests among them, are
not in these figures. The ``make coverage`` of the ``.ci/run`` given in the
README ran on the present RTL with every test and passed, so the totals met
the goal there and every cover point had a hit, but its figures were not
kept.

.. list-table::
   :header-rows: 1

   * - unit
     - lines hit
     - line coverage
     - branch arms hit
     - branch coverage
   * - ``hsb_sq``
     - 98 of 98
     - 100.0 %
     - 34 of 34
     - 100.0 %
   * - ``hsb_fwd``
     - 53 of 53
     - 100.0 %
     - 18 of 18
     - 100.0 %
   * - ``hsb_sb``
     - 105 of 105
     - 100.0 %
     - 113 of 114
     - 99.1 %
   * - ``hsb_grp``
     - 109 of 109
     - 100.0 %
     - 138 of 138
     - 100.0 %
   * - ``hsb_l1``
     - 208 of 208
     - 100.0 %
     - 176 of 178
     - 98.9 %
   * - ``hsb_mshr``
     - 187 of 189
     - 98.9 %
     - 153 of 154
     - 99.4 %
   * - ``hsb_snp``
     - 37 of 37
     - 100.0 %
     - 65 of 68
     - 95.6 %
   * - ``hsb_cfg``
     - 79 of 79
     - 100.0 %
     - 38 of 38
     - 100.0 %
   * - total
     - 876 of 878
     - 99.8 %
     - 735 of 742
     - 99.1 %

``hsb_top`` has no procedural code and so no points. The points that no test
reached are these, at their lines in the RTL of that run. The lines of
``hsb_l1_pipe.v``, ``hsb_mshr_obq.v``, ``hsb_snp.v`` and ``hsb_mshr_wb.v``
have moved since to lines 361, 177 and 178, 269, and 265.

.. list-table::
   :header-rows: 1

   * - place
     - not reached
   * - ``hsb_mshr_wb.v`` 262
     - a snoop that takes a write-back buffer before the line's data is in it
   * - ``hsb_l1_walk.v`` 232
     - the walk request still held after the walk has finished, which the
       change sequence never does
   * - ``hsb_l1_pipe.v`` 360
     - a walk step whose victim line is already in a write-back buffer
   * - ``hsb_mshr_obq.v`` 166 and 167
     - two outbound entries pushed in one cycle, which earlier runs of the
       same tests reached and this one did not
   * - ``hsb_sb.v`` 603
     - the drain timer at its saturation value of 65,535 cycles
   * - ``hsb_snp.v`` 249
     - a replayed snoop that finds its line locked again and parks a second
       time, which the rule that a lock phase starts only with the parking
       buffer empty should prevent

Cover points
~~~~~~~~~~~~

The cover points are labelled ``cover property`` statements in the bound
checkers. A hit is a cycle in which the property held, summed over the four
cores and both load ports.
The hits of ``c_fill_all_locked`` were read from the coverage data of its
two tests alone, which were added after the run that gave the other
figures. The last twelve points of the table were added after both. Their
hits were read from the coverage data of single runs of the large build's
testbench (``hsb_tb <test>``) and are given with the test.

.. list-table::
   :header-rows: 1

   * - checker and point
     - case
     - hits
   * - ``hsb_sb_checker.c_abc_join``
     - a store merges into an older entry of its line and joins the entries
       between them into its group, as store c does in the a-b-c pattern
     - 68,977
   * - ``hsb_sb_checker.c_rank_conflict_stop``
     - a store whose line has the rank of a line of the open group ends
       coalescing (DR1)
     - 26,019
   * - ``hsb_sb_checker.c_group_line_limit``
     - a sealed group of ``GROUP_LINES`` lines at the head of the buffer
     - 124,721
   * - ``hsb_grp_checker.c_group_line_limit_unlock``
     - a group of ``GROUP_LINES`` lines (16 in the large build) unlocked
     - 2,303
   * - ``hsb_grp_checker.c_group_sorted``
     - a group taken whose second line has a lower rank than its first, so
       its locks go in another order than its stores, as in opposite-order
       groups of two cores
     - 851
   * - ``hsb_grp_checker.c_lock_failed_while_holding``
     - a lock operation fails while the group holds lower-ranked locks
     - 7,503
   * - ``hsb_grp_checker.c_lock_phase_waits_for_parking``
     - a group waits to start its lock phase while the parking buffer holds
       snoops (DR2)
     - 20,737
   * - ``hsb_snp_checker.c_accept_three``
     - three snoops accepted in three cycles (DR9)
     - 142,769
   * - ``hsb_snp_checker.c_park``
     - a snoop parked on a locked line
     - 7,146
   * - ``hsb_snp_checker.c_park_full``
     - every parking slot busy at once (DR2)
     - 11
   * - ``hsb_snp_checker.c_replay``
     - a parked snoop replayed into the pipeline
     - 7,137
   * - ``hsb_snp_checker.c_prefetch_nack``
     - a SnpUniquePrefetch to a locked line answered with SnpNack
     - 3,210
   * - ``hsb_snp_checker.c_response_stalled``
     - a snoop response held by a low ``m_srsp_ready``
     - 256,298
   * - ``hsb_mshr_checker.c_prefetch_nacked``
     - a Nack received for an own ReadUniquePrefetch
     - 3,210
   * - ``hsb_mshr_checker.c_miss_return_retry``
     - a waiting load returned with reason 7 (DR5)
     - 159
   * - ``hsb_fwd_checker.c_partial_queue_and_buffer``
     - a load partly covered by both an older queued store and a buffer
       entry, with bytes that neither covers
     - 3
   * - ``hsb_l1_checker.c_way_disabled_locked``
     - a line locked in a way that firmware has already disabled, while the
       change drains
     - 8,110
   * - ``hsb_l1_checker.c_fill_all_locked``
     - a load fill into a set whose enabled ways are all locked
     - 10 (``fill_all_locked`` 6, ``fill_all_locked_one_way`` 4)
   * - ``hsb_l1_checker.c_fill_without_buffer``
     - an ordinary fill in M1 without a write-back buffer, which must take a
       clean or invalid way or leave without allocating
     - 1,792
   * - ``hsb_l1_checker.c_dataless_pinned``
     - a dataless grant to a pinned way (DR4)
     - 2,350
   * - ``hsb_l1_checker.c_walk_waits_for_buffer``
     - a walk step for a dirty line waits outside the pipeline for a
       write-back buffer (DR9)
     - 2,691
   * - ``hsb_l1_checker.c_walk_dirty_step``
     - a walk step on a dirty line
     - 2,674
   * - ``hsb_l1_checker.c_walk_done``
     - a walk finished
     - 86
   * - ``hsb_cfg_checker.c_shrink_old_epoch``
     - a change to a smaller modulus drains while old-epoch groups are in
       the buffer
     - 92,133
   * - ``hsb_cfg_checker.c_change_old_epoch``
     - any change drains while old-epoch groups are in the buffer
     - 279,850
   * - ``hsb_cfg_checker.c_change_seals``
     - a register write seals the open region
     - 1,366
   * - ``hsb_cfg_checker.c_way_write_refused_many``
     - a WAY_ENABLE write that disables more than one way refused (DR8)
     - 561
   * - ``hsb_cfg_checker.c_write_refused``
     - any refused register write
     - 3,068
   * - ``hsb_cfg_checker.c_walk_done``
     - a change with a way walk completed
     - 86
   * - ``hsb_cfg_checker.c_commit_before_cap``
     - a COMMIT write refused because RANK_CAP has not been written since
       reset (DR17)
     - 13 (``dr17_commit_before_cap``)
   * - ``hsb_cfg_checker.c_walked_before_drained``
     - a change whose walk has finished while its old epoch still drains
     - 11,703 (``dr18_dr19_change_time_2``)
   * - ``hsb_cfg_checker.c_drained_before_walked``
     - a change whose old epoch has drained while its walk still runs
     - 442 (``dr18_dr19_change_time_2``)
   * - ``hsb_l1_checker.c_walk_exception_fill``
     - a fill places a line in the way being disabled (DR15)
     - 1 (``dr15_exception_fill``)
   * - ``hsb_l1_checker.c_walk_pass_over``
     - the walk passes over a set before its step, or a walk step passes
       over its line in M1
     - 27 (``dr18_dr19_change_time_2``)
   * - ``hsb_l1_checker.c_walk_revisit``
     - a walk step after the drain on a set marked for a revisit
     - 28 (``dr18_dr19_change_time_2``)
   * - ``hsb_mshr_checker.c_fill_buffer_during_walk``
     - a fill reserves a write-back buffer while the walk claims the buffers
     - 25 (``dr18_dr19_change_time_2``)
   * - ``hsb_mshr_checker.c_fill_buffer_of_walk_share``
     - the same with a buffer of the walk's share
     - 2 (``dr18_dr19_change_time_2``)
   * - ``hsb_mshr_checker.c_obq_wb_ahead_two``
     - a snoop line leaves the outbound queue after exactly two write-back
       beats passed it, the most that ``a_obq_wb_ahead`` allows
     - 11 (``dr18_dr19_change_time_2``)
   * - ``hsb_snp_answer_checker.c_answer_with_data``
     - the last data beat of a snoop answer is taken
     - 4,318 (``dr18_dr19_change_time_2``)
   * - ``hsb_snp_answer_checker.c_answer_data_held``
     - a snoop data beat refused on ``m_wdat``
     - 3,651 (``dr18_dr19_change_time_2``)
   * - ``hsb_snp_answer_checker.c_answer_ends_on_beat``
     - an answer that ends on its last data beat, after its response has
       left
     - 4,097 (``dr18_dr19_change_time_2``)

Known misses
~~~~~~~~~~~~

``dv/coverage/known_misses.txt`` lists no cover point. A data grant that finds
its line dirty or locked cannot occur (see the interface specification,
"Errors"), so it is no longer a cover point. ``a_grant_not_kept`` in the L1
checker asserts that it never happens, and the keep proof covers the block's
answer should it happen.

Run time
~~~~~~~~

Coverage makes the large top-level build take about twice the compile time
and its tests about a sixth longer. ``make coverage`` itself only merges and
reads the data, in well under a minute.

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to a copy of
the tree and runs the test that the row names against it: a unit testbench
(``sb`` or ``grp``), named top-level tests of the large build, or an eqy
proof. The notes in ``dv/mutants`` give the draw, the run and the two
waivers. The table holds 30 rows, 15 in control logic and 15 in data logic:
six in hsb_sq, five in hsb_sb, four in hsb_grp, five in hsb_l1, six in
hsb_mshr, two in hsb_snp and two in hsb_cfg. No row falls in hsb_fwd, which
holds 33 of the 1,336 lines that the draw can pick. ``commit_counter``,
``refill_after_group`` and ``snoop_after_group`` were written for rows that
no other test caught (M15 and M13), and the rows now name
``commit_counter`` and ``snoop_after_group``.

In the ``.ci/run`` that the README describes, ``make mutants`` passed on every
row.

.. list-table::
   :header-rows: 1

   * - result
     - rows
   * - killed by the named test
     - 26
   * - proved equivalent with eqy (M11 at reduced ``hsb_sb`` sizes, M26)
     - 2
   * - waived, equivalent at the ports by reading (M12, M28)
     - 2
   * - survived
     - 0

Not covered
-----------

* A repartition of the snoop filter within the firmware procedure.
* The notices of the way walk line by line, and the invalid lines after a
  reset during a change other than through the reset values.
* A read of CONTROL, which the register table gives as 0.
* The snoop acceptance rule's data-queue threshold, which is not visible at
  the ports, and a new snoop's wait after an unlock with a write-back in
  flight.
* A check that a load replayed with reason 7 after a notice was in flight at
  the notice. Only the end result, TSO order of the retired loads, is checked.
* The RTL points listed as not reached under Coverage.
* A mutant in hsb_fwd, where the draw placed no row.
* Functional coverage beyond the counters printed in each log.
* A full proof of hsb_grp, whose proofs are bounded, and a proof of the
  answer time of a parked snoop after the unlock.
