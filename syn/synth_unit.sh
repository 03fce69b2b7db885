#!/usr/bin/env bash
# Synthesis and timing of one unit
set -euo pipefail

module=${1%%:*}
params=""
unit=$module
if [ "$module" != "$1" ]; then
  params=$(echo "${1#*:}" | tr '=,' ' ')
  unit=${module}__$(echo "${1#*:}" | tr '=,' '__')
fi
tree=$BSK_TREE
out=$BSK_OUT/units/$unit
work=$out/work
limit=${SYNTH_UNIT_MINUTES:-45}

# Record the outcome for the summary
finish() {
  echo "$1" >"$out/status"
  echo "synth: $unit: $1"
  [ "$1" = ok ] || exit 1
  exit 0
}

rm -rf "$out"
mkdir -p "$out"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$tree/syn/config.mk" WORK_HOME="$work"
  DESIGN_NAME="$module" DESIGN_NICKNAME="$unit" VERILOG_TOP_PARAMS="$params" SDC_FILE="$tree/syn/unit.sdc" NUM_CORES=1)

# Synthesize under the time limit
echo "synth: $unit: starting Yosys (limit $limit min, log in $out/flow.log)"
start=$(date +%s)
code=0
timeout "$((limit * 60))" "${flow[@]}" synth >"$out/flow.log" 2>&1 || code=$?
seconds=$(($(date +%s) - start))
echo "$seconds" >"$out/seconds"
if [ "$code" -eq 124 ]; then
  finish "synthesis did not finish in $limit min"
elif [ "$code" -ne 0 ]; then
  finish "flow synthesis failed"
fi
echo "synth: $unit: synthesis took $seconds s"

results=$work/results/asap7/$unit/base
reports=$work/reports/asap7/$unit/base
netlist=$results/1_2_yosys.v
[ -s "$netlist" ] || finish "no netlist"
[ -s "$reports/synth_stat.txt" ] || finish "no synth_stat.txt"

# List the sources the netlist was built from
rtlil=$results/1_1_yosys_canonicalize.rtlil
[ -s "$rtlil" ] || finish "no elaborated design"
grep -o 'attribute \\src "[^":]*' "$rtlil" | sed -E 's|^.*"||; s|^(.*/)?tree/||' | sort -u >"$out/sources.txt"
[ -s "$out/sources.txt" ] || finish "no source file named in the elaborated design"

# Join the unit's constraints as layout does
cat "$tree/syn/unit.sdc" >"$out/unit.sdc"
[ ! -f "$tree/syn/pnr/$unit.sdc" ] || cat "$tree/syn/pnr/$unit.sdc" >>"$out/unit.sdc"
[ ! -f "$tree/syn/budget/$unit.sdc" ] || cat "$tree/syn/budget/$unit.sdc" >>"$out/unit.sdc"

# Time at the slow corner
code=0
BSK_UNPLACED=1 BSK_TOP=$module BSK_NETLIST=$netlist BSK_SDC=$out/unit.sdc BSK_LIBS=$BSK_LIBS \
  BSK_REPORT=$out/timing.rpt \
  sta -no_init -no_splash -exit "$tree/syn/sta.tcl" >"$out/sta.log" 2>&1 || code=$?
[ "$code" -eq 0 ] || finish "OpenSTA failed"
grep -q '^sta: done$' "$out/sta.log" || finish "OpenSTA stopped before the end"
if grep -qE "not found|Error|unconnected|black box" "$out/sta.log"; then
  finish "OpenSTA reported a problem"
fi
for section in clock "worst slack" "ten worst endpoints" "worst paths" "failing endpoints" \
  "worst hold paths" "failing hold endpoints" end; do
  grep -q "^== $section\$" "$out/timing.rpt" || finish "timing report has no '$section' section"
done
[ ! -s "$out/timing.rpt.check" ] || finish "constraint check failed"
[ -s "$out/paths.tsv" ] || finish "no timed path"
[ -f "$out/internal.tsv" ] || finish "no register path list"

# Count cells, area and macros
cells=$(awk '/^ *[0-9]+( +[0-9.eE+-]+)? +cells$/ {print $1; exit}' "$reports/synth_stat.txt")
area=$(awk '/Chip area for (top )?module/ {print $NF; exit}' "$reports/synth_stat.txt")
[ -n "$cells" ] && [ -n "$area" ] || finish "cell count or area missing from synth_stat.txt"
macros=$(awk '$1 ~ /^fake(ram|regfile)_/ {print $1}' "$netlist" | sort | uniq -c |
  awk '{printf "%s%d %s", (NR > 1 ? ", " : ""), $1, $2}')
slack=$(awk '$1 == "worst_slack_max" {print $2}' "$out/slack.txt")
[[ $slack =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || finish "worst slack '$slack' is not a number"
failing=$(sed -n '/^== failing endpoints$/,/^== worst hold paths$/p' "$out/timing.rpt" | grep -c '(VIOLATED)$' || true)

printf '%s\t%s\t%s\t%s\t%s\t%s\n' "$cells" "$area" "${macros:-none}" "$slack" "$failing" "$seconds" \
  >"$out/figures.tsv"
finish ok
