Haifa-SB microarchitecture
==========================

``hsb_top`` is built from eight units that share one clock and one
synchronous reset. The store queue hands committed stores in order to the
store buffer, the store buffer forms atomic write groups, the group sequencer
locks, writes and unlocks each group in the L1, and the MSHRs and the snoop
unit carry the L2 channels. Port behaviour is specified in the interface
specification. Signal names are those of ``rtl/hsb_top.v``, and a signal
``a_b_x`` runs from unit ``a`` to unit ``b``. Vector lanes are packed as
``[i*n +: n]``. Outputs named ``*_res_*``, ``*_data`` of a read and
``*_grant`` follow the timing given in their section. Every other signal
between units is a valid/ready handshake or a one-cycle pulse.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - holds
     - job
   * - ``hsb_sq``
     - SQ entries
     - allocation, execution writes, commit, flush, in-order transfer to the
       SB, the SQ half of the forwarding search
   * - ``hsb_sb``
     - SB entries
     - coalescing by mode, group formation, sealing, epochs and the head item
       for the sequencer, with the searches over the entries in the submodule
       ``hsb_sb_search`` (the line and rank match of each store offered by the
       SQ, and one ``hsb_sb_forward`` per load port for the SB half of the
       forwarding search), the data of each entry in its own ``hsb_sb_line``
       and one ``hsb_sb_read`` per bulk read port
   * - ``hsb_grp``
     - the item being drained
     - rank order, prefetches, lock phase, merge of old data, bulk write and
       unlock, AMO execution, fence completion
   * - ``hsb_fwd``
     - the load pipeline
     - combines the searches with the L1, replay decisions, miss hand-off
   * - ``hsb_l1``
     - tags, states, locks, pins, replacement, data banks
     - load lookups, the maintenance pipeline, bank arbitration, the way walk
   * - ``hsb_mshr``
     - MSHRs, write-back buffers, outbound data queue
     - the request, response, inbound and outbound data channels
   * - ``hsb_snp``
     - snoop input queue, parking buffer
     - snoop acceptance, issue and replay, snoop responses, CompAck, notices
   * - ``hsb_cfg``
     - registers and counters
     - APB, mode, narrow mode, rank modulus, the change sequence (epoch, drain
       wait, way walk), events
   * - ``hsb_ram_sp``
     - one single-port RAM
     - wrapper in front of every SRAM; behavioural model for simulation

Module files
------------

Every module of ``rtl/hsb.f`` is placed in the table below. The include files
``hsb_defs.vh`` (widths, opcodes, register offsets), ``hsb_byte_mask.vh`` and
``hsb_sb_youngest.vh`` hold shared constants and functions.

.. list-table::
   :header-rows: 1

   * - module
     - instantiated in
     - contents
   * - ``hsb_top``
     - none (top level)
     - the eight units, and the reset gating of the port valids and readies
   * - ``hsb_cfg``
     - ``hsb_top``
     - APB registers, change sequence, event counters
   * - ``hsb_sq``
     - ``hsb_top``
     - SQ entries, transfer to the SB, SQ half of the forwarding search
   * - ``hsb_sb``
     - ``hsb_top``
     - SB entry control, coalescing, sealing, head item
   * - ``hsb_sb_search``
     - ``hsb_sb``
     - line and rank match of the two offered stores, and one
       ``hsb_sb_forward`` per load port
   * - ``hsb_sb_forward``
     - ``hsb_sb_search``
     - SB half of the forwarding search of one load port
   * - ``hsb_sb_line``
     - ``hsb_sb``, one per entry
     - the 512 data bits of one entry, with the store and merge writes
   * - ``hsb_sb_read``
     - ``hsb_sb``, one per bulk port
     - 512-bit read multiplexer for the bulk write
   * - ``hsb_grp``
     - ``hsb_top``
     - group sequencer
   * - ``hsb_grp_amo``
     - ``hsb_grp``
     - AMO arithmetic on the old doubleword
   * - ``hsb_fwd``
     - ``hsb_top``
     - load pipeline
   * - ``hsb_l1``
     - ``hsb_top``
     - the L1 submodules below, with no logic of its own
   * - ``hsb_l1_pipe``
     - ``hsb_l1``
     - maintenance pipeline
   * - ``hsb_l1_tags``
     - ``hsb_l1``
     - tag copies (``LOAD_PORTS`` + 1 instances of ``hsb_ram_sp``) and the tag
       compare of the load ports
   * - ``hsb_l1_state``
     - ``hsb_l1``
     - state, lock and pin flops, the state update of bulk writes, the unlock
   * - ``hsb_l1_repl``
     - ``hsb_l1``
     - tree pseudo-LRU and victim choice
   * - ``hsb_l1_guard``
     - ``hsb_l1``
     - ways that hold a head-group line, for prefetch fills
   * - ``hsb_l1_walk``
     - ``hsb_l1``
     - way walk
   * - ``hsb_l1_data``
     - ``hsb_l1``
     - eight data banks (``hsb_ram_sp``) and their arbitration
   * - ``hsb_mshr``
     - ``hsb_top``
     - request channel, responses and inbound data, fill issue, CompAck
       selection
   * - ``hsb_mshr_alloc``
     - ``hsb_mshr``
     - allocation and joins of load misses, acceptance of prefetches and of
       the ordered request
   * - ``hsb_mshr_entries``
     - ``hsb_mshr``
     - MSHR states, waiting loads and line data
   * - ``hsb_mshr_ret``
     - ``hsb_mshr``
     - miss returns on ``s_mret_*``
   * - ``hsb_mshr_wb``
     - ``hsb_mshr``
     - write-back buffers
   * - ``hsb_mshr_obq``
     - ``hsb_mshr``
     - outbound data queue and the ``m_wdat`` output stage
   * - ``hsb_mshr_arb``
     - ``hsb_mshr`` (three), ``hsb_mshr_ret``, ``hsb_mshr_wb``
     - round-robin arbiter
   * - ``hsb_snp``
     - ``hsb_top``
     - snoop acceptance, parking, snoop responses, CompAcks, notices
   * - ``hsb_ram_sp``
     - ``hsb_l1_tags``, ``hsb_l1_data``
     - single-port RAM wrapper

Parameters
----------

The parameters of ``hsb_top`` and their values in the two builds are given in
the interface specification. Each unit takes the ones it needs by name. The
values below are fixed in the RTL or derived from those parameters.

.. list-table::
   :header-rows: 1

   * - name
     - module
     - value
     - meaning
   * - ``EPOCH_BITS``
     - ``hsb_top``
     - 2
     - width of an epoch tag
   * - ``BULK_PORTS``
     - ``hsb_top``
     - 4
     - bulk-write ports of the sequencer and SB read ports
   * - ``OBQ_LINES``
     - ``hsb_mshr``
     - 6
     - lines of the outbound data queue (``LINES`` of ``hsb_mshr_obq``,
       whose own default of 12 is overridden)
   * - ``OBQ_THRESHOLD``
     - ``hsb_mshr``
     - 8
     - beats held above which ``mshr_snp_obq_high`` is high
   * - ``WAITERS``
     - ``hsb_mshr_entries``
     - 4
     - loads that can wait on one MSHR
   * - ``QUEUE_DEPTH``
     - ``hsb_snp``
     - 4
     - snoop input queue entries
   * - ``RSP_DEPTH``
     - ``hsb_snp``
     - 8
     - snoop response FIFO entries
   * - ``PENDING_MAX``
     - ``hsb_snp``
     - 8
     - charged snoops without a result
   * - ``ANSWER_LIMIT``
     - ``hsb_snp``
     - 12
     - snoop answer limit in counted cycles
   * - parking slots
     - ``hsb_snp``
     - ``GROUP_LINES``
     - one per line of a group
   * - ``RANK_CAP_MIN``
     - ``hsb_cfg``
     - 4
     - smallest RANK_CAP accepted (M = 16)
   * - ``RANK_CAP_MAX``
     - ``hsb_cfg``
     - log2 of ``L1_SETS * L1_WAYS``
     - largest RANK_CAP and its reset value (10 large, 9 small)
   * - ``RANK_BITS``
     - ``hsb_sb``, ``hsb_sb_search``
     - 15
     - line bits that the rank compare reads before the modulus mask
   * - reserved MSHR
     - ``hsb_mshr``
     - ``MSHRS - 1``
     - the MSHR of the ordered request and the AMO
   * - reserved write-back buffer
     - ``hsb_mshr_wb``
     - ``WB_BUFFERS - 1``
     - the buffer of the reserved MSHR
   * - walk share
     - ``hsb_mshr_wb``
     - buffers 0 to ``WB_BUFFERS - 4``
     - the buffers that the way walk may take (five with eight buffers)
   * - data banks
     - ``hsb_l1_data``
     - 8 banks of ``L1_SETS / 4 * L1_WAYS`` rows of 256 bits
     - 256 rows in the large build, 128 in the small
   * - tag copies
     - ``hsb_l1_tags``
     - ``LOAD_PORTS`` + 1 RAMs of ``L1_SETS`` rows
     - a row holds ``L1_WAYS`` tags of ``42 - log2(L1_SETS)`` bits (280 bits
       large, 288 small)
   * - guard key
     - ``hsb_l1_guard``
     - 8 bits
     - tag bits compared for the head-group guard
   * - read data tag
     - ``hsb_l1_pipe``
     - 8 bits
     - ``l1_rdata_tag``, holding a snoop id, buffer index or slot

Transaction ids on the L2 channels are the MSHR index for an MSHR and
``MSHRS`` plus the buffer index for a write-back buffer, so ``TXN_ID_BITS``
must cover ``MSHRS + WB_BUFFERS``. Because a buffer index is taken from the low
bits of its id, ``MSHRS`` must be a multiple of ``WB_BUFFERS``. A write-back
carries the same id on ``m_wdat_id``.

RAM wrapper
-----------

``hsb_ram_sp #(DEPTH, WIDTH)`` has ``clk``, ``en``, ``we``, ``addr``,
``wdata`` and ``rdata``. A read with ``en`` high and ``we`` low in cycle t
returns the row in ``rdata`` in cycle t+1, and ``rdata`` holds until the next
read. A write in cycle t is seen by reads from cycle t+1. There is no write
mask and no reset of the contents. A read and a write never share a cycle.
In simulation the wrapper is a plain array. With ``HSB_ASAP7_MACROS`` defined,
as the synthesis flow does, it builds the RAM from platform macros: 256-bit
rows go into ``fakeram7_256x256`` when the depth is a multiple of 256 and into
stacked ``fakeram7_64x256`` otherwise, and any other width goes into
``fakeram7_128x64`` tiles. A data bank is therefore one 256 x 256 macro in the
large build and two stacked 64 x 256 macros in the small one. The macros change
their output on every enabled cycle, writes included, so the wrapper keeps the
last row read in a register to hold ``rdata`` until the next read.

Reset
-----

Every unit takes the one synchronous reset ``rst`` and clears its control
state in the cycle in which it is high. The valid and ready outputs of the
core and L2 ports are held low during reset in ``hsb_top`` alone, where each
is the unit's output gated with ``rst``. Most of these unit outputs have no
reset term of their own, so a unit testbench can see them ungated in reset. A transfer that
a unit takes on its side of the gate in a reset cycle has no lasting effect,
because the control state that it would change is cleared in the same cycle.
Signals between units keep the reset terms that their function needs (for
example ``grp_mshr_ord_valid`` and ``grp_l1_unlock``). The APB slave is the
one exception: ``hsb_cfg`` completes no access while ``rst`` is high, because
the same term keeps a write from acting, and ``hsb_top`` passes
``s_apb_pready`` through unchanged.

Configuration signals
---------------------

.. list-table::
   :header-rows: 1

   * - signal
     - meaning
   * - ``cfg_mode``
     - coalescing mode, 0 none, 1 youngest, 2 groups
   * - ``cfg_narrow``
     - narrow mode: every group one entry, merge only into the youngest
       entry, no batching
   * - ``cfg_drain_timer``, ``cfg_watermark``
     - sealing policy
   * - ``cfg_way_enable``
     - ways in force: the mask before the change until the old epoch has
       drained, the written mask after that
   * - ``cfg_fill_enable``
     - ways that fills and replacement may choose and that the non-allocating
       fill rule counts: ``cfg_way_enable`` and the written mask together, so
       a way being disabled leaves it in the cycle after the write
   * - ``cfg_rank_bits``
     - log2 of the effective rank modulus M; rank = ``line[cfg_rank_bits-1:0]``
   * - ``cfg_epoch``
     - epoch given to new SB entries
   * - ``cfg_seal_req``
     - one-cycle pulse: seal the open region (MODE write, COMMIT, change
       start); it rises in the cycle in which ``cfg_epoch`` first shows the
       new epoch
   * - ``cfg_lock_hold``
     - high from a change's start until it is done: ``hsb_grp`` starts no lock
       phase and no AMO for an item whose epoch equals ``cfg_epoch``
   * - ``cfg_walk_valid``, ``cfg_walk_way``
     - level from the cycle after a write that disables a way: walk every set
       of way ``cfg_walk_way``; low again from the cycle in which done is set
   * - ``cfg_old_epoch``
     - a change is busy and its old epoch has not drained; enables the
       exception fill and holds back the revisits
   * - ``sb_old_epoch`` (from ``hsb_sb``)
     - some valid SB entry carries an epoch other than ``cfg_epoch``
   * - ``l1_walk_walked`` (from ``hsb_l1``)
     - level: the first pass has visited or passed over every set
   * - ``l1_walk_done`` (from ``hsb_l1``)
     - level: the old epoch has drained, every revisit has been made, the last
       walk step has left the maintenance pipeline and every dirty line of the
       way is in a write-back buffer
   * - ``grp_l1_head_*``, ``grp_l1_next_*`` (from ``hsb_grp``)
     - the line registers of the head and next group with a valid bit per
       slot, read by the walk and by the victim choice of prefetch fills

Event pulses into ``hsb_cfg``: ``sq_ev_commit`` (a bit per lane, store
committed, a cycle after the commit), ``sb_ev_merge`` (a bit per lane, store
merged, in the SB entry stage), ``l1_ev_write`` (count of bulk-write lines
granted in the previous cycle), ``l1_ev_lock`` (a lock set, a cycle late),
``grp_ev_group`` (a group or AMO unlocked), ``snp_ev_park``, ``snp_ev_nack``,
and the errors ``mshr_err``, ``snp_err``
and ``l1_err``. Each error sets the sticky STATUS bit 3. ``mshr_err`` is raised
for a response or data beat that no transaction waits for and for a data
grant in S to any request other than ReadShared, ``snp_err`` for a
new snoop to a line whose snoop is parked (or a park with no free slot), and
``l1_err`` for a data grant that finds its line dirty or locked.

Change sequence
---------------

``hsb_cfg`` tracks a way-enable or rank-cap change with three flags: busy,
drained and walked. STATUS bit 0 (busy) and ``cfg_lock_hold`` are high from
the cycle after the write until done. The WAY_ENABLE and RANK_CAP registers
read back the value written, while ``cfg_way_enable`` and ``cfg_rank_bits``
keep the values in force until the drain ends.

.. list-table::
   :header-rows: 1

   * - cycle
     - what happens
   * - t
     - The write is accepted. The target modulus is computed from the new way
       mask and cap, and the newly disabled way, if any, is recorded.
   * - t+1
     - Busy is set. ``cfg_epoch`` shows the new epoch, ``cfg_seal_req``
       pulses, and ``cfg_narrow`` is set if the target modulus differs from
       ``cfg_rank_bits``. ``cfg_fill_enable`` drops the way being disabled.
       With a way to walk, ``cfg_walk_valid`` rises with ``cfg_walk_way``;
       otherwise walked is set.
   * - d (first cycle from t+1 with ``sb_old_epoch`` low)
     - The drain ends.
   * - d+1
     - Drained is set, ``cfg_old_epoch`` falls, and ``cfg_way_enable`` and
       ``cfg_rank_bits`` (STATUS bits 11:8) take the new values.
   * - w (``l1_walk_walked``)
     - The first pass ends, and walked is set in w+1.
   * - e (drained, and ``l1_walk_done`` if a walk runs)
     - The change ends. A change without a walk has walked set from t+1, so
       it ends with the drain.
   * - e+1
     - ``cfg_walk_valid`` is low, busy clears and done is set.

A change with an empty SB and no walk is therefore done three cycles after the
write. The drain can be decided from t+1 because ``sb_old_epoch`` is
combinational over the entry flags. An entry written by the SB entry stage in
cycle t carries the old epoch and is valid in t+1, and a store that reaches
the entry stage in t+1 or later takes the new epoch. Committed stores that
are still in the SQ or in the SB acceptance stage at the write join the new
epoch, which the interface specification allows.

Narrow mode is set by reset and by a change start that alters the target
modulus, and it is cleared only by COMMIT. COMMIT is refused while a change is
busy and until a RANK_CAP write has been accepted since reset
(``cap_written_reg``). The epoch is two bits wide, and at most two epochs are
in the SB at once, because every change ends only after its old epoch has
drained and no change starts while one is busy. The checker bound to
``hsb_sb`` asserts that every valid entry carries ``cfg_epoch`` or the epoch
before it (``a_two_epochs``).

Store queue
-----------

The SQ holds ``SQ_ENTRIES`` entries in a circular buffer with three pointers
(head, commit and tail), each an index with a wrap bit. An entry holds a valid,
committed, address-valid and data-valid bit, the kind, the AMO operation, the
48-bit address, the log2 size and 64 data bits. ``s_alloc_ready`` is high while
at least ``COMMIT_WIDTH`` entries are free, and lane ``i`` takes the entry at
tail + ``i``. Execution writes set the address or data of the entry they name,
up to ``COMMIT_WIDTH`` of each a cycle. Commit sets the committed bit of the
oldest uncommitted entries, one per lane.

A flush loads the tail with ``s_flush_index`` and clears the valid bit of every
entry from that index up to the old tail. Allocations in the flush cycle are
dropped with them, and commits in that cycle still mark the older entries.

The oldest entries leave for the SB in order, up to ``COMMIT_WIDTH`` a cycle
(see below), and an entry is freed in the cycle it moves.

The SQ half of the forwarding search compares, for every entry older than the
load's bound, the doubleword address and the byte lanes of the store with those
of the load. For each byte the youngest matching store is picked with a
priority vector in which the entries below the bound count as younger than
those at or above it. Only stores with an address take part. AMOs are never
forwarded, and an AMO or a store without an address older than the bound
raises ``sq_fwd_amo_older`` or ``sq_fwd_addr_unknown``. An entry allocated in
the search cycle that lies before the bound counts as an entry without an
address. The results are registered, so they reach ``hsb_fwd`` in S1.

SQ to SB transfer
-----------------

``sq_sb_valid[i]`` offers the ``i``-th oldest committed entry, in order
(lane 1 only with lane 0). A store or AMO is offered only with its address and
data present; a fence needs neither. The payload is the kind, the AMO
operation, the 48-bit address, the log2 size and the right-aligned data.
``sb_sq_ready[i]`` accepts lane ``i``; ready on lane 1 implies ready on
lane 0. A lane moves in a cycle where both are high. The store is visible to
the SB search from the next cycle, and the SQ stops showing it from the next
cycle, so it is never invisible.

Store buffer entries
--------------------

The SB holds ``SB_ENTRIES`` entries in allocation order between a head and a
tail pointer. An entry is a line entry (a group line), a fence or an AMO, and
holds its line address, 64-bit byte mask, epoch, sealed bit, the index of the
first entry of its tentative group and a batch-start bit. Its 512 data bits
are kept in its own ``hsb_sb_line``. The entries after the last sealed entry
form the open region.

A store passes two stages. In the acceptance stage (the cycle of the
transfer) ``hsb_sb_search`` finds, for each offered store, the youngest line
entry of the same line and the youngest line entry of the same rank under the
current ``cfg_rank_bits``. In the entry stage (the next cycle) the store either
merges into an entry or takes a new entry at the tail. The search results are
corrected there for the entries that the previous cycle created, which the
search could not yet see. Lane 0 is handled before lane 1, and lane 1 can
merge into the entry that lane 0 created or merged into.

.. list-table::
   :header-rows: 1

   * - mode
     - a store merges into
   * - none (``cfg_mode`` 0)
     - nothing
   * - youngest entry, or groups in narrow mode
     - the youngest entry of its line, if that is the youngest SB entry and
       unsealed
   * - groups
     - the youngest entry of its line, if it is unsealed and the merge is
       legal (below)

In any mode except none, a lane 1 store to the line of the lane 0 store of the
same cycle merges into lane 0's entry.

Group formation works on tentative groups, each a run of unsealed entries that
starts at the entry recorded as its first. A merge into entry E in group mode
writes the first entry F of E's tentative group into every younger entry, so
every tentative group from E's to the tail joins into one. The merge is legal
when no two entries at or after F share a rank. This is kept with a barrier.
When a store creates an entry whose rank matches an older unsealed entry, the
youngest such entry becomes the barrier, unless the barrier is already younger.
A merge is legal only into an entry whose F is younger than the barrier, and
the barrier is cleared whenever the open region is sealed. A store whose line
has an unsealed youngest entry but whose merge is not legal seals the open
region and takes a new entry, so coalescing stops on a rank conflict. The open
region never holds more than ``GROUP_LINES`` line entries, because a store that
needs a new entry while it holds that many seals it first. Every entry of the
open region carries one epoch, because a change of epoch seals it (see
`Epochs in the SB`_).

Sealing batches tentative groups. In group mode outside narrow mode a new
entry joins the current batch while the batch holds fewer than
``GROUP_LINES`` entries and no entry at or after the batch start shares its
rank. Otherwise, and in every other mode, it starts a new batch. A merge that
joins groups from before the batch start moves the batch start back to F. The
head group that the sequencer sees runs from the SB head to the next batch
start, unsealed entry or fence or AMO entry, and holds at most
``GROUP_LINES`` entries.

The open region is sealed, ahead of the lane 0 store, when any of these holds:

* ``cfg_seal_req`` pulses (MODE write, COMMIT, change start)
* ``cfg_mode``, ``cfg_narrow``, ``cfg_rank_bits`` or ``cfg_epoch`` differs from
  its copy registered in the previous cycle
* ``fwd_sb_seal`` was high in the previous cycle
* the open region is not empty and the drain timer has reached
  ``cfg_drain_timer``
* the SB occupancy has just reached ``cfg_watermark`` (it seals once on the
  rising edge, because a level would seal every store into its own group
  while the SB stays above the watermark)
* a fence or AMO is in lane 0
* the lane 0 store's merge is refused, or it needs a new entry and the open
  region is full.

A lane 1 store or item that takes a new entry seals the open region, including
lane 0's new entry, for a fence or AMO in lane 1, a refused merge, a full open
region or a change of configuration. The drain timer is a 16-bit counter that
restarts at 1 with the first entry of a new open region, counts every cycle
after that and saturates.

A fence or AMO takes its own entry, which is created sealed and forms an item
of one entry. It holds no store bytes. The SB holds at most one AMO, whose
operation, byte offset, size and operand are kept apart from the entries.
``sb_sq_ready`` is high on lane 0 while at least one entry is free after
counting the stores in the entry stage, and on lane 1 while two are. The head
item leaves the SB in the cycle of ``grp_sb_done``, which frees all its
entries at once.

Store bytes are written into ``hsb_sb_line`` in the entry stage. In one cycle
a lane 1 byte wins over a lane 0 byte, and both win over the lock-time merge,
which writes only the bytes whose mask bit is clear.

Epochs in the SB
----------------

Each SB entry records ``cfg_epoch`` in the cycle in which the entry stage
creates it. The SB registers ``cfg_mode``, ``cfg_narrow``, ``cfg_rank_bits``
and ``cfg_epoch`` every cycle, and a difference from the registered copy seals
every valid entry ahead of lane 0, as ``cfg_seal_req`` does. A store in the
entry stage in the first cycle of a new epoch therefore takes a new entry.
Merges go only into unsealed entries and a batch never spans a seal, so no
store merges across an epoch and every entry of a group carries one epoch.
Lane 1 is also sealed off from lane 0 in that cycle, because its rank compare
with lane 0 was made with the old modulus.

``sb_old_epoch`` is the OR over valid entries of an epoch other than
``cfg_epoch``. It falls in the cycle after the ``grp_sb_done`` that frees the
last old entry.

Forwarding searches
-------------------

Each load port has one search into the SQ and one into the SB, started in the
same cycle (load stage S0) with the load's address and size, plus
``fwd_sq_bound`` for the SQ. The results come in the next cycle (S1),
computed from the contents seen in S0:

* ``sq_fwd_mask`` / ``sb_fwd_mask``: 8 bits, byte ``b`` of the aligned
  doubleword that holds the load is written by a matching older store (SQ) or
  by an SB entry. Only bytes inside the load are reported.
* ``sq_fwd_data`` / ``sb_fwd_data``: 64 bits, byte ``b`` is the value of the
  youngest such store (SQ: youngest entry older than the bound; SB: youngest
  entry) at doubleword byte position ``b``.
* ``sq_fwd_data_pending``: the youngest matching SQ store of some covered byte
  has no data.
* ``sq_fwd_addr_unknown``: some SQ store or AMO older than the bound has no
  address.
* ``sq_fwd_amo_older``: some AMO older than the bound is in the SQ.
* ``sb_fwd_amo_pending``: an AMO sits in the SB; ``grp_amo_busy``: the
  sequencer holds an AMO that has not written yet.

``hsb_fwd`` combines per byte, and the SQ byte wins over the SB byte. A load
whose bytes are all covered completes from the stores. ``fwd_sb_seal`` is
raised from a register in the cycle after a load in S1 sees partial cover, no
other replay reason and at least one byte that only the SB covers. The SB
registers it once more and seals its open region in the cycle after that.

``hsb_sb_forward`` takes each entry's doubleword with a multiplexer on the
load's doubleword index, picks per byte the youngest covering entry with the
tail pointer, and lets a store in the SB entry stage override both, because
it is younger than every entry.

SB search contents include every SB entry that holds data: unsealed, sealed,
locked and being written. An SB entry stops being searched only after
``grp_sb_done``, which ``hsb_grp`` raises no earlier than the cycle of its
last bulk-write grant, so a load that misses the entry reads the written
data from the array.

Load pipeline
-------------

``hsb_fwd`` runs one pipeline per load port. ``s_load_ready`` is always high,
and a load that cannot complete replays with a reason code.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - S0
     - the load is accepted, and the SQ search, the SB search and the tag read
       start
   * - S1
     - the searches and the tag compare are combined, the reason is chosen,
       and a hit requests its bank or a miss is handed to ``hsb_mshr``
   * - S2
     - the half line from the bank or the forwarded doubleword is aligned to
       the load, and a notice to the line turns reason 0 into reason 7
   * - S3
     - ``s_load_resp_*`` is driven from registers, three cycles after S0

A load handed to an MSHR has no response in S3. It is answered later on the
``s_mret_*`` lanes. In S1 the first of these that holds gives the reason:

.. list-table::
   :header-rows: 1

   * - order
     - condition
     - reason
   * - 1
     - an older SQ store or AMO has no address
     - 3
   * - 2
     - an older AMO is in the SQ, an AMO is in the SB, or the sequencer holds
       an AMO (``grp_amo_busy``)
     - 4
   * - 3
     - the youngest covering SQ store of a byte has no data
     - 2
   * - 4
     - some but not all bytes are covered
     - 1
   * - 5
     - a notice to the line in S0 or S1
     - 7
   * - 6
     - every byte is covered
     - 0
   * - 7
     - the tag copy was not granted in S0
     - 5
   * - 8
     - a hit, with the bank granted or not
     - 0 or 5
   * - 9
     - a miss, handed to an MSHR or refused
     - none, or 6

Load lookups in the L1
----------------------

* S0: ``fwd_l1_tag_valid`` with ``fwd_l1_tag_line`` reads the port's tag
  copy. ``l1_fwd_tag_grant`` answers in the same cycle; it is low while a
  fill writes the tag copies, and a load that is not granted replays with
  reason 5.
* S1: ``l1_fwd_hit`` and ``l1_fwd_way`` compare the tags read with the line
  and use the state bits as they are in S1 (any of S, E, M hits). In S1
  ``hsb_fwd`` may request the data: ``fwd_l1_data_valid`` with the set, way and
  half (address bit 5). ``l1_fwd_data_grant`` answers in the same cycle; a
  load that is not granted replays with reason 5.
* S2: ``l1_fwd_data`` holds the 256-bit half line.

A line sits in the bank pair chosen by ``set[1:0]``; half 0 is in bank
``2*set[1:0]`` and half 1 in bank ``2*set[1:0]+1``, at row ``{set[SET_BITS-1:2],
way}``. Bank priority in a cycle: the maintenance pipeline's access, then the
bulk writes, then the load ports (port 0 first).

``l1_notice_valid`` with ``l1_notice_line`` leaves a register in ``hsb_l1``
in the cycle after an operation invalidates or evicts a line in M1, or decides
in M1 that a fill will not allocate. ``hsb_fwd`` replays with reason 7 every
load to that line that is between its S0 and the cycle before its response
leaves its output registers. A notice in the response cycle itself does not
count, because ``hsb_snp`` registers the notice onto ``s_notice_*`` and the
core therefore sees the response first. Because the notice comes a cycle after
the change, a load that read the tags or the state in that M1 cycle is still in
S1 or S2 when the notice arrives, and a load in S3 has read the line before
the change but answers before the core sees the notice. The register keeps the
victim choice off the miss acceptance path. A load that is served by stores or replays for reasons 1 to
4 ignores ``l1_fwd_tag_grant``. This keeps the
notice rule of the interface specification and covers a fill that reuses the
way while a load is in flight.

Load misses
-----------

A load that hits no store and misses the tags asks ``hsb_mshr``:
``fwd_mshr_valid`` with the line, load id, byte offset in the line and log2
size. ``mshr_fwd_accept`` answers in the same cycle: 1 if the load was given a
new MSHR or joined the MSHR of the same line, 0 if it must replay with reason
6. A load that was accepted gets its response on the ``s_mret_*`` lanes,
either the data (reason 0) or reason 7 if the transaction ended without data.
Two ports that miss on one new line in one cycle share one MSHR.

Ordinary MSHRs serve load misses and prefetches. A prefetch is taken only
if more than a quarter of the ordinary MSHRs stay free for loads after it and
after the load misses of the same cycle. The last
MSHR (id ``MSHRS-1``) is reserved for the ordered request of the lock phase
and for the AMO, and has its own write-back buffer (the last one).

SB head item
------------

The SB presents the oldest item to the sequencer:

* ``sb_grp_valid``, ``sb_grp_kind`` (group, fence, AMO), ``sb_grp_head``
  (index of its first entry), ``sb_grp_count`` (lines, 1 for an AMO, 0 for a
  fence), ``sb_grp_epoch``. A group item is shown only once it is sealed.
* ``sb_grp_next_valid``, ``sb_grp_next_head``, ``sb_grp_next_count``: the
  following item if it is a sealed group, so prefetches can start early.
* For an AMO item: ``sb_grp_amo_op``, ``sb_grp_amo_offset`` (byte in the
  line), ``sb_grp_amo_size``, ``sb_grp_amo_operand``.
* ``sb_entry_line`` and ``sb_entry_full`` for every entry (full: all 64 byte
  mask bits set).
* ``grp_sb_merge_valid`` with an index and 512 bits: a line entry takes the
  given bytes wherever its mask is clear, and becomes full.
* An AMO entry holds no store bytes. Its mask stays zero, so the forwarding
  search never returns it, and its operation, byte offset, size and operand
  are kept apart from the line data and shown on ``sb_grp_amo_*`` while it is
  the head item (the SB holds at most one AMO). The lock-time merge fills all
  64 bytes of the AMO entry with the locked line; ``hsb_grp`` computes on the
  old value at ``sb_grp_amo_offset`` and writes the line back with only the
  AMO's own bytes replaced. A fence entry holds no bytes either.
* ``grp_sb_read_index`` (four ports) returns the entry's 512 data bits in
  ``sb_grp_read_data`` in the same cycle. Each port is a multiplexer tree
  with one level for each index bit.
* ``grp_sb_done``: the head item leaves the SB in this cycle (all its entries
  are freed at once).

Entries hold bytes in line order: byte ``k`` of a line is
``data[8*k +: 8]``. The same byte order holds on every 512-bit bus.

Maintenance pipeline
--------------------

Every operation that reads coherence state and writes it later goes through
one in-order pipeline in ``hsb_l1`` with its own tag copy. One operation
enters a cycle, chosen by priority: a snoop from ``hsb_snp`` (new or
replayed), then a fill from ``hsb_mshr`` or a step of the way walk, then a
request from ``hsb_grp``. A fill and a walk step take turns: a walk step that
lost a slot to a fill enters ahead of the next fill. A requester holds its
valid and payload until ready.

* M0: the operation is chosen; its set's tags are read.
* M1: the single decision stage. Tags are compared, and the state, lock and
  pin flops are read and written in this cycle, so consecutive operations see
  each other's updates in order. A fill writes its tag into every tag copy in
  M1. Because a fill takes two issue slots (below), M0 is empty while the fill
  is in M1, so the pipeline's own tag copy is never read and written in one
  cycle and the next operation reads the new tag. Notices are decided here and
  leave from a register in the next cycle.
* M2: the operation's one data access (a read of both banks of the line's
  pair, or a write of both).
* M3: read data leaves on ``l1_rdata`` with a destination and a tag.

A fill may both read a dirty victim and write the new line, so it takes two
data cycles (M2 read of the victim, M3 write of the new line, in that way's
row). Every fill therefore takes two issue slots: no operation enters M0 in the
cycle after a fill, so the fill's second access never collides with the next
operation's. No operation waits inside the pipeline: a
requester reserves what its operation needs (a write-back buffer for a walk
step on a dirty line, the reserved MSHR and its buffer for an ordered request)
before it asks. An ordinary fill never waits for a buffer. It carries one
(``mshr_l1_fill_wb_valid`` with ``mshr_l1_fill_wb_index``) when one was free
and no walk claimed the buffers as it issued, and without one it may only
evict a clean line (see replacement below).

Results:

* Snoops: ``l1_snp_res_*`` is valid in M2 with the action (respond, respond
  with data, NACK, park), the final state, whether it was a replay, and the
  snoop's id, opcode, line and park slot. Data for a response with data comes
  on ``l1_rdata`` with destination snoop and tag = snoop id, or, if the line
  was in a write-back buffer, through ``l1_mshr_wb_take_*`` (M1), after which
  ``hsb_mshr`` sends the buffer's data as snoop data and cancels the
  write-back. ``mshr_wb_valid`` shows only the buffers whose data no snoop
  has taken, so a later snoop to that line misses and is answered SnpResp I.
  A victim that M2 or M3 still carries is matched for one cycle only, before
  any snoop can have taken it.
* Fills: ``l1_mshr_fill_done_*`` is valid in M2: the MSHR id, whether it
  allocated, and whether a dirty victim went to the fill's write-back buffer
  (with its line). The victim data comes on ``l1_rdata`` with destination
  victim and tag = write-back buffer index. A fill that does not allocate
  raises a notice. A fill of the reserved MSHR with ``mshr_l1_fill_lock``
  installs the line in E with its lock set, and is also reported to
  ``hsb_grp`` as ``HSB_GRES_INSTALLED`` with the slot it carried; its merge
  data (the fill data, or for a dataless grant the L1 copy read in M2) comes on
  ``l1_rdata`` with destination merge and tag = slot. A locked fill that
  also evicts a dirty line sends the victim data in M3 and the merge data in
  the cycle after, which the fill's second issue slot keeps free. A locked
  fill that finds no way reports ``HSB_GRES_FAIL_I``. The pass bit of an
  install result has no meaning.
* Requests from ``hsb_grp``: ``l1_grp_res_*`` is valid in M2 with the code,
  slot, way and pass bit. A probe reports owned (E or M) or not owned. A lock
  reports locked (the line was E or M and is now locked), failed in S (the way
  is now pinned), failed in I, or squashed. With ``grp_l1_need_data`` a
  successful lock reads the line and sends it on ``l1_rdata`` with destination
  merge and tag = slot; data from a failed lock is never sent.

Lock squash: when a lock fails, every later lock with the same
``grp_l1_pass`` value is squashed until a lock with the other value arrives.
``hsb_grp`` flips the pass bit for the locks that it issues after a failure.
No lock of a higher rank is set before the lower one is held.

Bulk write and unlock: ``grp_l1_bw_*`` offers up to four full lines with set
and way; ``l1_grp_bw_grant`` grants each in the same cycle, given the bank
pairs left free by the maintenance pipeline (two offers to one pair: the lower
port wins). A granted line is written and its state becomes M. A
``grp_l1_unlock`` pulse clears every lock bit and every pin bit at once. A
lock or pin set in the unlock cycle belongs to the next lock phase and stays.

Replacement chooses among the ways of ``cfg_fill_enable`` that are neither
locked nor pinned, and, for a fill that carries no write-back buffer, not
dirty. Invalid ways are taken first, and otherwise a tree pseudo-LRU of
``L1_WAYS - 1`` bits per set chooses, turning away from a subtree with no
candidate. The tree is updated by fills that allocate and by probes and locks
that hit, not by snoops or loads. A fill that finds no such way
completes without allocating and raises a notice. Its loads have already been
answered.

A ReadUniquePrefetch fill (``mshr_l1_fill_prefetch``) also leaves every valid
way that holds a line of the head group, so the sequencer's own prefetches
never evict a line that the head group holds or waits to lock. ``hsb_l1_guard``
finds those ways in M1, beside the tag match: it compares the set of every
valid slot of ``grp_l1_head_*`` with the fill's set and the low eight tag bits
of that slot with the tag of every way. Only eight bits are compared to keep
the check short. A false match only narrows the choice of the prefetch, which
at worst completes without allocating. Locked and pinned head lines are
already skipped by the lock and pin bits.

A fill can find its line already present. A ReadUniquePrefetch can leave for
a line held in S, and an ordered ReadUnique for a line that another fill of
the block installed after the failed lock. A data grant that finds its line
clean and unlocked writes the grant data in place, and the line takes the
granted state (E for a locked install). The fill counts as allocated and
raises no notice.

A data grant never finds its line dirty or locked, because no line is locked or
written while the block has a request for data open on it. Should one do so,
the copy, its data and its state stay, the grant data is dropped, and
``l1_err`` sets the sticky error bit in the next cycle. A locked install then
reads the copy as its merge data, as for a dataless grant. The L1 checker
asserts that the case never arises (``a_grant_not_kept``).

Way walk
--------

The walk of way ``cfg_walk_way`` starts when ``cfg_walk_valid`` rises, in the
cycle after the write, and overlaps the drain of the old epoch. It keeps a
pending bit and a revisit bit per set. All pending bits are set at the start,
and ``l1_walk_walked`` is high once none is left. From its second cycle on,
every pending set whose line in the walked way is invalid is dropped at once,
but only while the way is out of ``cfg_fill_enable``. A fill chooses its way
in M1 and its state shows from the next cycle, so a line installed under the
old mask is never dropped unseen.

A pending set whose line in the walked way is locked or pinned, or which holds
a line of the head or next group, is passed over: its pending bit clears and
its revisit bit is set, without a pipeline slot. The group sets come from a
register that decodes the set of every valid slot of ``grp_l1_head_*`` and
``grp_l1_next_*``. It lags the sequencer by a cycle, which can only cost a
group line a later fetch. The group test applies only while
``cfg_old_epoch`` is high. Every other pending set is walked by one step
through the maintenance pipeline, lowest set first, and its bit clears as the
step enters. Revisit bits become steps, by the same rules, once
``cfg_old_epoch`` has fallen.

A step for a dirty line enters only while the walk holds a write-back buffer.
The walk takes one free buffer at a time from its share, the lowest
``WB_BUFFERS - 3`` buffers (``l1_mshr_walk_take`` with
``mshr_l1_walk_spare_index``, the highest free buffer of the share), and only
while it can step on a dirty line (one in a pending set, or in a revisit set
after the drain, and not passed over). ``l1_mshr_walk_claim`` is high while
the walk holds no buffer and could step on a dirty line in the last cycle. It
comes from registers, and a take waits for it. While it is high an ordinary
fill may take any free ordinary buffer except the one that the walk picks, so
the two never take the same buffer, the last two ordinary buffers stay with
fills, and buffers of the walk share that the walk does not need serve the
drain.

In M1 the step reads the line's state, lock and pin again, because a snoop or
a lock may have changed them since M0. An invalid line is left alone. A
locked or pinned line is left alone and ``walk_revisit_*`` sets its revisit
bit. A clean line is invalidated. A dirty line is invalidated and read in M2,
and its data leaves on ``l1_rdata`` in M3 with destination victim and the
buffer index as tag. Every line that the step invalidates raises a notice.

``l1_mshr_walk_res_*`` is valid in M2 for a step that held a buffer: the
buffer index, whether it now holds a victim, and the line. A held buffer that
no step needed is released on the same signals while no step is in the
pipeline. A snoop in M1 behind a step in M2 matches the step's line and is
answered from that buffer, and the buffer accepts the take in the cycle in
which it receives the line. ``l1_walk_done`` rises once no set is pending or
marked for a revisit, ``cfg_old_epoch`` is low, no step is in the pipeline and
no buffer is held.

Fills skip the walked way from the cycle after the write, because it is out of
``cfg_fill_enable``. The one exception is an ordered fill (``mshr_l1_fill_lock``)
while ``cfg_old_epoch`` is high, when every way of ``cfg_fill_enable`` in its
set is locked or pinned: such a fill may then choose the walked way. New-epoch
groups start no lock phase during a change, so an ordered fill in that window
always belongs to an old-epoch group. A pinned fill whose pinned way is the
walked way and whose copy is gone chooses a victim instead, unless the
exception holds. Any fill that allocates in the walked way sets the revisit
bit of its set.

The checker of ``hsb_l1`` asserts that a walk step never evicts a locked or
pinned line, that a fill takes the walked way only under the exception, that
no set is walked again before the drain, that every dirty step carries a
buffer, that the way holds no valid line when ``l1_walk_done`` is high, and
that no way outside ``cfg_way_enable`` holds a valid line while no change is
busy. Cover points record the exception fill, a pass-over and a revisit.

Snoop handling
--------------

``hsb_snp`` accepts snoops by the rule in the next section, queues them, and
sends them into the pipeline. Queued snoops go first, and a replay is issued
only into an empty input queue. On park it stores the snoop in a free slot
(``GROUP_LINES`` slots). On ``grp_l1_unlock`` every parked snoop becomes ready
to replay; a replay goes in with ``snp_l1_replay`` and its slot, and its slot
is freed on its result. ``snp_park_empty`` is high when no slot is used and no
replay is pending; ``hsb_grp`` starts a lock phase or an AMO only then.
``hsb_snp`` owns ``m_srsp``. Snoop responses go first, and a CompAck from
``hsb_mshr`` (``mshr_snp_ack_*``) goes when no response is queued. A waiting
CompAck may also go ahead of queued responses, but at most once in 16
counted cycles (defined below). Without that turn a response queue held up by
``m_srsp_ready`` never empties under a snoop storm, the CompAck waits, and
meanwhile the home keeps the line serialized and the MSHR stays busy, which
can stretch the drain of a change. A response or CompAck
that is offered stays on the channel until it is taken.
``hsb_snp`` also registers the notices onto ``s_notice_*``.

Snoop acceptance and outbound order
-----------------------------------

``hsb_snp`` charges every snoop that it lets into the pipeline: a new snoop
when it is accepted, and a parked snoop in the first cycle that its replay is
offered to the pipeline. A charged snoop is taken to owe a response and two
data beats until its result in M2 shows that it sends no data. Each channel
has its own horizon, a bound on the cycles in which everything owed on it
leaves. The data horizon counts every cycle except those in which ``m_wdat``
refuses a transfer while a beat is owed, and the response horizon every cycle
except those in which ``m_srsp`` refuses one while a response is owed. A
snoop that still waits on a channel counts no more cycles there than that
channel's horizon, because each cycle that the interface specification leaves
out of its answer time is also left out of the horizon. Both horizons are
cleared when nothing is owed on their channel.

Latencies
~~~~~~~~~

The rule rests on these latencies, counted from the acceptance cycle. A fill
in M1 holds M0 for one cycle, which gives the second figure.

.. list-table::
   :header-rows: 1

   * - step
     - cycles after acceptance
   * - snoop enters M0
     - 1 or 2
   * - result in M2, response queued
     - 3 or 4
   * - response offered on ``m_srsp``
     - 4 or 5
   * - line in the outbound queue (M3, or M1 when a write-back buffer
       supplies it)
     - 4 or 5 at the latest
   * - line loaded into the output stage
     - 5 or 6
   * - last beat offered on ``m_wdat``
     - 7 or 8

A snoop with nothing ahead of it is therefore answered in at most 8 cycles,
and a response without data in at most 5.

Acceptance rule
~~~~~~~~~~~~~~~

``m_snp_ready`` is high when all of these hold:

* fewer than three snoops were accepted in the previous three cycles;
* ``mshr_snp_obq_high`` is low and the input queue has room;
* no parked snoop is waiting to replay;
* ``H + c <= 12``, where ``H`` is the data horizon below and the line cost
  ``c`` is 4 while a write-back is in flight (``mshr_snp_wb_busy``: a
  write-back buffer is active or a write-back beat sits in the output stage)
  and 2 otherwise;
* ``max(rsp_horizon_reg, 4) + 1 + 2 <= 12``, the 2 being the CompAcks that
  may pass a queued response;
* if a charged snoop has no result yet, the last charge left room for two
  more beats (its ``H + c`` was at most 10).

A replay has no answer limit of its own, and its line queues behind every
line charged before it, so it only needs room. It is offered into an empty
input queue when ``mshr_snp_obq_high`` is low, at most 10 beats and fewer
than 8 responses are owed, fewer than 8 snoops are without a result and the
pass check below holds. New snoops must also meet these conditions.
Every check reads registers and ``mshr_snp_wb_busy`` only, so ``m_snp_ready``
never depends on ``m_srsp_ready`` or ``m_wdat_ready``.

The data horizon is ``H = max(resolved_horizon_reg, 6) + pending_cost_reg``.
``pending_cost_reg`` sums the line costs of the charged snoops without a
result, whose lines arrive at most 5 cycles after their charge plus one cycle
for each snoop queued ahead, which the sum already covers. When a result
shows data, that snoop's cost moves from ``pending_cost_reg`` to
``resolved_horizon_reg``, which becomes ``max(r, 2) + c`` because the line is
queued within a cycle of the result. A result without data only takes its
cost off ``pending_cost_reg``, so a clean snoop gives back all of its charge.
Neither step raises ``H``. On a charge ``rsp_horizon_reg`` becomes
``max(r, 4) + 1``. Here ``r`` is the register after this cycle's decrement.

The bound holds because the outbound queue is work conserving. From the cycle
after a line enters the queue, the output stage sends one beat in every
counted cycle until that line has left. The last owed beat therefore leaves
within the largest, over the owed lines, of the line's arrival plus one, plus
the beats of that line and of every line that arrives after it, plus the
write-back beats that may pass them. Taking each arrival at its latest
(acceptance plus 5) gives the recurrence above, and the new snoop's own term
is ``6 + c``. The bound never assumes that earlier lines leave before a later
one arrives. A queue that idles while the snoops ahead are still in the
pipeline, and then receives their lines in a burst, is covered by the term
of the first line of the burst.

A line that a write-back buffer supplies enters the queue in M1, while the
snoop issued just before it is in M2, so it can pass that snoop's line. The
earlier snoop then leaves at most two beats later than its own bound, which
the last condition of the rule leaves room for. Only the next snoop in the
pipeline can pass a line this way.

Data-channel arbitration
~~~~~~~~~~~~~~~~~~~~~~~~

A started line, snoop or write-back, always finishes before another begins.
Snoop lines otherwise go first, and a waiting write-back takes the turn after
each snoop line, as long as no queued snoop line has been passed by a
write-back yet. ``passed_reg`` in ``hsb_mshr_obq`` counts the queued lines
that a write-back has gone ahead of: it is loaded with the queue count in
every cycle in which a write-back beat is loaded or waits in the output
stage, and it counts down as those lines leave. At most two write-back beats
therefore go ahead of any snoop line, which is what a line cost of 4 keeps
room for. Under a snoop storm the walk still gets one line for every snoop
line, or for every group of snoop lines queued together.

A snoop charged with a line cost of 2 has no write-back in flight that could
pass it.
``hsb_snp`` then raises ``snp_mshr_wb_hold`` for 12 cycles of the data
horizon, or until
no beat is owed, and no new write-back starts meanwhile. A write-back needs
its request and the home's go-ahead before it can send, and while any
write-back buffer is active every charge costs 4, so a write-back waits at
most 12 cycles of the data horizon for the hold.

Responses and CompAcks
~~~~~~~~~~~~~~~~~~~~~~

Responses leave in pipeline order, one in every counted cycle that
``m_srsp`` is free of a CompAck. The CompAck gap counts only the cycles of the
response horizon, so besides one CompAck that was offered and refused before a response was
queued behind it, at most one CompAck passes a response within its 12
cycles.

Grants never wait for the response channel. ``m_rsp_ready`` and
``m_rdat_ready`` are tied high, a fill enters the maintenance pipeline
without looking at ``m_srsp``, and each MSHR keeps its own CompAck until
``hsb_snp`` sends it. Up to ``MSHRS`` CompAcks (16 in the large build, 8 in
the small) can therefore wait while ``m_srsp`` is stalled, and no grant or
fill waits on them. Only new requests wait, for an MSHR to free.

Replays after an unlock
~~~~~~~~~~~~~~~~~~~~~~~

``m_snp_ready`` is low while any parked snoop waits to replay, so replays of
the parking buffer always go ahead of new snoops and the buffer empties under
any snoop traffic. With the outbound channels ready, every cycle is counted.
A replay is charged like a new snoop and has its result two cycles after its
charge, a cycle sooner than a snoop accepted at the port. Over a long run the
replays go at the rate of the data channel, one every two cycles, or one
every four when a write-back line follows every snoop line.

The longest wait of a new snoop follows from the arithmetic of the rule.
Take an unlock in cycle U that releases every slot, each parked snoop owing
data, with one beat a cycle, no fill holding M0 and no write-back in flight:

* The first replay waits for the input queue to empty and for the pass check
  of the snoops accepted before it. New snoops can still be accepted in U,
  because the slots become ready in U+1. When three are accepted in U-2 to
  U, the last with a bound of 12, they have their results by U+3, so the
  first replay is charged in U+4.
* Up to three replays are charged back to back, the third with a bound of
  12, and the pass check then holds the next one until all three have their
  results. A group of three thus starts every five cycles, which is six beats
  in five cycles against one beat a cycle that leaves. The owed beats and
  ``resolved_horizon_reg`` grow, and once ``resolved_horizon_reg`` stays
  above 6 the second replay of a group has a bound above 10, so only two
  replays go in every four cycles.
* After the last replay, a new snoop is accepted in the next cycle if that
  replay was charged with a bound of 10 or less. Otherwise the pass check
  holds it two cycles more, until the replays still without a result have
  one.

The wait is longest when those three snoops owe data, because their six
beats lead the data channel. The 16 replays of the large build are then
charged in U+4 to U+6, U+9 to U+11, and in pairs every four cycles from
U+14 to U+31. The last is the second of a pair, charged with a bound of 11,
so a snoop that reaches the port in U+1 is accepted in U+34, after waiting
33 cycles. The eight replays of the small build go in U+4 to U+6, U+9 to
U+11, U+14 and U+15, and the snoop waits 17 cycles. When the snoops before
the unlock owe no data and the last of them is accepted in U-1, the large
build charges its replays in three groups of three from U+3, three pairs,
and the last alone in U+30 with a bound of 10, so a snoop that reaches the
port in U waits 31 cycles (15 in the small build). With a write-back in
flight the interface specification gives 62 cycles in the large build and
30 in the small.

Worked case
~~~~~~~~~~~

Dirty snoops are offered at cycles 0, 1, 2, 4, 5, 6, 8, 9 and 10, the
outbound channels are ready, no fill holds M0 and no write-back is in flight
(line cost 2). The rule accepts them as below. Snoops that are not accepted
wait at the port.

.. list-table::
   :header-rows: 1

   * - offered
     - accepted
     - charged bound
     - last beat
     - answer
   * - 0
     - 0
     - 8
     - 7
     - 7
   * - 1
     - 1
     - 10
     - 9
     - 8
   * - 2
     - 2
     - 12
     - 11
     - 9
   * - 4
     - 6
     - 8
     - 13
     - 7
   * - 5
     - 7
     - 10
     - 15
     - 8
   * - 6
     - 8
     - 12
     - 17
     - 9
   * - 8
     - 12
     - 8
     - 19
     - 7
   * - 9
     - 13
     - 10
     - 21
     - 8
   * - 10
     - 14
     - 12
     - 23
     - 9

The snoop offered at 4 is held at cycles 4 and 5 because the one accepted at
2 has no result yet and its bound of 12 leaves no room for a line that could
pass it. With a write-back in flight (line cost 4) the same snoops are
accepted at cycles 0, 4, 8 and so on, one every 4 cycles, each with a bound
of 10.

Acceptance rate
~~~~~~~~~~~~~~~

With the outbound channels ready, no fill holding M0 and a snoop offered in
every cycle, the rule accepts three snoops in every six cycles, whether they
owe data or not. Without a write-back in flight the three are charged with
bounds of 8, 10 and 12, as in the worked case. The third leaves no room for a
line that could pass it, so the next snoop waits until all three have their
results. A snoop accepted in cycle t has its result in t+3 and is off
``pending_reg`` in t+4, so after acceptances in t, t+1 and t+2 the next one
comes in t+6. A result without data gives back its whole charge, and three
dirty lines leave as six beats in those six cycles, so ``H`` is 6 again when
the next group starts and the pattern repeats in both cases. While a
write-back is in flight a second charge would bring ``H + c`` to 14, so each
snoop waits for the result of the one before it and one is accepted in every
four cycles, again whatever its outcome. A fill that holds M0 delays the
results and lowers both rates.

Outbound queue depth
~~~~~~~~~~~~~~~~~~~~

``H`` never exceeds 12 and every owed beat needs its own cycle of the data
horizon, so at most 12 beats, or 6 lines, are owed at once. The outbound
queue has ``OBQ_LINES`` lines, a parameter of ``hsb_mshr`` that is 6 by
default (3,072 data flops). The threshold of ``mshr_snp_obq_high`` is 8
beats. The bound checkers assert that the
queue never overflows, that ``owed_beats_reg`` never exceeds ``H``, that no
charge exceeds 12 and that no snoop line is passed by more than two
write-back beats.

.. list-table::
   :header-rows: 1

   * - register
     - module
     - contents
   * - ``resolved_horizon_reg``
     - ``hsb_snp``
     - data horizon of the snoops with data that have their result
   * - ``pending_cost_reg``
     - ``hsb_snp``
     - line costs of the charged snoops without a result
   * - ``pending_wide_reg``
     - ``hsb_snp``
     - one bit per snoop without a result, in charge order, set for a line
       cost of 4
   * - ``rsp_horizon_reg``
     - ``hsb_snp``
     - response horizon, at most 10
   * - ``owed_beats_reg``
     - ``hsb_snp``
     - two beats per charged snoop without a result, plus the beats still
       owed by snoops with data
   * - ``pending_reg``
     - ``hsb_snp``
     - charged snoops without a result
   * - ``last_cost_reg``
     - ``hsb_snp``
     - ``H + c`` of the last charge, for the pass check
   * - ``hold_reg``
     - ``hsb_snp``
     - cycles of the data horizon left in which no new write-back may start
   * - ``passed_reg``
     - ``hsb_mshr_obq``
     - queued snoop lines already passed by a write-back

MSHRs and write-back buffers
----------------------------

An MSHR holds a line, its request kind, its waiting loads (up to four), the
data beats received and, for an ordered request, the slot and pinned way.
When the grant is complete it answers every waiting load on ``s_mret_*``, one
a cycle, then issues the fill into the pipeline. An ordinary MSHR takes a free
ordinary write-back buffer for the fill if there is one (while the walk
claims, not the one that it picks), and otherwise goes without. The reserved
MSHR always uses the reserved buffer. After the fill's result it sends CompAck through
``hsb_snp``, releases an unused buffer and frees. A Nack ends the transaction
at once: the MSHR no longer counts as open on its line, answers its waiting
loads with reason 7 and then frees. Because no fill waits for a buffer, the
completion acknowledgements of two blocks can never wait on each other
through their write-back buffers.

.. list-table::
   :header-rows: 1

   * - MSHR state
     - meaning
   * - FREE
     - unused
   * - REQ
     - allocated, request not yet sent (a load miss also waits here for a
       write-back of its line to end)
   * - GRANT
     - request sent, waiting for the data beats, the dataless grant or the
       Nack
   * - RETURN
     - grant complete, answering the waiting loads
   * - FILL, FILLING
     - waiting for the maintenance pipeline, then for the fill's result
   * - ACK, ACK_OUT
     - waiting for the CompAck turn, then for ``hsb_snp`` to send it
   * - DROP
     - Nacked, answering the waiting loads with reason 7

A load joins an MSHR of its line in REQ, GRANT or RETURN (not after a
dataless grant) while it has a free waiting slot. A load whose line has an
MSHR that it cannot join replays with reason 6 rather than open a second
transaction. ``hsb_mshr_alloc`` gives a new load miss the lowest free ordinary
MSHR and a prefetch the highest.

Several requesters are chosen round-robin by ``hsb_mshr_arb``, starting after
the last grant:

.. list-table::
   :header-rows: 1

   * - choice
     - among
   * - next L2 request (one register stage before ``m_req``)
     - MSHRs in REQ with no write-back of their line pending, and write-back
       buffers holding a victim whose line has no open MSHR
   * - next fill into the maintenance pipeline
     - MSHRs in FILL
   * - next CompAck offered to ``hsb_snp``
     - MSHRs in ACK
   * - next miss return
     - MSHRs with a load to answer (lowest waiting slot first); the return
       leaves on ``s_mret_*`` two cycles after the choice
   * - next write-back data
     - buffers that have their go-ahead and their data

A write-back buffer receives a dirty victim, sends WriteBack, waits for the
go-ahead and sends the two data beats, marked cancelled if a snoop took the
data in between. Its states are FREE, RESERVED (held for a fill or a walk
step), VICTIM, WAIT_GO, SEND and DRAIN (until its last beat is taken on
``m_wdat``). A fill or walk step that evicts no dirty line returns its
RESERVED buffer to FREE with its result. A request for a line that sits in a write-back buffer is not
sent before that write-back ends. In the other direction, a victim can leave
the L1 while the MSHR that installed it still waits to send CompAck (the line
was written and then evicted, or walked, in between). Its buffer records the
MSHRs open on its line when the victim arrives and sends WriteBack only after
they have closed, which takes no more than the CompAck, so the block never has
two transactions on one line. The reserved MSHR sends an ordered request
only while the reserved write-back buffer is free, and keeps that buffer for
the fill until it has installed, so a lock phase never waits on a write-back
that waits for another hart's completion.

``hsb_mshr_obq`` holds the outbound data queue of snoop lines, from
``l1_rdata`` or from a write-back buffer, up to two a cycle. Write-back data
goes from its buffer straight to the output stage, and the two share
``m_wdat`` as described in "Snoop acceptance and outbound order". The two beats
of a line are never split. ``mshr_snp_obq_high`` is high while the queued
lines hold more than 8 beats.

Group sequencer
---------------

``hsb_grp`` works on the head item and looks one sealed group ahead. Its
states are IDLE, RUN (probes, prefetches, lock phase and merge), COMPUTE (one
cycle of an AMO), WRITE (bulk write) and FENCE (one cycle). It takes the head
item when it is idle. While it works on an item it copies the lines of the
item right after it, when that item is a sealed group (``sb_grp_next_*``),
into a second bank, and when
the head group finishes, that group moves into the head bank in the same
cycle, so the next lock phase needs no take cycle.

Every line of the head item and of the next group is probed once. A probe
that finds the line outside E and M marks it for a prefetch, and the
sequencer offers one marked line a cycle to ``hsb_mshr`` on
``grp_mshr_pf_*``, head lines first. A line whose prefetch was taken is
pending until ``hsb_mshr`` reports the end of that prefetch. Probes fill the pipeline cycles in which no lock may issue, head lines before
next-group lines, so they never delay a lock. A probe result returns two
cycles after the pipeline takes the probe, and that fixed distance tells head
and next-group results apart.

``hsb_mshr`` holds ``mshr_grp_pf_ready`` low for a line that already has a
transaction or a write-back of the block, and while taking the prefetch would
break the share of the MSHRs kept for loads (see `Load misses`_). A refused
line stays marked and is set aside until every other marked line of both
banks has been offered, so one busy line never holds up the rest and the
offer is made in every cycle in which a line is marked. The valid can
therefore drop, or name another line, without a transfer. A head line that
keeps being refused delays its own lock, and every lock after it, until it is
taken.

Every prefetch that ``hsb_mshr`` takes ends with exactly one of the two
indications below, each valid for one cycle. Both can come in the same cycle
for different lines.

.. list-table::
   :header-rows: 1

   * - signals
     - meaning
   * - ``mshr_grp_pf_fill_valid``, ``mshr_grp_pf_fill_line``
     - the data grant of the prefetch enters the maintenance pipeline in this
       cycle (the fill handshake on ``mshr_l1_fill_*``), and the line arrives
       in E
   * - ``mshr_grp_pf_nack_valid``, ``mshr_grp_pf_nack_line``
     - the prefetch was Nacked in this cycle and ended without data

The sequencer acts on an end one cycle later, when every probe that entered
the pipeline before the fill has reported. The end clears the pending and
marked state of its line in both banks, and the line is not offered in that
cycle, because the MSHR of a Nacked prefetch is already free to take it.

A prefetch that was Nacked is not sent again. The one exception is a
failed lock: the item's lines that are neither locked nor pending are then
probed again and prefetched if they are still not owned.

A lock phase starts when the parking buffer is empty (``snp_park_empty``) and
the item is not held. It does not wait for the prefetches of the item. An item
is held while ``cfg_lock_hold`` is high and ``sb_grp_epoch`` equals
``cfg_epoch``. Its probes and prefetches go on. The hold is checked again on
the request itself, so a first lock that was loaded in the cycle before the
hold rose is withdrawn and never reaches the pipeline. Once the first lock has
been taken, the phase runs to its end.

Ranks are the low ``cfg_rank_bits`` bits of each line, taken every cycle
rather than at the take, so an item held across a change of modulus locks in
the order of the new one. Locks issue one a cycle in ascending rank, and each
lock checks ownership itself. A lock whose line is pending, or marked and not
yet sent, waits for its prefetch to end, while the lines of lower rank are
already locked, so the lock phase overlaps the prefetches of its item. After a
failed lock the sequencer sends the ordered request on the reserved MSHR
(Upgrade when the lock failed in S, with the pinned way, ReadUnique
otherwise), probes the remaining lines again, and continues after the locked
install. After an item whose lock failed, the next item issues all of its
remaining probes before its first lock, so that its missing lines are
prefetched together. Merge data goes to the SB entry.

The ordered request is held until ``hsb_mshr`` takes it. A fill of its line
that enters the maintenance pipeline behind the failed lock makes the lock
result stale. Such a fill comes from another transaction of the block on the
line (a prefetch or a load miss), and it can leave the line owned, in another
way than the one the failed lock reported, or later evicted. An Upgrade could
then get a dataless grant for a line that the L1 does not hold, so from that
fill on the request is sent as ReadUnique with the same slot, which the home
always answers with data. The locked fill then installs the line in the way
where it is found, or in a free way. The fill's MSHR keeps
``mshr_grp_ord_ready`` low until the fill has been seen, and once
``hsb_mshr`` has taken the request it starts no other transaction of the block
on that line before the install, so no later fill can make the request stale.
A snoop that invalidates the line while the request waits is the ordinary
case of an Upgrade without its S copy, which the home answers with data.

A locked fill that finds no way is handled as a failed lock, with a new
ordered request (ReadUnique). The pass bit is not flipped
for it, because the pipeline leaves its squash state as the failed lock set
it, and a flipped pass would have every later lock of the item squashed.

When every line is locked and full, up to four lines a cycle are written.
``grp_l1_unlock`` and ``grp_sb_done`` are raised together in the cycle of the
last bulk-write grant. A fence item completes in the cycle after its take
with ``s_fence_done``. An AMO item locks its line with data, computes, writes
the line, unlocks, and answers on ``s_amo_resp_*`` in the cycle of its write.
The old doubleword is taken from the merge data, and ``hsb_grp_amo`` computes
the new one in COMPUTE. A 32-bit AMO works on the word at byte offset bit 2,
compares signed operations on sign-extended values, and returns the old word
zero-extended. The bulk write replaces only the AMO's doubleword of the line.

Counters and queue sizes
------------------------

.. list-table::
   :header-rows: 1

   * - counter or queue
     - module
     - size
     - behaviour
   * - event counters (CNT_COMMIT to CNT_NACK)
     - ``hsb_cfg``
     - 7 x 32 bits
     - count the event pulses and wrap
   * - SQ head, commit and tail
     - ``hsb_sq``
     - ``log2(SQ_ENTRIES)`` + 1 bits
     - index with wrap bit
   * - SB head and tail
     - ``hsb_sb``
     - ``log2(SB_ENTRIES)`` bits
     - the occupancy is kept beside them in ``log2(SB_ENTRIES)`` + 1 bits
   * - SB drain timer
     - ``hsb_sb``
     - 16 bits
     - restarts at 1 with a new open region, saturates
   * - SB open-region and batch counts
     - ``hsb_sb``
     - ``log2(GROUP_LINES + 1)`` bits
     - line entries in the open region and in the current batch
   * - epoch
     - ``hsb_cfg``, ``hsb_sb``
     - 2 bits
     - wraps, at most two epochs live
   * - snoop acceptance history
     - ``hsb_snp``
     - 3 bits
     - acceptances of the last three cycles
   * - snoop input queue
     - ``hsb_snp``
     - 4 entries
     - accepted snoops waiting for the pipeline
   * - parking buffer
     - ``hsb_snp``
     - ``GROUP_LINES`` slots
     - slot states free, parked, ready and in flight
   * - snoop response FIFO
     - ``hsb_snp``
     - 8 entries
     - responses in pipeline order
   * - outstanding snoops
     - ``hsb_snp``
     - 4 bits, at most 8
     - accepted or replayed snoops until answered or parked
   * - data and response horizons, hold
     - ``hsb_snp``
     - 6 bits each
     - see "Snoop acceptance and outbound order"
   * - owed beats
     - ``hsb_snp``
     - 5 bits, at most 12
     - beats owed by charged snoops
   * - CompAck gap
     - ``hsb_snp``
     - 4 bits
     - loaded with 15 when a CompAck passes a queued response, counts down in
       counted cycles
   * - outbound data queue
     - ``hsb_mshr_obq``
     - ``OBQ_LINES`` lines (6)
     - snoop lines, two beats each
   * - waiting loads
     - ``hsb_mshr_entries``
     - 4 per MSHR
     - answered one a cycle over all MSHRs
   * - way walk
     - ``hsb_l1_walk``
     - one pending and one revisit bit per set
     - sets still to walk and sets to visit again after the drain
   * - pseudo-LRU
     - ``hsb_l1_repl``
     - ``L1_WAYS - 1`` bits per set
     - reset to zero
