#!/usr/bin/env bash
# Unit synthesis and stitched timing on ASAP7
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=$(realpath -m "${SYNTH_OUT:-$root/build/synth}")
tree=$out/tree
jobs=${SYNTH_JOBS:-3}
top=bsk_lsu
# Setup slack that a path between units keeps for its wires (5% of 3.0 ns)
cross_margin=150

# Leaf units under the wiring levels bsk_lsu and bsk_l1d, longest runs first
# and the SSBF last, because it may not finish.
# A unit written as module:NAME=VALUE is synthesized with that parameter and
# stitched only where an instance sets exactly that value.
default_units="bsk_fwd_pred bsk_dtlb bsk_sb bsk_mshr bsk_sq bsk_verify bsk_dsc
  bsk_l1_ctrl bsk_l1_banks bsk_lq bsk_load_pipe:PIPE=0 bsk_load_pipe:PIPE=1 bsk_atomics
  bsk_ssn_tracker bsk_store_pipe bsk_l1_lanes bsk_csr bsk_l1_lookup bsk_l1_probe bsk_wbb
  bsk_snoop bsk_l1_flush bsk_ssbf"
read -r -a units <<<"$(echo $default_units)"
read -r -a runs <<<"$(echo ${SYNTH_UNITS:-$default_units})"

fail() {
  echo "synth: FAIL: $*" >&2
  exit 1
}

# Digest the sources of a unit in the RTL copy
# The text is preprocessed and blank lines are dropped, so a new define that
# the unit does not use, or a comment, leaves the digest alone.
digest() {
  local file text
  (
    cd "$tree" || exit 1
    while read -r file; do
      text=$(slang -E -I rtl "$file" 2>/dev/null) || exit 1
      echo "$(printf '%s\n' "$text" | sed 's/[[:space:]]*$//' | grep -v '^$' | sha256sum | cut -d' ' -f1) $file"
    done
  ) <"$1"
}

# Name a unit's netlist module after its parameters
unit_name() {
  local module=${1%%:*}
  if [ "$module" = "$1" ]; then
    echo "$module"
  else
    echo "${module}__$(echo "${1#*:}" | tr '=,' '__')"
  fi
}

# Check the tools
[ -n "${FLOW_HOME:-}" ] && [ -f "$FLOW_HOME/Makefile" ] || fail "FLOW_HOME does not hold the OpenROAD flow"
command -v yosys >/dev/null || fail "yosys not found"
command -v sta >/dev/null || fail "sta not found"
command -v timeout >/dev/null || fail "timeout not found"
command -v slang >/dev/null || fail "slang not found"

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$tree/syn/config.mk")
modules=$(for unit in "${units[@]}"; do echo "${unit%%:*}"; done | sort -u | tr '\n' ' ')

if [ "${SYNTH_SUMMARY_ONLY:-0}" = 1 ]; then
  [ -d "$out/units" ] && [ -d "$tree/rtl" ] || fail "no earlier run in $out"
  echo "synth: summarizing the earlier run in $out with the constraints and scripts of syn/"
  rm -rf "$tree/syn"
  cp -r "$root/syn" "$tree/"
else
  # Copy the sources
  # A run of a few units keeps the other units of the earlier run.
  echo "synth: copying rtl/ and syn/ to $tree"
  if [ -z "${SYNTH_UNITS:-}" ]; then
    rm -rf "$out"
  fi
  rm -rf "$tree" "$out/glue"
  mkdir -p "$tree" "$out/glue"
  cp -r "$root/rtl" "$root/syn" "$tree/"
  commit=$(git -C "$root" rev-parse --short=12 HEAD 2>/dev/null || echo "no commit")
  if [ -n "$(git -C "$root" status --porcelain -- rtl syn 2>/dev/null)" ]; then
    commit="$commit with uncommitted changes in rtl/ or syn/"
  fi
  echo "$commit" >"$tree/commit.txt"

  # Ask the flow for the slow-corner libraries
  libs=$("${flow[@]}" WORK_HOME="$out/query" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
  [ -n "$libs" ] || fail "the flow gave no library list"
  echo "$libs" >"$out/libs.txt"

  # Synthesize the wiring levels with every unit as a black box
  echo "synth: $top: starting the wiring levels (log in $out/glue/flow.log)"
  "${flow[@]}" WORK_HOME="$out/glue/work" NUM_CORES=1 SYNTH_BLACKBOXES="$modules" \
    "$out/glue/work/results/asap7/$top/base/1_2_yosys.v" >"$out/glue/flow.log" 2>&1 &
  glue_pid=$!

  # Run the units in parallel
  echo "synth: ${#runs[@]} units, $jobs at a time"
  export BSK_TREE=$tree BSK_OUT=$out BSK_LIBS=$libs
  printf '%s\n' "${runs[@]}" | xargs -P "$jobs" -n 1 "$tree/syn/synth_unit.sh" || true

  # Record the source digests of the units built now
  for unit in "${runs[@]}"; do
    dir=$out/units/$(unit_name "$unit")
    [ -s "$dir/sources.txt" ] && digest "$dir/sources.txt" >"$dir/sources.digest" || rm -f "$dir/sources.digest"
  done
  glue_code=0
  wait "$glue_pid" || glue_code=$?
  echo "$glue_code" >"$out/glue/code"
fi
libs=$(cat "$out/libs.txt")

# Collect the per-unit figures
table=$out/summary.md
failed=0
missing=""
stale=""
{
  echo "| Unit | Cells | Area (um^2) | Macros | Budget slack (ps) | Synthesis (s) |"
  echo "|------|------:|------------:|--------|------------------:|--------------:|"
} >"$table"
for unit in "${units[@]}"; do
  name=$(unit_name "$unit")
  dir=$out/units/$name
  status=$(cat "$dir/status" 2>/dev/null || echo "no status")
  if [ "$status" != ok ]; then
    echo "| $name | $status | | | | |" >>"$table"
    failed=$((failed + 1))
    missing="$missing $name"
    continue
  fi
  if [ ! -s "$dir/sources.digest" ] || ! digest "$dir/sources.txt" | cmp -s - "$dir/sources.digest"; then
    echo "| $name | built from other RTL | | | | |" >>"$table"
    failed=$((failed + 1))
    missing="$missing $name"
    stale="$stale $name"
    continue
  fi
  IFS=$'\t' read -r cells area macros slack failing seconds <"$dir/figures.tsv"
  echo "| $name | $cells | $area | $macros | $slack | $seconds |" >>"$table"
done

# Add the wiring levels
glue_stat=$out/glue/work/reports/asap7/$top/base/synth_stat.txt
if [ -s "$glue_stat" ]; then
  glue_cells=$(awk '$3 ~ /_ASAP7_75t_R$/ {sum += $1} END {print sum + 0}' "$glue_stat")
  glue_area=$(awk '/Chip area for (top )?module/ {print $NF; exit}' "$glue_stat")
  echo "| $top (wiring levels) | $glue_cells | $glue_area | none | | |" >>"$table"
fi

# Stitch the unit netlists under the wiring levels
stitch=$out/stitched
rm -rf "$stitch"
mkdir -p "$stitch"
glue=$out/glue/work/results/asap7/$top/base/1_2_yosys.v
[ "$(cat "$out/glue/code" 2>/dev/null)" = 0 ] && [ -s "$glue" ] ||
  fail "the wiring levels did not synthesize, see $out/glue/flow.log"
echo "synth: stitching $top"

# Replace each parameter list by the name of the unit built with it
# The wiring netlist lists local parameters too. Only the parameters declared
# in a module's header can differ between instances, so only they name a unit.
overridable=$(grep -HoE '^ *parameter +[A-Za-z_][A-Za-z0-9_]*' "$tree"/rtl/*.v |
  sed -E 's|^.*/([A-Za-z0-9_]+)\.v: *parameter +|\1.|' | tr '\n' ' ')
awk -v overridable="$overridable" '
  BEGIN {
    count = split(overridable, names, " ")
    for (i = 1; i <= count; i++) keep[names[i]] = 1
  }
  function value(text,   digits, result, i) {
    if (text ~ /^[0-9]+$/) return text
    if (text !~ /^[0-9]+'"'"'b[01]+$/) return ""
    digits = substr(text, index(text, "b") + 1)
    result = 0
    for (i = 1; i <= length(digits); i++) result = result * 2 + substr(digits, i, 1)
    return result
  }
  /^  [A-Za-z_][A-Za-z0-9_$]* #\($/ {module = $1; suffix = ""; inside = 1; next}
  inside && /^    \./ {
    line = $0
    sub(/^    \./, "", line)
    name = substr(line, 1, index(line, "(") - 1)
    text = substr(line, index(line, "(") + 1)
    sub(/\),?$/, "", text)
    if (!((module "." name) in keep)) next
    number = value(text)
    if (number == "") {print "synth: unknown parameter value " $0 > "/dev/stderr"; exit 1}
    suffix = suffix (suffix == "" ? "__" : "_") name "_" number
    next
  }
  inside && /^  \) / {inside = 0; sub(/^  \) /, "  " module suffix " "); print; next}
  {print}
' "$glue" >"$stitch/$top.v" || fail "a parameter of the wiring levels could not be read"

# Rename parameterized units and gather the netlists
for unit in "${units[@]}"; do
  name=$(unit_name "$unit")
  netlist=$out/units/$name/work/results/asap7/$name/base/1_2_yosys.v
  case " $missing " in
    *" $name "*) continue ;;
  esac
  sed -E "s/^module ${unit%%:*}\(/module $name(/" "$netlist" >"$stitch/$name.v"
done

# Check that every module is defined once and every instance has a netlist
grep -h '^module ' "$stitch"/*.v | sed -E 's/^module ([^( ]+).*/\1/' | sort >"$stitch/modules.txt"
duplicates=$(uniq -d "$stitch/modules.txt" | tr '\n' ' ')
[ -z "$duplicates" ] || fail "modules defined in more than one netlist: $duplicates"
awk '/^  bsk_[A-Za-z0-9_]+ / {print $1}' "$stitch/$top.v" | sort -u >"$stitch/instances.txt"
unbuilt=""
for module in $(comm -23 "$stitch/instances.txt" "$stitch/modules.txt"); do
  case " $missing " in
    *" $module "*) ;;
    *) unbuilt="$unbuilt $module" ;;
  esac
done
[ -z "$unbuilt" ] || fail "instances with no unit at that parameter set:$unbuilt"
for module in $(comm -13 "$stitch/instances.txt" "$stitch/modules.txt"); do
  [ "$module" = "$top" ] || fail "unit $module is not instantiated under $top"
done

# Time the whole netlist
echo "synth: $top: timing the stitched netlist (log in $stitch/sta.log)"
start=$(date +%s)
code=0
BSK_CROSS_MARGIN=$cross_margin BSK_UNPLACED=1 BSK_PER_UNIT=1 BSK_TOP=$top BSK_NETLIST="$(ls "$stitch"/*.v | tr '\n' ' ')" BSK_SDC=$tree/syn/constraint.sdc \
  BSK_LIBS=$libs BSK_REPORT=$stitch/timing.rpt \
  sta -no_init -no_splash -exit "$tree/syn/sta.tcl" >"$stitch/sta.log" 2>&1 || code=$?
echo "synth: $top: timing took $(($(date +%s) - start)) s"
[ "$code" -eq 0 ] || fail "OpenSTA failed on the stitched netlist, see $stitch/sta.log"
grep -q '^sta: done$' "$stitch/sta.log" || fail "OpenSTA stopped before the end, see $stitch/sta.log"

# A unit that did not finish is the only black box allowed
allowed=$(echo "${missing:-no-missing-unit}" | xargs | tr ' ' '|')
problems=$(grep -E "not found|Error|unconnected|black box" "$stitch/sta.log" | grep -vE "$allowed" || true)
[ -z "$problems" ] || fail "OpenSTA reported a problem on the stitched netlist: $problems"
for section in clock "worst slack" "ten worst endpoints" "worst paths" "failing endpoints" \
  "worst hold paths" "failing hold endpoints" end; do
  grep -q "^== $section\$" "$stitch/timing.rpt" || fail "stitched report has no '$section' section"
done
unchecked=0
[ ! -s "$stitch/timing.rpt.check" ] || unchecked=1
slack=$(awk '$1 == "worst_slack_max" {print $2}' "$stitch/slack.txt")
hold=$(awk '$1 == "worst_slack_min" {print $2}' "$stitch/slack.txt")
for figure in "$slack" "$hold"; do
  [[ $figure =~ ^-?[0-9]+(\.[0-9]+)?$ ]] || fail "worst slack '$figure' of the stitched report is not a number"
done
[ -s "$stitch/paths.tsv" ] || fail "no timed path in the stitched report"
crossing_count=$(sed -n "s/^sta: \([0-9]*\) paths between units under $cross_margin ps\$/\1/p" "$stitch/sta.log")
[ -n "$crossing_count" ] || fail "OpenSTA did not list the paths between units, see $stitch/sta.log"
[ "$crossing_count" -eq "$(wc -l <"$stitch/crossing.tsv")" ] ||
  fail "the list of paths between units does not hold the $crossing_count paths that OpenSTA found"
[ -s "$stitch/holds.tsv" ] || fail "no hold path in the stitched report"

# Count the failing endpoints
# Every line of a failing-endpoint list must be read, and the count must agree
# with the worst slack.
count_failing() {
  sed -n "/^== $1\$/,/^== /p" "$stitch/timing.rpt" | sed '1d;$d' | awk -v section="$1" '
    /^ *$/ || /^-+$/ || /^No paths found\.$/ || /^(max|min)_delay\/(setup|hold) group / {next}
    /^ +Required +Actual$/ || /^Endpoint +Delay +Delay +Slack$/ {next}
    /^[^ ]+ \([^)]*\) +-?[0-9.]+ +-?[0-9.]+ +-?[0-9.]+ \((VIOLATED|MET)\)$/ {count += /VIOLATED/; next}
    {print "synth: unread line in " section ": " $0 > "/dev/stderr"; bad = 1}
    END {print count + 0; exit bad}'
}
unread=""
violations=$(count_failing "failing endpoints") || unread="$unread; the failing endpoints could not be read"
hold_violations=$(count_failing "failing hold endpoints") || unread="$unread; the failing hold endpoints could not be read"
awk -v slack="$slack" -v count="$violations" 'BEGIN {exit !((slack < 0) == (count > 0))}' ||
  unread="$unread; worst setup slack $slack ps and $violations failing setup endpoints disagree"
awk -v slack="$hold" -v count="$hold_violations" 'BEGIN {exit !((slack < 0) == (count > 0))}' ||
  unread="$unread; worst hold slack $hold ps and $hold_violations failing hold endpoints disagree"

# Count the macros of the stitched design
macros=$(cat "$stitch"/*.v | awk '$1 ~ /^fake(ram|regfile)_/ {print $1}' | sort | uniq -c |
  awk '{printf "%s%d %s", (NR > 1 ? ", " : ""), $1, $2}')

# Add up cells and area over the unit instances
total_cells=${glue_cells:-0}
total_area=${glue_area:-0}
for module in $(awk '/^  bsk_[A-Za-z0-9_]+ / {print $1}' "$stitch/$top.v"); do
  [ -s "$out/units/$module/figures.tsv" ] || continue
  IFS=$'\t' read -r cells area _ <"$out/units/$module/figures.tsv"
  total_cells=$((total_cells + cells))
  total_area=$(awk -v sum="$total_area" -v area="$area" 'BEGIN {printf "%.1f", sum + area}')
done

# Rank the worst stitched paths
{
  echo
  echo "Stitched $top (RTL of commit $(cat "$tree/commit.txt" 2>/dev/null || echo unknown)): worst setup slack $slack ps" \
    "with $violations failing setup endpoints, worst hold slack $hold ps with $hold_violations" \
    "failing hold endpoints."
  echo "Total: $total_cells cells and $total_area um^2 in the unit instances and the wiring levels."
  echo "Macros: ${macros:-none}."
  [ -z "$missing" ] || echo "Not mapped or built from other RTL, left as black boxes:$missing."
  echo
  echo "Worst path of each pair of units:"
  echo
  echo "| Slack (ps) | From | To | Startpoint | Endpoint |"
  echo "|-----------:|------|----|------------|----------|"
  awk 'BEGIN {FS = "\t"} !(($4, $5) in seen) && shown < 15 {
    seen[$4, $5] = 1
    shown++
    printf "| %s | %s | %s | `%s` | `%s` |\n", $1, $4, $5, $2, $3
  }' "$stitch/paths.tsv"
  echo
  echo "Worst path into each unit:"
  echo
  echo "| Slack (ps) | From | To | Startpoint | Endpoint |"
  echo "|-----------:|------|----|------------|----------|"
  awk 'BEGIN {FS = "\t"} !($5 in seen) {
    seen[$5] = 1
    printf "| %s | %s | %s | `%s` | `%s` |\n", $1, $4, $5, $2, $3
  }' "$stitch/paths.tsv"
  echo
  echo "Paths between units under $cross_margin ps:"
  echo
  crossing_code=0
  "$tree/syn/cross_check.sh" "$stitch/crossing.tsv" "$cross_margin" "$stitch/paths.tsv" ||
    crossing_code=$?
  echo
  echo "Worst hold paths:"
  echo
  echo "| Slack (ps) | From | To | Startpoint | Endpoint |"
  echo "|-----------:|------|----|------------|----------|"
  awk 'BEGIN {FS = "\t"} shown < 5 {
    shown++
    printf "| %s | %s | %s | `%s` | `%s` |\n", $1, $4, $5, $2, $3
  }' "$stitch/holds.tsv"
} >>"$table"

cat "$table"
[ -z "$unread" ] || fail "the stitched report could not be read${unread}"
[ -z "$stale" ] || fail "units built from RTL other than this copy, run them again:$stale"
[ "$failed" -eq 0 ] || fail "$failed of ${#units[@]} units did not finish or are not mapped:$missing"
[ "$unchecked" -eq 0 ] || fail "constraint check of the stitched netlist failed, see $stitch/timing.rpt.check"
[ "$crossing_code" -ne 2 ] ||
  fail "the list of paths between units could not be read or misses a path, see $stitch/crossing.tsv"

# Decide on setup only
# Hold is reported but does not decide the run, because the clock is ideal and
# the wires have no delay before placement. Layout repairs hold and signs it off
# at the fast corner.
awk -v slack="$slack" 'BEGIN {exit !(slack < 0)}' &&
  fail "the stitched netlist misses 3.0 ns (setup $slack ps), see $stitch/timing.rpt"
[ "$crossing_code" -eq 0 ] ||
  fail "paths between units keep less than $cross_margin ps of setup slack, listed above and in $stitch/crossing.tsv"
echo "synth: PASS (reports in $out)"
