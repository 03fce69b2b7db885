#!/usr/bin/env bash
# Unit layout on ASAP7
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${PNR_OUT:-$root/build/pnr}
cores=${PNR_CORES:-3}
limit=${PNR_UNIT_MINUTES:-240}
target=${PNR_TARGET:-finish}

# Leaf units of synth.sh, small ones first
default_units="bsk_l1_flush bsk_snoop bsk_l1_probe bsk_csr bsk_wbb bsk_l1_lookup bsk_l1_lanes
  bsk_ssn_tracker bsk_atomics bsk_store_pipe bsk_l1_banks bsk_dsc bsk_ssbf bsk_l1_ctrl
  bsk_load_pipe:PIPE=0 bsk_load_pipe:PIPE=1 bsk_verify bsk_mshr bsk_sb bsk_lq bsk_sq bsk_dtlb
  bsk_fwd_pred"
read -r -a runs <<<"$(echo ${PNR_UNITS:-$default_units})"

fail() {
  echo "pnr: FAIL: $*" >&2
  exit 1
}

# Check the tools
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not hold the OpenROAD flow"
command -v openroad >/dev/null || fail "openroad not found"
command -v yosys >/dev/null || fail "yosys not found"
command -v timeout >/dev/null || fail "timeout not found"

# Name the sources
commit=$(git -C "$root" rev-parse --short HEAD 2>/dev/null || echo unknown)
rtl_commit=$(git -C "$root" log -1 --format=%h -- rtl 2>/dev/null || echo unknown)
git -C "$root" diff --quiet HEAD -- rtl syn ":!syn/README.md" 2>/dev/null || commit="$commit+changes"
missing=0

# Lay out each unit
for unit in "${runs[@]}"; do
  module=${unit%%:*}
  params=""
  name=$module
  if [ "$module" != "$unit" ]; then
    params=$(echo "${unit#*:}" | tr '=,' ' ')
    name=${module}__$(echo "${unit#*:}" | tr '=,' '__')
  fi
  dir=$out/units/$name
  tree=$dir/tree

  # Skip a unit with no settings
  # The report check fails on it, because it has no layout.
  if [ ! -f "$root/syn/pnr/$name.mk" ]; then
    echo "pnr: $name: no settings in syn/pnr/$name.mk, not laid out"
    missing=$((missing + 1))
    continue
  fi

  # Copy the sources
  # Each unit keeps its own copy, so two runs of this script can share the
  # output folder as long as they lay out different units.
  rm -rf "$dir"
  mkdir -p "$tree"
  cp -r "$root/rtl" "$root/syn" "$tree/"
  echo "$commit rtl $rtl_commit" >"$dir/commit"
  echo "$cores" >"$dir/cores"

  # Join the unit's constraints
  # The flow copies the constraint file into its results, so the files are
  # joined into one instead of sourcing one from another. The unit's own file
  # comes before its budget, so that it can move the port delays to one of its
  # clock pins.
  sdc=$dir/unit.sdc
  cat "$tree/syn/unit.sdc" >"$sdc"
  [ ! -f "$tree/syn/pnr/$name.sdc" ] || cat "$tree/syn/pnr/$name.sdc" >>"$sdc"
  if [ -f "$tree/syn/budget/$name.sdc" ]; then
    cat "$tree/syn/budget/$name.sdc" >>"$sdc"
  else
    echo "pnr: $name: no budget in syn/budget/$name.sdc, every boundary split at half the period"
  fi

  size=$(sed -n 's/^export BSK_PNR_SIZE *= *//p' "$root/syn/pnr/$name.mk")
  echo "pnr: $name: starting the flow to '$target' at size '${size:-unknown}' on $cores cores (limit $limit min, log in $dir/flow.log)"
  start=$(date +%s)
  code=0
  TMPDIR=/tmp timeout "$((limit * 60))" make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$tree/syn/config.mk" \
    WORK_HOME="$dir/work" BSK_PNR_UNIT="$name" DESIGN_NAME="$module" DESIGN_NICKNAME="$name" \
    VERILOG_TOP_PARAMS="$params" SDC_FILE="$sdc" NUM_CORES="$cores" \
    "$target" >"$dir/flow.log" 2>&1 || code=$?
  echo "$(($(date +%s) - start))" >"$dir/seconds"
  echo "$code" >"$dir/code"
  echo "pnr: $name: flow exit $code after $(cat "$dir/seconds") s"
done

echo "pnr: ${#runs[@]} units, $missing without settings"
