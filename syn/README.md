# Synthesis and timing on ASAP7

The LSU is synthesized one unit at a time at full size and timed whole. Every
leaf unit below the wiring levels `bsk_lsu` and `bsk_l1d` is run once through
the OpenROAD flow's synthesis (slang front end, ASAP7, `config.mk`). The wiring
levels are synthesized on their own with every unit as a black box, which
leaves their few glue gates and the unit instances. The unit netlists are then
stitched under that top, and OpenSTA times the whole netlist at the slow corner
(`WC`) with a 3.0 ns clock and the top's port delays from `constraint.sdc`.
Every path between units is timed as it is. The flattened design (525,746
cells over the units in the last run) is not synthesized, because it does not
get through ABC in useful time.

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

A unit runs Yosys with one core, so three jobs take about three cores.

Each unit records a digest of the source files that its netlist was built from
(`units/<unit>/sources.digest`), taken over their text as preprocessed by
slang with blank lines dropped. A comment or an unused define therefore leaves
it alone. A run of a few units checks every kept netlist against its own copy
of the RTL. A unit whose sources differ is not stitched and fails the run, so
you can list the changed units with `git diff --stat` and let the run catch any
you missed. The digest does not cover `config.mk`, so a change of the synthesis
settings needs a full run.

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

`unit.sdc` gives every port of a unit 40% of the period. It is a quick check
of one unit on its own, and its slack is reported beside the unit but does not
decide the run.

Paths from `rst_n` into registers are left out before placement, because the
reset net has no buffer tree yet. Both files set this false path only when
`BSK_UNPLACED` is set, which the scripts do. Only data pins are timed.

## Results

| File | Contents |
|------|----------|
| `summary.md` | Cells, area, macros and budget slack per unit and for the wiring levels, then for the stitched netlist the commit of the RTL, the worst setup and hold slack with their failing endpoint counts, the total cells and area, the macro count, the worst path of the 15 worst pairs of units, the worst path into each unit and the five worst hold paths |
| `stitched/timing.rpt` | Clock, slack summary, ten worst endpoints, full paths, every failing setup endpoint, the worst hold paths and every failing hold endpoint of the whole netlist |
| `stitched/paths.tsv` | The 200 worst setup endpoints of each unit and of the output ports, with their startpoints |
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
- a worst slack is not a number, a line of a failing-endpoint list cannot be
  read, or the count of failing endpoints disagrees with the worst slack;
- the stitched netlist has a negative setup slack.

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

`make synth` timed the RTL of commit d3ac1de, which is the RTL of this tree,
with all 23 units mapped. The nine units whose sources had changed were
synthesized again in that run with `SYNTH_UNITS` (the "Synthesis" column of
`summary.md` gives each one's time, from 65 s for `bsk_atomics` to 1,736 s for
`bsk_dtlb`). `bsk_l1_ctrl` and `bsk_l1_lookup` were kept from the two runs made
for the pinned-way register and the lookup change, and the other units from the
run before, because their source digests match. Budget slack is the unit alone
under `unit.sdc` and does not decide the run.

| Unit | Cells | Area (um^2) | Macros | Budget slack (ps) |
|------|------:|------------:|--------|------------------:|
| `bsk_fwd_pred` | 96,869 | 11,983.1 | none | +1,068.5 |
| `bsk_ssbf` | 68,975 | 14,859.7 | 24 fakeregfile_128x64 | +364.5 |
| `bsk_dtlb` | 51,662 | 7,413.3 | none | -325.4 |
| `bsk_sb` | 46,378 | 5,827.5 | none | -106.0 |
| `bsk_mshr` | 36,200 | 5,618.3 | 4 fakeregfile_64x64 | -449.8 |
| `bsk_sq` | 36,100 | 7,237.6 | 10 fakeregfile_128x64 | +1,134.4 |
| `bsk_verify` | 31,433 | 4,130.8 | none | -462.0 |
| `bsk_l1_ctrl` | 28,994 | 5,288.0 | 8 fakeregfile_64x64 | -640.6 |
| `bsk_dsc` | 28,186 | 3,494.1 | none | -512.7 |
| `bsk_l1_banks` | 22,508 | 24,593.1 | 32 fakeram_256x64 | -97.6 |
| `bsk_wbb` | 11,607 | 1,761.0 | none | +532.7 |
| `bsk_csr` | 8,880 | 1,181.3 | none | +307.4 |
| `bsk_load_pipe` (`PIPE=0`) | 8,072 | 1,166.8 | none | -319.1 |
| `bsk_load_pipe` (`PIPE=1`) | 8,072 | 1,166.8 | none | -319.1 |
| `bsk_lq` | 8,038 | 3,831.1 | 10 fakeregfile_128x64 | +1,328.6 |
| `bsk_ssn_tracker` | 6,301 | 763.2 | none | -289.5 |
| `bsk_l1_lanes` | 6,015 | 751.2 | none | +315.3 |
| `bsk_l1_lookup` | 5,672 | 4,407.2 | 16 fakeregfile_64x64 | +133.6 |
| `bsk_store_pipe` | 5,359 | 785.1 | none | -292.9 |
| `bsk_l1_probe` | 4,667 | 2,384.9 | 8 fakeregfile_64x64 | -266.8 |
| `bsk_atomics` | 3,260 | 488.3 | none | +435.2 |
| `bsk_snoop` | 2,293 | 373.1 | none | +355.0 |
| `bsk_l1_flush` | 274 | 36.6 | none | +432.6 |
| `bsk_lsu` wiring levels | 13 | 0.9 | none | |
| Total | 525,828 | 109,543.0 | 32 fakeram_256x64, 44 fakeregfile_128x64, 36 fakeregfile_64x64 | |

The stitched netlist meets 3.0 ns with a worst setup slack of +33.4 ps and no
failing endpoint. The worst path into each unit follows.

| Slack (ps) | From | To | Endpoint |
|-----------:|------|----|----------|
| +33.4 | port (`s_pmpaddr`) | load pipe 0 | `u_fwd.s4_wake_reg[0]` |
| +55.7 | port (`s_pmpaddr`) | load pipe 1 | `u_fwd.s4_wake_reg[0]` |
| +129.7 | `bsk_sb` | `bsk_l1_ctrl` | `lane_alloc_line[4]` |
| +136.2 | port (`s_ckpt_rb_id`) | `bsk_sq` | `m_wake_st_valid[0]` |
| +304.1 | port (`s_pmpaddr`) | `bsk_mshr` | `err_reg[1]` |
| +307.4 | port (`s_csr_addr`) | port (`s_csr_ready`) | `s_csr_ready` |
| +331.8 | `bsk_sb` | `bsk_sb` | `l1_ssn[11]` |
| +464.9 | `bsk_ssbf` | `bsk_ssbf` | `last_entry_reg[19]` |
| +595.5 | port (`s_ckpt_rb_id`) | `bsk_csr` | `u_counters.counter_reg[0][55]` |
| +636.7 | port (`s_satp`) | `bsk_store_pipe` | `s3_pf_state_reg[0]` |
| +651.6 | `bsk_ssn_tracker` | `bsk_verify` | `u_rx.m_rbq_ssn[1]` |
| +663.3 | port (`s_satp`) | `bsk_l1_probe` | `pf_s3_state_reg[0]` |
| +667.3 | port (`s_ckpt_rb_id`) | `bsk_atomics` | `m_resv_set` |
| +725.7 | port (`s_ckpt_rb_id`) | `bsk_ssn_tracker` | `lq_commit[8]` |
| +804.0 | port (`s_ckpt_rb_id`) | `bsk_dsc` | `count_reg[1]` |
| +813.3 | `bsk_sb` | `bsk_l1_lanes` | `u_drain.lane_state_reg[1][1]` |
| +931.9 | port (`s_ckpt_rb_id`) | `bsk_lq` | `value_valid_reg[255]` |
| +965.5 | port (`s_satp`) | `bsk_l1_lookup` | `s3_way_reg[0]` |
| +1,011.2 | port (`s_ckpt_rb_id`) | `bsk_fwd_pred` | `_172196_` |
| +1,019.6 | `bsk_sb` | `bsk_l1_banks` | `addr_in[2]` |
| +1,257.1 | `bsk_l1_ctrl` | `bsk_l1_flush` | `outstanding_reg[8]` |
| +1,296.0 | `bsk_l1_ctrl` | `bsk_wbb` | `line_reg[3][10]` |
| +1,320.7 | port (`s_pmpaddr`) | `bsk_dtlb` | `napot_free_reg[215]` |
| +1,531.9 | `bsk_l1_ctrl` | `bsk_snoop` | `state_reg[1]` |

The worst hold slack is -10.0 ps on 280 endpoints, all of them `s_cresp_*`
inputs into the fill-buffer macro of `bsk_mshr` (see Hold).

# Layout on ASAP7

The LSU is past 40,000 cells, so it is laid out unit by unit. Every leaf unit
that `make synth` synthesizes is taken on its own through the stock OpenROAD
flow, from synthesis to the final routed database, with `config.mk`, the unit
budget `unit.sdc` and the unit's own settings file `pnr/<unit>.mk`. Both the
slow corner (`WC`) and the fast corner (`BC`) are loaded (`CORNERS = WC BC`),
so the flow repairs setup and hold at both. The RAM macros are placed with a
halo of 2 um on each side (`MACRO_PLACE_HALO = 2 2`).

## Running it

You start the run with `make pnr`. It lays out the units that have a settings
file, one after another with the small units first, and then checks every unit's
reports. `make pnr-report` runs the check alone on the layouts already in
`build/pnr/`. Both stay outside CI and need `FLOW_HOME`, `openroad`, `yosys`,
`slang` and `timeout`.

| Variable | Default | Meaning |
|----------|---------|---------|
| `PNR_UNITS` | every leaf unit in `pnr.sh` | Units to lay out, separated by spaces. The other units keep their layouts from the earlier run |
| `PNR_CORES` | 3 | Cores given to the flow (`NUM_CORES`) |
| `PNR_UNIT_MINUTES` | 240 | Time limit of one unit's flow |
| `PNR_OUT` | `build/pnr` | Output folder |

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

A unit with up to 40,000 cells after synthesis is laid out at full size. A
unit past 40,000 cells is laid out at the largest size under 40,000 cells that
the size defines of `bsk_defines.vh` give. Only tables inside the unit are
made smaller, so its ports keep their full widths and the unit budget applies
unchanged. The settings file of such a unit gives the size, the defines, and
the cell count of its synthesis with the commit that was synthesized.

| Unit | Cells at full size | Layout size | Defines | Cells | Area (um^2) | Macros | Budget slack (ps) | Commit |
|------|-------------------:|-------------|---------|------:|------------:|--------|------------------:|--------|
| `bsk_fwd_pred` | 90,030 | 128 load and 32 store entries, 16 sets, stamps of a 64-entry SQ | `BSK_LDPRED_W=7` `BSK_STPRED_W=5` `BSK_SSID_W=4` `BSK_SQ_IDX_W=6` | 36,547 | 5,547.3 | 4 fakeregfile_128x64 | +743.5 | `8321066` |
| `bsk_dtlb` | 74,371 | 12 entries, 6 wait slots | `BSK_DTLB_N=12` `BSK_DTLB_WAIT_N=6` | 38,446 | 5,110.9 | none | +236.9 | `68a5cb6` |
| `bsk_ssbf` | 68,975 | 64 rows | `BSK_SSBF_ROW_W=6` | 38,208 | 7,871.6 | 12 fakeregfile_128x64 | +631.7 | `c703619` |
| `bsk_sb` | 49,637 | 4 entries | `BSK_SB_W=2` | 28,496 | 3,469.1 | none | +658.4 | `271e81a` |

The reduced sizes were measured with `synth_unit.sh` run on one unit at a
time with `BSK_PNR_UNIT` set, so the flow read the settings file as it does in
layout. Budget slack is that of the unit alone under `unit.sdc`. The full-size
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

## Constraints

The clock is 3.0 ns. A unit laid out alone sees its neighbours inside
`bsk_lsu` only through the unit budget in `unit.sdc`, which gives every port
separate maximum and minimum delays.

| Delay | Value | Made of |
|-------|------:|---------|
| Input, maximum | 1,200 ps | 40% of the period, spent by the neighbour |
| Output, maximum | 1,200 ps | 40% of the period, left to the neighbour |
| Input, minimum | 190 ps | Neighbour clock insertion at the slow corner (150 ps) and the 40 ps clock-to-output of a far-side register |
| Output, minimum | -80 ps | Neighbour clock insertion at the fast corner (60 ps) and the 20 ps hold time of a far-side register |
| Input to output, maximum | 4,200 ps | 1.8 ns inside the unit, with both 1,200 ps port delays added |

After clock tree synthesis the flow propagates the clock inside the unit,
while a port delay is counted from the ideal clock edge. A neighbouring unit
hangs off the same clock tree, so its flops see about the same insertion delay
as the unit's own flops. An input that arrives 40 ps after the ideal edge
would miss hold at every register behind it, although a real neighbour
launches it only after its own insertion delay. The budget cannot change with
the corner, so the input side takes the slow-corner insertion, where the
unit's capture clock is latest, and the output side takes the fast-corner
insertion, where its launch clock is earliest. The two figures come from the
clock trees of the units laid out before (`bsk_csr` reached about 140 ps at
`WC` and 75 ps at `BC`). The 40 ps and 20 ps are the register figures of the
port timing in the interface specification.

A path from an input straight to an output has no register at either unit
edge. The two 40% budgets would leave it 600 ps, as if both neighbours spent
40% of the period on the same path. It gets its own maximum delay instead,
with 1.8 ns inside the unit, which is what the port timing of the interface
specification leaves between two far-side registers. The stitched run of
`make synth` times these paths end to end with their real neighbours. Note
that OpenSTA counts the input and the output delay inside a maximum delay
from a port to a port, so the figure in `unit.sdc` is 4,200 ps.

The reset is timed as a data input, because the flow builds its buffer tree
during layout. The RAM macros come with one timing view, so the same macro
timing is used at both corners.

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

A layout counts only when it was made from the RTL of the tree. The unit's own
files are the ones named in its elaborated design. Each of them is
preprocessed with the defines file (`slang -E`), and the digest of the copy
that the flow read must equal the digest of the same files in the tree. A
define that the unit does not use, a comment or a blank line leaves the digest
alone, while a changed file of the unit or a changed define that it uses marks
it as changed. The unit's settings file, `unit.sdc` and `config.mk` must also
be the same as the copies that the flow read.

A unit fails the check when it has no settings file, no size or no layout,
when its flow did not finish, when its sources or settings have changed, when
its synthesis has no cell count or more than 40,000 cells, when a report or a
figure is missing or a line cannot be read, when the router's own last
violation count differs from its report, or when it has a negative slack, a
DRC violation or an unrouted net. `make pnr` fails when any unit fails, so a
unit that was never laid out is never counted as a pass.

## Runs on this tree

The units below were laid out under the unit budget above, each with two flow
cores and two flows at a time on a shared machine. The rtl column is the source
digest that `make pnr-report` matched against this tree. The figures of a
finished unit come from `make pnr-report`, and those of an unfinished one from
the flow's report of its last finished step. Slack is in picoseconds and area
in square micrometres.

| Unit | Size | Cells | Area | Util | WNS WC | WHS WC | WNS BC | WHS BC | DRC | Unrouted | rtl | Run time | `make pnr` |
|------|------|------:|-----:|-----:|-------:|-------:|-------:|-------:|----:|---------:|-----|---------:|------------|
| `bsk_snoop` | full, 25% utilization | 3,508 | 472.2 | 31.9% | 1,227.3 | 86.9 | 1,528.3 | 44.3 | 0 | 0 | `c4ef8631e717` | 1,982 s | pass |
| `bsk_l1_probe` | full, 8 `fakeregfile_64x64` | 6,170 | 2,531.5 | 42.0% | 9.7 | 41.1 | 902.0 | 42.6 | 0 | 0 | `0ab2f016cb06` | 7,438 s | pass |
| `bsk_l1_flush` | full | 285 | 37.0 | 41.2% | 1,340.5 | 111.4 | 1,591.4 | 16.0 | 0 | 0 | `6adfd151596f` | 532 s | pass |
| `bsk_atomics` | full | 4,192 | 566.5 | 46.6% | 941.3 | 53.0 | 1,397.9 | 31.9 | 0 | 0 | `bf05286cfc5e` | 1,838 s | pass |
| `bsk_wbb` | full | 11,607 after synthesis | | | +1,010.9 after global routing | | | | | | `be402e592728` | 5,101 s | fail, ended by the out-of-memory killer |
| `bsk_dsc` | LQ 64, SSN 10 | 8,478 | 1,065.8 | 40.8% | 376.7 | 104.5 | 1,142.6 | 49.0 | 0 | 0 | `c0be9b99ae97` | 7,260 s | pass |
| `bsk_sq` | SQ 64, SSN 10, 10 `fakeregfile_64x64` | 13,989 after synthesis | | | +955.7 after global routing | | | | | | | 4,969 s | fail, ended by the out-of-memory killer |
| `bsk_ssbf` | 16 rows, SSN 10, 3 `fakeregfile_128x64` | 8,183 after synthesis | | | +862.5 after global routing | | | | | | | | fail, not finished |

The reduced-size units were laid out in an output folder of their own, and
their figures come from `make pnr-report` on that folder (`PNR_OUT`). Cell
counts after synthesis are those of the flow's own synthesis step. These runs
used earlier settings (`bsk_dsc` and `bsk_sq` reduced, `bsk_ssbf` at 16 rows
with SSN 10), so they do not match the present settings files, and `make
pnr-report` reports them as changed. No unit has been laid out at the sizes
given under Unit settings.

The other units were not laid out under this budget, and `make pnr`
reports each of them as a failure. `bsk_csr` passed under the earlier budget.

`bsk_wbb` and `bsk_sq` were ended by the kernel's out-of-memory killer in the
first pass of the detailed router, while the machine's memory was full. The
router of `bsk_wbb` held 4.2 GB and that of `bsk_sq` 4.8 GB. Neither was run
again, because a new run needs over an hour to reach the router.

With the earlier budget `bsk_snoop` stopped in clock tree synthesis. Hold
repair inserted 773 buffers, reached the flow's buffer limit (RSZ-0060) and
left -57 ps, because every input arrived 50 ps after the ideal edge while the
clock tree inside the unit was later than that. Under the present budget clock
tree synthesis found no hold violation. Its settings file lowers the
utilization to 25%, because its 1,393 pins need more than the 1,292 places on
the 130 um die edge that 40% gives.

With the earlier budget `bsk_l1_probe` missed setup by 464 ps on the path from
the input `line_state` to the output `s_pf_s2_state`, which had 600 ps between
the two 40% budgets. With 1.8 ns for that path its worst path is a register to
the same output, which meets the slow corner by 9.7 ps. The first pass of its
detailed router took 31 minutes and left 1,997 violations, of which 747 were
end-of-line keep-out on M2, and the router took 1 hour 51 minutes in all.
