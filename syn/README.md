# Unit synthesis on ASAP7

The LSU is synthesized one unit at a time at full size, because the flattened
design (about 200,000 cells) does not get through ABC in useful time. Every
unit is run through the OpenROAD flow with the same `config.mk` and
`constraint.sdc`, only the top module changes. Each netlist is then timed by
OpenSTA at the slow corner (`WC`) with a 3.0 ns clock.

## Running it

You start the runs with `make synth`. It needs `FLOW_HOME`, `yosys`, `sta` and
`timeout`, and it stays outside CI. Results are placed in `build/synth/`, with
one folder per unit under `units/` and the combined tables in `summary.md`.

| Variable | Default | Meaning |
|----------|---------|---------|
| `SYNTH_UNITS` | every unit in `synth.sh` | Unit tops to run, separated by spaces |
| `SYNTH_JOBS` | 4 | Units synthesized at the same time |
| `SYNTH_UNIT_MINUTES` | 15 | Time limit of one unit's synthesis |
| `SYNTH_OUT` | `build/synth` | Output folder |
| `SYNTH_SUMMARY_ONLY` | 0 | Set to 1 to rebuild `summary.md` from the units already in the output folder |
| `ABC_AREA` | 0 | Set to 1 to map with the ABC area script, which can finish where the speed script does not |

A unit runs Yosys with one core, so four jobs take about four cores.

## Constraints

Every input port has an input delay and every output port an output delay of
40% of the period (1,200 ps). A path from a register to an output therefore has
1.8 ns, and a path from an input straight to an output has 0.6 ns. Paths that
cross from one unit into another are covered only by these budgets and are
never timed whole. Paths from the reset input into registers are left out until
layout buffers the reset net, and only data pins are timed.

## Results

| File | Contents |
|------|----------|
| `summary.md` | Cells, area, macros and worst slack per unit, the ten worst paths of the whole set, and the ten worst register and macro paths |
| `units/<unit>/timing.rpt` | Clock, slack summary, ten worst endpoints, full paths and every failing endpoint |
| `units/<unit>/flow.log` | Flow output, with the Yosys log under `work/logs/` |
| `units/<unit>/sta.log` | OpenSTA output |

The worst slack covers every path, port paths included. The internal slack
covers only paths that start at a register or a RAM macro clock and end at a
register or a macro input, so it does not depend on the port budget.

## Failures

`make synth` fails when a unit's synthesis stops with an error or passes its
time limit, when a netlist, `synth_stat.txt` or a timing report section is
missing, when OpenSTA cannot link a cell, or when the constraint check finds an
unconstrained endpoint. It also fails when any unit has a negative worst slack.
The table is written in every case, so you can see which units finished.

## Limits

The load pipe is run once, because its `PIPE` parameter does not change the
logic of the two instances. The glue logic of `bsk_l1d` and `bsk_lsu` is not a unit of its own,
so it is not timed here.
