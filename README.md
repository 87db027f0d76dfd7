# Haifa-SB

Haifa-SB is the store queue, coalescing store buffer and 64 KB L1 data cache
of a RISC-V hart with Ztso. Committed stores that meet on a cache line are
merged into one store-buffer entry, and the merge ties the entries between
them into an atomic write group. A group's lines are locked in the L1 in
ascending rank, written, and unlocked in one cycle, so other harts see all of
a group's stores or none of them. Locks are ordered by rank (line address
modulo a system-wide modulus), which keeps the scheme free of deadlock without
rollback or a central arbiter.

```
            alloc/exec/commit/flush               APB
 core ──────────────► hsb_sq ──committed──► hsb_sb ──sealed group──► hsb_grp ◄── hsb_cfg
   ▲                    │     stores        │  ▲    merged lines      │
   │ load ports         │                   │  └──────────────────────┤
   └───────────► hsb_fwd ◄── SQ and SB searches                       │ lock, bulk write,
                    │ tag and data reads                              ▼ unlock, AMO
                    └───────────────────────────────────────────► hsb_l1 ◄── snoops ── hsb_snp ◄── L2 snoops
                                                                    ▲ fills, victims       │ notices
                                                                 hsb_mshr ──► L2 requests and data
```

## Features

- Store queue of 64 entries with two allocations, two address and two data
  writes, two commits and a mispredict flush a cycle, wrap-bit indices for load
  age compare, fences and AMOs in order.
- Store buffer of 32 line entries with byte masks. In group mode a committed
  store merges into the youngest unsealed entry of its line and joins the
  entries between them into one atomic write group; coalescing stops on a rank
  conflict, at the group-line limit and on every sealing trigger (fence, AMO,
  MODE write, COMMIT, refused merge, watermark, drain timer, partial-cover
  load). Two stores a cycle, the second able to merge into the first's entry.
- Group sequencer: ownership probes and ReadUniquePrefetch for every line of
  the head group and the next sealed group that is not held in E or M,
  overlapped with the current group's locks and bulk write, lock phase started
  only with the parking buffer empty, locks in strictly ascending rank, squash
  and ordered ReadUnique or Upgrade on the reserved MSHR after a failed lock,
  merge of old data only from the operation that sets the lock, bulk write of
  up to four lines a cycle, all locks cleared in one cycle. AMOs (swap, add,
  and, or, xor, min, max, minu, maxu, 32 and 64 bits) run as one-line groups.
- L1 of 64 KB, 8 ways, with one tag copy per load port and one for the
  maintenance pipeline, eight data banks behind the RAM wrapper, state, lock
  and pin bits in flops, pseudo-LRU replacement that skips locked, pinned and
  disabled ways, and an in-order maintenance pipeline for snoops, fills, probes,
  locks and way-walk steps. A fill never waits for a write-back buffer: with a
  dirty victim and no free buffer it takes a clean or invalid way or completes
  without allocating. A grant that finds its line present keeps a dirty or
  locked copy.
- 16 MSHRs with merged load waiters, the last reserved for ordered requests
  with its own write-back buffer, two-phase write-back with cancel, CompAck,
  replay of waiting loads when a transaction ends without data.
- Snoops accepted by one fixed rule, parked when they hit a locked line (one
  slot per line of a group), Nacked when a prefetch snoop hits one, replayed
  after the unlock, and answered from write-back buffers; invalidation notices
  to the load queue.
- Two load ports with byte-granular forwarding from the SQ and the SB and
  replay on partial cover, missing store data, unknown older store address,
  older AMO, bank conflict, missing MSHR and invalidation in flight.
- APB registers for mode, drain timer, watermark, way enables, rank cap,
  commit, status and epoch, with event counters; the block leaves reset in
  narrow mode until firmware writes COMMIT.
- Reconfiguration while running: a WAY_ENABLE or RANK_CAP write seals the open
  region and starts a new epoch, enters narrow mode when the modulus changes,
  lets old-epoch groups drain under their own modulus, walks the disabled way
  (dirty lines written back with up to seven write-backs in flight, clean lines
  invalidated, notices sent) while new-epoch lock phases wait, and reports
  done; firmware then commits. Snoops are accepted by the same rule
  throughout.

## Layout

| folder | contents |
|---|---|
| `rtl/` | Verilog-2005 sources, `hsb.f` file list, `hsb_defs.vh` encodings, lint waivers |
| `dv/checkers/` | bound SystemVerilog checkers |
| `dv/tb/` | four-hart C++ Verilator testbench, home node and TSO reference |
| `dv/unit/` | unit testbenches of hsb_sb and hsb_grp |
| `dv/model/` | Murphi models of the protocol and the maintenance pipeline |
| `dv/formal/` | SymbiYosys proofs of single units and their wrappers |
| `dv/coverage/` | coverage report script, exclusions and known misses |
| `dv/mutants/` | mutant table and its draw and run scripts |
| `dv/tests/cases/` | test inputs written for this project |
| `doc/` | interface specification, microarchitecture, protocol models, verification, design review |
| `sw/` | register header |

## Builds

| parameter | large | small |
|---|---|---|
| SQ entries | 64 | 32 |
| SB entries | 32 | 16 |
| load ports | 2 | 1 |
| allocations, commits, transfers a cycle | 2 | 1 |
| L1 | 64 KB, 8 ways, 128 sets | 32 KB, 8 ways, 64 sets |
| MSHRs | 16 | 8 |
| lines per group | 16 | 8 |

The large build is the default parameter set of `hsb_top`; the small build is
the same RTL with the overrides in the Makefile (`G_small`).

## Running

`make lint elab test` is the test command. `.ci/run` installs what it needs,
runs it, and then runs `make coverage` (line, branch and cover-point coverage
from the data that the large build's top-level tests leave), `make formal`
(the SymbiYosys proofs in `dv/formal`) and `make mutants` (every row of
`dv/mutants/mutants.tsv`, as many rows at once as the machine has
processors). `make model` runs the Murphi models and `make synth`
synthesizes and times the block with the OpenROAD flow that `FLOW_HOME`
names, both outside CI.

## Measured results

Every figure below was measured by `make test` (the top-level and unit
testbenches it builds), on the build named. Targets are those of the
requirements of the block.

| figure | target | large | small |
|---|---|---|---|
| committed stores a cycle, sequential 8-byte stores, all lines owned, group mode | 1.9 / 0.95 | 2.000 | 1.000 |
| committed stores a cycle, 8-byte stores cycling over four lines | 1.9 / 0.95 | 2.000 | 1.000 |
| committed stores a cycle, stack-spill bursts | 1.9 / 0.95 | 2.000 | 1.000 |
| committed stores a cycle, each store to a different line | none | 0.615 | 0.500 |
| stores per data-array line write, four-line stream, group mode, reset drain timer and watermark | at least 8 | 31.7 | 16.0 |
| stores per line write, same stream, no coalescing / youngest entry only | none | 1.0 / 1.0 | 1.0 / 1.0 |
| committed stores a cycle, copy into lines that no block holds, home latency 20 cycles (slowest core) | none | 0.872 | 0.520 |
| lines of that copy first owned through ReadUniquePrefetch | none | 3,987 of 4,000 | 3,963 of 4,000 |
| cycles from a WAY_ENABLE or RANK_CAP write to STATUS done, full store and snoop traffic (`reconfig_time_1` to `_3`) | at most 2,000 | 1,892 | 936 |
| the same, worst over every reconfiguration test | none | 3,326 | 1,950 |
| largest answer time of a snoop to an unlocked line, cycles, over every top-level test | at most 12 | 9 | 9 |

The store streams are the top-level tests `throughput_*` and `write_count_*`,
the copy is `copy_stream_cold`, and the change times come from
`reconfig_time_1` to `_3` (full store traffic on four harts, snoops at the
highest accepted rate, every line of the disabled way dirty, the L2 side's
go-ahead within the bound of the interface specification), `firmware_*`,
`way_disable_locked*`, `dr9_walk_snoops` and `commit_withheld` (see the
verification chapter for how each measures). The snoop answer time is taken by
the bound snoop checker for every snoop that was neither parked nor held up by
the outbound channels, and the runner prints the largest over the run.

### Mutants

`make mutants` ran the 30 rows of the mutant table on every unit, with
`JOBS=2` and two rows at a time, on a shared eight-processor machine whose
load average was between 3 and 11. It passed.

| result | rows |
|---|---|
| killed by the named test | 26 |
| proved equivalent with eqy (M11 at reduced `hsb_sb` sizes, M26) | 2 |
| waived, equivalent at the ports (M12, M28) | 2 |
| survived | 0 |

The run took 21.6 minutes and 41 minutes of processor time, of which the
unchanged build took 5.6 minutes. The longest rows were M23 (5.5 minutes, a
rebuild of `hsb_sq` on one job), the `hsb_sb` unit rows (1 to 5 minutes each)
and M11 (3 minutes of proof).

### Synthesis

`make synth` runs the OpenROAD flow for ASAP7 on the large build and times
the netlist with OpenSTA at the slow (WC) and fast (BC) corners at 400 MHz,
before placement and without wire load. Yosys reads the RTL with the slang
front end, and ABC maps it with the flow's area script, which ends with the
same buffering and sizing steps as the speed script. Hierarchical synthesis
keeps every module above the platform's limit of 1,000 NAND2 equivalents as
a module of its own, so each unit and the line, read and forwarding modules
of the SB are mapped separately. hsb_l1 and hsb_mshr_arb fall below the
limit and are flattened into their parents, and the submodules of hsb_l1
keep its instance name (`u_l1.u_data`).

The constraints in `syn/constraints.sdc` give every port 500 ps of maximum
input and output delay, 50 ps of minimum input delay and 0 ps of minimum
output delay. Paths from `rst` are left out until placement buffers the reset
net. Each data bank maps to one fakeram7_256x256 (two stacked
fakeram7_64x256 in the small build), and each tag copy to five
fakeram7_128x64. `make synth SYN_UNIT=sq` synthesizes one unit from the same
config, with the default parameters of the unit, which are those of the large
build. `syn/report.py` prints the figures and fails on a missing or
unreadable report or on negative slack.

The table gives the whole block as measured by `make synth`, with each
unit's cells, area and the worst path that ends in it. Slack is in
picoseconds, area in square micrometres including the macros. Synthesis took
47 minutes and timing 4 minutes, wall-clock on a machine shared with other
builds.

| unit | cells | area | setup WC | setup BC | hold WC | hold BC |
|---|---|---|---|---|---|---|
| hsb_sq | 106,431 | 12,910 | 1,050.7 | 1,533.9 | 59.5 | 48.7 |
| hsb_sb | 412,818 | 46,477 | 575.1 | 1,511.7 | 101.6 | 49.9 |
| hsb_grp | 43,623 | 4,677 | -526.3 | 1,015.8 | 32.6 | 37.1 |
| hsb_fwd | 3,782 | 502 | 1,284.5 | none | 32.6 | 36.7 |
| hsb_l1 | 105,191 | 40,444 | -312.7 | 1,112.5 | 57.3 | 17.9 |
| hsb_mshr | 156,827 | 20,796 | -774.1 | 894.0 | 64.9 | 45.3 |
| hsb_snp | 8,797 | 1,185 | 1,282.0 | 1,819.0 | 61.0 | 37.2 |
| hsb_cfg | 1,940 | 259 | 516.4 | 1,516.0 | 65.5 | 50.4 |
| hsb_top | 19 | 2 | 1,051.2 | 1,319.3 | 87.8 | 43.2 |
| total | 839,428 | 127,252 | -774.1 | 894.0 | 32.6 | 17.9 |

The block misses 400 MHz at the slow corner, on two paths that the area
script maps badly and the speed script does not (see the known issues). The worst starts at `cfg_walk_way`
in hsb_cfg, and the next, at -387.9 ps, runs from the line states in
hsb_l1_state through the dirty-line search of hsb_l1_walk into hsb_grp. The
notice path from its register in hsb_l1_pipe through hsb_fwd to the MSHR
entries has 1,076.4 ps of setup slack at the slow corner (a report from the
notice registers on the netlist of the same run). The timing script lists
the worst path of each unit among the 50,000 worst endpoints of each check,
and no path into hsb_fwd is among them at the fast corner.

Before the whole block was measured, each unit was synthesized alone with
`make synth SYN_UNIT=<unit>`, where the 500 ps port delays stand in for the
neighbouring units and no path crosses a unit. The hsb_sb row was measured
with the area script. The other rows were measured earlier with the speed
script of ABC, and the hsb_sq row before its byte lanes were built without
shifts, which took the resource-sharing pass of Yosys from more than a
quarter of an hour to seconds.

| unit | cells | area | setup WC | setup BC | hold WC | hold BC | run time |
|---|---|---|---|---|---|---|---|
| hsb_sq | 117,662 | 13,583 | 963.6 | 1,509.1 | 87.8 | 43.2 | 38 min 53 s |
| hsb_sb | 415,187 | 46,475 | 352.9 | 1,103.6 | 32.6 | 42.1 | 38 min 15 s |
| hsb_fwd | 3,572 | 489 | 1,094.1 | 1,311.9 | 32.6 | 36.7 | 40 s |
| hsb_snp | 8,175 | 1,140 | 1,194.0 | 1,352.9 | 32.6 | 42.1 | 68 s |
| hsb_mshr | 169,678 | 21,097 | 259.8 | 1,017.0 | 63.1 | 43.2 | 8 min 15 s |
| hsb_l1 | 87,035 | 38,678 | 267.3 | 1,116.1 | 32.6 | 19.0 | about 14 min |
| hsb_grp | 31,076 | 3,129 | 761.8 | 1,299.1 | 62.3 | 43.6 | 3 min 0 s |
| hsb_cfg | 1,763 | 246 | 1,090.2 | 1,312.6 | 78.9 | 43.2 | 39 s |
| hsb_l1, small build, before the notice register | 60,849 | 36,143 | 254.5 | 1,021.9 | 32.6 | 27.2 | 5 min 8 s |

Most of the SB's area is its 16,384 data flops with their byte-write
multiplexers (32 hsb_sb_line, 19,220 square micrometres together), the four
bulk read ports (13,810) and the two forwarding searches (8,578). The hsb_l1
figures include its macros, 8 fakeram7_256x256 and 15 fakeram7_128x64 in the
large build and 16 fakeram7_64x256 and 10 fakeram7_128x64 in the small one
(`make synth SYN_UNIT=l1 SYN_BUILD=small`).

## Known issues

Each line gives the issue and its reason. Known test failures are also
listed, one per line, in `dv/tests/cases/known_failures.txt`.

- Changes that the tests time but do not check against the 2,000-cycle limit
  still take longer on the large build. `dr9_walk_snoops` (slow ownership
  grants for the shared lines and snoops at the highest accepted rate) saw a
  way disable take 2,136 cycles and a way enable 3,326, and
  `firmware_modulus` saw a modulus change take 2,036 cycles. Nearly all of
  that time is the drain of the old-epoch groups, whose lock phases wait on
  ordered requests that the home holds while other harts keep the same lines
  locked. The figures move by hundreds of cycles with small timing changes.
- The whole block misses 400 MHz at the slow corner before placement, with
  a worst setup slack of -774.1 ps (`make synth`, one run). Every path below
  -387.9 ps starts at `cfg_walk_way` in hsb_cfg. ABC buffers each bit inside
  hsb_l1_walk, where it selects the way of all 128 sets, as a chain of about
  35 buffers that takes 1.8 ns of the 3.25 ns of the worst path. The paths
  then run through the walk's dirty-line search and hsb_l1_pipe into hsb_mshr
  (-774.1 ps at an MSHR state flop), hsb_grp (-526.3 ps), the tag copy address
  (-312.7 ps) and the walk and pipeline registers (-191.0 and -163.6 ps). With
  those paths left out, the worst is -387.9 ps, from `state_vec` in
  hsb_l1_state to the probe registers of hsb_grp, where the area script maps
  the walk's search over the sets as a chain of about 60 gates (2 ns). hsb_l1
  synthesized alone fails on the same paths with the area script (-921.9 ps
  from the `cfg_walk_way` port, `make synth SYN_UNIT=l1`) and meets 400 MHz
  with the speed script (255.3 ps at the slow corner, `make synth SYN_UNIT=l1
  ABC_AREA=0`, 8 min 39 s), so the failures come from the mapping script. The
  speed script had not mapped the SB before its split after half an hour, and
  the whole block with the split SB has not been run with it. No RTL fix has
  been tried. A registered one-hot
  copy of the walk way and a search tree over the sets in hsb_l1_walk would
  take both paths off the mapper's choices. There is no `make pnr`.
- The proofs of `make formal` run at small sizes only. The hsb_grp proofs
  are bounded at depth 16 and the hsb_snp parking proof at depth 12, because
  neither a full proof nor a deeper bound finished within five minutes. No proof covers the answer time of a
  parked snoop after the unlock, or the lock rules of hsb_l1 (a locked line
  is never evicted, downgraded or supplied), which only the bound checkers
  assert in simulation.
- The mutant run takes about 40 minutes of processor time. The half-hour CI
  budget leaves it about 8 minutes, which needs about six free processors.
  This is estimated from the processor time and was not measured on a CI
  machine.
- M11 is proved with eqy only at reduced `hsb_sb` sizes, and M12 and M28 are
  waived (see the mutant notes).
- A copy into lines that no block holds drains well below the owned-line
  rates (see the table): prefetches leave a quarter of the ordinary MSHRs to
  loads, and the sequencer waits for every line of a group before its first
  lock and looks only one group ahead.
  In a test with two lines that every core shares and snoops at a high rate,
  a store took up to about 9,000 cycles to become visible; no test measures
  store-to-visibility time.
- In narrow mode a prefetch for the next group and the head group's ordered
  request were seen evicting each other's line in a set with seven enabled
  ways for about 1,000 cycles before the drain went on.
- While a walk runs it keeps every ordinary write-back buffer, including
  during its clean tail, so more fills complete without allocating then.
- The protocol models stay far below full size (two-way single-set caches,
  two-line groups, two ranks), and a group together with a load miss on one
  block is checked only by a hand run that did not finish.
- Some test set-up code (traffic mixes, firmware steps) is repeated between
  the top-level test files.
- The TSO checker leaves out of the coherence order a store that became
  visible inside its own block and was then lost with the dirty line in a
  reset, so loads of such bytes after a reset are checked less strictly.
