Layout
======

The block is laid out unit by unit with the OpenROAD flow for ASAP7 at
400 MHz. ``make pnr`` takes every unit in turn through synthesis, floorplan,
placement, clock tree synthesis, routing and finishing, and
``make pnr PNR_UNIT=cfg`` takes one unit. The runs use the same
``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``, with
``HSB_BUILD=pnr``, and the flow's work area is ``build/flow``. Only one layout
runs at a time, because a run of 60,000 cells needs about 18 GB.

Runs
----

The large build synthesizes to about 850,000 cells, far more than one run
can place and route. A unit that stays under about 40,000 cells is laid out
at the size of the large build. A larger unit is laid out at a reduced depth
that keeps every width, lane and port count of the large build, so the
datapaths, the load ports and the commit lanes are those of the product. Only
the number of entries, and with it the depth of the select and search trees,
is smaller. The cell counts below were taken from the flow's synthesis with
the parameters shown.

.. list-table::
   :header-rows: 1

   * - unit
     - parameters
     - cells after synthesis
     - what the reduction leaves out
   * - hsb_cfg
     - large build
     - 1,907
     - nothing
   * - hsb_fwd
     - large build
     - 3,705
     - nothing
   * - hsb_snp
     - large build
     - 8,540
     - nothing
   * - hsb_grp
     - ``SB_ENTRIES=16``
     - 39,963
     - one level of the entry select trees
   * - hsb_sq
     - ``SQ_ENTRIES=16``
     - 27,370
     - two levels of the entry select and age compare trees
   * - hsb_l1
     - ``L1_SETS=64``
     - not measured alone
     - one address bit of the tag and data macros and the set walk

The hsb_snp count is that of the whole-block synthesis of the large build.
hsb_l1 keeps its data banks and tag copies as fakeram7 macros. In the
whole-block synthesis of the small build, whose hsb_l1 also has 64 sets, it
takes 75,101 cells, which is past what one run can route within the memory
of the machine.

Before placement, the worst setup path of hsb_sq at 16 entries runs from the
forwarding address port (``fwd_sq_addr``) through the entry search to
``result_pending_reg``, with 1,266.7 ps of slack at the slow corner, against
963.6 ps for the 64 entries of the large build synthesized alone. The search
depth grows with the logarithm of the entry count, so the full-size slack of
``make synth`` remains the reference for that path and the layout adds the
wire and clock tree effects. hsb_grp at 16 SB entries has 149.0 ps on the
path from ``cfg_rank_bits`` to ``probe_reg``, the least of any unit
synthesized alone.

Two units stay above the aim at every depth that elaborates, because most of
their cells sit in blocks whose count is a port or lane count of the large
build:

.. list-table::
   :header-rows: 1

   * - unit
     - parameters
     - cells after synthesis
     - fixed part
   * - hsb_sb
     - ``SB_ENTRIES=4 GROUP_LINES=2``
     - 57,716
     - four bulk read ports (5,462 cells each) and the forwarding search of
       both load ports (12,000)
   * - hsb_mshr
     - ``MSHRS=4 WB_BUFFERS=2``
     - 77,648
     - the outbound data queue ``hsb_mshr_obq`` (46,069), which holds twelve
       lines whatever the parameters because its depth is a local parameter

hsb_sb elaborates only with more entries than group lines (``SB_ENTRIES=16
GROUP_LINES=16`` and ``SB_ENTRIES=4 GROUP_LINES=4`` are refused by slang), so
four entries take two-line groups. Both units are set up for ``make pnr`` at
these depths, although a run of 60,000 cells already needs about 18 GB.

Constraints
-----------

The clock is 2,500 ps. Every input other than ``clk`` has 500 ps of maximum
and 50 ps of minimum input delay, and every output 500 ps of maximum and
0 ps of minimum output delay, at both corners. The SDC has no timing
exception. ``syn/timing.tcl``, which times the netlist before placement for
``make synth``, sets a false path from ``rst``, because the reset net is one
unbuffered fanout of every control register until placement builds its
buffer tree. The layout stages time ``rst`` as any other input.

Pass criteria
-------------

A unit passes when every net is routed, the router reports no DRC violation,
and neither setup nor hold slack is negative at the slow (WC) or fast (BC)
corner after routing, with parasitics extracted from the routed layout.

``syn/layout.tcl`` reads the final database and its parasitics and writes
the worst setup and hold slack per corner and the number of signal nets with
two or more pins and no routed wire. ``syn/pnr_report.py`` reads that summary
and the flow's own metrics and prints the cell count, area and utilization
after routing (standard cells, tap cells and buffers, without fillers), the
slack per corner, the router DRC count, the unrouted nets and the sum of the
stage times. It fails on a missing report, a line it cannot read or any
violation.

Results
-------

Slack is in picoseconds and area in square micrometres. Run time is the sum
of the flow's stage times, run at low priority on a machine shared with other
builds.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area
     - utilization
     - setup WC
     - hold WC
     - setup BC
     - hold BC
     - router DRC
     - unrouted
     - run time
     - peak memory
   * - hsb_cfg
     - 2,287
     - 276.7
     - 43.8 %
     - 867.3
     - 5.7
     - 1,240.3
     - 22.2
     - 0
     - 0
     - 81 min
     - 3.1 GB
   * - hsb_fwd
     - 6,195
     - 674.1
     - 40.9 %
     - 1,091.1
     - 15.0
     - 1,316.8
     - 23.4
     - 0
     - 0
     - 12 min
     - 2.8 GB
   * - hsb_snp
     - 9,912
     - 1,271.0
     - 43.4 %
     - 822.4
     - 17.6
     - 1,190.1
     - 14.4
     - 0
     - 0
     - 24 min
     - 4.0 GB

hsb_cfg, hsb_fwd and hsb_snp pass. The first hsb_fwd run stopped at pin
placement, because its 1,600 pins need a die edge of 153.6 um and a die at
40 percent utilization has 149.1 um, so hsb_fwd is laid out at 30 percent
(the utilization above is that of the placed cells after the flow's repairs).
The other units have no finished layout, so ``make pnr`` has not passed for
the block.
