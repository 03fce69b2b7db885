#!/usr/bin/env bash
# Unit synthesis and timing on ASAP7
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${SYNTH_OUT:-$root/build/synth}
tree=$out/tree
jobs=${SYNTH_JOBS:-4}

# Unit tops, longest runs first
default_units="bsk_ssbf bsk_dtlb bsk_l1_ctrl bsk_mshr bsk_verify bsk_sq bsk_load_pipe
  bsk_l1_banks bsk_lq bsk_sb bsk_atomics bsk_store_pipe bsk_dsc bsk_l1_atomic bsk_fwd_pred
  bsk_ssn_tracker bsk_l1_drain bsk_csr bsk_l1_lookup bsk_l1_probe bsk_wbb bsk_snoop
  bsk_l1_flush"
read -r -a units <<<"$(echo ${SYNTH_UNITS:-$default_units})"

fail() {
  echo "synth: FAIL: $*" >&2
  exit 1
}

# Check the tools
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not hold the OpenROAD flow"
command -v yosys >/dev/null || fail "yosys not found"
command -v sta >/dev/null || fail "sta not found"
command -v timeout >/dev/null || fail "timeout not found"

# Rebuild only the summary from an earlier run when asked
if [ "${SYNTH_SUMMARY_ONLY:-0}" = 1 ]; then
  [ -d "$out/units" ] || fail "no earlier run in $out"
  echo "synth: summarizing the earlier run in $out"
else
  # Copy the sources
  echo "synth: copying rtl/ and syn/ to $tree"
  rm -rf "$out"
  mkdir -p "$tree"
  cp -r "$root/rtl" "$root/syn" "$tree/"

  # Ask the flow for the slow-corner libraries
  libs=$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$tree/syn/config.mk" WORK_HOME="$out/query" \
    -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  [ -n "$libs" ] || fail "the flow gave no library list"

  # Run the units in parallel
  echo "synth: ${#units[@]} units, $jobs at a time"
  export BSK_TREE=$tree BSK_OUT=$out BSK_LIBS=$libs
  printf '%s\n' "${units[@]}" | xargs -P "$jobs" -n 1 "$tree/syn/synth_unit.sh" || true
fi

# Collect the per-unit figures
table=$out/summary.md
: >"$out/paths.tsv"
: >"$out/internal.tsv"
failed=0
violated=0
{
  echo "| Unit | Cells | Area (um^2) | Macros | Worst slack (ps) | Failing endpoints | Internal slack (ps) | Synthesis (s) |"
  echo "|------|------:|------------:|--------|-----------------:|------------------:|--------------------:|--------------:|"
} >"$table"
for unit in "${units[@]}"; do
  dir=$out/units/$unit
  status=$(cat "$dir/status" 2>/dev/null || echo "no status")
  if [ "$status" != ok ]; then
    echo "| $unit | $status | | | | | | |" >>"$table"
    failed=$((failed + 1))
    continue
  fi
  IFS=$'\t' read -r cells area macros slack failing seconds <"$dir/figures.tsv"
  internal=$(head -1 "$dir/internal.tsv" | cut -f1)
  echo "| $unit | $cells | $area | $macros | $slack | $failing | ${internal:-none} | $seconds |" >>"$table"
  for list in paths internal; do
    awk -v unit="$unit" 'BEGIN {FS = OFS = "\t"} {print $1, $2, $3, unit}' "$dir/$list.tsv" \
      >>"$out/$list.tsv"
  done
  if awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}'; then
    violated=$((violated + 1))
  fi
done

# Rank the worst paths of the whole set
rank() {
  echo
  echo "$1"
  echo
  echo "| Slack (ps) | Startpoint | Endpoint | Unit | Kind |"
  echo "|-----------:|------------|----------|------|------|"
  sort -t $'\t' -k1,1g "$2" | awk 'BEGIN {FS = "\t"} NR <= 10 {kind = ($2 ~ /\// ? "reg" : "in") " to " ($3 ~ /\// ? "reg" : "out")
     printf "| %s | `%s` | `%s` | %s | %s |\n", $1, $2, $3, $4, kind}'
}
rank "Ten worst paths" "$out/paths.tsv" >>"$table"
rank "Ten worst register and macro paths" "$out/internal.tsv" >>"$table"

cat "$table"
[ "$failed" -eq 0 ] || fail "$failed of ${#units[@]} units did not finish, see $table"
[ "$violated" -eq 0 ] || fail "$violated of ${#units[@]} units miss 3.0 ns, see $table"
echo "synth: PASS (reports in $out)"
