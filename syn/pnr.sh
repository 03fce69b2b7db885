#!/usr/bin/env bash
# Unit layout on ASAP7
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${PNR_OUT:-$root/build/pnr}
cores=${PNR_CORES:-3}
limit=${PNR_UNIT_MINUTES:-240}
target=${PNR_TARGET:-finish}

# Leaf units of synth.sh, longest runs first
default_units="bsk_mshr bsk_ssbf bsk_sq bsk_fwd_pred bsk_dtlb bsk_l1_ctrl bsk_verify bsk_sb
  bsk_dsc bsk_wbb bsk_l1_banks bsk_csr bsk_ssn_tracker bsk_load_pipe:PIPE=0
  bsk_load_pipe:PIPE=1 bsk_lq bsk_snoop bsk_l1_lanes bsk_atomics bsk_l1_probe bsk_l1_lookup
  bsk_store_pipe bsk_l1_flush"
read -r -a runs <<<"$(echo ${PNR_UNITS:-$default_units})"

# Units whose detailed routing needs about 14 GB
# The other units stayed under 4 GB in earlier runs.
large_units=" bsk_mshr bsk_ssbf bsk_sq bsk_fwd_pred bsk_dtlb bsk_l1_ctrl bsk_verify bsk_sb bsk_dsc
  bsk_wbb bsk_l1_banks "
large_gb=14
small_gb=4

# Share the machine
# Units run side by side while their cores fit the machine and their memory
# fits what it has, less 3 GB for the system. A large unit takes the cores that
# a small one leaves, because the large units set the length of the run.
total_cores=$(nproc)
total_gb=$(awk '/^MemTotal:/ {print int($2 / 1048576)}' /proc/meminfo)
large_cores=${PNR_LARGE_CORES:-$((total_cores - cores > cores ? total_cores - cores : cores))}
jobs=${PNR_JOBS:-$total_cores}
memory=${PNR_MEMORY_GB:-$((total_gb - 3))}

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

# Name a unit's layout after its parameters
unit_name() {
  local module=${1%%:*}
  if [ "$module" = "$1" ]; then
    echo "$module"
  else
    echo "${module}__$(echo "${1#*:}" | tr '=,' '__')"
  fi
}

# Give a unit its cores and memory
unit_share() {
  if [[ $large_units == *" ${1%%:*} "* ]]; then
    echo "$large_cores $large_gb"
  else
    echo "$cores $small_gb"
  fi
}

# Lay out one unit
run_unit() {
  local unit=$1 cores=$2 module=${1%%:*} params="" name dir tree sdc size start code
  name=$(unit_name "$unit")
  [ "$module" = "$unit" ] || params=$(echo "${unit#*:}" | tr '=,' ' ')
  dir=$out/units/$name
  tree=$dir/tree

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
}

# Queue the units that have settings
# A unit with no settings is not laid out, and the report check fails on it.
missing=0
queue=()
for unit in "${runs[@]}"; do
  name=$(unit_name "$unit")
  if [ -f "$root/syn/pnr/$name.mk" ]; then
    queue+=("$unit")
  else
    echo "pnr: $name: no settings in syn/pnr/$name.mk, not laid out"
    missing=$((missing + 1))
  fi
done
echo "pnr: ${#queue[@]} units on $total_cores cores within $memory GB, $large_cores cores for a large unit and $cores for the others"

# Start units in queue order while they fit
# A unit that does not fit lets a smaller one behind it start, and a unit
# starts alone when nothing else runs, whatever its estimate.
declare -A running=()
used_cores=0
used_gb=0
start_time=$(date +%s)
while [ "${#queue[@]}" -gt 0 ] || [ "${#running[@]}" -gt 0 ]; do
  waiting=()
  for unit in "${queue[@]}"; do
    read -r need_cores need_gb <<<"$(unit_share "$unit")"
    if [ "${#running[@]}" -eq 0 ] || { [ "${#running[@]}" -lt "$jobs" ] &&
      [ $((used_cores + need_cores)) -le "$total_cores" ] && [ $((used_gb + need_gb)) -le "$memory" ]; }; then
      run_unit "$unit" "$need_cores" &
      running[$!]="$need_cores $need_gb"
      used_cores=$((used_cores + need_cores))
      used_gb=$((used_gb + need_gb))
    else
      waiting+=("$unit")
    fi
  done
  queue=("${waiting[@]+"${waiting[@]}"}")
  [ "${#running[@]}" -gt 0 ] || continue
  pid=""
  wait -n -p pid "${!running[@]}" || true
  [ -n "$pid" ] || fail "lost track of a running unit"
  read -r need_cores need_gb <<<"${running[$pid]}"
  used_cores=$((used_cores - need_cores))
  used_gb=$((used_gb - need_gb))
  unset "running[$pid]"
done

echo "pnr: ${#runs[@]} units, $missing without settings, $(($(date +%s) - start_time)) s"
