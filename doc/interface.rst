Haifa-SB interface specification
================================

Haifa-SB holds the store queue (SQ), the coalescing store buffer (SB) and the
L1 data cache of one RISC-V hart with Ztso. It is placed between the core
pipeline and the hart's private L2. Committed stores that meet on a cache line
are merged into one SB entry, and the merge ties every SB entry between them
into an atomic write group. A group's lines are locked in the L1 in ascending
rank, written, and unlocked in one cycle, so another hart observes all of a
group's stores or none of them. The scheme follows the slides "Non-Speculative
Store Coalescing in Total Store Order" (sections "Forming atomic write groups",
"Lexicographical order" and "System-wide sub-address lex order").

This document specifies what is seen at the ports and registers of ``hsb_top``.
It is the reference for the testbench, the reference model and the firmware.

Parameters and builds
---------------------

.. list-table::
   :header-rows: 1

   * - parameter
     - large
     - small
     - meaning
   * - ``SQ_ENTRIES``
     - 64
     - 32
     - store-queue entries
   * - ``SB_ENTRIES``
     - 32
     - 16
     - store-buffer entries, one 64-byte line each
   * - ``LOAD_PORTS``
     - 2
     - 1
     - load ports
   * - ``COMMIT_WIDTH``
     - 2
     - 1
     - allocations, execution writes, commits and SQ-to-SB transfers a cycle
   * - ``L1_SETS``
     - 128
     - 64
     - L1 sets (64 KB and 32 KB with 8 ways)
   * - ``L1_WAYS``
     - 8
     - 8
     - L1 ways
   * - ``MSHRS``
     - 16
     - 8
     - miss status holding registers, the last one reserved
   * - ``GROUP_LINES``
     - 16
     - 8
     - largest number of lines in one atomic write group
   * - ``WB_BUFFERS``
     - 8
     - 8
     - write-back buffers
   * - ``LOAD_ID_BITS``
     - 8
     - 8
     - width of the core's load tag
   * - ``SNOOP_ID_BITS``
     - 8
     - 8
     - width of the home node's snoop tag
   * - ``TXN_ID_BITS``
     - 6
     - 6
     - width of a transaction id on the L2 channels

The physical address is 48 bits and a line is 64 bytes, so a line address is
42 bits. The largest rank modulus is ``L1_SETS * L1_WAYS`` (1024 and 512).
Only the two builds are verified, and the RTL relies on these relations
between the parameters:

* ``GROUP_LINES`` is smaller than ``SB_ENTRIES``, ``SNOOP_ID_BITS`` is at most
  8, and both ``TXN_ID_BITS`` and ``SNOOP_ID_BITS`` can hold
  ``MSHRS+WB_BUFFERS-1``, or the RTL does not elaborate. ``SNOOP_ID_BITS``
  must hold it because a write-back's transaction id is sent on
  ``m_wdat_id``.
* ``SQ_ENTRIES``, ``SB_ENTRIES``, ``L1_SETS``, ``L1_WAYS``, ``MSHRS`` and
  ``WB_BUFFERS`` are powers of two, ``MSHRS`` is a multiple of
  ``WB_BUFFERS``, and ``LOAD_PORTS`` and ``COMMIT_WIDTH`` are 1 or 2.

Below, ``W`` stands for ``COMMIT_WIDTH``, ``P`` for ``LOAD_PORTS`` and
``Q`` for ``$clog2(SQ_ENTRIES)+1``, the width of an SQ index with its wrap
bit. A vector port carries lane ``i`` in bits ``[i*n +: n]``.

Every access is naturally aligned and 1, 2, 4 or 8 bytes long, to cacheable
coherent memory. Sizes are encoded as log2 of the byte count. Store and load
data are right-aligned: the value occupies bits ``[8*bytes-1:0]``, the
upper store data bits are ignored, the upper load data bits are zero, and no
sign extension is done.

Clock and reset
---------------

The block has one clock ``clk`` and one synchronous, active-high reset
``rst``. Reset clears every control structure in one cycle, including the tag
valid, state, lock and pin bits, the SQ, the SB, the MSHRs, the write-back
buffers and the parking buffer. While ``rst`` is high every ready output
(``s_alloc_ready``, ``s_load_ready``, ``m_rsp_ready``, ``m_rdat_ready``,
``m_snp_ready``, ``s_apb_pready``) is low and every valid output is low. Every
port accepts a transfer in the first cycle after ``rst`` falls.

A reset loses the block's dirty lines and its stores that were committed but
not yet written. Because of that the L2 side must, when it sees the block
reset, close the block's outstanding transactions itself:

* It answers every snoop that it sent to the block and that has no response
  as if the block had answered ``SnpResp`` with final state I.
* It completes a snoop whose ``SnpRespData`` was taken but not both of its
  data beats as if the block had answered ``SnpResp`` with final state I.
  The beat that was already taken, if any, is discarded.
* It ends the block's requests without sending anything more for them, and
  completes a write-back that had its go-ahead but not its last data beat as
  if both beats had come with ``m_wdat_cancel`` high.
* After the reset it delivers no response or data beat that belongs to a
  pre-reset transaction.

Each lost byte, including the bytes of a snoop or write-back completed in
this way, is then unknown until a later store writes it. The block leaves
reset in narrow mode (see `Registers`_).

Core-side ports
---------------

Store-queue allocation
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_alloc_valid``
     - W
     - in
     - lane ``i`` allocates an entry; lane 1 only with lane 0
   * - ``s_alloc_kind``
     - 2W
     - in
     - 0 store, 1 fence, 2 AMO (3 is reserved)
   * - ``s_alloc_amo_op``
     - 4W
     - in
     - AMO operation (table below), ignored for other kinds
   * - ``s_alloc_ready``
     - 1
     - out
     - at least W entries are free
   * - ``s_alloc_index``
     - Q
     - out
     - index of the entry that lane 0 would take; lane 1 takes the next one

The core may raise ``s_alloc_valid`` only while ``s_alloc_ready`` is high.
``s_alloc_index`` advances by the number of entries allocated, and a flush
sets it to ``s_flush_index``. An index carries a wrap bit as its most
significant bit, so two indices compare in age even after the entries between
them are reused.

.. list-table:: AMO operations
   :header-rows: 1

   * - code
     - operation
   * - 0
     - swap
   * - 1
     - add
   * - 2
     - and
   * - 3
     - or
   * - 4
     - xor
   * - 5
     - min (signed)
   * - 6
     - max (signed)
   * - 7
     - minu
   * - 8
     - maxu

Codes 9 to 15 leave memory unchanged and return the old value.

Execution writes
~~~~~~~~~~~~~~~~

Address and data arrive separately and in any order, up to W of each a
cycle.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_sta_valid``
     - W
     - in
     - store or AMO address for the entry at ``s_sta_index``
   * - ``s_sta_index``
     - QW
     - in
     - SQ index of the entry
   * - ``s_sta_addr``
     - 48W
     - in
     - byte address
   * - ``s_sta_size``
     - 2W
     - in
     - log2 size (AMOs: 2 or 3)
   * - ``s_std_valid``
     - W
     - in
     - store data or AMO operand for the entry at ``s_std_index``
   * - ``s_std_index``
     - QW
     - in
     - SQ index of the entry
   * - ``s_std_data``
     - 64W
     - in
     - right-aligned data

A fence needs no execution write. Each allocated store or AMO gets exactly
one address write and one data write before it is committed.

Commit and flush
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_commit_valid``
     - W
     - in
     - commits the oldest uncommitted entries, one per lane; lane 1 only with
       lane 0
   * - ``s_flush_valid``
     - 1
     - in
     - frees the entry at ``s_flush_index`` and every younger entry
   * - ``s_flush_index``
     - Q
     - in
     - SQ index of the oldest entry to free

A store or a fence is committed when it retires. An AMO is committed when it
is the oldest unretired instruction and may perform; the core retires it only
after ``s_amo_resp_valid``. The core commits at most one AMO before its
response.

A flush names only uncommitted entries. Commits in the same cycle apply to
older entries and are applied first. An allocation in the same cycle as a
flush is younger than the flushed entry and is freed with it. An execution
write in the cycle of the flush that frees its entry is allowed and ignored.

Fence and AMO completion
~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_fence_done``
     - 1
     - out
     - a committed fence has completed
   * - ``s_amo_resp_valid``
     - 1
     - out
     - a committed AMO has written memory
   * - ``s_amo_resp_data``
     - 64
     - out
     - the AMO's old memory value, right-aligned

``s_fence_done`` pulses once per committed fence, in commit order, when every
store committed before that fence is globally visible. ``s_amo_resp_valid``
pulses once per committed AMO, in the cycle in which the AMO's line is
unlocked, so the AMO's write and every store committed before it are
globally visible at the response. A 32-bit AMO works on the aligned word and computes in 32 bits; its
response is the old 32-bit value, zero-extended.

Load ports
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_load_valid``
     - P
     - in
     - a load is offered on the port
   * - ``s_load_ready``
     - P
     - out
     - high in every cycle outside reset
   * - ``s_load_id``
     - P x ``LOAD_ID_BITS``
     - in
     - the core's tag, returned with the response
   * - ``s_load_addr``
     - 48P
     - in
     - byte address
   * - ``s_load_size``
     - 2P
     - in
     - log2 size
   * - ``s_load_sq_bound``
     - QP
     - in
     - SQ index of the oldest store-queue entry younger than the load
   * - ``s_load_resp_valid``
     - P
     - out
     - response of a load accepted on this port
   * - ``s_load_resp_id``
     - P x ``LOAD_ID_BITS``
     - out
     - tag of the load
   * - ``s_load_resp_reason``
     - 3P
     - out
     - 0 data valid, otherwise a replay reason
   * - ``s_load_resp_data``
     - 64P
     - out
     - right-aligned load data, zero with a replay reason
   * - ``s_mret_valid``
     - 1
     - out
     - response of a load that waited on a miss, one a cycle
   * - ``s_mret_id``
     - ``LOAD_ID_BITS``
     - out
     - tag of the load
   * - ``s_mret_reason``
     - 3
     - out
     - 0 data valid or 7 (retry)
   * - ``s_mret_data``
     - 64
     - out
     - right-aligned load data, zero with reason 7

Every accepted load gets exactly one response. It comes on its port's response
lanes exactly three cycles after the load was accepted, unless the load missed
and an MSHR took it, in which case it comes later on the miss-return lanes. A
response with reason 0 carries the value; any other reason asks the core to
issue the load again later. Responses have no backpressure. The core must not
reuse a load tag before its response, and a flush does not cancel loads inside
the block (the core ignores the responses of loads that it has flushed).

.. list-table:: Load replay reasons
   :header-rows: 1

   * - code
     - name
     - cause
   * - 1
     - partial
     - the SQ and SB entries that the load value rule searches cover some but
       not all of its bytes
   * - 2
     - data pending
     - the youngest older store that covers a byte has no data yet
   * - 3
     - address unknown
     - an older SQ store or AMO has no address yet
   * - 4
     - AMO pending
     - an AMO older than the load has not written memory yet
   * - 5
     - bank
     - the load lost its tag lookup to a fill, or its data bank to a
       maintenance access, a bulk write or load port 0
   * - 6
     - no MSHR
     - the load missed and no MSHR could take it
   * - 7
     - retry
     - a notice for its line is on ``s_notice`` one or two cycles after the
       load is accepted, or three cycles after it when the load would
       otherwise complete with data, or the miss transaction ended without
       data

When several reasons apply, the first of 3, 4, 2, 1, 7, 5 and 6 in that order
is reported.

Load value rule
~~~~~~~~~~~~~~~

For every byte of a load, the youngest store older than the load that writes
the byte supplies it. The search covers the SQ entries older than the load
(those between the SQ head and ``s_load_sq_bound``), then the SB entries,
youngest first. If every byte is covered, the load completes from the stores.
If no byte is covered, the load reads the L1 or misses. A load replays with
reason 1 on partial cover. When SB entries supply some of its bytes, the block
then seals the open region of the SB, so that the replay eventually reads
whole data. A committed store is visible to this search in the SQ, the SB or
the L1 in every cycle.

The SQ and SB are searched as they stand at the start of the cycle in which
the load is accepted, with the allocations of that cycle, and an AMO counts as
not yet written for a load accepted in or before the cycle of its response.
Once a group's lock on a line has been taken, the line's SB entry holds the
whole line and covers every byte of it, up to the cycle in which the group's
lines are unlocked. No entry of a written group is searched after that cycle.
A load that queued stores cover in part therefore completes with data when
the rest of its bytes lie in such an entry.

A load also replays with reason 3 while any store or AMO older than it in the
SQ has no address, and with reason 4 while any AMO older than it has not
written memory. The block therefore never returns a value that an older store
of the same hart could still change.

Load-queue notices
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_notice_valid``
     - 1
     - out
     - a notice, one a cycle, without backpressure
   * - ``s_notice_line``
     - 42
     - out
     - line address of the notice

A notice is sent for every invalidation of an L1 line by a SnpUnique, a
SnpUniquePrefetch or the way walk, for every eviction, clean or dirty, and for
every fill that completes without allocating, with or without waiting loads.
The load queue uses the notices to squash loads that completed early under
load-load speculation.

The block guarantees that a load that read the line before a notice either
has its response delivered before that notice or is replayed with reason 7.
A miss fill that returns data without allocating delivers all of its load
responses before its notice.

A fill enters the maintenance pipeline only after the last beat of its grant,
so its notices follow that beat by 6 cycles or more, later when it first
returns data to waiting loads or waits for the pipeline. These are the notice
of the line that the fill evicts, which concerns the copy held before the
fill, and the notice of a fill that completes without allocating.

Ordering at the core side
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - load and older store to one byte
     - the store's value (value rule above), or a replay
   * - load and younger store to one byte
     - never the younger store's value
   * - two stores to one line in one cycle
     - applied in lane order; the second may merge into the entry the first
       created, and the order of the two is kept either way
   * - flush and commit in one cycle
     - the commits apply to older entries first, then the flush
   * - load and an AMO older than it
     - replay with reason 4 until the AMO has written
   * - loads on the two ports to one line
     - independent; both may be served in one cycle, or either may replay

Atomic write groups
~~~~~~~~~~~~~~~~~~~

Stores become globally visible in commit order, or in atomic groups whose
stores become visible together. Other harts can therefore observe only a
TSO-legal order: no hart sees a younger store of this hart without every older
one. In group mode, a committed store whose line is already held by an unsealed
SB entry merges into it, and every SB entry between the two joins one group.
A group never holds two lines of the same rank (line address modulo the rank
modulus M of its epoch) and never more than ``GROUP_LINES`` lines. In modes 0
and 1, as in narrow mode, every group is one SB entry. Sealing and
batching decide group boundaries and are not visible at the ports except
through the event counters.

L2-side channels
----------------

Every channel is a valid/ready handshake: a transfer happens in a cycle where
both are high, and a raised valid with its payload stays until the transfer.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``m_req_valid``
     - 1
     - out
     - request offered
   * - ``m_req_ready``
     - 1
     - in
     - request taken
   * - ``m_req_opcode``
     - 3
     - out
     - request opcode (table below)
   * - ``m_req_id``
     - ``TXN_ID_BITS``
     - out
     - transaction id
   * - ``m_req_line``
     - 42
     - out
     - line address
   * - ``m_rsp_valid``
     - 1
     - in
     - dataless response offered
   * - ``m_rsp_ready``
     - 1
     - out
     - high in every cycle outside reset
   * - ``m_rsp_opcode``
     - 2
     - in
     - response opcode (table below)
   * - ``m_rsp_id``
     - ``TXN_ID_BITS``
     - in
     - transaction id
   * - ``m_rdat_valid``
     - 1
     - in
     - data grant beat offered
   * - ``m_rdat_ready``
     - 1
     - out
     - high in every cycle outside reset
   * - ``m_rdat_id``
     - ``TXN_ID_BITS``
     - in
     - transaction id
   * - ``m_rdat_state``
     - 1
     - in
     - granted state, 0 S, 1 E, read on the second beat
   * - ``m_rdat_last``
     - 1
     - in
     - second beat of the line
   * - ``m_rdat_data``
     - 256
     - in
     - beat data
   * - ``m_snp_valid``
     - 1
     - in
     - snoop offered
   * - ``m_snp_ready``
     - 1
     - out
     - snoop taken (acceptance rule below)
   * - ``m_snp_opcode``
     - 2
     - in
     - snoop opcode (table below)
   * - ``m_snp_id``
     - ``SNOOP_ID_BITS``
     - in
     - snoop id
   * - ``m_snp_line``
     - 42
     - in
     - line address
   * - ``m_srsp_valid``
     - 1
     - out
     - snoop response or CompAck offered
   * - ``m_srsp_ready``
     - 1
     - in
     - response taken
   * - ``m_srsp_opcode``
     - 2
     - out
     - response opcode (table below)
   * - ``m_srsp_id``
     - ``SNOOP_ID_BITS``
     - out
     - snoop id, or transaction id for a CompAck
   * - ``m_srsp_state``
     - 1
     - out
     - final state, 0 I, 1 S; 0 for a CompAck
   * - ``m_wdat_valid``
     - 1
     - out
     - outbound data beat offered
   * - ``m_wdat_ready``
     - 1
     - in
     - beat taken
   * - ``m_wdat_kind``
     - 1
     - out
     - 0 snoop data, 1 write-back data
   * - ``m_wdat_id``
     - ``SNOOP_ID_BITS``
     - out
     - snoop id, or transaction id of the write-back
   * - ``m_wdat_cancel``
     - 1
     - out
     - write-back data already given to a snoop
   * - ``m_wdat_last``
     - 1
     - out
     - second beat of the line
   * - ``m_wdat_data``
     - 256
     - out
     - beat data

Request channel (block to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - opcode
     - message
     - answered by
   * - 0
     - ReadShared (load miss)
     - data grant in S or E
   * - 1
     - ReadUnique (ordered, from a lock phase or an AMO)
     - data grant in E
   * - 2
     - Upgrade (ordered, line held in S)
     - dataless grant, or a data grant in E if the S copy was lost
   * - 3
     - ReadUniquePrefetch
     - data grant in E, or Nack
   * - 4
     - WriteBack
     - write-back go-ahead, then the block sends the data

A transaction id names one MSHR (ids 0 to ``MSHRS-1``) or one write-back
buffer (ids ``MSHRS`` to ``MSHRS+WB_BUFFERS-1``), and is not reused before the
transaction ends. The block has at most one transaction outstanding per line,
a write-back included. Ordered ReadUnique and Upgrade requests always use id
``MSHRS-1``, and the victim of their fill id ``MSHRS+WB_BUFFERS-1``. A
ReadUniquePrefetch is sent only if more than a quarter of the other MSHRs stay
free after it (at least 4 in the large build and 2 in the small). The margin
is checked when the prefetch takes its MSHR, so the requests of MSHRs taken
later can leave before it.

Dataless responses (L2 to block)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - opcode
     - message
     - answers
   * - 0
     - dataless grant, the line becomes E
     - Upgrade
   * - 1
     - Nack
     - ReadUniquePrefetch
   * - 2
     - go-ahead
     - WriteBack

Opcode 3 is a protocol error (see `Errors`_).

Inbound data (L2 to block)
~~~~~~~~~~~~~~~~~~~~~~~~~~

A data grant is two beats, bytes 0 to 31 first, the second with
``m_rdat_last`` high. Both beats carry the same id and state. Beats of
different grants may interleave. Grants are always clean.

Snoops (L2 to block)
~~~~~~~~~~~~~~~~~~~~

Opcode 0 is SnpShared (keep at most S), 1 is SnpUnique (invalidate) and 2 is
SnpUniquePrefetch (invalidate unless locked). Opcode 3 is reserved and is
handled as SnpUnique.

The block accepts snoops by one fixed rule in every cycle, whatever else it
is doing. It holds ``m_snp_ready`` low:

* after three snoops were accepted in the previous three cycles, so at most
  three are accepted in any four consecutive cycles;
* while its snoop input queue holds four snoops, or its outbound data queue
  holds more than eight beats;
* while a snoop that was parked on a locked line waits to be replayed after
  the unlock, so replays always go ahead of new snoops and the parking buffer
  empties under any snoop traffic;
* while the responses and data beats that it owes could keep a new snoop's
  response and two data beats from leaving within the answer limit (see
  `Snoop answer time`_). Every snoop that is not yet answered counts as owing
  data until the block knows its outcome, and the count includes a replay,
  the CompAcks that may pass a queued response and the write-back beats that
  may pass a queued snoop line.

Otherwise ``m_snp_ready`` is high. It never depends on an input port in the
same cycle. With the outbound channels ready, no fill in the maintenance
pipeline and a snoop offered in every cycle, three snoops are accepted in
every six cycles, or one in every four while a write-back is in flight (from
the choice of its victim to its last data beat). The rate is the same whether
the snoops owe data or not, because each counts as owing data until its
outcome is known.
After an unlock that releases every slot of the parking buffer, each parked
snoop owing data, a new snoop waits at the port for at most 62 cycles in the
large build and 30 in the small one with the outbound channels ready and no
fill in the maintenance pipeline (33 and 17 when no write-back is in
flight).

Snoop responses and completion acknowledgements (block to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - opcode
     - message
     - id
   * - 0
     - SnpResp: final state, no data
     - snoop id
   * - 1
     - SnpRespData: final state, dirty data follows on the outbound data
       channel
     - snoop id
   * - 2
     - SnpNack: the line is locked (SnpUniquePrefetch only)
     - snoop id
   * - 3
     - CompAck: a granted line has been installed, or its data delivered
       without allocating
     - transaction id, zero-extended

Grants never wait on this channel. ``m_rsp_ready`` and ``m_rdat_ready`` are
high in every cycle outside reset, and each MSHR keeps its own CompAck until it
is sent, so up to ``MSHRS`` CompAcks can wait while ``m_srsp_ready`` is low.
A CompAck that was offered and refused stays ahead of later responses, and a
waiting CompAck may otherwise pass queued responses at most once in 16
cycles, counting only cycles in which ``m_srsp`` refuses no transfer or no
snoop waits for its answer.

Outbound data (block to L2)
~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every transfer is two beats, bytes 0 to 31 first, the second with
``m_wdat_last`` high. Write-back data is sent only after the
go-ahead. ``m_wdat_cancel`` is high on both beats of a write-back whose data
was already given to a snoop; the L2 side then discards them.

The two beats of a line are never separated by a beat of another line. Snoop
data goes ahead of write-back data, except that a waiting write-back may take
a turn between two snoop lines, and no more than one write-back line ever
goes ahead of a snoop line that is already queued.

Snoop outcomes
~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - line at the block
     - SnpShared
     - SnpUnique
     - SnpUniquePrefetch
   * - not present
     - SnpResp I
     - SnpResp I
     - SnpResp I
   * - S
     - SnpResp S
     - SnpResp I
     - SnpResp I
   * - E
     - SnpResp S
     - SnpResp I
     - SnpResp I
   * - M
     - SnpRespData S
     - SnpRespData I
     - SnpRespData I
   * - waiting in a write-back buffer
     - SnpRespData I
     - SnpRespData I
     - SnpRespData I
   * - waiting in a write-back buffer whose data a snoop has taken
     - SnpResp I
     - SnpResp I
     - SnpResp I
   * - locked (E or M)
     - parked, answered as above after the unlock
     - parked, answered as above after the unlock
     - SnpNack within the answer limit, line kept

A snoop to an unlocked line is answered within 12 cycles of its acceptance,
with the outbound channels ready or not, however many snoops are parked. A
SnpRespData is followed by its two data beats, and the order between the
response and the beats is free.

Snoop answer time
~~~~~~~~~~~~~~~~~

A snoop is answered by the transfer of its response on ``m_srsp`` and, for a
SnpRespData, of its last data beat on ``m_wdat``. Its answer time counts
the cycles after the one in which it is accepted (``m_snp_valid`` and
``m_snp_ready`` high) up to and including the cycle of the later of those
transfers, with some cycles left out. The
L2 side decides when it takes a transfer, so a cycle is not counted when the
block offers a transfer that the L2 side refuses on a channel where this
snoop still waits:

* on ``m_srsp`` (``m_srsp_valid`` high, ``m_srsp_ready`` low) before the
  snoop's response has been transferred, whatever is offered, because the
  block sends the channel in its own order and the offered transfer is
  either the snoop's response or queued ahead of it;
* on ``m_wdat`` (``m_wdat_valid`` high, ``m_wdat_ready`` low) while a
  SnpRespData snoop still has a data beat to transfer, for the same reason.

Every other cycle counts, including cycles in which a CompAck, a write-back
beat or an earlier snoop's response or beat is transferred ahead of the
snoop. A snoop answered SnpResp or SnpNack owes no data, so a refused
transfer on ``m_wdat`` does not stop its count. For example, a snoop accepted
in cycle 100 whose SnpRespData is transferred in cycle 104 and whose second
beat is transferred in cycle 111, with ``m_wdat`` refused in cycles 106 and
107, has an answer time of 9 cycles.

A snoop is parked or Nacked only when its line is locked at its acceptance,
that is, when the lock is already set in the acceptance cycle or a lock
operation on the line entered the maintenance pipeline in that cycle or
earlier, because the pipeline then orders the lock first (see Races on one
line). A snoop to a line that is unlocked at its acceptance is never parked
or Nacked and is held to the 12-cycle limit above, whatever its opcode and
final state, including a snoop answered from a write-back buffer.

What the L2 side must guarantee
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

* It serializes each line: it sends the block at most one snoop per line at a
  time, and after a grant to the block it sends no snoop for that line before
  the block's CompAck.
* It takes snoop responses, CompAcks and outbound data beats without waiting
  for any transfer from the block: ``m_srsp_ready`` and ``m_wdat_ready`` never
  wait on the block's acceptance of a snoop, a response or a data grant. The
  block in turn never makes a grant wait on ``m_srsp`` (see `Snoop responses
  and completion acknowledgements (block to L2)`_), so no loop between the
  channels can form.
* It serves every request eventually. Requests that need an entry in one
  snoop-filter set get it in arrival order, by back-invalidating a line of
  that set; the deadlock argument under "Firmware cap" relies on this.
* It answers a ReadUniquePrefetch with a data grant in E or a Nack. It Nacks
  the prefetch when an owner answers its SnpUniquePrefetch with SnpNack.
* It answers an Upgrade whose requester lost its S copy with a data grant in E.
* It may keep a ReadUnique or Upgrade waiting while the line is locked at
  another hart (the snoop it sent is parked there).
* A WriteBack is a transaction on its line: the go-ahead is sent when the
  line's earlier transactions have ended. The first snoop to the line that
  arrives before the go-ahead, or before the WriteBack itself has left, is
  answered from the write-back buffer, and the data that follows the go-ahead
  is then marked cancelled. The block then holds nothing of the line.
* A CompAck follows every grant (data or dataless), and never a Nack or a
  go-ahead.
* The block evicts clean lines (S or E) without a message, so the L2 side may
  still record the block as a holder. A snoop for such a line is answered
  SnpResp I.
* The block may request a line that the L2 side still records it as
  holding. A ReadUniquePrefetch can leave for a line held in S, an ordered
  ReadUnique for a line that a fill installed after the failed lock, and a
  ReadShared for a line that was evicted silently. The L2 side answers such a
  request without snooping the requesting block: a data grant for ReadShared,
  ReadUnique and ReadUniquePrefetch, and a dataless grant for an Upgrade while
  the block is still recorded as a holder. A data grant that finds its line
  present in S or E writes the grant data in place with the granted state.
  The block sends CompAck and raises no notice.

Races on one line
~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - snoop and lock operation
     - ordered by the maintenance pipeline: either the snoop is answered
       first and the lock op then finds the line's new state (and fails if
       the line is no longer E or M), or the lock is taken first and the
       snoop is parked (or Nacked if it is a SnpUniquePrefetch)
   * - snoop and write-back
     - the first snoop before the go-ahead is answered from the buffer with
       data and final state I, and the write-back data is cancelled. A later
       snoop finds the line not present.
   * - fill and snoop
     - cannot meet: the L2 side sends no snoop before the CompAck
   * - Upgrade and a snoop that takes the S copy
     - the snoop is answered normally; the Upgrade is then answered with data
       and installs into the way that it pinned
   * - load miss and write-back of the same line
     - the ReadShared is sent after the write-back has ended
   * - prefetch Nacked and loads waiting on its MSHR
     - each waiting load replays with reason 7

Registers
---------

The registers are 32 bits wide on an AMBA APB4 slave.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - direction
     - meaning
   * - ``s_apb_psel``
     - 1
     - in
     - select
   * - ``s_apb_penable``
     - 1
     - in
     - access phase
   * - ``s_apb_pwrite``
     - 1
     - in
     - write
   * - ``s_apb_paddr``
     - 12
     - in
     - byte offset, decoded in full
   * - ``s_apb_pwdata``
     - 32
     - in
     - write data
   * - ``s_apb_pstrb``
     - 4
     - in
     - ignored, every write writes the whole register
   * - ``s_apb_pprot``
     - 3
     - in
     - ignored
   * - ``s_apb_pready``
     - 1
     - out
     - high in the first access cycle, low while ``rst`` is high
   * - ``s_apb_prdata``
     - 32
     - out
     - read data, zero except in the access phase of a read
   * - ``s_apb_pslverr``
     - 1
     - out
     - access refused

Every access completes in its first access cycle. While ``rst`` is high
``s_apb_pready`` is low, so an access started then completes in the first
cycle after reset. An access to an unmapped address (any offset not in the
table below, unaligned ones included), a write to a read-only register and a
write that the table refuses complete with ``s_apb_pslverr`` high and change
nothing. A read of an unmapped address returns zero.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x48530100
     - block identifier and version
   * - 0x004
     - BUILD
     - RO
     - 0x4487A146 large, 0x33865105 small
     - [5:0] log2 SQ entries, [11:6] log2 SB entries, [13:12] load ports,
       [15:14] commit width, [19:16] log2 sets, [23:20] ways, [27:24] log2
       MSHRs, [31:28] log2 group lines
   * - 0x008
     - MODE
     - RW
     - 2
     - [1:0] coalescing mode: 0 none, 1 youngest entry only, 2 groups; 3 is
       refused
   * - 0x00C
     - DRAIN_TIMER
     - RW
     - 64
     - [15:0] cycles that the oldest unsealed entry may wait before the open
       region is sealed; 0 is refused
   * - 0x010
     - WATERMARK
     - RW
     - 24 large, 12 small (3/4 of ``SB_ENTRIES``)
     - [log2(``SB_ENTRIES``):0] SB occupancy at which the open region is
       sealed, once as the occupancy reaches it; 0 and values above
       ``SB_ENTRIES`` are refused
   * - 0x014
     - WAY_ENABLE
     - RW
     - 0xFF
     - [7:0] enabled L1 ways; a write starts a change (see `Reconfiguration`_)
   * - 0x018
     - RANK_CAP
     - RW
     - 10 large, 9 small (log2 of sets x ways)
     - [3:0] log2 of the firmware cap on the rank modulus; a write starts a
       change
   * - 0x01C
     - CONTROL
     - WO, reads 0
     - 0
     - [0] COMMIT: write 1 to end narrow mode and seal the open region; refused
       while a change is busy and until RANK_CAP has been written since reset
   * - 0x020
     - STATUS
     - RO, [3] W1C
     - 0xA04 large, 0x904 small
     - [0] change busy, [1] change done, [2] narrow mode, [3] sticky L2
       protocol error (see `Errors`_), [4] drained, [5] walked, [11:8] log2
       of the effective rank modulus M
   * - 0x024
     - EPOCH
     - RO
     - 0
     - [1:0] current epoch
   * - 0x040
     - CNT_COMMIT
     - RO
     - 0
     - stores committed, fences and AMOs not counted
   * - 0x044
     - CNT_MERGE
     - RO
     - 0
     - stores merged into an existing SB entry
   * - 0x048
     - CNT_WRITE
     - RO
     - 0
     - lines written into the data array by group and AMO writes
   * - 0x04C
     - CNT_GROUP
     - RO
     - 0
     - groups and AMOs written
   * - 0x050
     - CNT_LOCK
     - RO
     - 0
     - locks taken, by lock operations and by ordered fills that install
       their line locked
   * - 0x054
     - CNT_PARK
     - RO
     - 0
     - snoops parked
   * - 0x058
     - CNT_NACK
     - RO
     - 0
     - snoops answered with SnpNack

Bits outside the listed fields are ignored on write and read as zero, except
that a WATERMARK write is checked as a whole 32-bit value. The counters are 32
bits and wrap. STATUS is read-only except bit 3, which a write of 1 clears,
and a write to STATUS is never refused. An error on ``m_rsp`` or ``m_rdat``
is registered one cycle after its transfer and shows in bit 3 from the cycle
after that. An error on ``m_snp`` is registered when the maintenance pipeline
reaches the snoop, four cycles after its acceptance when the snoop enters the
pipeline at once. A write of 1 to bit 3 clears the errors registered before
the cycle of its access phase. An error registered in that cycle leaves bit 3
set, so an ``m_rsp`` or ``m_rdat`` error transferred one cycle before the
access also stays set.

The effective rank modulus M is ``L1_SETS`` times the largest power of two not
above the number of enabled ways, capped by ``2**RANK_CAP``. A write to MODE
seals the open region, and the new mode applies to stores that reach the SB
after the write.

Narrow mode
~~~~~~~~~~~

The block leaves reset in narrow mode and stays there until firmware writes
COMMIT. In narrow mode every group is one SB entry and sealing does not batch,
so no group holds more than one lock; a store merges only into the youngest SB
entry, and only when it holds the same line and is unsealed. Narrow mode is
needed because a block that was reset alone cannot know the modulus that the
other harts use.

Firmware cap
~~~~~~~~~~~~

Locks are deadlock-free only while every hart orders them by the same M, and
only while every shared structure that holds locked lines gives each rank its
own resources. Firmware therefore sets RANK_CAP on every hart to the log2 of
the smallest of: ``sets x ways`` of every L1, and the number of sets of the
home node's snoop filter. The snoop filter's ways are not counted, because
they are shared by the lines of all harts: with two filter ways and a modulus
of sets x 2, two harts can each lock one line of a filter set and then each
need a third entry in that set, whose back-invalidation snoop is parked at the
other hart.

Reconfiguration
~~~~~~~~~~~~~~~

Firmware changes the enabled L1 ways and the rank cap while the block runs.
An accepted write to WAY_ENABLE or RANK_CAP starts a change, and STATUS bit 0
(busy) is set in the next cycle, and STATUS bits 1 and 4 are cleared in
the same cycle. Bit 5 is cleared then only if the write disables a way, as
step 3 gives. The change then goes through these steps:

1. The open region is sealed, and EPOCH advances by one (modulo 4). Stores
   that reach the SB after the write carry the new epoch, and no store merges
   into an entry of another epoch.
2. If the new effective modulus differs from the current one, the block enters
   narrow mode (STATUS bit 2) at once.
3. If the write disables a way, the way walk starts in the cycle after the
   write. From the write on, fills and replacement no longer choose that way,
   except as described below. The walk visits every set of the way, writes
   back each dirty line, invalidates each valid line and sends a notice for
   it. Loads and snoops still find the lines that the walk has not reached.
   When the walk has visited every set once, STATUS bit 5 (walked) is set. A
   change that disables no way sets it in the cycle after the write.
4. Groups of the old epoch drain under the old M, using every way that was
   enabled before the write apart from the way being disabled. A new-epoch
   group may prefetch, but it starts its lock phase, and an AMO starts, only
   after the change is done. When the SB holds no entry of the old epoch,
   STATUS bit 4 (drained) is set, and the new way mask and the new M take
   effect (STATUS bits 11:8 show the new M). A way that the write enabled is
   used from this point on. Every change waits for this drain, including one
   that keeps M and disables no way, so SB entries never carry more than two
   epochs.
5. The walk passes over a set whose line in the way is locked or pinned, and,
   until the old epoch has drained, a set that holds a line of the head or
   next group of the sequencer. It visits such a set again once the old epoch
   has drained. When drained and walked are both set and every revisit
   has been made, busy clears and STATUS bit 1 (done) is set. Dirty data that
   the walk moved into write-back buffers may still be on its way to the L2.

A fill for a line of an old-epoch group may take the way being disabled, but
only when every other enabled way of its set is locked or pinned. Without this
exception such a group could not lock all of its lines in one set. It can
arise only when the old M equals the number of sets times the old number of
enabled ways (8 to 7 ways at a RANK_CAP of 10 in the large build), and never
with a RANK_CAP of 9 and 8 ways. A set that takes such a fill after the walk
has passed it is visited again after the drain. Once done is set, no way
outside WAY_ENABLE holds a valid line.

The parts of a change are measured from the cycle of the write:

.. list-table::
   :header-rows: 1

   * - figure
     - from the write to
   * - total cycles
     - STATUS bit 1 (done) set
   * - drain cycles
     - STATUS bit 4 (drained) set
   * - walk cycles
     - STATUS bit 5 (walked) set
   * - revisit cycles
     - done, less the later of drained and walked

Done stays set until the next change starts or the block is reset. Narrow mode
ends only with a write of COMMIT, which is refused while a change is busy and
until RANK_CAP has been written since reset. A change that keeps M does not
enter narrow mode, and one that restores the M of the last commit does not
leave it either: only COMMIT ends narrow mode.

Snoops are accepted by the same rule during a change as at any other time, and
the answer limit for a snoop to an unlocked line holds throughout. Loads, fills
and ownership prefetches go on during a change.

The following writes complete with ``s_apb_pslverr`` and change nothing:

.. list-table::
   :header-rows: 1

   * - register
     - refused when
   * - WAY_ENABLE
     - a change is busy; no way of ``[L1_WAYS-1:0]`` is enabled; more than one
       way that is enabled now is disabled by the write
   * - RANK_CAP
     - a change is busy; the value is below 4 or above log2 of
       ``L1_SETS x L1_WAYS``
   * - CONTROL
     - COMMIT is written as 1 while a change is busy, or before any RANK_CAP
       write has been accepted since reset

A write of the current value to WAY_ENABLE or RANK_CAP is accepted and runs a
change like any other, without a walk. MODE, DRAIN_TIMER and WATERMARK writes
are accepted during a change.

Write-back budget
~~~~~~~~~~~~~~~~~

A change must be done within 2,000 cycles of its write, under full store and
snoop traffic. The limit applies to each change, so a way disable at a
RANK_CAP of 10 is two changes (the cap first, then the way), each with its own
limit. Up to one dirty line per set of the way being disabled has to be
written back. Snoops may take three of every four maintenance pipeline slots
and three of every four outbound data beats, so a walk of a way whose every
line is dirty takes about 1,000 cycles in the large build. The drain of a full
SB of prefetched lines takes about as long, and because the walk and the drain
overlap, a change takes about the longer of the two plus its revisits.

While a dirty line remains in the way being disabled, the walk may hold at
most ``WB_BUFFERS - 3`` of the ordinary write-back buffers (five with eight
buffers), so that at least two ordinary buffers stay with fills and fills for
the draining groups can still evict dirty lines. The walk takes no buffer once
no dirty line remains in the way, nor while the only dirty lines left are
those that it passed over and will visit after the drain. The last buffer
stays with the ordered request. A fill that finds no free buffer for a dirty
victim takes a clean or invalid way or completes without allocating. A walk
step enters the maintenance pipeline only with its write-back buffer reserved.

The figure holds when the L2 side gives the go-ahead of every WriteBack within
40 cycles of accepting its request, except while the home node holds the line
for another transaction, and accepts outbound data beats without more than 4
cycles of backpressure in a row. The testbench's home node keeps to these
bounds in every reconfiguration test.

Firmware procedure
~~~~~~~~~~~~~~~~~~

Every hart must order its locks by the same M, so a change of M is a
system-wide barrier that firmware runs on every hart:

1. Compute the new cap: the log2 of the smallest of ``L1_SETS`` times the
   largest power of two not above the enabled ways, over every L1 after the
   change, and of the snoop filter's number of sets after the change.
2. If the new cap is below the current one, write RANK_CAP on every hart and
   wait until every hart reports done. This comes before any way disable that
   would lower a hart's own term below the current cap.
3. Write WAY_ENABLE on the harts whose ways change, and wait until each reports
   done.
4. If the cap grows, write RANK_CAP on every hart and wait until every hart
   reports done.
5. Repartition the snoop filter if needed.
6. Write COMMIT on every hart.

Between steps 2 and 6 a hart whose M changed is in narrow mode, where a group
holds one lock at a time, so it cannot deadlock with harts that still order
locks by the old M. A hart whose commit is withheld stays in narrow mode and
keeps working, one lock at a time.

At boot, and after a reset of one block, firmware writes RANK_CAP with the
system's cap (always, even when it equals the reset value), writes WAY_ENABLE
if the hart's ways differ from the reset value, waits for done, and writes
COMMIT on that hart. COMMIT is refused until the RANK_CAP write has been
accepted.

Reset during a change
~~~~~~~~~~~~~~~~~~~~~

A reset during a change abandons it. The block leaves reset with the reset
values of every register (every way enabled, RANK_CAP at its largest value,
EPOCH 0, STATUS bits 0, 1, 4 and 5 clear, narrow mode on) and every line
invalid. Dirty lines that the walk had not yet written back are lost like
every other dirty line, and the L2 side closes the walk's outstanding
write-backs as it closes every other transaction of the block. The block stays
in narrow mode until firmware has run the procedure for a hart that is reset
alone, because COMMIT is refused until RANK_CAP has been written. A block
reset in the middle of a cap change therefore never leaves narrow mode under
its reset M while the other harts use another.

Errors
------

The protocol errors of the L2 side below set STATUS bit 3, and the offending
transfer is dropped, except a data grant in S (described after the table). A
dropped snoop gets no response. Violations of the core-side contract are
caught only by the assertions of the testbench.

.. list-table::
   :header-rows: 1

   * - channel
     - error
   * - ``m_rsp``
     - the id names neither an MSHR waiting for a grant nor a write-back
       buffer waiting for its go-ahead; the opcode does not answer the
       request (0 answers only an Upgrade, 1 only a ReadUniquePrefetch, 2 only
       a WriteBack); opcode 3; a dataless response for an id whose data grant
       has started or has a beat in the same cycle
   * - ``m_rdat``
     - the id names no MSHR waiting for a grant; ``m_rdat_last`` is high on
       the first beat of a grant or low on the second; ``m_rdat_state`` is 0
       (S) on the second beat of a grant to a ReadUnique, an Upgrade or a
       ReadUniquePrefetch
   * - ``m_snp``
     - a snoop to a line that has a snoop parked or waiting to replay; a
       snoop that would park while every parking slot is busy

A data grant in S to any request other than ReadShared is not dropped, so the
MSHR that waits for it still closes. The block installs the line as it
installs every grant to that request and sends CompAck. An ordered ReadUnique
or Upgrade installs its line locked in E, as if the grant had been E. A
ReadUniquePrefetch installs its line in S, which a later lock op finds not
owned, as it finds any line held in S. After an ordered grant in S the block
thus holds in E a line that the L2 side granted in S, and the line stays
coherent only if the L2 side records the block as its owner.

A data grant never finds its line dirty or locked, because no line is locked
or written while the block has a request for data open on it. Should one do
so, the block keeps the copy and its state, drops the grant data, sends
CompAck and sets STATUS bit 3. The inbound data channel names a transaction
and not a line, and a grant whose id has no request waiting for data is
dropped as above, so no behaviour of the L2 side reaches this case.
