Protocol models
===============

The lock, park and Nack protocol and the maintenance pipeline that carries it
are checked with two Murphi models. Both
are explicit-state models for rumur. The first covers the messages between
three blocks and a home node with a snoop filter. The second follows one
block's maintenance pipeline cycle by cycle. Each model keeps its checks in
the model, so a run either ends with "No error found" or prints the shortest
trace to a failure.

Running the models
------------------

``make model`` runs the passing configuration of each model and the
counterexample configurations that a model run reaches (P1 and M1 below). A
configuration is selected by editing constants of the model with ``sed``
before rumur reads it, so the files in ``dv/model`` always hold the passing
configuration. The wrong-cap run, for example:

.. code-block:: sh

   sed -e 's/^  CORES: 3;/  CORES: 2;/' \
       -e 's/^  CAP_COUNTS_FILTER_WAYS: false;/  CAP_COUNTS_FILTER_WAYS: true;/' \
       dv/model/hsb_protocol.m > build/model/protocol_cap.m
   rumur --threads 2 --pack-state off --deadlock-detection stuck \
       build/model/protocol_cap.m -o build/model/protocol_cap.c
   cc -O2 -mcx16 -o build/model/protocol_cap build/model/protocol_cap.c -lpthread
   ./build/model/protocol_cap

A counterexample run passes when the verifier exits non-zero with the
expected message ("deadlock" for P1, "op acts on a stale tag" for M1).

Message model
-------------

``dv/model/hsb_protocol.m`` holds three blocks, a home node and a snoop
filter. The cores are a scalarset, so symmetric states are stored once.

Each block has a one-set, two-way cache with MESI state, a lock bit, a pin bit
and a current-data bit per way, one ordinary MSHR for load misses and
prefetches, the reserved MSHR for the ordered ReadUnique and Upgrade, an
ordinary and a reserved write-back buffer, and a parking buffer with one slot
per line of a group. A group is two lines of different rank, chosen freely
among the legal pairs. The group sequencer prefetches (ReadUniquePrefetch, at
most once per line, not retried after a Nack), waits for an empty parking
buffer, locks in ascending rank, fails a lock on a line held in S (pinning the
way) or not held, sends the ordered request, installs the fill locked, writes
the two lines one at a time and then clears every lock at once.

The home node serializes each line, keeps requests waiting while the line is
busy, snoops every holder that its filter records, forwards a SnpNack as a Nack
of the prefetch, answers an Upgrade with data when the requester is no longer
a sharer, sends the write-back go-ahead only to an idle line, and keeps the
line busy until the CompAck. The filter is inclusive and records a presence
per core. Clean evictions are silent, so the filter may record a holder that
has dropped the line. A request for a line without a filter entry in a full
filter set waits while the home back-invalidates one entry of that set
(SnpUnique to every recorded holder), one back-invalidation per set at a time.

.. list-table:: Sizes of the checked configuration
   :header-rows: 1

   * - item
     - size
   * - blocks
     - 3
   * - cache
     - 1 set, 2 ways
   * - lines (address)
     - 4 (0, 2, 1, 4)
   * - snoop filter
     - 2 sets, 2 ways
   * - rank modulus
     - 2 (filter sets), 4 in the wrong-cap configuration
   * - group
     - 2 lines
   * - operations per block
     - 1 (one group or one load miss), load misses to addresses 0 and 2
       only
   * - write-back
     - a dirty line may be evicted while its block has no group

Each snoop, grant, go-ahead and request is a separate step, so every order in
which they can meet at a block is explored. A snoop response and the CompAck
reach the home in the step that sends them, because the home does nothing with
the line until they arrive. Every message that finds its receiver in a state
that does not expect it stops the run with an error: a second snoop to one
line, a snoop between a grant and its CompAck, a dataless grant without the
shared copy, a data grant for an Upgrade whose shared copy is still held, a
dataless grant of a ReadUnique, a CompAck without a grant, write-back data
without a go-ahead, an ordered fill without a free way, a parking buffer
overflow.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - single writer
     - at most one owner (E, M or an uncancelled write-back buffer) per line,
       and no shared copy beside it
   * - data value
     - a write marks every other copy of the line (memory, caches, buffers,
       grants in flight) stale; every cached copy, every grant installed,
       every snoop answer and every write-back must carry current data, and
       memory must be current when no dirty copy exists
   * - all-or-nothing group visibility
     - while a group has written one of its lines and not unlocked, no other
       block holds that line or has a grant of it in flight; with every read
       returning the current value, a block that reads both lines of a group
       in either order sees both writes or neither
   * - no two lines of a group share a rank
     - asserted when the group starts
   * - a locked line is never evicted, downgraded or supplied
     - asserted at every eviction and snoop answer; a locked line is always
       E or M
   * - locks in strictly increasing rank
     - the second lock requires the first one held and a higher rank
   * - filter
     - every cached line has a filter entry, no set holds more entries than
       ways
   * - deadlock freedom
     - every block has a finite number of operations, so every run ends; the
       only end state allowed is quiet (no group, request, write-back or
       snoop open), and any other state without a move is reported as a
       deadlock

Results
~~~~~~~

Every run was made with ``--threads 2`` on a shared host whose load average
was between 7 and 10 on eight cores, so the times are upper bounds.

.. list-table::
   :header-rows: 1

   * - configuration
     - constant changed
     - states
     - time
     - outcome
   * - checked size above
     - none
     - 4,007,044
     - 311 s
     - no error: every property holds, no deadlock
   * - rank cap counts the filter's ways, two blocks
     - ``CAP_COUNTS_FILTER_WAYS: true``, ``CORES: 2``
     - 53,896
     - 2.2 s
     - deadlock found (test case P1)
   * - ordered request sent with the reserved write-back buffer busy, two
       blocks, two operations each
     - ``ORDERED_NEEDS_FREE_RESERVED_BUFFER: false``, ``CORES: 2``,
       ``BUDGET: 2``
     - more than 7.8 million, not finished
     - 300 s
     - no counterexample reached (test case P2 is from analysis)

The passing run is slightly over the five-minute budget on that host. The
reserved-buffer deadlock needs two earlier groups that leave dirty lines, so
it lies deeper than the search reached in five minutes, and the
configuration is not part of ``make model``.

Maintenance pipeline model
--------------------------

``dv/model/hsb_maint.m`` models one block's maintenance pipeline as described
in the microarchitecture (section "Maintenance pipeline"). One rule is one
clock cycle. The snoop arriving in the cycle, the home's answer and the group
sequencer's choice are parameters of the rule.

The pipeline has M0 (arbitration and tag read), M1 (the only stage that reads
and writes the state, lock and pin flops, and where a fill writes its tag),
M2 (the data access and the results) and M3 (the second data access of a
fill). One operation enters a cycle, by priority: a snoop (new or replayed, a
new snoop waiting behind at most one replay), the fill of the reserved MSHR,
the fill of the ordinary MSHR, a lock op. No operation enters in the cycle
after a fill. A requester reserves its write-back buffer before its fill
enters. The tables are the two ways with tag, state, lock and pin, the data
rows with the line and version they hold, the snoop input queue (3 entries),
the parking buffer (2 slots with a ready bit), the ordinary and reserved MSHR,
the ordinary and reserved write-back buffers, the lock squash flop with its
pass value, and the sequencer's group, issue pointer, lock count and pass bit.
Snoop acceptance follows the three-in-four-cycles rule. The home side records
the block's presence per line, sends at most one snoop per line, none between
a grant and its CompAck, and no grant while its own snoop to the line is open.

.. list-table:: Sizes of the checked configuration
   :header-rows: 1

   * - item
     - size
   * - lines
     - 3, all in the one set, rank equal to the line number
   * - ways
     - 2
   * - parking slots
     - 2
   * - snoop queue
     - 3
   * - operations
     - 1 (a group or a load miss) per run, snoops unbounded
   * - snoop bound checked
     - 12 cycles from acceptance to the response

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - ownership
     - the block holds E or M only where the home granted ownership, and a
       valid line only where the home records it
   * - data
     - a snoop answer with data, a victim read, a lock's merge read and a
       dataless grant's merge read find the row holding the right line at its
       current version; a write-back carries the current version
   * - order
     - a lock is set only with every lower-ranked line of the group locked; a
       lock result other than squashed never follows a failed lock; an
       operation in M1 finds the tags that it read in M0 for every valid way;
       no two stages use the data banks in one cycle
   * - locked line
     - never chosen as a victim, never downgraded or answered (a prefetch
       snoop is Nacked, the others are parked)
   * - parking
     - no overflow; a parked snoop that is not ready to replay always has its
       line locked or is in the pipeline as a replay
   * - snoop latency
     - a new snoop is answered (or parked, or Nacked) within 12 cycles, and no
       snoop waits in the queue longer
   * - deadlock freedom
     - from every state the model can reach the state with no group, no queued
       snoop and no parked snoop (rumur liveness)

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - configuration
     - constant changed
     - states
     - time
     - outcome
   * - checked size above, safety properties
     - liveness property removed
     - 580,456
     - 184 s
     - no error
   * - checked size above, with the liveness property
     - none
     - 580,456
     - more than 300 s
     - not finished: rumur's liveness pass after the search proves about 900
       states a second
   * - two operations per run
     - ``BUDGET: 2``
     - more than 810,000, not finished
     - 300 s
     - no error in the states reached

   * - no empty slot after a fill
     - ``FILL_TAKES_TWO_SLOTS: false``
     - 706
     - 0.1 s
     - "op acts on a stale tag" (test case M1)
   * - park result not marked ready after the unlock
     - ``PARK_SEES_UNLOCK: false``
     - more than 440,000, not finished
     - 300 s
     - no counterexample reached (test case M2 is from analysis)

Because the cycle rule can always fire (time passes), a deadlock of the
pipeline shows only through the liveness property, which has not been
completed at any size that fits the time budget. ``make model`` therefore
runs the safety check (the liveness property is the last statement of the
file and is cut with ``sed '/^liveness/,$d'``), and pipeline deadlock freedom
remains open. The missed-park case M2 would show only there or through the
parking invariant.

Rules decided in the models
---------------------------

The RTL must follow these rules. The ones that go beyond the interface
specification or the microarchitecture are marked new. Rules 1 and 7 are
backed by a counterexample of a model run. The others were fixed while
writing the models, and their scenarios are the test cases marked analysis.

#. The firmware cap on the rank modulus is at most the number of snoop-filter
   sets. Counting the filter's ways deadlocks (test case P1).
#. The reserved MSHR sends an ordered request only while the reserved
   write-back buffer is free, and the buffer stays with the fill until it has
   installed.
#. New: a lock op for a line that has its own load miss, prefetch or
   write-back outstanding in the block waits until that transaction ends. A
   load miss or prefetch is not started for the line whose ordered request the
   sequencer is about to send or has sent. This keeps one transaction per line
   and lets the lock op see the line's final state.
#. New: an ordinary fill never waits for a write-back buffer. If its victim
   would be dirty and no ordinary buffer is free, it takes a clean or invalid
   unlocked, unpinned way, and otherwise returns its data without allocating.
#. New: the home starts at most one back-invalidation per filter set at a
   time and keeps the request waiting until that entry is free. A home that
   back-invalidated a second entry while the first is parked would hide the
   deadlock of rule 1, so the testbench home must not do it.
#. New: a snoop invalidation clears only the state flops, never the tag RAM.
   The tag compare in M1 is qualified by the valid state read in M1.
#. A fill takes two issue slots. Without the empty slot a snoop entering M0 in
   the cycle after a fill compares a tag that the fill has already replaced
   (test case M1).
#. New: hsb_snp stores a parked snoop as ready to replay when
   ``grp_l1_unlock`` pulses in the cycle of its park result or in the cycle
   before. The park decision is taken in M1 and reported in M2, so a snoop
   decided in the cycle of the unlock would otherwise wait for an unlock that
   never comes, and the next lock phase would wait for an empty parking
   buffer forever.
#. New: a snoop that takes a write-back buffer in M1 may do so before the
   victim's data has reached the buffer (the victim is read in the fill's M2).
   The buffer records the line in the fill's M1 and sends the snoop data once
   both beats have arrived.
#. A Nack of a prefetch ends the transaction at once, without a CompAck, and
   leaves the filter's record of the Nacking owner unchanged.

What the models leave out
-------------------------

The message model leaves out the AMO, the way walk, reconfiguration and
epochs, narrow mode, groups of more than two lines, more than one operation
per block in the checked configuration (so no block upgrades a line that it
loaded itself), load misses to addresses 1 and 4, the
ordinary prefetch issued while an earlier group is still locking, the
transaction ids and the channel widths. Data is a current bit per copy
rather than a value. The full-size configuration (six lines at addresses 0,
4, 8, 1, 2 and 3, a four-set, two-way filter, rank modulus 4, no limit on
operations) did not finish: it passed 1.4 million states after 110 seconds
with its queue still growing, and the same model with four lines passed
2.1 million states after 107 seconds. It was cut to the size above.

The pipeline model leaves out the way walk, the AMO, probe operations (the
sequencer reads the state directly when it decides to prefetch), the load
ports and their bank arbitration, the bulk write's bank arbitration (the two
lines are written in one cycle), the outbound data queue and its threshold,
the per-beat data transfer, and more than one MSHR of each kind.

Test cases from the counterexamples
-----------------------------------

Each case is a directed test for the four-block testbench. A case marked
"model" was found by a model run in its configuration, a case marked
"analysis" is the scenario that the rule prevents, written down while
modelling but not reached by a model run within the time limit.

.. list-table::
   :header-rows: 1
   :widths: 8 12 50 30

   * - case
     - source
     - scenario
     - expected
   * - P1
     - model
     - Home filter with S sets and 2 ways. Lines X, Y = X + 2S and Z = X + S
       all fall in filter set 0. RANK_CAP is set to log2 of 2S on every
       block (the wrong cap), so X and Y have rank 0 and Z rank S. Block A
       commits stores that form the group {Y, Z}, block B the group {X, Z}.
       A prefetches Y and locks it. B fails its lock on X, sends ReadUnique
       X and installs it locked, which fills filter set 0. Both blocks then
       need Z, and the home back-invalidates X, whose snoop is parked at B.
     - With the wrong cap the run hangs, which the watchdog reports. With
       RANK_CAP = log2(S), as the interface specification requires, X, Y and
       Z share one rank, the groups are split by the SB, and every store
       becomes visible.
   * - P2
     - analysis
     - Blocks A and B. A's last ordered fill left dirty line V in its
       reserved write-back buffer, B's left dirty line W in its own. Before
       the go-aheads, the home serializes B's ReadUnique V ahead of A's
       WriteBack V and A's ReadUnique W ahead of B's WriteBack W. The
       snoops take the data from the buffers. Each ordered fill then needs
       its reserved buffer for a dirty victim, and each go-ahead waits for
       the other block's CompAck.
     - No ordered request leaves a block while its reserved buffer is busy
       (checker on the request channel), both groups complete, V and W hold
       the groups' data, both write-backs arrive cancelled.
   * - M1
     - model
     - One block, one set. A load miss to line A is granted; its fill
       enters the maintenance pipeline in cycle t. In cycle t a SnpShared to
       line B of the same set is accepted.
     - The snoop enters M0 no earlier than cycle t + 2 (checker: no
       operation enters in the cycle after a fill) and is answered from the
       state after the fill. The block answers SnpResp I for B and keeps A.
   * - M2
     - analysis
     - One block holds a group with line X locked. A SnpUnique to X is timed
       so that it is in M1 in the cycle of ``grp_l1_unlock``, and a second
       group waits to start its lock phase.
     - The snoop is parked and replayed at once after the unlock and answered
       SnpRespData I with the group's data. The second group's lock phase
       starts only after that answer.
   * - M3
     - analysis
     - A fill evicts dirty line V in cycle t. A SnpUnique to V reaches M1 in
       cycle t + 2, before the victim data has arrived in the write-back
       buffer.
     - SnpRespData I with V's data, followed by the write-back of V marked
       cancelled.
   * - M4
     - analysis
     - A lock op fails on a line while the same block's prefetch of that line
       is outstanding, and a load misses on it while the ordered request
       waits.
     - The lock op is issued again only after the prefetch ends, the load
       replays, and at most one transaction per line appears on the request
       channel.
