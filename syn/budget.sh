#!/usr/bin/env bash
# Unit port budget
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${SYNTH_OUT:-$root/build/synth}")
stitch=$out/stitched
folder=$root/syn/budget
check=$root/build/budget
period=$(sed -n 's/^set clk_period //p' "$root/syn/unit.sdc")
wire_margin=$(sed -n 's/^set wire_margin //p' "$root/syn/unit.sdc")
step=1
# Input delay of rst_n in constraint.sdc
reset_boundary=600
# Share of every cell delay added for wires and buffers inside a unit
layout_allowance=0.1

fail() {
  echo "budget: FAIL: $*" >&2
  exit 1
}

# Check the inputs
[[ $period =~ ^[0-9]+$ && $wire_margin =~ ^[0-9]+$ ]] || fail "no period or wire margin in syn/unit.sdc"
command -v sta >/dev/null || fail "sta not found"
[ -s "$out/libs.txt" ] || fail "no library list in $out, run make synth first"
[ -s "$stitch/bsk_lsu.v" ] || fail "no stitched netlist in $stitch, run make synth first"
[ -s "$stitch/slack.txt" ] || fail "the stitched timing of $stitch did not finish"
echo "budget: stitched worst setup slack $(awk '$1 == "worst_slack_max" {print $2}' "$stitch/slack.txt") ps"
libs=$(cat "$out/libs.txt")
commit=$(head -1 "$out/tree/commit.txt" 2>/dev/null | cut -c1-12)
[ -n "$commit" ] || fail "no commit recorded in $out/tree/commit.txt"

# Join the constraints of one unit
# The unit's own file comes before its budget, so that it can move the port
# delays to one of its clock pins.
unit_sdc() {
  cat "$root/syn/unit.sdc"
  [ ! -f "$root/syn/pnr/$1.sdc" ] || cat "$root/syn/pnr/$1.sdc"
  [ ! -f "$folder/$1.sdc" ] || cat "$folder/$1.sdc"
}

# Derive the budget from the stitched timing
# With BUDGET_UNITS set, only those units get new files, and the other files
# are read to pin the boundaries that they share with them.
rewrite=$(echo ${BUDGET_UNITS:-})
rm -rf "$check"
mkdir -p "$check" "$folder"
if [ -z "$rewrite" ]; then
  rm -f "$folder"/*.sdc
else
  echo "budget: rewriting only $rewrite"
  for unit in $rewrite; do
    [ -f "$out/units/$unit/sources.digest" ] || fail "no unit $unit in $out/units"
  done
fi
echo "budget: timing the stitched netlist of $stitch (log in $check/budget.log)"
code=0
BSK_UNPLACED=1 BSK_PERIOD=$period BSK_WIRE_MARGIN=$wire_margin BSK_BUDGET_STEP=$step \
  BSK_LAYOUT_ALLOWANCE=$layout_allowance BSK_RESET_BOUNDARY=$reset_boundary \
  BSK_BUDGET_DIR=$folder BSK_BUDGET_UNITS=$rewrite BSK_COMMIT=$commit BSK_LIBS=$libs BSK_SDC=$root/syn/constraint.sdc \
  BSK_NETLIST="$(ls "$stitch"/*.v | tr '\n' ' ')" \
  sta -no_init -no_splash -exit "$root/syn/budget.tcl" >"$check/budget.log" 2>&1 || code=$?
[ "$code" -eq 0 ] && grep -q '^budget: done$' "$check/budget.log" ||
  fail "OpenSTA stopped, see $check/budget.log"

# Allow a black box of a kept unit
# Its boundaries come from its own budget file, so its netlist is not needed.
problems=$(grep -E "not found|Error|black box" "$check/budget.log" || true)
for box in $(sed -n 's/.*module \([A-Za-z0-9_]*\) not found\. Creating black box.*/\1/p' <<<"$problems" | sort -u); do
  if [ -n "$rewrite" ] && [[ " $rewrite " != *" $box "* ]]; then
    echo "budget: $box is a black box and keeps its budget file"
    problems=$(grep -v "module $box not found" <<<"$problems" || true)
  fi
done
[ -z "$problems" ] || fail "OpenSTA reported a problem, see $check/budget.log"
grep -E '^budget: ([0-9]* unit pins|rewriting)' "$check/budget.log"

# Fail where a receiver starts before the driver of its net ends
# The kept files take part, so a partial run also fails on a kept file that
# disagrees with a new one. The log lists every such boundary.
grep -m 20 '^budget: crossed ' "$check/budget.log" || true
crossed=$(sed -n 's/^budget: \([0-9]*\) boundaries where a receiver.*/\1/p' "$check/budget.log")
[ "$crossed" = 0 ] || fail "$crossed boundaries start before their driver ends, see $check/budget.log"
echo "budget: every receiver starts at or after the driver of its net"

# Time every unit netlist under its budget
# A unit that meets its budget here has kept the share of the stitched run,
# because the budget only spreads the slack of each path over its parts.
printf '%-28s %10s\n' unit setup_ps
failed=0
for file in "$folder"/*.sdc; do
  unit=$(basename "$file" .sdc)
  [ -z "$rewrite" ] || [[ " $rewrite " == *" $unit "* ]] || continue
  netlist=$out/units/$unit/work/results/asap7/$unit/base/1_2_yosys.v
  [ -s "$netlist" ] || fail "no netlist of $unit in $out/units"
  mkdir -p "$check/$unit"
  unit_sdc "$unit" >"$check/$unit/unit.sdc"
  module=$(sed -n 's/^module \([A-Za-z0-9_]*\).*/\1/p' "$netlist" | head -1)
  code=0
  BSK_UNPLACED=1 BSK_TOP=$module BSK_NETLIST=$netlist BSK_SDC=$check/$unit/unit.sdc \
    BSK_LIBS=$libs BSK_REPORT=$check/$unit/timing.rpt \
    sta -no_init -no_splash -exit "$root/syn/sta.tcl" >"$check/$unit/sta.log" 2>&1 || code=$?
  setup=$(awk '$1 == "worst_slack_max" {print $2}' "$check/$unit/slack.txt" 2>/dev/null || true)
  result=""
  if [ "$code" -ne 0 ] || ! [[ $setup =~ ^-?[0-9.]+$ ]] || grep -qE "Error|not found" "$check/$unit/sta.log"; then
    result="FAIL, see $check/$unit/sta.log"
    failed=$((failed + 1))
  elif awk -v slack="$setup" 'BEGIN {exit !(slack < 0)}'; then
    result="misses its budget"
    failed=$((failed + 1))
  fi
  printf '%-28s %10s  %s\n' "$unit" "${setup:--}" "$result"
done
[ "$failed" -eq 0 ] || fail "$failed units miss their budget or could not be timed"
echo "budget: PASS (files in $folder)"
