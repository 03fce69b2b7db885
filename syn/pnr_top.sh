#!/usr/bin/env bash
# Routed units timed together
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
synth=$(realpath -m "${SYNTH_OUT:-$root/build/synth}")
layouts=$(realpath -m "${PNR_OUT:-$root/build/pnr}")
out=$layouts/top
wire_margin=150

fail() {
  echo "pnr-top: FAIL: $*" >&2
  exit 1
}

# Check the inputs
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not hold the OpenROAD flow"
command -v sta >/dev/null || fail "sta not found"
glue=$synth/stitched/bsk_lsu.v
[ -s "$glue" ] || fail "no stitched wiring levels in $synth/stitched, run make synth first"
rm -rf "$out"
mkdir -p "$out"

# Ask the flow for the libraries of each corner
flow=(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$out/query")
libs_WC=$("${flow[@]}" print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
libs_BC=$("${flow[@]}" print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
[ -n "$libs_WC" ] && [ -n "$libs_BC" ] || fail "the flow gave no library list for WC or BC"

# Gather the routed netlist and wires of every unit instance
# Each instance of the wiring levels names the unit built at its parameters.
netlists=$glue
spef=""
missing=""
while read -r name instance; do
  results=$layouts/units/$name/work/results/asap7/$name/base
  if [ "$(cat "$layouts/units/$name/code" 2>/dev/null)" != 0 ] || [ ! -s "$results/6_final.v" ] ||
    [ ! -s "$results/6_final.spef" ]; then
    missing="$missing $name"
    continue
  fi
  sed -E "s/^module [A-Za-z0-9_]+ ?\(/module $name (/" "$results/6_final.v" >"$out/$name.v"
  netlists="$netlists $out/$name.v"
  spef="$spef $instance $results/6_final.spef"
done < <(awk '/^  bsk_[A-Za-z0-9_]+ / {name = $1; $1 = ""; sub(/^ +\\?/, ""); sub(/ +\($/, ""); print name, $0}' "$glue")
[ -z "$missing" ] || fail "units with no routed layout in $layouts:$missing"

# Time the whole design at both corners
echo "pnr-top: timing the routed units under bsk_lsu (log in $out/sta.log)"
code=0
BSK_LIBS_WC=$libs_WC BSK_LIBS_BC=$libs_BC BSK_NETLIST=$netlists BSK_SPEF=$spef \
  BSK_SDC=$root/syn/constraint.sdc BSK_WIRE_MARGIN=$wire_margin BSK_REPORT=$out/timing.rpt \
  sta -no_init -no_splash -exit "$root/syn/pnr_top.tcl" >"$out/sta.log" 2>&1 || code=$?
[ "$code" -eq 0 ] && grep -q '^pnr-top: done$' "$out/sta.log" || fail "OpenSTA stopped, see $out/sta.log"
! grep -qE "Error|not found|black box" "$out/sta.log" || fail "OpenSTA reported a problem, see $out/sta.log"

# Decide on both corners and the wire margin
failed=0
for corner in WC BC; do
  for check in setup hold; do
    slack=$(sed -n "/^== $corner $check\$/{n;s/^worst //p}" "$out/timing.rpt")
    echo "pnr-top: $corner $check worst slack $slack ps"
    [[ $slack =~ ^-?[0-9.]+$ ]] || fail "no $corner $check slack in $out/timing.rpt"
    if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
      failed=1
    fi
  done
done
grep '^pnr-top: [0-9]* paths' "$out/sta.log"
[ ! -s "$out/crossing.tsv" ] || failed=1
[ "$failed" -eq 0 ] || fail "negative slack or paths between units under $wire_margin ps, see $out"
echo "pnr-top: PASS"
