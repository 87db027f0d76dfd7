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
build and run with ``--assert``. A failed design assertion fails the test.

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
     - clocking, reset schedule, APB firmware, run phases and watchdog
   * - ``dv/tb/hsb_tests.cpp``
     - the test list
   * - ``dv/tb/hsb_reconfig_tests.cpp``
     - reconfiguration tests and their firmware model
   * - ``dv/tb/hsb_main.cpp``
     - runner: one named test, a list, or all tests, each in its own process
   * - ``dv/tb/hsb_path_tests.cpp``
     - store-path tests on cold lines, full write-back buffers and grants to
       lines that are still held
   * - ``dv/tb/hsb_mutant_tests.cpp``
     - tests written for mutant rows that no other test caught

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

The home node also records, for each block, the lines that a completed grant
installed and that no notice, snoop answered with final state I or WriteBack
has removed since. A line counts as installed at the CompAck of its grant,
unless a notice for it came between the grant and the CompAck. A data grant
delivered for such a line, with no such event up to its CompAck, is a fill
that found its line present, and every log counts it under the cover point
"fill to a line already present" with the request that it answered.

When a block is reset, the home node first takes in the messages already
accepted from it, answers its open snoops as SnpResp I, ends its requests and
write-backs, drops everything queued for it and removes it from the snoop
filter.

Firmware
~~~~~~~~

After every reset each block's APB sequencer reads ID and BUILD, checks that
STATUS shows narrow mode, checks that a WAY_ENABLE write is refused, writes
RANK_CAP with the log2 of the smaller of ``L1_SETS x L1_WAYS`` and the snoop
filter's sets, checks the effective modulus in STATUS, writes CONTROL.COMMIT
and checks that narrow mode has ended and that a later RANK_CAP write is
refused. A narrow-mode test leaves out the commit, and a mode test then
writes MODE and reads it back. Cores start once the firmware of every block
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

The home node reports every dirty line it receives. Each changed word must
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

The following are checked in every run:

* valid and payload stable until ready on every block output channel, two
  data beats with ``m_wdat_last`` on the second, the same kind, id and cancel
  on both beats
* request ids in range (MSHR ids for reads, write-back buffer ids for
  WriteBack), not reused before the end of their transaction, and at most
  one transaction per line
* snoop responses only for accepted snoops, SnpNack only for
  SnpUniquePrefetch, final state I for SnpUnique and SnpUniquePrefetch,
  SnpRespData I for a snoop to a line waiting for write-back, snoop data
  only with SnpRespData, dirty data only from the line's owner, CompAck only
  after a grant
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

The largest number of cycles from snoop acceptance to its SnpResp or
SnpRespData is printed for every run, together with the largest among snoops
whose outbound channels stayed ready. The 12-cycle limit itself is asserted
by the design's own checker.

The bound snoop checker also reports, through a DPI-C call, the age at its
response of every snoop that the 12-cycle assertion covers, which is every
snoop that was neither parked nor excused by a low ``m_srsp_ready``. Each test
returns the largest age and the number of such snoops with its result. The
runner fails a test whose result lacks them, prints the largest age over the
run above the count line, and counts one more failure when it is above 12.

Tests
-----

Every test has a fixed seed and runs from random initial state with
``+verilator+rand+reset+2``. Each prints one PASS or FAIL line with its
reason, and the runner ends with the line ``N passed, N failed``. A test
named in ``dv/tests/cases/known_failures.txt``, with a reason on its line, is
reported as known and not counted.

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
       until COMMIT, the refused cap and way writes and the modulus in STATUS
     - both
   * - ``dr7_reset_parked``
     - a block with parked snoops is reset four times, with a store and a
       load in the first cycle after each reset
     - both
   * - ``dr9_snoop_rate``
     - the home node keeps a snoop ready for core 0 in every cycle during
       random traffic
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
       writes at the limits, RANK_CAP refused after COMMIT, and STATUS bit 3
       set by an injected go-ahead for an idle write-back buffer and cleared
       only by a write of 1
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
replace the boot sequence with a firmware model that follows the specification (sections "Reconfiguration" and "Firmware
procedure"). At boot each block's firmware reads the reset values, writes
RANK_CAP, reads STATUS until done is set and writes COMMIT. A change is a
write of WAY_ENABLE or RANK_CAP on one or more blocks, followed by STATUS reads
on each of them, back to back, until done is set. The model keeps the expected
way mask, cap, epoch and narrow bit of every block. Every STATUS read during a
change must show busy or done but not both, the expected narrow bit and either
the old or the new M. Once done is set, STATUS must show the new M, and EPOCH,
WAY_ENABLE and RANK_CAP must read back the expected values. The change time is
counted from the cycle in which the write completes to the first STATUS read
that returns done, so it exceeds the block's own time by at most two cycles.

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
       mode on. The home node then takes the set's lines to S, and core 0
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
       disables, each followed by an enable, run on it. Its snoops cover the
       whole region, so that some of them find lines that the walk writes
       back. The home node delays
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

Both builds ran every reconfiguration test with the change sequence, the way
walk and the ownership prefetches of this release. All pass except
``reconfig_time_2`` in the large build, where a way disable on core 2 took
2,136 cycles. It is listed in the known-failure list. The worst passing
figures in the large build are 1,566 and 1,892 cycles (``reconfig_time_1``
and ``_3``), and in the small build 978 cycles. The largest snoop answer age
that the snoop checker reported over these runs was 8 cycles.

Running
-------

One binary serves each build. Without test names it runs every test, each in
its own process, ``--jobs`` at a time. ``--log`` names the folder that
receives one log per test with the cover counts, ``--known`` names the
known-failure list and ``--timeout`` limits each test in seconds. With the
environment variable ``HSB_CONTINUE`` set, a run goes on past a design
assertion so that the end-to-end checks are seen too, and the test still
fails. ``HSB_TRACE`` prints the core-side port events to the log.

Status
------

Both builds ran every test. Each binary was built and run from the repository
root with the Makefile target and command below, where ``<tests>`` names the
tests.

.. code-block:: sh

   make BUILD=build JOBS=2 build/top-large/hsb_tb
   build/top-large/hsb_tb +verilator+rand+reset+2 --jobs 2 --log build/logs <tests>

The small build uses ``build/top-small/hsb_tb`` in both lines.

.. list-table::
   :header-rows: 1

   * - build
     - passed
     - failed
     - known failures
   * - large, every test
     - 56
     - 0
     - 1
   * - small, every test
     - 57
     - 0
     - 0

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
and 777 (large) and 539 (small) go-aheads held back.

``copy_stream_cold`` passes on both builds: 3,905 of the 4,000 destination
lines (large) and 3,736 (small) were first installed by ReadUniquePrefetch
and the rest by ordered ReadUnique.

``fill_line_present`` reaches a data grant to a line that the block still
holds 53 times in the large build (17 ordered ReadUnique, 36
ReadUniquePrefetch) and 63 times in the small one (23 and 40). Every log
gives the same count for its own test.

Measured figures
~~~~~~~~~~~~~~~~

Store throughput is the lowest of the four cores, in committed stores a
cycle. The write ratio is stores per data-array line write over the four
cores.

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
     - 0.574
     - 0.297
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

Not covered
-----------

* A repartition of the snoop filter within the firmware procedure.
* The notices of the way walk line by line, and the invalid lines after a
  reset during a change other than through the reset values.
* DRAIN_TIMER and WATERMARK values other than their reset values under
  traffic. Their registers are tested, their effect on sealing is not.
* A read of CONTROL, which the register table does not define.
* The snoop acceptance rule's data-queue threshold, which is not visible at
  the ports.
* A check that a load replayed with reason 7 after a notice was in flight at
  the notice. Only the end result, TSO order of the retired loads, is checked.
* Functional coverage beyond the counters printed in each log.
