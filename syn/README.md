# Synthesis and timing on ASAP7

The LSU is synthesized one unit at a time at full size and timed whole. Every
leaf unit below the wiring levels `bsk_lsu` and `bsk_l1d` is run once through
the OpenROAD flow's synthesis (slang front end, ASAP7, `config.mk`). The wiring
levels are synthesized on their own with every unit as a black box, which
leaves their glue gates, the copy of the PMP registers and the unit instances.
The unit netlists are then stitched under that top, and OpenSTA times the whole
netlist at the slow corner (`WC`) with a 3.0 ns clock and the top's port delays
from `constraint.sdc`. Every path between units is timed as it is. The
flattened design is not synthesized, because ABC did not finish it in almost
two hours in an early run of `make synth`, which recorded no cell count.

## Running it

You start the run with `make synth`. It needs `FLOW_HOME`, `yosys`, `sta`,
`slang` and `timeout`, and it stays outside CI. Results are placed in
`build/synth/`, with one folder per unit under `units/`, the wiring levels
under `glue/`, the stitched netlist and its reports under `stitched/`, and the
tables in `summary.md`.

| Variable | Default | Meaning |
|----------|---------|---------|
| `SYNTH_UNITS` | every leaf unit in `synth.sh` | Units to synthesize again, separated by spaces. The other units keep their netlists from the earlier run in the output folder, so you must list every unit whose RTL changed |
| `SYNTH_JOBS` | 3 | Units synthesized at the same time |
| `SYNTH_UNIT_MINUTES` | 45 | Time limit of one unit's synthesis |
| `SYNTH_OUT` | `build/synth` | Output folder |
| `SYNTH_SUMMARY_ONLY` | 0 | Set to 1 to stitch, time and summarize the units already in the output folder, with the scripts and constraints of `syn/` |

A unit runs Yosys with one core, so three jobs take about three cores. On a
shared machine you should set `SYNTH_JOBS=1`. A whole run of commit c703619
took about 1 hour 50 minutes that way, most of it in `bsk_dtlb` (1,551 s),
`bsk_fwd_pred` (1,139 s) and `bsk_ssbf` (765 s).

Each unit records a digest of the source files that its netlist was built from
(`units/<unit>/sources.digest`), taken over their text as preprocessed by
slang with blank lines dropped. A comment or an unused define therefore leaves
it alone. A run of a few units checks every kept netlist against its own copy
of the RTL. A unit whose sources differ is not stitched and fails the run, so
you can list the changed units with `git diff --stat` and let the run catch any
you missed. The wiring levels are synthesized again in every run that is not
`SYNTH_SUMMARY_ONLY`. The digest does not cover `config.mk`, so a change of the
synthesis settings needs a full run.

## Units and parameters

A unit is named by its module. A module that is instantiated with different
parameters is listed once per parameter set, as `module:NAME=VALUE`, and its
netlist module is renamed to `module__NAME_VALUE`. The stitch step rewrites
every parameterized instance of the wiring netlist to the unit built with
exactly its values, so a netlist synthesized at one parameter set is never
stitched where another is used. Each unit netlist is flat and holds one module.
The run stops when a module is defined in two netlists, when an instance has
no unit at its parameter set, or when a unit is built but not instantiated.

## Constraints

`constraint.sdc` holds the top's port delays, derived from the port timing of
the interface specification. An input leaves a far-side register and arrives
600 ps after the edge. An output enters a far-side register and must arrive
600 ps before the edge, or 1,800 ps before it for a `ready` that the far side
uses in logic. Minimum delays are 40 ps on inputs and -20 ps on outputs.

`unit.sdc` holds what every unit shares (the clock, the minimum port delays
and a default split at half the period), and `budget/<unit>.sdc` gives each
port of a unit its own maximum delay (see Unit budget in the layout part). A
unit is timed alone under both, and its slack is reported beside the unit but
does not decide the run.

Paths from `rst_n` into registers are left out before placement, because the
reset net has no buffer tree yet. Both files set this false path only when
`BSK_UNPLACED` is set, which the scripts do. Only data pins are timed.

## Paths between units

A path that passes a pin of a unit instance must keep 150 ps of setup slack
(5% of the period) in the stitched netlist, for the wires between the units
that it crosses. This wire margin is the flow's own choice and not a figure of
the interface specification. It covers paths from an input port and to an
output port too, because a port sits at the edge of the LSU and its wire to the unit is not
part of the port delay. OpenSTA lists the worst such path of every endpoint
under the margin in `stitched/crossing.tsv`, with the units it passes in order
(`wiring` for a cell of the wiring levels, `port` for a top-level port). Note
that an endpoint gives only its worst path, so a path from a register can be
hidden behind a worse port path into the same endpoint.

`cross_check.sh` reads that list and prints it in `summary.md`. It also checks
the list against the per-unit ranking in `stitched/paths.tsv`, where every
path whose startpoint and endpoint lie in different units under the margin must
appear in the list with no more slack. A list that misses such a path, or a
line that cannot be read, fails the run.

## Results

| File | Contents |
|------|----------|
| `summary.md` | Cells, area, macros and budget slack per unit and for the wiring levels, then for the stitched netlist the commit of the RTL, the worst setup and hold slack with their failing endpoint counts, the total cells and area, the macro count, the worst path of the 15 worst pairs of units, the worst path into each unit, the paths between units under 150 ps and the five worst hold paths |
| `stitched/timing.rpt` | Clock, slack summary, ten worst endpoints, full paths, every failing setup endpoint, the worst hold paths and every failing hold endpoint of the whole netlist |
| `stitched/paths.tsv` | The 200 worst setup endpoints of each unit, of the wiring levels and of the output ports, with their startpoints |
| `stitched/crossing.tsv` | The worst path between units of every endpoint under 150 ps, with the units it passes |
| `stitched/sta.log` | OpenSTA output of the stitched run |
| `units/<unit>/timing.rpt` | The same report for one unit under its budget |
| `units/<unit>/flow.log` | Flow output, with the Yosys log under `work/logs/` |

Endpoints are ranked per unit because the worst endpoints of one unit can fill
any list taken over the whole design.

## Failures

`make synth` fails in these cases:

- a unit's synthesis stops with an error or passes its time limit;
- a netlist, `synth_stat.txt`, the elaborated design or a report section is
  missing;
- a kept unit netlist was built from sources other than the RTL copy of the
  run;
- OpenSTA cannot link a cell, finds an unconstrained endpoint or stops before
  the end of its script;
- a worst slack is not a number, a line of a failing-endpoint list or of the
  list of paths between units cannot be read, the count of failing endpoints
  disagrees with the worst slack, or the list of paths between units misses a
  path of the ranking;
- the stitched netlist has a negative setup slack;
- a path between units keeps less than 150 ps of setup slack.

A unit that did not finish is left as a black box in the stitched netlist, so
the other paths are still timed and reported, and the run still fails. The
tables are written in every case that reaches the stitched timing.

## Hold

Hold slack is reported at the slow corner but does not decide the run. Before
placement the clock is ideal and the wires have no delay, so the hold figure
does not predict the routed design. Hold is repaired and signed off at the fast
corner in layout.

The hold failures left are port inputs that reach a macro pin with no logic in
between. The RAM macros ask for a flat 50 ps hold time, and an input arrives 40
ps after the edge at the earliest, so `s_cresp_id`, `s_cresp_beat` and
`s_cresp_data` give -10 ps at the write address and data pins of the MSHR fill
buffer. A register in front of the fill buffer would add a cycle to every fill
for a fault that a delay cell on each input repairs, so layout is left to
insert them.

## Last run

A whole `make synth` with `SYNTH_JOBS=4` of commit 869027c took about 30
minutes on an otherwise busy machine and failed on three paths between units,
all from `u_sb/mask_reg[3][63]` through `bsk_l1_lanes`, `bsk_l1_banks` and
`bsk_l1_ctrl` into the event count of `bsk_ssbf` (66.0, 117.7 and 149.8 ps).
The last gate of that path was the SSBF's count select on `s_rw_valid`, which
now meets only a flop (the count of the held event is added a cycle later).
The changed units were then synthesized again with `SYNTH_UNITS` on a copy of
that run: `bsk_ssbf` (commit 705c42e), both load pipes and `bsk_sb` (commit
d8a777a), and `bsk_l1_lookup` and `bsk_l1_probe` (the RTL of this tree). Every
other unit keeps its netlist of commit 869027c, whose RTL this tree keeps.

The stitched run of this tree's RTL passes. It has a worst setup slack of
+264.0 ps (a `pmpaddr` register of the wiring levels into `wait_wb_reg` of
`bsk_mshr`), no path between units under 150 ps and 572,117 cells with
121,296.5 um^2, with 32 fakeram_256x64, 64 fakeregfile_128x64 and 36
fakeregfile_64x64 macros. The worst hold slack is -10.0 ps on 280 endpoints,
all of them `s_cresp_*` inputs into the fill-buffer macro of `bsk_mshr` (see
Hold).

The former failing path, into `u_ssbf/event_seen_reg`, kept +229.9 ps in the
run of commit 705c42e. It arrived 2,760.7 ps after the edge and passed about
60 gates: 830 ps in the store buffer's drain choice, 200 ps in the lanes,
900 ps in the bank order and 735 ps in the control pipe's line event. The
budget of this tree was derived from that run, and once the layout allowance
is added the path no longer leaves the wire margin, so the budget gives its
SSBF end no time (see Budget of this tree). With the lookup and probe of this
tree the worst path into that flop keeps +340.5 ps.

# Layout on ASAP7

The LSU is past 40,000 cells, so it is laid out unit by unit. Every leaf unit
that `make synth` synthesizes is taken on its own through the stock OpenROAD
flow, from synthesis to the final routed database, with `config.mk`, the
shared constraints `unit.sdc`, the unit's budget `budget/<unit>.sdc` and its
own settings file `pnr/<unit>.mk`. Both the
slow corner (`WC`) and the fast corner (`BC`) are loaded (`CORNERS = WC BC`),
so the flow repairs setup and hold at both. The RAM macros are placed with a
halo of 2 um on each side (`MACRO_PLACE_HALO = 2 2`).

## Running it

You start the run with `make pnr`. It lays out the units that have a settings
file and then checks every unit's reports. `make pnr-report` runs the check
alone on the layouts already in `build/pnr/`. Both stay outside CI and need
`FLOW_HOME`, `openroad`, `yosys`, `slang` and `timeout`.

The units run side by side from a queue, the longest first. A unit starts
when its cores and its memory estimate fit beside the units already running,
and a unit that does not fit lets a smaller one behind it start. The eleven
large units (`bsk_mshr`, `bsk_ssbf`, `bsk_sq`, `bsk_fwd_pred`, `bsk_dtlb`,
`bsk_l1_ctrl`, `bsk_verify`, `bsk_sb`, `bsk_dsc`, `bsk_wbb` and
`bsk_l1_banks`) are counted at 14 GB, because the detailed router took up to
13.7 GB for them, and the others at 4 GB. On the 8 cores and 24 GB of the
machine used here, one large unit therefore runs at a time on 5 cores, beside
one small unit on 3 cores, and the large units set the length of the run.

| Variable | Default | Meaning |
|----------|---------|---------|
| `PNR_UNITS` | every leaf unit in `pnr.sh` | Units to lay out, separated by spaces. The other units keep their layouts from the earlier run |
| `PNR_CORES` | 3 | Cores given to the flow (`NUM_CORES`) of a small unit |
| `PNR_LARGE_CORES` | the machine's cores less `PNR_CORES` | Cores given to the flow of a large unit |
| `PNR_MEMORY_GB` | the machine's memory less 3 GB | Memory that the estimates of the running units may add up to |
| `PNR_JOBS` | the machine's cores | Units that may run at once |
| `PNR_UNIT_MINUTES` | 240 | Time limit of one unit's flow |
| `PNR_OUT` | `build/pnr` | Output folder |
| `PNR_TARGET` | `finish` | Flow target to stop at, for example `floorplan` or `place` to check a unit's floorplan, macro placement and pin placement before a full run. A unit stopped early fails the check, because it has no sign-off figures |

Each unit gets a folder `units/<unit>/` with a copy of `rtl/` and `syn/`, the
flow's work folder, the flow output (`flow.log`), its exit code and run time,
and the commit it was laid out from. Because every unit has its own copy, two
runs with different `PNR_UNITS` can share the output folder.

## Unit settings

A settings file is included at the end of `config.mk` when the flow runs for
that unit. It names the size that the unit is laid out at (`BSK_PNR_SIZE`) and
may change the floorplan or set size defines through `VERILOG_DEFINES`. The
flow also runs `pnr/signoff.tcl` after its final report, which writes the
figures that the check reads into `6_signoff.rpt`.

A unit may also have its own constraint file `pnr/<unit>.sdc`. `pnr.sh`
joins `unit.sdc`, the unit's own file and its budget file, in that order, and
gives the flow the joined file, because the flow copies the constraint file
into its results and a `source` of another file would not find it there.

A unit with up to 40,000 cells after synthesis is laid out at full size. A
unit past 40,000 cells is laid out at the largest size under 40,000 cells that
the size defines of `bsk_defines.vh` give. Only tables inside the unit are
made smaller, so its ports keep their full widths and the unit's budget file
applies unchanged. The settings file of such a unit gives the size, the defines, and
the cell count of its synthesis with the commit that was synthesized.

| Unit | Cells at full size | Layout size | Defines | Cells | Area (um^2) | Macros | Budget slack (ps) | Commit |
|------|-------------------:|-------------|---------|------:|------------:|--------|------------------:|--------|
| `bsk_fwd_pred` | 90,030 | 128 load and 32 store entries, 16 sets, stamps of a 64-entry SQ | `BSK_LDPRED_W=7` `BSK_STPRED_W=5` `BSK_SSID_W=4` `BSK_SQ_IDX_W=6` | 36,547 | 5,547.3 | 4 fakeregfile_128x64 | +743.5 | `8321066` |
| `bsk_dtlb` | 74,371 | 12 entries, 6 wait slots | `BSK_DTLB_N=12` `BSK_DTLB_WAIT_N=6` | 38,446 | 5,110.9 | none | +236.9 | `68a5cb6` |
| `bsk_ssbf` | 68,975 | 64 rows | `BSK_SSBF_ROW_W=6` | 38,208 | 7,871.6 | 12 fakeregfile_128x64 | +631.7 | `c703619` |
| `bsk_sb` | 49,637 | 4 entries | `BSK_SB_W=2` | 28,496 | 3,469.1 | none | +658.4 | `271e81a` |

The reduced sizes were measured with `synth_unit.sh` run on one unit at a
time with `BSK_PNR_UNIT` set, so the flow read the settings file as it does in
layout. Budget slack is that of the unit alone under the earlier budget,
which gave every port 40% of the period. The full-size
counts are those of the last `make synth` run of each unit (commit `c703619`,
except `bsk_ssbf`, which is from commit `d3ac1de`).

The predictor tables are scaled together, and halving them all still leaves
49,042 cells. The stamp table follows the SQ, which cannot go below 64
entries. A DTLB wait slot pins at most one entry, so the DTLB must have more
entries than slots. Six slots are kept, because the DTLB unit test misses six
parts at once, and 13 entries with six slots have 40,023 cells.

`sb_unit`, `dtlb_unit` and `verify_random` (which contains the SSBF) pass at
these sizes when they are built with the defines of the table, and the
top-level tests `top_drain_race` and `top_random` pass with `BSK_SB_W=2`.
You build a test at another size by giving its defines and an output folder of
its own, for example
`TEST_ROOT=build/sizes make run-dtlb_unit 'dtlb_unit_DEFINES=+define+BSK_DTLB_N=12 +define+BSK_DTLB_WAIT_N=6'`.
`fwd_pred_random` fails at the reduced predictor size, because its model is
written for the full tables, so that size is checked by synthesis only.

The units over 20,000 cells that hold RAM macros (`bsk_l1_banks`, `bsk_mshr`,
`bsk_l1_ctrl` and `bsk_sq`) keep one free site on each side of every cell
through placement (`CELL_PAD_IN_SITES_GLOBAL_PLACEMENT` and
`CELL_PAD_IN_SITES_DETAIL_PLACEMENT`). In the units routed before, about 80%
of the violations after the first pass of the detailed router were M2
end-of-line and spacing conflicts between the pins of abutting cells, while
global routing had no overflow on any layer. The padding raises the lowest
density at which the cells fit, so these units set their placement density a
fifth of the way from that bound to full density (`PLACE_DENSITY_LB_ADDON`)
instead of the fixed 0.55.

`bsk_l1_banks` widens the side halo of its 32 macros to 4 um. With 2 um the
macro placer set them in columns 4 um apart, which leaves no rows between them,
and clock tree synthesis could not place a leaf buffer (DPL-0036).

## Unit budget

A unit laid out alone sees its neighbours inside `bsk_lsu` only through its
port delays. Each port of a unit is given a boundary time, the point in the
cycle (ps after the ideal clock edge) by which its driver must have delivered
the signal and from which its receiver may use it. The driver's unit is timed
with an output delay that ends at that time, and every receiving unit with an
input delay that starts there. Since one net has one boundary time, the parts
of any path that different units own can never overlap, however many units
the path crosses.

The boundary times are derived from the stitched timing of `make synth`, in
which every path between units is timed whole at the slow corner with the
top's port delays of `constraint.sdc`. You write them with

    syn/budget.sh

which reads `build/synth` (or `SYNTH_OUT`), writes `budget/<unit>.sdc` for
every unit instance, and then times every unit netlist of that run under its
new budget. Each file names the RTL commit of the synthesis it came from. The
files are committed, and the sign-off check fails a layout whose budget file
has changed since. Run the generator again only when a unit cannot meet its
budget, because it rewrites the budget of every unit.

After a change to the RTL of a few units you can rewrite their budget files
alone and keep the layouts of the others:

    BUDGET_UNITS="bsk_store_pipe bsk_load_pipe__PIPE_0" syn/budget.sh

Units are named as their budget files are. The other files are read but not
written, and every net that a rewritten unit shares with a kept unit takes
the kept unit's time on both sides (that of a kept driver, or else the
earliest of the kept receivers). The two sides of such a boundary therefore
still meet. A boundary that passes gates of the wiring levels is not pinned,
because the nets on its two sides differ, so a path through such gates can
be given more than the period. Only the rewritten units are timed under their
new budget.

For each unit pin and each edge (rise and fall) the generator takes the
latest arrival `A` and the setup slack `S` of the worst path through the pin,
after raising every cell delay by 10% as an allowance for the wires and
buffers that layout adds inside a unit. The boundary time is

    b = A + (S - 150 ps) / 2

which lies halfway between the arrival and the latest time that still leaves
the wire margin at the end of the path. Inputs round up to 1 ps and outputs
round down, so rounding only widens the gap between the two sides.

A net with no timed path gives the whole period to the side that has one. A
constant has no arrival, so its receivers may use it from 0 ps while its
driver has until 2,850 ps (the period less the wire margin). A net that is
driven in time but not read on any timed path, such as an input that a unit
leaves unused, gives 2,850 ps to its driver and to every receiver. A receiver
whose own loads lie on no timed path takes the slack at the driver, which is
that of the worst path through the net.

The reset is held inactive while the data paths are timed, because its own
arrivals would mix with theirs at every gate it reaches. It runs from the top
port straight to every unit, so each unit's `rst_n` takes the top's input
delay (600 ps) as its boundary, and paths from `rst_n` to a unit's outputs
are left to the stitched runs, which time them with the top's port delays.

After writing the files, `budget.sh` reads every budget file back, the kept
ones of a partial run too, and compares the two sides of each net between
unit pins in the stitched netlist. It fails when a receiver starts before the
driver of its net ends, on either edge, and prints the net, both pins and
their times (the full list is in `build/budget/budget.log`). Only a constant
net may give its driver 2,850 ps and its receivers 0 ps. A partial run
therefore also fails when two files disagree on a shared net. Nets that pass
gates of the wiring levels are not compared.

Every port delay is counted from the clock pin of one of the unit's own
registers (`-reference_pin`). After clock tree synthesis the flow propagates
the clock inside the unit, and a neighbour hanging off the same tree launches
and captures about as late as this unit's own registers, at each corner.
Before clock tree synthesis the clock is ideal and the reference pin adds
nothing.

| Delay | Value |
|-------|-------|
| Output, maximum | period - `b` |
| Input, maximum | `b` + 150 ps |
| Input to output, maximum | period + 150 ps + 150 ps, which leaves the unit `b(out) - b(in)` |
| `rst_n` to output | not timed in the unit |
| Input, minimum | 40 ps, the clock-to-output of a far-side register |
| Output, minimum | -20 ps, the hold time of a far-side register |

The 150 ps of an input delay is the wire margin, so a path into a register
ends 150 ps before the edge. A path from an input straight to an output gets
that margin back through its maximum delay, because the margin belongs to the
whole path and is taken once, where the path ends in a register. The other
150 ps of that maximum delay stands for the unit's insertion delay. OpenSTA
adds the clock latency of the input's reference pin to the arrival of such a
path but not that of the output to its required time, even with
`-ignore_clock_latency`, so the slow-corner insertion of the units laid out
so far is added back. A unit whose tree is shorter (`bsk_l1_flush` reached
76 ps) gets the difference as extra room on its feedthroughs, and one whose
tree is longer loses it. The 40 ps and 20 ps are the register figures of the
port timing in the interface specification.

The flow leaves the ports of a unit unbuffered (`DONT_BUFFER_PORTS` in
`config.mk`). A buffer at each port would charge the drive of the wires
between units to the units on both sides, and a short feedthrough lost its
budget to the two buffers (`bsk_l1_flush` missed it by 23.0 ps). The wire
margin covers those wires.

The minimum delays follow the corner through the reference pin. A budget with
fixed insertion delays instead (60 ps at `BC` and 150 ps at `WC`, each side
taking the corner where its own hold check is hardest) was tried first on
this tree. It asks about 90 ps of extra hold delay on every short path at the
other corner, where a real neighbour is just as fast or slow as the unit.
`bsk_l1_flush` routed under it with -12.1 ps of hold slack at `BC`, and
`bsk_snoop` stopped in clock tree synthesis when the hold repair reached its
buffer limit (RSZ-0060) after 860 buffers with -14.4 ps left. The skew
between the clock trees of two units is not in the unit budget. It is timed
when the routed units are timed together (see below).

### Why the budget adds up

Every kind of path meets the period when each unit meets its budget:

- From a register in one unit to a register in the next, the first unit must
  deliver by `b(out)` and the second must finish by the period less 150 ps,
  counted from `b(in)`. The receiver's `b(in)` is at least the driver's
  `b(out)`, because both pins see the same arrival and the receiver's slack
  is no smaller. The two parts add up to at most the period less 150 ps.
- Through one or more feedthroughs, each unit on the way owns
  `b(out) - b(in)` of its own pins, and the sum runs from the first unit's
  `b(out)` to the last unit's `b(in)`, so the same bound holds.
- From an input port of `bsk_lsu` the stitched arrival already contains the
  600 ps input delay of `constraint.sdc`, and to an output port the stitched
  slack already contains the 600 ps or 1,800 ps output delay. The boundary
  times therefore lie inside the window that the top leaves, with the wire
  margin before the output delay.

In every case the 150 ps that no unit owns is left for the wires between the
units, as in the stitched run of `make synth`. The split is also feasible. On
each edge the arrival grows by at least the delay of every timing arc along a
path, and so does the required time (the arrival plus the slack). Their mean,
and with it the boundary time, grows by at least as much, so every unit's part
of a path with 150 ps of stitched slack (after the allowance) is at least its
own delay with the allowance. A path with less slack takes the shortfall
from the units at its two ends, half at each boundary, while a feedthrough
in the middle keeps its allowance. `budget.sh` checks the result by timing
every unit netlist under its budget, and it fails when a unit misses it.

### Budget of this tree

Every budget file of this tree was derived in one run of `budget.sh` from the
stitched synthesis of commit 705c42e (commit 869027c with the SSBF count
change). The files before it came from four runs over several commits and no
longer agreed on shared nets. Units derived while `bsk_dtlb` was a black box
gave the pipes the whole period on the DTLB nets, the constant `s_pr_cause`
bits pinned the load pipes' inputs to the end of the period, and the
boundaries of `mode_way_en` and `lock_set` sat before the clock-to-output of
their registers. The generator was then mended so that a net with an arrival
but no timed path gives one time to its driver and every receiver, and
`budget.sh` checks that no receiver starts before its driver ends. That
changed only inputs with no loads (`m_tlb_hit` of the pipes, `s_rxr_value` of
`bsk_verify` and 48 `pmpcfg` bits of `bsk_dtlb`).

The table gives each unit's slack under its file, timed on the netlists of
that run (full sizes). Six units miss it. The load pipes, `bsk_sb` and
`bsk_l1_lookup` and `bsk_l1_probe` were synthesized again on their RTL of this
tree under the same files. Both load pipes then miss by 53.9 ps on
feedthroughs from `m_tlb_chk_fault` to `forward` and from `s_ld_base` through
the address add to `m_tlb_va`, and `bsk_sb` keeps +35.9 ps at full size.
`bsk_ssbf` misses by 16.4 ps at every size, because its input `s_rw_valid`
ends the long path of Last run and takes the end of the period (2,850 ps), so
the flop it feeds has no time left for its setup. Only a shorter path in the
store buffer, the lanes, the bank order or the control pipe, followed by a new
derivation, can move that boundary.

| Unit | Slack (ps) | Unit | Slack (ps) |
|------|-----------:|------|-----------:|
| `bsk_atomics` | 57.6 | `bsk_load_pipe` `PIPE=0` | -2.2 |
| `bsk_csr` | 19.5 | `bsk_load_pipe` `PIPE=1` | -5.5 |
| `bsk_dsc` | 11.1 | `bsk_lq` | 349.9 |
| `bsk_dtlb` | 99.8 | `bsk_mshr` | -11.1 |
| `bsk_fwd_pred` | 56.1 | `bsk_sb` | -17.0 |
| `bsk_l1_banks` | 61.8 | `bsk_snoop` | 19.7 |
| `bsk_l1_ctrl` | -17.7 | `bsk_sq` | 101.8 |
| `bsk_l1_flush` | 91.4 | `bsk_ssbf` | -16.4 |
| `bsk_l1_lanes` | 15.6 | `bsk_ssn_tracker` | 23.2 |
| `bsk_l1_lookup` | 32.6 | `bsk_store_pipe` | 11.5 |
| `bsk_l1_probe` | 35.3 | `bsk_verify` | 29.1 |
| | | `bsk_wbb` | 71.0 |

Two limits of the generator are left. On many timed nets a receiver's time is
later than its driver's (up to about 200 ps), because each receiver places its
boundary from the slack at its own loads, so that time belongs to neither
side. In a run with `BUDGET_UNITS`, a constant net still gives its receivers
the kept driver's 2,850 ps, which the check cannot tell from a real time.

### Units that count from a macro clock

Two units name a macro clock pin as their reference in `pnr/<unit>.sdc`,
because their macros see a clock that differs from their registers. The file
comes before the budget file, which uses the pin for the maximum delays too.
OpenSTA keeps one reference pin per port, so the maximum and the minimum
delay of a port move together.

| Unit | Ports counted from the macro clock | Reason |
|------|------------------------------------|--------|
| `bsk_l1_banks` | inputs | The clock reaches the 32 macros about 400 ps and the registers about 540 ps after the edge at the slow corner on its 252 um die. Counted from a register, an input into a macro pin would be timed 140 ps late, which hides hold failures at the macros |
| `bsk_mshr` | inputs and outputs | The `s_cresp_*` inputs reach the write pins of the fill-buffer macros with no logic between |

The fill-buffer macros ask for 50 ps of hold, 10 ps more than the earliest
arrival after the launching edge, so the stitched netlist misses hold on the
`s_cresp_*` inputs by 10 ps. Counted from a fill-buffer write clock pin they
show the same -10 ps at both corners, and the flow's hold repair inserts the
delay cells. The unit's settings repair hold with a margin of 20 ps
(`HOLD_SLACK_MARGIN`), because the hold slack of the units routed so far fell
by up to 11 ps between global routing, where the last repair runs, and
sign-off.

The reset is timed as a data input, because the flow builds its buffer tree
during layout. The RAM macros come with one timing view, so the same macro
timing is used at both corners.

### Timing the routed units together

A unit that meets its budget does not prove the design. The insertion delays
of the units differ, and the wires between the units are not placed. Before a
release claim you time the routed units together:

    SYNTH_OUT=build/synth PNR_OUT=build/pnr syn/pnr_top.sh

The script takes the stitched wiring levels of `make synth`, replaces every
unit by its routed netlist (`6_final.v`) with its extracted wires
(`6_final.spef`), propagates the clock through each unit's own tree, and
times the whole design with `constraint.sdc` at `WC` and `BC`. It fails when
a unit has no routed layout, on any negative setup or hold slack, and on any
path between units with less than 150 ps of setup slack at `WC`, which is
what the unplaced wires between the units may take. The units laid out at
reduced sizes keep their full port widths, so they can be stitched, but their
inner paths are those of the reduced tables. Results are placed in
`$PNR_OUT/top/` (`timing.rpt`, `crossing.tsv`, `sta.log`).

This check has not run on routed units, because not every unit has been
routed under the current budget. Its timing script was run twice by hand. On
the synthesized unit netlists of `make synth` alone it gave the stitched
figures (+55.3 ps of setup at `WC` and 239 paths between units under 150 ps).
With the routed `bsk_l1_flush` and its extracted wires in place of its
netlist, the setup figures stayed the same and the hold slack at `WC` fell
to -66.5 ps at the registers of `bsk_l1_flush`, which capture through their
clock tree while the neighbours, which have no tree yet, launch at the ideal
edge. A run on a mix of routed and synthesized units
therefore says nothing about hold.

## Sign-off check

`pnr_report.sh` prints one line per unit. The figures are taken from the final
database after parasitic extraction.

| Column | Meaning |
|--------|---------|
| size | Size named in the settings file (`BSK_PNR_SIZE`) |
| synth | Cells after the flow's own synthesis |
| cells | Standard cells, without fill and tap cells |
| macros | RAM macros |
| area | Area of the cells and macros (um^2) |
| util | That area over the core area (%) |
| wns, whs | Worst setup and hold slack at each corner (ps) |
| drc | Violations left by the detailed router (`5_route_drc.rpt`) |
| unrouted | Signal nets with two or more pins and no wire |
| rtl | Digest of the unit's own sources as the flow read them |

A unit whose settings name input ports in `BSK_PNR_HOLD_PORTS` (`s_cresp_*` in
`bsk_mshr`) also gets the worst hold slack of the paths from those ports at
each corner (`port_hold_ps_WC`, `port_hold_ps_BC`) and the number of their
endpoints (`port_hold_endpoints`) in `6_signoff.rpt`, printed on a second line
below the unit. The full worst path at each corner is written to
`6_port_hold.rpt`. The unit fails when either slack is negative or when the
ports reach no endpoint.

A layout counts only when it was made from the RTL of the tree. The unit's own
files are the ones named in its elaborated design. Each of them is
preprocessed with the defines file (`slang -E`), and the digest of the copy
that the flow read must equal the digest of the same files in the tree. A
define that the unit does not use, a comment or a blank line leaves the digest
alone, while a changed file of the unit or a changed define that it uses marks
it as changed. The unit's settings file, its own constraint file if it has
one, its budget file, `unit.sdc` and `config.mk` must also be the same as the
copies that the flow read, and the unit must have a budget file.

With `PNR_RECORD=1`, `make pnr-report` writes a record of every unit whose
layout it could read to `syn/pnr/runs/<unit>.txt`, whether it passes or not. It holds the unit's report line, the commit it
was laid out from, its run time and flow cores, and its source digest with the
list of its files. The records are committed, because the output folders are
not. The check also reads the layout table of the README. A row with a source
digest fails unless the unit's record gives the same digest and the files that
the record names still give it in the tree, and a row that claims a pass needs
a record of a passing layout. A row without a digest is taken as not laid out.
When the RTL of a laid-out unit changes, its row fails the check until the
unit is laid out again.

A unit fails the check when it has no settings file, no size or no layout,
when its flow did not finish, when its sources or settings have changed, when
its synthesis has no cell count or more than 40,000 cells, when a report or a
figure is missing or a line cannot be read, when the router's own last
violation count differs from its report, or when it has a negative slack, a
DRC violation or an unrouted net. `make pnr` fails when any unit fails, so a
unit that was never laid out is never counted as a pass.

## Runs on this tree

The layout table of the README gives every unit's state, as `make
pnr-report` found it on the output folders of the runs below, and the records in
`pnr/runs/` hold the same lines. The units were started with

    syn/pnr.sh with PNR_UNITS=<units> PNR_OUT=<folder>

and two or three such runs side by side, small units on two cores and large
ones on two or three, on a machine that test builds, unit syntheses and
`.ci/run` shared. The commit of each layout is in its record. Every layout
was made under the budget files of commit 3a3413c.

`bsk_l1_lookup` returns to 40% utilization with a side halo of 4 um on its 16
macros, which leaves rows for the clock buffers that clock tree synthesis could
not place at 2 um (DPL-0036). It and `bsk_l1_probe` place the clock pin at the
middle of the bottom edge (`pnr/clock_pin.tcl`), which shortened the insertion
delay of the probe's reference register at clock tree synthesis. `bsk_snoop`
runs at 25%, because its 1,393 pins need more than the places on the die edge
that 40% gives.

The cell counts at reduced size in Unit settings are of the commits named
there. `bsk_ssbf` at 64 rows now has 37,567 cells after synthesis, and the
4-entry `bsk_sb` of this tree, whose fill logic changed, was not synthesized alone.
