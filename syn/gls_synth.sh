#!/usr/bin/env bash
# Netlist for the gate-level test
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=${GLS_OUT:-build/gls}/synth
limit=${GLS_SYNTH_MINUTES:-60}
defines=${GLS_DEFINES:-"BSK_SSN_W=10 BSK_SQ_IDX_W=6 BSK_SSBF_ROW_W=4"}
reset_gates=${GLS_RESET_GATES:-1}
nldm=${FLOW_HOME:-}/platforms/asap7/lib/NLDM

fail() {
  echo "gls-synth: FAIL: $*" >&2
  exit 1
}

# Check the tools and the libraries
command -v yosys >/dev/null || fail "yosys not found"
command -v timeout >/dev/null || fail "timeout not found"
[ -n "${FLOW_HOME:-}" ] && [ -d "$nldm" ] || fail "no ASAP7 libraries under \$FLOW_HOME"

# Unpack the slow-corner libraries
# ABC reads no compressed Liberty files, so every library is copied plain.
rm -rf "$out"
mkdir -p "$out/lib"
libs=()
for group in AO INVBUF OA SEQ SIMPLE; do
  source_lib=$(ls "$nldm"/asap7sc7p5t_"${group}"_RVT_SS_nldm_*.lib* 2>/dev/null | head -n 1)
  [ -n "$source_lib" ] || fail "no $group library in $nldm"
  lib=$out/lib/$(basename "${source_lib%.gz}")
  if [ "${source_lib%.gz}" != "$source_lib" ]; then
    zcat "$source_lib" >"$lib"
  else
    cp "$source_lib" "$lib"
  fi
  libs+=("$lib")
done
for macro in fakeram_256x64 fakeregfile_64x64 fakeregfile_128x64; do
  [ -f "$nldm/$macro.lib" ] || fail "no $macro.lib in $nldm"
  cp "$nldm/$macro.lib" "$out/lib/"
  libs+=("$out/lib/$macro.lib")
done

# Synthesize
commit=$(git rev-parse --short HEAD)
git diff --quiet HEAD -- rtl || commit="$commit with changes in rtl/"
echo "gls-synth: bsk_lsu with $defines from commit $commit, reset gates $reset_gates"
echo "gls-synth: starting Yosys (limit $limit min, log in $out/yosys.log)"
start=$(date +%s)
code=0
GLS_LIBS="${libs[*]}" GLS_DEFINES="$defines" GLS_NETLIST="$out/bsk_lsu_gls.v" GLS_RESET_GATES="$reset_gates" \
  timeout "$((limit * 60))" yosys -q -l "$out/yosys.log" -c syn/gls_synth.tcl || code=$?
[ "$code" -ne 124 ] || fail "synthesis did not finish in $limit min"
[ "$code" -eq 0 ] || fail "synthesis failed, see $out/yosys.log"
[ -s "$out/bsk_lsu_gls.v" ] || fail "no netlist"
echo "gls-synth: synthesis took $(($(date +%s) - start)) s"

# Record the source, the sizes and the cell count beside the netlist
cells=$(awk '/^=== design hierarchy ===/ {top = 1} top && /^ *[0-9]+ +cells$/ {print $1; exit}' \
  "$out/bsk_lsu_gls.stat")
[ -n "$cells" ] || fail "no cell count in $out/bsk_lsu_gls.stat"
echo "$commit" >"$out/commit"
echo "$defines" >"$out/defines"
echo "$cells" >"$out/cells"
echo "$reset_gates" >"$out/reset_gates"
echo "gls-synth: $cells cells, netlist in $out/bsk_lsu_gls.v"
