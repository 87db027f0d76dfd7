Layout
======

The block is laid out with the OpenROAD flow for ASAP7 at 400 MHz, one run
at a time. A run takes one unit, or one submodule of a unit, through
synthesis, floorplan, placement, clock tree synthesis, routing and finishing.
``make pnr`` takes every run in turn, smallest first, and
``make pnr PNR_UNIT=sb_line`` takes one. ``make pnr-report`` prints the
results of the runs that have finished without starting any. The runs use
the same ``syn/config.mk`` and ``syn/constraints.sdc`` as ``make synth``,
with ``HSB_BUILD=pnr``, and the flow's work area is ``build/flow``. Only one
layout runs at a time, because a run of 60,000 cells needs about 18 GB.

Runs
----

The large build synthesizes to about 850,000 cells, far more than one run
can place and route. A block past 40,000 cells may be laid out at reduced
sizes or unit by unit, but a unit or submodule of up to about 50,000 cells
still fits one run on this machine and is laid out at the size of the large
build. A larger one is laid out at a reduced
depth that keeps every width, lane and port count of the large build, so the
datapaths, the load ports and the commit lanes are those of the product, and
only the number of entries and the depth of the select and search trees are
smaller.

hsb_sb and hsb_mshr fit one run only at four entries, and hsb_l1 does not
fit at all (85,867 cells at 64 sets), so each of their submodules is also
laid out alone, with the parameters that its parent passes in the large
build. The port delays of the
SDC apply to a submodule's ports as to a unit's.

The cell counts below come from the flow's synthesis step alone
(``make -f $FLOW_HOME/Makefile DESIGN_CONFIG=syn/config.mk HSB_BUILD=pnr
HSB_UNIT=<run> synth``, total of the design hierarchy in
``synth_stat.txt``). ``PNR_UNIT`` takes the run names of the first column.

.. list-table::
   :header-rows: 1

   * - run
     - parameters
     - cells after synthesis
     - logic laid out
   * - ``mshr_arb``
     - ``COUNT=24 INDEX_BITS=5``
     - 291
     - hsb_mshr_arb as the request arbiter, the widest of its three instances
   * - ``cfg``
     - large build
     - 1,950
     - hsb_cfg
   * - ``l1_guard``
     - large build
     - 2,648
     - hsb_l1_guard
   * - ``fwd``
     - large build
     - 3,705
     - hsb_fwd
   * - ``sb_line``
     - large build
     - 4,779
     - hsb_sb_line, one SB entry
   * - ``l1_repl``
     - large build
     - 5,600
     - hsb_l1_repl
   * - ``snp``
     - large build
     - 8,711
     - hsb_snp
   * - ``mshr_alloc``
     - large build
     - 9,606
     - hsb_mshr_alloc
   * - ``l1_tags``
     - large build
     - 12,238
     - hsb_l1_tags with three tag copies of five fakeram7_128x64 each, in
       hsb_ram_sp
   * - ``l1_walk``
     - large build
     - 14,904
     - hsb_l1_walk
   * - ``l1_pipe``
     - large build
     - 16,733
     - hsb_l1_pipe
   * - ``mshr_ret``
     - large build
     - 17,099
     - hsb_mshr_ret
   * - ``mshr_obq``
     - ``LINES=6``
     - 20,426
     - hsb_mshr_obq at the six lines that hsb_mshr gives it
   * - ``mshr_wb``
     - large build
     - 24,492
     - hsb_mshr_wb
   * - ``sq``
     - ``SQ_ENTRIES=16``
     - 27,370
     - hsb_sq
   * - ``l1_state``
     - large build
     - 32,781
     - hsb_l1_state
   * - ``l1_data``
     - large build
     - 34,503
     - hsb_l1_data with eight fakeram7_256x256 banks, in hsb_ram_sp
   * - ``sb_read``
     - large build
     - 35,695
     - hsb_sb_read, one of the four bulk read ports
   * - ``grp``
     - ``SB_ENTRIES=16``
     - 39,796
     - hsb_grp and hsb_grp_amo
   * - ``mshr_entries``
     - large build
     - 42,626
     - hsb_mshr_entries
   * - ``sb_forward``
     - large build
     - 46,451
     - hsb_sb_forward, the forwarding search of one load port
   * - ``sb_search``
     - ``SB_ENTRIES=16``
     - 48,485
     - hsb_sb_search with both load ports
   * - ``mshr``
     - ``MSHRS=4 WB_BUFFERS=4 OBQ_LINES=4``
     - 49,809
     - the logic of hsb_mshr itself (L2 request, response, fill and
       acknowledge stages), with its submodules at four MSHRs
   * - ``sb``
     - ``SB_ENTRIES=4 GROUP_LINES=2``
     - 57,716
     - the logic of hsb_sb itself, with four hsb_sb_line, four hsb_sb_read
       and hsb_sb_search at four entries

The reduced runs leave out the following. hsb_sq at 16 entries has two
levels fewer in its entry select and age compare trees, and hsb_grp and
hsb_sb_search at 16 SB entries one level fewer in their entry select trees.
The full-size forwarding search of hsb_sb_search is laid out in the
``sb_forward`` run. hsb_sb at four entries keeps its lanes, load ports and
bulk read ports, and elaborates only with more entries than group lines, so
four entries take two-line groups. At 57,716 cells it is the largest run and
runs last. hsb_mshr at four MSHRs and four write-back buffers is the smallest
that elaborates, because the walk's share of ``WB_BUFFERS - 3`` buffers
must not be empty and ``MSHRS`` must be a multiple of ``WB_BUFFERS``. Its
outbound queue is cut to four lines. The full-size submodules of hsb_sb and
hsb_mshr are laid out in their own runs.

Logic without a layout
----------------------

The logic below is synthesized and timed only by ``make synth``, at the
size of the large build.

.. list-table::
   :header-rows: 1

   * - logic
     - reason
   * - the ready and valid gating of hsb_top
     - the whole block is far past one run
   * - paths that cross from one unit or submodule to another
     - each run gives its ports the delays of the SDC instead of the logic
       of its neighbours
   * - the full depth of hsb_sq, hsb_grp, hsb_sb_search and of the logic
       of hsb_sb and hsb_mshr themselves
     - laid out at reduced depth only

hsb_l1 has no logic of its own. Every signal of hsb_l1 runs between its
submodules and its ports, so only the wires between its submodules are left
out.

Die size
--------

Most runs take a die at 40 percent utilization. A pin takes two tracks
(0.096 um) of the die edge, and some runs have more pins than the edge of
such a die holds, because their ports carry whole entries or lines. Their dies are sized so that a quarter of the edge stays free, which
leaves their cells a few percent of the core.

.. list-table::
   :header-rows: 1

   * - run
     - pins
     - utilization
   * - ``fwd``
     - 1,600
     - 30 %
   * - ``l1_state``
     - 4,160
     - 25 %
   * - ``grp``
     - 7,734
     - 8 %
   * - ``l1_walk``
     - 5,521
     - 6 %
   * - ``mshr_entries``
     - 10,948
     - 6 %
   * - ``sb_search``
     - 10,555
     - 4.8 %
   * - ``l1_pipe``
     - 7,584
     - 3.8 %
   * - ``mshr_ret``
     - 9,454
     - 2 %
   * - ``sb_read``
     - 16,901
     - 1.3 %
   * - ``sb_forward``
     - 20,174
     - 1.2 %

On such a die the wires from the pins to the cells are longer than in the
block, so the port paths of these runs are timed with more wire than the
product has.

Constraints
-----------

The clock is 2,500 ps. Every input other than ``clk`` has 500 ps of maximum
and 50 ps of minimum input delay, and every output 500 ps of maximum and
0 ps of minimum output delay, at both corners. hsb_sb_read, hsb_l1_guard and
hsb_mshr_alloc have no clock port, and their port delays refer to a virtual
clock of the same period. The SDC has no timing exception.
``syn/timing.tcl``, which times the netlist before placement for
``make synth``, sets a false path from ``rst``, because the reset net is one
unbuffered fanout of every control register until placement builds its
buffer tree. The layout stages time ``rst`` as any other input.

The port delays refer to the clock at its source, while a flop of a run
sees the clock after the tree that clock tree synthesis builds (from about
60 ps in the smallest runs to about 360 ps in ``l1_tags``). Every path from
an input port to a flop or macro therefore needs hold buffers for about the
latency of the tree less the 50 ps of minimum input delay. The resizer of the
flow stops at a cap of inserted buffers (20 percent of the cells), and runs
with many such ports need more, so ``syn/hold_repair.tcl`` raises the cap to
100 percent before clock tree synthesis and global routing of every run.
The clock, the port delays and the slack margins are unchanged.

Pass criteria
-------------

A run passes when every net is routed, the router reports no DRC violation,
and neither setup nor hold slack is negative at the slow (WC) or fast (BC)
corner after routing, with parasitics extracted from the routed layout. A
failing path is fixed in the RTL and never by relaxing the clock.

``syn/layout.tcl`` reads the final database and its parasitics and writes
the worst setup and hold slack per corner and the number of signal nets with
two or more pins and no routed wire. ``syn/pnr_report.py`` prints one line
per run with the cell count, area and utilization after routing (standard
cells, tap cells and buffers, without fillers), the slack per corner, the
router DRC count, the unrouted nets, the sum of the stage times and the peak
memory. It fails when a report is missing, when it cannot read a line, or
when a run has a violation, and it still prints the other runs.

Results
-------

Slack is in picoseconds and area in square micrometres. Run time is the sum
of the flow's stage times, run at low priority on a machine shared with other
builds.

.. list-table::
   :header-rows: 1

   * - run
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
   * - ``mshr_arb``
     - 383
     - 32.9
     - 46.3 %
     - 1,005.3
     - 65.1
     - 1,277.2
     - 56.3
     - 0
     - 0
     - 3 min
     - 1.1 GB
   * - ``cfg``
     - 2,314
     - 281.3
     - 44.3 %
     - 818.8
     - 7.6
     - 1,185.5
     - 23.1
     - 0
     - 0
     - 4 min
     - 1.9 GB
   * - ``l1_guard``
     - 3,009
     - 326.6
     - 41.9 %
     - 995.1
     - 245.8
     - 1,268.3
     - 143.1
     - 0
     - 0
     - 4 min
     - 1.5 GB
   * - ``l1_repl``
     - 5,814
     - 821.9
     - 40.9 %
     - 432.9
     - 18.7
     - 1,015.5
     - 26.3
     - 0
     - 0
     - 12 min
     - 3.1 GB
   * - ``mshr_alloc``
     - 11,242
     - 1,182.4
     - 43.9 %
     - 26.5
     - 116.4
     - 804.6
     - 83.5
     - 0
     - 0
     - 25 min
     - 4.4 GB
   * - ``fwd``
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
   * - ``snp``
     - 10,681
     - 1,345.4
     - 43.4 %
     - 600.7
     - 21.1
     - 1,200.1
     - 19.5
     - 0
     - 0
     - 24 min
     - 4.6 GB
   * - ``sq``
     - 30,521
     - 3,603.4
     - 43.2 %
     - 531.0
     - 79.6
     - 1,218.9
     - 36.7
     - 0
     - 0
     - 120 min
     - 9.9 GB
   * - ``sb_line``
     - 8,814
     - 887.2
     - 58.4 %
     - 1,219.3
     - 12.3
     - 1,648.6
     - 25.4
     - 0
     - 0
     - 17 min
     - 4.4 GB
   * - ``l1_tags``
     - 22,754
     - 7,662.9
     - 44.4 %
     - 464.5
     - 106.1
     - 1,180.0
     - 52.0
     - 0
     - 0
     - 57 min
     - 10.3 GB
   * - ``l1_walk``
     - 24,575
     - 2,205.8
     - 8.1 %
     - 248.8
     - 85.8
     - 888.8
     - 48.6
     - 0
     - 0
     - 71 min
     - 16.9 GB

These runs pass, each on the RTL of its module as it is now. The first
``snp`` run, before the snoop acceptance rule, gave 9,912 cells and 822.4 ps
of setup slack at the slow corner. The first ``fwd`` run
stopped at pin placement, because its 1,600 pins need 153.6 um of die edge
and a die at 40 percent utilization has 149.1 um. The utilization above is
that of the placed cells after the flow's repairs.

The first ``sb_line`` run stopped in clock tree synthesis. Each of its 512
data bits goes from an input port through a byte-write multiplexer to a
flop, and every one of those paths missed hold by up to 50 ps once the clock
tree was in place. The repair reached the default cap on inserted buffers
(RSZ-0060) after 1,269 of them. The second run, with the cap raised, passes
with 2,483 hold buffers inserted in clock tree synthesis. The first
``l1_tags`` run stopped in the same way after 3,360 hold buffers: its input
ports feed the write data of 15 tag macros and the lookup registers, whose
clock arrives 230 to 360 ps after the source, and 1,058 endpoints missed hold
by up to 309 ps. Its second run, with the cap raised, passes with 6,001 hold
buffers, which take the run from about 15,000 cells to 22,754.

The other runs of the table above have not finished, so ``make pnr`` has not
passed for the block.
