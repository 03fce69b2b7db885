#!/usr/bin/env bash
# Synthesis and timing of the full design on ASAP7
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$root/build/synth
tree=$out/tree
work=$out/work
cores=${NUM_CORES:-$(nproc)}

fail() {
  echo "synth: FAIL: $*" >&2
  exit 1
}

# Check the tools
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not hold the OpenROAD flow"
command -v yosys >/dev/null || fail "yosys not found"
command -v sta >/dev/null || fail "sta not found"

# Copy the sources
echo "synth: copying rtl/ and syn/ to $tree"
rm -rf "$out"
mkdir -p "$tree"
cp -r "$root/rtl" "$root/syn" "$tree/"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$tree/syn/config.mk" WORK_HOME="$work"
  NUM_CORES="$cores")

# Synthesize
echo "synth: running Yosys through the flow (log in $out/flow.log)"
start=$(date +%s)
"${flow[@]}" synth >"$out/flow.log" 2>&1 || fail "flow synthesis failed, see $out/flow.log"
minutes=$((($(date +%s) - start + 59) / 60))
echo "synth: synthesis took about $minutes min"

results=$work/results/asap7/bsk_lsu/base
reports=$work/reports/asap7/bsk_lsu/base
netlist=$results/1_2_yosys.v
[ -s "$netlist" ] || fail "no netlist at $netlist"
[ -s "$reports/synth_stat.txt" ] || fail "no synth_stat.txt"

# Time at the slow corner
echo "synth: timing with OpenSTA (log in $out/sta.log)"
libs=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
[ -n "$libs" ] || fail "the flow gave no library list"
BSK_NETLIST=$netlist BSK_SDC=$tree/syn/constraint.sdc BSK_LIBS=$libs \
  BSK_REPORT=$out/timing.rpt \
  sta -no_init -no_splash -exit "$tree/syn/sta.tcl" >"$out/sta.log" 2>&1 ||
  fail "OpenSTA failed, see $out/sta.log"
if grep -E "not found|Error|unconnected|black box" "$out/sta.log"; then
  fail "OpenSTA reported a problem, see $out/sta.log"
fi
for section in clock "worst slack" "ten worst endpoints" "worst paths" "failing endpoints" end; do
  grep -q "^== $section\$" "$out/timing.rpt" || fail "timing report has no '$section' section"
done
if [ -s "$out/timing.rpt.check" ]; then
  fail "constraint check failed, see $out/timing.rpt.check"
fi

# Count cells, area and macros
cells=$(awk '/^ *[0-9]+( +[0-9.eE+-]+)? +cells$/ {print $1; exit}' "$reports/synth_stat.txt")
area=$(awk '/Chip area for (top )?module/ {print $NF; exit}' "$reports/synth_stat.txt")
[ -n "$cells" ] && [ -n "$area" ] || fail "cell count or area missing from synth_stat.txt"
echo "synth: cells $cells, area $area um^2"

echo "synth: macros by type and parent"
macros=$(grep -Eo '^ *fake(ram|regfile)_[0-9a-z_]+ +[^ ]+' "$netlist" | awk '{print $1, $2}')
[ -n "$macros" ] || fail "no RAM macro in the netlist"
echo "$macros" | awk '{path = $2; sub(/^\\/, "", path); sub(/\.g_macros\..*/, "", path);
  count[$1 " " path]++} END {for (key in count) print "  " count[key], key}' | sort -k3
echo "synth: $(echo "$macros" | wc -l) macros"

# Summarize the timing
sed -n '/^== worst slack$/,/^== ten worst endpoints$/p' "$out/timing.rpt" | sed '1d;$d'
echo "synth: ten worst endpoints"
sed -n '/^== ten worst endpoints$/,/^== worst paths$/p' "$out/timing.rpt" | sed '1d;$d'
echo "synth: PASS (reports in $out)"
