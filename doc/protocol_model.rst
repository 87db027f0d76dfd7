Protocol models
===============

The lock, park and Nack protocol and the maintenance pipeline that carries it
are checked with two Murphi models for rumur. The message model covers the
messages between the blocks and a home node with a snoop filter. The pipeline
model follows one block's maintenance pipeline cycle by cycle. Each model keeps
its checks in the model, so a run either ends with "No error found" or prints
the shortest trace to a failure.

Running the models
------------------

``make model`` runs every configuration in the tables below, outside CI. A
configuration is selected by editing constants of the model with ``sed`` before
rumur reads it, so the files in ``dv/model`` always hold the main passing
configuration of each model. Each checker is generated with
``--threads 2 --pack-state off --deadlock-detection stuck`` and compiled with
``cc -O2 -mcx16``. A counterexample run passes when the checker exits non-zero
with the expected message, so ``make model`` fails if a rule that the design
depends on stops mattering. At the end the target lists the states and the
search time of every configuration. Each configuration must finish within
five minutes on the shared build host, which often runs at a load average of
15 to 36 on eight cores. A configuration that does not is cut down, and the
cuts are listed at the end of this chapter. The four-rank configuration of the
message model is the one exception. It checks the size that the requirements
name, runs for up to two hours, and comes last in ``make model``.
``make model-ranks`` runs it alone.

The generated checker keeps every state that it has seen and doubles its
hash table whenever the table is three quarters full, with no limit of its
own. Every checker therefore runs under ``ulimit -v`` with the limit in
``MODEL_MEMORY`` (in KB, 8 GB by default). A run that reaches the limit stops
with "out of memory" and a non-zero exit, so it fails.

Every rule that the design rejected stays in the model as a switch whose
default is the rule that the design uses. ``make model`` runs the rejected
rule only in the counterexample configurations. It never runs the other
value of ``ORDERED_NEEDS_FREE_RESERVED_BUFFER``, ``PARK_SEES_UNLOCK``,
``EXCEPTION_NEEDS_OLD_EPOCH`` or ``EXCEPTION_NEEDS_FULL_SET``, whose rejected
rules rest on analysis and on the hand runs given below.

.. list-table:: Switches of the models
   :header-rows: 1

   * - model
     - constant
     - default (design rule)
     - other value (rejected rule)
   * - message
     - ``FILL_WAITS_FOR_BUFFER``
     - false: an ordinary fill never waits for a write-back buffer
     - true: the fill picks its victim by replacement alone and waits outside
       the pipeline for a free buffer when the victim is dirty
   * - message
     - ``BUFFER_ANSWERS_EVERY_SNOOP``
     - false: a write-back buffer answers a snoop with its data only until a
       snoop has taken that data, and later snoops as for a line not present
     - true: it answers every snoop before the go-ahead with its data
   * - message
     - ``CAP_COUNTS_FILTER_WAYS``
     - false: the rank modulus is at most the number of filter sets
     - true: the modulus is filter sets times filter ways
   * - message
     - ``ORDERED_NEEDS_FREE_RESERVED_BUFFER``
     - true: the ordered request is sent only with the reserved buffer free
     - false: it may be sent while that buffer is busy
   * - message
     - ``LOCK_WAITS_FOR_LINE``
     - true in the main configuration, false in the race configuration
     - both are allowed designs (see the rules below)
   * - pipeline
     - ``WALK_WAITS_IN_PIPELINE``
     - false: a walk step enters only with its write-back buffer reserved
     - true: a walk step enters without one and waits in M1 for it
   * - pipeline
     - ``FILL_TAKES_TWO_SLOTS``
     - true: nothing enters M0 in the cycle after a fill
     - false: an operation may enter right behind a fill
   * - pipeline
     - ``PARK_SEES_UNLOCK``
     - true: a snoop parked in the cycle of the unlock is ready at once
     - false: it waits for the next unlock
   * - pipeline
     - ``EXCEPTION_FILL``
     - true: a fill of an old-epoch group may take the way being disabled
       under the conditions below
     - false: no fill takes that way after the write
   * - pipeline
     - ``EXCEPTION_NEEDS_OLD_EPOCH``
     - true: only a fill for a line of an old-epoch group (its ordered
       request or its prefetch) may take the way
     - false: any fill may take it under the other condition
   * - pipeline
     - ``EXCEPTION_NEEDS_FULL_SET``
     - true: only when every other enabled way of the set is locked or
       pinned
     - false: whenever the way can be chosen, and the way is then tried
       first
   * - pipeline
     - ``WALK_PASSES_OVER``
     - true: a walk step passes over a locked or pinned line and a line of
       the head group
     - false: it invalidates or writes back every valid line
   * - pipeline
     - ``REVISIT_PASSED``
     - true: a set that the walk passed over is revisited after the drain
     - false: it is not revisited
   * - pipeline
     - ``REVISIT_FILLED``
     - true: a set whose way being disabled takes an old-epoch fill after
       the walk's first step in that set is revisited after the drain
     - false: it is not revisited
   * - pipeline
     - ``REVISIT_PASSES_OVER``
     - false: a revisit step invalidates or writes back whatever it finds
     - true: a revisit step passes over a head-group line as a first step
       does
   * - pipeline
     - ``DONE_WAITS_FOR_DRAIN``
     - true: done needs the drain of the old epoch as well as the walk and
       its revisits
     - false: done needs only the walk and the revisits that are pending
   * - pipeline
     - ``UPGRADE_DATA_KEEPS_PIN``
     - false: an Upgrade answered with data whose pinned way is being
       disabled is placed as a ReadUnique fill
     - true: it is installed in the pinned way in every case

Message model
-------------

``dv/model/hsb_protocol.m`` holds the blocks, a home node and a snoop filter.
The cores are a scalarset, so symmetric states are stored once.

Each block has a one-set, two-way cache with MESI state, a lock bit, a pin bit
and a current-data bit per way, one ordinary MSHR for load misses and
prefetches, the reserved MSHR for the ordered ReadUnique and Upgrade, an
ordinary and a reserved write-back buffer, and a parking buffer with one slot
per line of a group. A write-back buffer records whether a snoop has taken its
data. A snoop that finds the line waiting for the go-ahead in a buffer whose
data is not taken is answered SnpRespData I from the buffer, and the
write-back data then goes out cancelled. After that the block holds nothing of
the line, so a later snoop is answered SnpResp I without data. A group is two
lines of different rank, chosen freely among the legal pairs. The group
sequencer prefetches (ReadUniquePrefetch, at most once per line, not retried
after a Nack), waits for an empty parking buffer, locks in ascending rank,
fails a lock on a line held in S (pinning the way) or not held, sends the
ordered request, installs the fill locked, writes the two lines one at a time
and then clears every lock at once. A load miss may be sent in any phase of
the block's own group and for a line that the block already holds, because the
tag lookup and the request are not one atomic step in the block.

The home node serializes each line, keeps requests waiting while the line is
busy, snoops every other holder that its filter records, forwards a SnpNack as
a Nack of the prefetch, answers a request from a block that it records as a
holder without snooping that block (with data from memory, or a dataless grant
for an Upgrade), sends the write-back go-ahead only to an idle line, and keeps
the line busy until the CompAck. The filter is inclusive and records a
presence per core. Clean evictions are silent, so the filter may record a
holder that has dropped the line. A request for a line without a filter entry
in a full filter set waits while the home back-invalidates one entry of that
set (SnpUnique to every recorded holder), one back-invalidation per set at a
time. While it snoops for a line, the home may also snoop a block that it
records as I, when that block has a write-back of the line waiting for the
go-ahead. It takes the data of every SnpRespData, from a cache or a
write-back buffer, as the line's value.

Each snoop, grant, go-ahead and request is a separate step, so every order in
which they can meet at a block is explored. A snoop response and the CompAck
reach the home in the step that sends them, because the home does nothing with
the line until they arrive. Every message that finds its receiver in a state
that does not expect it stops the run with an error: a second snoop to one
line, a snoop between a grant and its CompAck, a dataless grant without a
copy of the line, a data grant for an Upgrade whose pinned way is in use, a
dataless grant of a ReadUnique, a CompAck without a grant, write-back data
without a go-ahead, an ordered fill without a free way, a parking buffer
overflow.

.. list-table:: Configurations of the message model
   :header-rows: 1

   * - configuration
     - blocks
     - lines (address)
     - filter
     - operations per block
     - start
   * - main
     - 3
     - 3 (0, 2, 1)
     - 2 sets, 1 way
     - 1 (a group, or a load miss to address 0)
     - empty
   * - race
     - 2
     - 4 (0, 2, 1, 4)
     - 2 sets, 2 ways
     - 1, and a lock op may run while the line has its own miss or
       prefetch outstanding
     - empty
   * - dirty start
     - 2
     - 5 (0, 2, 1, 4, 3)
     - 2 sets, 3 ways
     - 2 load misses to any line, no groups, dirty evictions by traffic to
       other sets at any time
     - one block holds lines 0 and 1 in M, the other lines 2 and 3
   * - taken buffer
     - 2
     - 3 (0, 2, 1)
     - 2 sets, 1 way
     - 1 (a group, or a load miss to address 0), dirty evictions by traffic
       to other sets at any time
     - one block holds line 0 in M
   * - wrong cap
     - 2
     - 4 (0, 2, 1, 4)
     - 2 sets, 2 ways
     - 1
     - empty
   * - four ranks
     - 3
     - 4 (0, 5, 2, 7)
     - 4 sets, 1 way
     - 1 (a group, or a load miss to address 0)
     - empty

The rank modulus is 2 (the number of filter sets) in the main, race,
dirty-start and taken-buffer configurations, and 4 in the wrong cap and
four-rank configurations. In the main configuration, lines 0 and 2 have rank 0
and share filter set 0, which has one way, so a request for one of them while
the other has a filter entry waits for a back-invalidation. The dirty start
stands for earlier groups that left dirty lines behind. Reaching that state
through groups would need three operations per block, which is far past the
time budget. Dirty evictions by traffic to other sets (``EVICTIONS``) are
allowed only in the dirty-start and taken-buffer configurations, so
write-backs and their races with snoops are checked there, with two blocks.

The dirty-start configuration has no groups, so no line is written there and
the data in a write-back buffer is never older than the line. The
taken-buffer configuration adds the operations of the main configuration to
one dirty line. One block can evict line 0, the other block can take the
buffer's data with its prefetch or ordered request and write the line in its
group, and all of this can happen before the go-ahead. Filter set 0 has one
way, so a request for line 1 (address 2) back-invalidates line 0, and the
home may then snoop both blocks for it. With the four dirty lines of the
dirty start, groups and two operations per block (no load misses), the
search had passed 46 million states when it was stopped after 30 minutes, so
the configuration keeps one operation per block and one dirty line.

The four-rank configuration has the three blocks, two-line groups and four
ranks of the requirements. Its filter of four sets and one way is the
smallest that allows a modulus of 4 under rule 1 below. Each line therefore
has a filter set of its own, and no request waits for a back-invalidation.
The lines have ranks 0 to 3. Line 1 (address 5) ranks below line 2 (address
2), so a group of those two lines locks its higher address first, while the
other groups lock in address order. Any two lines can form a group, so two
blocks can share a line that is the first lock of one group and the second
lock of the other, and three groups can overlap pairwise. The operations are
those of the main configuration, and the cores stay a scalarset.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - property
     - how it is checked
   * - single writer
     - at most one owner (E, M or a write-back buffer whose data no snoop has
       taken) per line, and no shared copy beside it
   * - data value
     - a write marks every other copy of the line (memory, caches, buffers,
       grants in flight) stale; every cached copy, every grant installed,
       every snoop answer from a cache and every write-back must carry
       current data; the home takes the data of every SnpRespData as the
       line's value, and memory must be current when no dirty copy exists
       and when the home grants from it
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
       ways; a line is never held in two ways of one block
   * - deadlock freedom
     - every block has a finite number of operations, so every run ends; the
       only end state allowed is quiet (no group, request, write-back or
       snoop open), and any other state in which no rule is enabled is
       reported as a deadlock (rumur's ``stuck`` detection, which does not
       report a state whose enabled rules all leave it unchanged)

Results
~~~~~~~

The figures are from one run of the seven message-model configurations other
than four ranks, with the commands of ``make model``, on the shared build host
at a load average of 4 to 5, which took 233 s in all including generation and
compilation. The time is the checker's search time. With two checker threads
the number of states explored before a counterexample and the length of its
trace vary from run to run. The snoop of a block recorded as I added 91,688
states to the dirty-start configuration, which had 2,337,899 states (112 s)
without it.

.. list-table::
   :header-rows: 1

   * - configuration
     - switch changed
     - states
     - time
     - outcome
   * - main
     - none
     - 460,877
     - 19 s
     - no error
   * - race
     - none
     - 60,299
     - 2 s
     - no error
   * - dirty start
     - none
     - 2,429,587
     - 99 s
     - no error
   * - dirty start, old fill rule
     - ``FILL_WAITS_FOR_BUFFER: true``
     - 378,215
     - 14 s
     - deadlock after 21 steps (test case P3)
   * - taken buffer
     - none
     - 64,382
     - 2 s
     - no error
   * - taken buffer, old buffer rule
     - ``BUFFER_ANSWERS_EVERY_SNOOP: true``
     - 29,777
     - under 1 s
     - "memory stale with no dirty copy" after 34 steps (test case P6)
   * - wrong cap
     - ``CAP_COUNTS_FILTER_WAYS: true``
     - 32,046
     - 1 s
     - deadlock after 25 steps (test case P1)

The four-rank configuration was run three times under the default memory
limit of 8 GB. The first run was ``make model-ranks`` at a load average of 15
to 19. The second ran the checker that it built under ``/usr/bin/time -v`` at
a load average of 11 to 13, to measure the peak resident size. The third was
a whole ``make model`` run at a load average of 7 to 10, which passed every
configuration in about 28 minutes.

.. list-table::
   :header-rows: 1

   * - run
     - states
     - rules fired
     - time
     - peak resident size
     - outcome
   * - ``make model-ranks``
     - 19,398,328
     - 85,552,744
     - 2,810 s
     - not measured
     - no error
   * - same checker, ``/usr/bin/time -v``
     - 19,398,328
     - 85,552,744
     - 1,167 s
     - 2,107,996 KB
     - no error
   * - ``make model``
     - 19,398,328
     - 85,552,744
     - 1,095 s
     - not measured
     - no error

These runs were made before the snoop of a block recorded as I was added, and
they were not repeated. No block writes back in the four-rank configuration,
so that snoop is never enabled there, as in the main and race configurations,
whose state counts it left unchanged.

Further runs were made by hand and are not part of ``make model``. With two
blocks, the four-rank configuration passed with 147,482 states in 13 s. With
the group's lines locked in the order in which they were chosen rather than in
rank order (and the rank assertion removed), the same two-block run stopped
with a deadlock after 212,504 states and 22 steps. One block locked line 0 and
the other line 3, and each parked the other's ReadUnique. The race
configuration with two operations per block found the Upgrade race of test
case P4 in 25 steps after 1,406,374 states and 80 s, with the home answering
an Upgrade with data whenever the block was not recorded in S and the block
expecting the pinned way to hold the line in S. With rules 5 and 6 below it
reached more than 16 million states in 500 s without an error and did not
finish. With four lines (addresses 0, 2, 1 and 4) and two filter ways, the
main configuration passed with 2,358,398 states in 192 s at a load average of
12 to 14, and the same configuration with dirty evictions and the race allowed
passed with 6,690,219 states in 677 s. With three blocks, the taken-buffer
configuration passed with 3,108,368 states in 128 s at a load average of 3 to
4.

Pipeline model
--------------

``dv/model/hsb_maint.m`` models one block's maintenance pipeline as described
in the microarchitecture (section "Maintenance pipeline"). One rule is one
clock cycle. The snoop arriving in the cycle and one input from the home or
the core side are parameters of the rule. Inputs that cannot change the cycle
are left out of the rule, which keeps the successors of a state distinct.

The pipeline has M0 (arbitration and tag read), M1 (the only stage that reads
and writes the state, lock and pin flops, and where a fill writes its tag),
M2 (the data access and the results) and M3 (the second data access of a
fill). One operation enters a cycle, by priority: a snoop (new or replayed, a
new snoop waiting behind at most one replay), the fill of the reserved MSHR,
the fill of the ordinary MSHR, a walk step, a lock op. No operation enters in
the cycle after a fill. The reserved fill always has the reserved write-back
buffer. An ordinary fill reserves the ordinary buffer if it is free and no
walk step is waiting for it, and otherwise enters without one and takes a
clean or invalid way or completes without allocating. A walk step enters only
with the ordinary buffer reserved.

The tables are the two ways with tag, state, lock and pin, the data rows with
the line and version they hold, the snoop input queue (3 entries), the parking
buffer (2 slots with a ready bit), the ordinary and reserved MSHR, the
ordinary and reserved write-back buffers, the lock squash flop with its pass
value, the sequencer's group with its length, issue pointer, lock count,
pass bit and epoch, and the change, walk and revisit state. Snoop acceptance
follows the three-in-four-cycles rule. The home side records the block's
presence per line, sends at most one snoop per line, none between a grant and
its CompAck, no grant while its own snoop to the line is open, and no
go-ahead while it has a snoop open to the line.

Reconfiguration
~~~~~~~~~~~~~~~

A change disables way 1 of the one set. The change write can arrive in any
cycle, and a group that is in flight in that cycle, in any phase from its
prefetches to its unlock, is an old-epoch group. No two-line group starts
after the write, because the new modulus gives every line of a one-way set
the same rank. In the new-epoch configuration a one-line group can start
after the write. It prefetches as usual, and its lock phase waits until the
change is done. Snoops and load misses go on throughout.

From the write on, fills and replacement skip way 1. A fill may still take
way 1 when it belongs to an old-epoch group (the group's ordered request, or
a prefetch for one of its lines) and way 0 is locked or pinned. This is the
exception fill. An ordered Upgrade that is answered with data, because a
snoop took its shared copy, is installed like a ReadUnique fill when its
pinned way is way 1. It takes way 0 unless the exception holds.

The walk's first step is requested in the cycle after the write. It enters
the pipeline only with the ordinary write-back buffer reserved, and while it
waits, an ordinary fill does not take that buffer. In M1 the step passes over
a line that is locked or pinned or belongs to the head group, and marks the
set for a revisit. Otherwise it invalidates the line, or moves it into the
buffer when it is dirty, as before. A fill that places an old-epoch line in
way 1 after the first step has passed M1 also marks the set. Once no old-epoch
group is left (the drain), a marked set is revisited by one more step, with
the same buffer rule. A revisit step never passes over a line. The change is
done when the old epoch has drained, the first step has finished, and no
revisit is marked or in the pipeline.

.. list-table:: Configurations of the pipeline model
   :header-rows: 1

   * - configuration
     - operations
     - snoops
     - start
     - checks
   * - main
     - 1 (the group of lines 0 and 1, or a load miss), and one change at
       any cycle
     - 2 a run
     - empty
     - safety, no snoop answer limit
   * - main, liveness
     - as main
     - 1 a run
     - empty
     - safety and liveness, no snoop answer limit
   * - latency
     - 1 (the group of lines 0 and 1, or a load miss), no change
     - no limit
     - empty
     - safety and the 12-cycle answer limit, no liveness
   * - walk
     - 1 load miss, and one change at any cycle
     - 2 a run
     - both ways hold dirty lines (0 and 1)
     - safety and liveness, no snoop answer limit
   * - dirty group
     - as main
     - 2 a run
     - both ways hold dirty lines (0 and 1)
     - safety and liveness, no snoop answer limit
   * - new epoch
     - 1 (a load miss, or a one-line group of any line after the change),
       and one change at any cycle
     - 2 a run
     - both ways hold dirty lines (0 and 1)
     - safety and liveness, no snoop answer limit

With an empty start and one operation, the three two-line groups differ only
in their line numbers, so the configurations keep the group of lines 0 and 1.
The main configuration with all three groups passed by hand with 345,645
states in 373 s. The liveness pass of rumur runs on one thread after the
search, and for the main configuration with two snoops the whole run took
532 s by hand, so liveness is checked with one snoop there.

The answer limit needs one age counter in the state. Only one snoop at a time
carries it, and the checker may give it to any snoop that it accepts, so the
limit is still checked for every snoop. It is left out of the liveness runs
because the counter and the unlimited snoops make the state space too large
for rumur's liveness pass, which runs on one thread after the search.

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
     - a snoop answer with data, a victim read, a walk read, a lock's merge
       read and a dataless grant's merge read find the row holding the right
       line at its current version; a write-back carries the current version
   * - order
     - a lock is set only with every lower-ranked line of the group locked; a
       lock result other than squashed never follows a failed lock; an
       operation in M1 finds the tags that it read in M0 for every valid way;
       no two stages use the data banks in one cycle
   * - locked line
     - never chosen as a victim, never downgraded or answered (a prefetch
       snoop is Nacked, the others are parked); a walk step never
       invalidates a locked or pinned line
   * - disabled way
     - no valid line in way 1 once the change is done, checked in every
       later state as well; a fill places a line in way 1 after the write
       only as an exception fill; no new-epoch group leaves its prefetch
       phase before done
   * - parking
     - no overflow; a parked snoop that is not ready to replay always has its
       line locked or is in the pipeline as a replay
   * - snoop latency
     - a new snoop is answered (or parked, or Nacked) within 12 cycles of its
       acceptance (latency configuration)
   * - deadlock freedom
     - from every state the model can reach the state with no group, no
       change in progress, an empty pipeline, no queued snoop and no parked
       snoop (rumur liveness). This also shows that the walk never keeps a
       group from taking its locks forever

Results
~~~~~~~

The figures are from the last complete ``make model`` run, made before the
main configuration of the message model was cut down. The shared host then
ran at a load average of 15 to 36, and the whole target took 2,060 s. A step
of a pipeline trace is one clock cycle.

.. list-table::
   :header-rows: 1

   * - configuration
     - switch changed
     - states
     - time
     - outcome
   * - main
     - none, no liveness
     - 126,485
     - 36 s
     - no error
   * - main, liveness
     - none
     - 15,474
     - 14 s
     - no error, liveness holds
   * - latency
     - none
     - 604,539
     - 198 s
     - no error
   * - walk
     - none
     - 24,050
     - 15 s
     - no error, liveness holds
   * - dirty group
     - none
     - 45,637
     - 36 s
     - no error, liveness holds
   * - new epoch
     - none
     - 60,970
     - 47 s
     - no error, liveness holds
   * - walk, old rule
     - ``WALK_WAITS_IN_PIPELINE: true``
     - 27,366
     - 18 s
     - liveness violated in a state 8 cycles from the start, from which
       the empty state cannot be reached (test case M5)
   * - no empty slot after a fill
     - ``FILL_TAKES_TWO_SLOTS: false``, no liveness
     - 7,799
     - 1 s
     - "op acts on a stale tag" after 6 cycles (test case M1)
   * - no exception fill
     - ``EXCEPTION_FILL: false``, no liveness
     - 26,033
     - 7 s
     - "ordered fill has no way" after 15 cycles (test case M6)
   * - walk acts on held lines
     - ``WALK_PASSES_OVER: false``, no liveness
     - 22,054
     - 6 s
     - "walk evicts a locked or pinned line" after 14 cycles (test case M7)
   * - no revisit after a pass-over
     - ``REVISIT_PASSED: false``, no liveness
     - 24,654
     - 7 s
     - "valid line in the disabled way after done" after 16 cycles (test
       case M8)
   * - no revisit after a fill behind the walk
     - ``REVISIT_FILLED: false``, no liveness
     - 28,240
     - 7 s
     - "valid line in the disabled way after done" after 17 cycles (test
       case M9)
   * - done before the drain
     - ``DONE_WAITS_FOR_DRAIN: false``, no liveness
     - 26,347
     - 7 s
     - "valid line in the disabled way after done" after 15 cycles (test
       case M10)
   * - Upgrade data kept in the pinned way
     - ``UPGRADE_DATA_KEEPS_PIN: true``, no liveness
     - 103,177
     - 30 s
     - "fill takes the way being disabled" after 23 cycles (test case M11)
   * - revisit passes over
     - ``REVISIT_PASSES_OVER: true``, new epoch
     - 60,967
     - 45 s
     - liveness violated in a state 3 cycles from the start (test case
       M12)

The answer limit with the change allowed was checked by hand, outside the
time limit. With the walk configuration's start and operations (a load miss,
both ways dirty) and unlimited snoops it passed with 653,926 states in 469 s,
so walk steps and their write-backs keep every snoop answer within 12 cycles
there. With the group as well (dirty start) the run was stopped after 10
minutes and over 800,000 states without an error, and from an empty start
after 15 minutes and about 1.2 million states without an error. The answer
limit during a change with a group in flight is therefore not checked to the
end. With the walk-old switch and the answer limit
checked, the trace of M5 stops earlier as a late snoop answer.
``PARK_SEES_UNLOCK: false`` is not run by ``make model``, and its case M2
comes from analysis.

Rules decided in the models
---------------------------

The RTL must follow these rules. The ones that go beyond the interface
specification or the microarchitecture are marked new.

#. The firmware cap on the rank modulus is at most the number of snoop-filter
   sets. Counting the filter's ways deadlocks (test case P1).
#. The reserved MSHR sends an ordered request only while the reserved
   write-back buffer is free, and the buffer stays with the fill until it has
   installed.
#. At most one transaction per line is outstanding in a block. A load miss or
   prefetch is not started for a line whose ordered request the sequencer is
   about to send or has sent, and the ordered request is not sent while the
   line has a load miss, prefetch or write-back outstanding. A lock op may
   either wait for the line's own transaction to end or run at once and fail.
   The main configuration checks the first, the race configuration the
   second.
#. New: an ordinary fill never waits for a write-back buffer. If its victim
   would be dirty and no ordinary buffer is free, it takes a clean or invalid
   unlocked, unpinned way, and otherwise returns its data without allocating.
   A fill that waits outside the pipeline for a buffer deadlocks two blocks
   through their write-back buffers (test case P3).
#. New: a fill that finds its line already in the cache keeps that copy and
   never allocates a second way. A dirty or locked copy is kept as it is and
   the fill data is dropped, because the home answers a request from a block
   that it records as the owner without snooping it, so the data can be
   stale. A clean copy takes the state of the grant when that is higher (S
   to E). The loads waiting on such a fill must read the kept copy (or
   replay), never the fill data. The model carries no load values, so that
   part is decided, not checked.
#. New: an ordered ReadUnique that finds its line in the cache locks the
   copy where it is (S becomes E). An ordered Upgrade whose line a fill put
   back after the failed lock (in the pinned way or another) locks that copy
   and unpins the way; a dataless grant is then expected, because the home
   still records the block as a holder. Only a data grant with no copy left
   installs into the pinned way (test case P4). The RTL keeps out of this
   case by a stronger rule: when a fill of the line enters the pipeline
   after the failed lock, the ordered request leaves as ReadUnique rather
   than Upgrade, and every pin clears with the unlock.
#. New: the block may send a ReadShared for a line that it holds in M (the
   request can leave after a group has locked and written the line). The L2
   side answers it without snooping the block, and rule 5 keeps the dirty
   copy.
#. New: the home starts at most one back-invalidation per filter set at a
   time and keeps the request waiting until that entry is free. A home that
   back-invalidated a second entry while the first is parked would hide the
   deadlock of rule 1, so the testbench home must not do it.
#. New: a snoop invalidation clears only the state flops, never the tag RAM.
   The tag compare in M1 is qualified by the valid state read in M1.
#. New: once a snoop has taken the data of a write-back buffer, the block
   holds nothing of the line, and the home may give the line to another
   block, which may write it. A later snoop before the go-ahead, which the
   L2 side can send although it records the block as I, is answered SnpResp
   I without data, as for a line not present. Answering it from the buffer
   again hands the home data older than the other block's write, and a home
   that takes every SnpRespData as the line's value loses that write (test
   case P6).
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
#. A walk step enters the maintenance pipeline only with its write-back
   buffer reserved, and while a walk step waits for one, an ordinary fill
   does not take the free buffer. A walk step that waits inside the pipeline
   for a buffer blocks the snoop whose answer frees that buffer (test case
   M5).
#. New: the way being disabled needs the exception fill. Without it, an
   old-epoch group that holds as many lines of one set as the old enabled
   ways locks all but one of them in the other ways and then has no way for
   the ordered fill of the last one (test case M6).
#. New: a fill belongs to the epoch of the group it was issued for, whatever
   the head group is when the fill reaches M1. Load fills and fills for
   new-epoch groups never take the exception.
#. New: an ordered Upgrade that is answered with data (a snoop took its
   shared copy) and whose pinned way is the way being disabled is placed as
   a ReadUnique fill would be, with the reserved buffer for a dirty victim,
   and its pin is dropped. It takes the way being disabled only when the
   exception holds. Installing it in the pinned way loses no data, because
   the set is revisited, but it places a line there while another enabled
   way is free, which the exception rule and its assertion forbid (test
   case M11).
#. The walk passes over a line that is locked or pinned or belongs to the
   head group. A step that acts on a locked line evicts it (test case M7),
   and a set that is passed over and not revisited keeps a valid line after
   done (test case M8).
#. A set whose way being disabled takes an old-epoch fill after the walk's
   step for that set is revisited. Because nothing enters M0 while a fill is
   in M1, the test can be made in the fill's M1 against the set's pending
   bit, which clears when the step enters. Without the revisit the line
   stays after done (test case M9). A fill in M1 in the cycle in which the walk
   drops its set without a step (because the set's line in the way reads
   invalid) must mark the revisit too, because the drop reads the state
   before the fill's line shows. This last point comes from analysis, since
   the model has one set and no drop.
#. Done waits for the drain of the old epoch, even when the walk and every
   marked revisit have finished. Otherwise an exception fill after done
   leaves a valid line in the disabled way (test case M10).
#. New: a revisit step never passes over a line. It runs only after the
   drain, so no old-epoch lock or pin is left, and the only lines it could
   pass over belong to a new-epoch head group, whose lock phase waits for
   done. Passing over such a line again and again never ends (test case
   M12).
#. The all-locked-or-pinned condition of the exception is not needed for the
   properties above. With any old-epoch fill allowed to take the way, and
   the way tried first, the main configuration passed by hand with 137,665
   states. The condition keeps lines out of the way, so fewer sets are
   revisited, and it is what the assertion of the interface specification
   checks.

What the models leave out
-------------------------

The message model leaves out the AMO, the way walk, reconfiguration and
epochs, narrow mode, groups of more than two lines, the ordinary prefetch
issued while an earlier group is still locking, the transaction ids and the
channel widths. Data is a current bit per copy rather than a value, so the
values returned to loads are not checked.

The main configuration gives each block one operation, so no block there
upgrades a line that it loaded itself. It loads only address 0 (loads of
address 2 added about 4 percent to the states with two blocks), and it has no
dirty evictions, so its blocks never write back. Those cuts brought it from
over 4 million states to 2,358,398, which took 673 s at a load average of 15
to 36. It was therefore cut again to two lines of rank 0 (addresses 0 and 2)
and one filter way per set. When all three blocks run groups, two of them
start from the same line, and a filter set never holds two entries, so no
passing configuration of ``make model`` checks the choice of the entry that a
back-invalidation takes. It is checked with three blocks only by the hand runs
at four lines and two filter ways (see the results). Write-back races are
checked only with two blocks (dirty start and taken buffer), so a three-block
cycle through write-back buffers would be missed. The taken buffer was checked
with three blocks only by the hand run in the results. The race and
dirty-start configurations use two blocks, so they show no three-block cycle
either. A group together with a load miss on one block is checked only by the
hand run that did not finish (see the results), which is the largest gap the
cuts leave.

The home snoops a block that it records as I only while that block has a
write-back of the line waiting for its go-ahead. The taken-buffer
configuration gives each block one operation, so the block that took the
buffer's data never writes the line back and asks for it again before the
go-ahead. With load misses as well as the four dirty lines, groups and two
operations per block, a run with every switch at its default stopped on "fill
data stale" after 32,226 states, in a case without a snoop to a buffer. A
block sent ReadShared for line 0, which it held in M from the start (rule 7),
and its own ordered fill then evicted line 0 into the reserved buffer. The
home answered the ReadShared from stale memory, because it records the block
as the owner, and the fill returned that data to the load without allocating.
That case was not pursued in the model, and no configuration of ``make model``
reaches it.

The four-rank configuration keeps the cuts of the main configuration. Each
block runs one operation, loads only address 0 and never evicts a dirty line,
so no block writes back, runs a second group or locks a line that it loaded
before. No filter set holds two lines, so back-invalidation is not exercised
at four ranks. The cache of a block is one set of two ways, so the two lines
of its group always fill it. A real L1 that allows a modulus of 4 has at
least four ways summed over its sets, and there lines of different sets do
not compete for a way.

The pipeline model leaves out the AMO, probe operations (the sequencer reads
the state directly when it decides to prefetch), the load ports and their
bank arbitration, the bulk write's bank arbitration (the two lines are written
in one cycle), the outbound data queue and its threshold, the per-beat data
transfer, more than one MSHR of each kind, and more than one ordinary
write-back buffer, so the walk's share of the buffers (all but two) is not
checked.

For reconfiguration it has one set, so the walk's order over the sets is not
modelled and "behind the walk" is a matter of timing in that set only. It has
one group at a time, so the pass-over of a line of the sequencer's next group,
and fills for a next group, are not checked, and it has no prefetch issued
again after a failed lock, so the exception fill is reached only by ordered
fills. There is one change per run with one epoch change, so back-to-back
changes, the limit of two live epochs and the epoch tag are not checked, and
neither are the change-time budget or the STATUS fields. With one operation a
run, a load miss never overlaps a group. A load fill that takes the way being
disabled while an old-epoch group holds way 0 locked (the rule without its
old-epoch condition) needs a second operation, and that run passed 820,000
states without an error or the end of the search in the seven minutes it was
given.

The liveness runs allow at most two snoops a run, and the main liveness run
one, so a deadlock that needs three snoops in flight at once would be missed
there. The latency run allows unlimited snoops and checks the parking and
overflow rules with them, but not progress, and it has no change, so the
answer limit during a walk is checked only by the hand runs in the results. A
home input and a core-side input never arrive in the same cycle, which drops
only coincidences between two outside events, each of which can still arrive
one cycle apart.

Test cases from the counterexamples
-----------------------------------

Each case is a scenario for the four-block testbench. A case marked "model"
was found by a model run in its configuration, a case marked "analysis" is
the scenario that the rule prevents, written down while modelling but not
reached by a model run within the time limit. The last column names the
top-level test that sets up the case. A case without one is reached, if at
all, only by the random, reconfiguration and stress tests, and the checkers
named there are what would catch it.

.. list-table::
   :header-rows: 1
   :widths: 7 10 44 24 15

   * - case
     - source
     - scenario
     - expected
     - test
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
     - ``filter_set_cap`` to ``_3``, at the correct cap only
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
     - ``wb_reserved_cross``
   * - P3
     - model
     - Blocks A and B use lines of one L1 set, and both hold every way of
       that set dirty (A holds V and U among them, B holds W and U'). The
       home holds back every write-back go-ahead. B loads a line of the set
       that neither block holds, so its fill evicts W, and B evicts dirty
       lines of other sets until all its ordinary write-back buffers are
       busy. B then loads V. A loads W, which the home answers from B's
       buffer, and A evicts V and dirty lines of other sets until all its
       ordinary buffers are busy. The home answers B's ReadShared V from
       A's buffer.
     - Each grant installs in a clean way or completes without allocating,
       both loads return the data written last, both CompAcks arrive, the
       go-aheads follow and both write-backs arrive cancelled. Under the
       old rule both fills wait for a buffer and the blocks hang.
     - ``fill_no_wb_buffer``
   * - P4
     - model
     - Block A commits a group {X, Y} while it holds X in S and has a
       prefetch of X outstanding. The lock op on X fails in S and pins the
       way. The prefetch is granted E and installs into that way. The
       ordered Upgrade for X then leaves, and the home, which records A as
       a holder, sends a dataless grant.
     - A locks X in the way that holds it, holds X in one way only, sends
       one CompAck and completes the group. Other blocks then read the
       group's values of X and Y.
     - none (rule 6 keeps the RTL out of this case)
   * - P5
     - analysis
     - Block A's load of X misses, and its ReadShared leaves only after A's
       own group has locked and written X (hold the request channel ready
       low). The home answers with stale data from memory without snooping
       A.
     - A keeps its M copy, the load returns the group's value, no second
       copy of X appears, and X's later write-back carries the group's data.
     - ``fill_line_present``
   * - P6
     - model
     - Block A holds X in M and evicts it, and the home holds the go-ahead.
       Block B's ReadUniquePrefetch or ReadUnique of X snoops A, which
       answers SnpRespData I from the buffer. B then writes X in a group
       and unlocks. Before A's go-ahead the home snoops X at B and also at
       A, which it records as I (for example to back-invalidate X for a
       request to another line of X's filter set).
     - B answers SnpRespData I with the group's data, A answers SnpResp I
       without data, and A's write-back of X arrives cancelled. Other blocks
       then read B's value of X. Under the old rule A answers SnpRespData I
       with the data it gave away, the home takes it after B's, and B's
       write is lost.
     - ``snoop_after_take``
   * - M1
     - model
     - One block, one set. A load miss to line A is granted; its fill
       enters the maintenance pipeline in cycle t. In cycle t a SnpShared to
       line B of the same set is accepted.
     - The snoop enters M0 no earlier than cycle t + 2 (checker: no
       operation enters in the cycle after a fill) and is answered from the
       state after the fill. The block answers SnpResp I for B and keeps A.
     - none (``a_fill_two_slots`` in the L1 checker)
   * - M2
     - analysis
     - One block holds a group with line X locked. A SnpUnique to X is timed
       so that it is in M1 in the cycle of ``grp_l1_unlock``, and a second
       group waits to start its lock phase.
     - The snoop is parked and replayed at once after the unlock and answered
       SnpRespData I with the group's data. The second group's lock phase
       starts only after that answer.
     - none
   * - M3
     - analysis
     - A fill evicts dirty line V in cycle t. A SnpUnique to V reaches M1 in
       cycle t + 2, before the victim data has arrived in the write-back
       buffer.
     - SnpRespData I with V's data, followed by the write-back of V marked
       cancelled.
     - none, and the coverage run did not reach the buffer taken before
       its data
   * - M4
     - analysis
     - A lock op fails on a line while the same block's prefetch of that line
       is outstanding, and a load misses on it while the ordered request
       waits.
     - At most one transaction per line appears on the request channel, the
       load replays or is answered from the line once the ordered grant has
       installed it, and the group completes.
     - none
   * - M5
     - model
     - One block. Way 7 of set S holds dirty line B. A load fill of line C
       into set S evicts dirty line A into the last free ordinary write-back
       buffer, and the home holds the go-ahead. Firmware then disables way
       7, and in the next two cycles the home sends SnpUnique C and
       SnpShared A.
     - The walk step for set S does not enter the maintenance pipeline until
       a buffer is free. Both snoops are answered within 12 cycles, A with
       SnpRespData I from the buffer, the write-back of A arrives cancelled,
       then the walk writes back B and the change reports done.
     - none directed; ``dr9_walk_snoops`` and ``snoop_behind_writeback``
       make walk steps wait for a buffer (``c_walk_waits_for_buffer``)
   * - M6
     - model
     - Large build, RANK_CAP 1024, all ways enabled. A hart commits stores to
       eight lines of one L1 set (line addresses 128 apart), which form one
       group. Seven of them are owned and the eighth is not held, so its
       lock fails and its ReadUnique is sent. Firmware disables way 7 with
       one WAY_ENABLE write before the home sends the grant.
     - The grant installs the eighth line locked in way 7, the group
       completes, the set is revisited after DRAINED, and at done way 7
       holds no valid line. Other harts then read the group's values.
     - ``dr15_exception_fill``
   * - M7
     - model
     - A group holds line X locked in way 7 and waits for the ordered grant
       of a higher-ranked line, which the home holds back. Firmware disables
       way 7.
     - The walk passes over X. X is not evicted, downgraded or supplied
       while locked, the group completes, the revisit writes X back after
       DRAINED, and way 7 is empty at done.
     - ``way_disable_locked``
   * - M8
     - model
     - Line X of the head group is prefetched into way 7 and not yet
       locked when firmware disables way 7, and the walk reaches X's set
       before the group's lock op on X.
     - The walk passes over X, the lock op locks X in way 7, the revisit
       writes X back after DRAINED, and way 7 is empty at done.
     - none
   * - M9
     - model
     - As M6, but the home holds the eighth line's grant until the walk has
       visited the set (WALKED may still be low).
     - The grant installs the line in way 7 behind the walk, the set is
       revisited after DRAINED, and way 7 is empty at done.
     - ``dr15_exception_fill``
   * - M10
     - model
     - As M9, with every other line of way 7 invalid, so that WALKED rises
       while the eighth line's grant is still held.
     - Done is not set before DRAINED. It follows the revisit of the set,
       and way 7 is empty at done.
     - ``dr15_exception_fill``
   * - M11
     - model
     - A group {X, Y}, X of lower rank and held in S in way 7, Y owned in
       another way, and a free or clean way among ways 0 to 6 of X's set.
       Firmware disables way 7. The lock op on X fails and pins way 7, and
       the Upgrade is sent. The home snoops X with SnpUnique for another
       hart's store and then answers the Upgrade with data.
     - X is installed locked in one of ways 0 to 6, never in way 7, and the
       group completes. The assertion on fills into the disabled way does
       not fire.
     - none
   * - M12
     - model
     - Way 7 of set S holds dirty line Z. Firmware disables way 7 with an
       empty SB, and the hart then stores to Z and fences, so the first
       new-epoch group holds Z and is the head group when the walk reaches
       S.
     - The walk writes Z back on its first pass or on the revisit, done
       follows, and the group then locks Z in another way after its ordered
       fill.
     - none
