#!/usr/bin/env bash
# Unit layout summary
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
out=${PNR_OUT:-$root/build/pnr}
record=${PNR_RECORD:-0}
records=$root/syn/pnr/runs
corners="WC BC"
keys="cells macros area_um2 core_um2 utilization_pct unrouted_nets setup_ps_WC hold_ps_WC setup_ps_BC hold_ps_BC"
port_keys="port_hold_ps_WC port_hold_ps_BC port_hold_endpoints"

fail() {
  echo "pnr: FAIL: $*" >&2
  exit 1
}

command -v slang >/dev/null || fail "slang not found"

# Digest the sources of a unit
# Each file is preprocessed with the defines file, so a define that the unit
# does not use, a comment or a blank line leaves the digest alone.
digest() {
  local file text
  while read -r file; do
    text=$(cd "$1" && slang -E -I rtl "$file" 2>/dev/null) || return 1
    printf '%s\n' "$text" | sed 's/[[:space:]]*$//' | grep -v '^$' | sha256sum | cut -d' ' -f1
  done <"$2" | sha256sum | cut -c1-12
}

# Take the unit list from the layout script
units=$(sed -n '/^default_units="/,/"$/p' "$root/syn/pnr.sh" | tr -d '"' | sed 's/^default_units=//' | xargs)
[ -n "$units" ] || fail "no unit list in syn/pnr.sh"

failed=0
count=0
printf '%-28s %-30s %7s %7s %6s %10s %5s %9s %9s %9s %9s %5s %8s %12s  %s\n' \
  unit size synth cells macros area_um2 util wns_WC whs_WC wns_BC whs_BC drc unrouted rtl result
for unit in $units; do
  count=$((count + 1))
  name=$unit
  if [ "${unit%%:*}" != "$unit" ]; then
    name=${unit%%:*}__$(echo "${unit#*:}" | tr '=,' '__')
  fi
  dir=$out/units/$name
  reports=$dir/work/reports/asap7/$name/base
  logs=$dir/work/logs/asap7/$name/base
  size="no settings"
  hold_ports=""
  port_line=""
  if [ -f "$root/syn/pnr/$name.mk" ]; then
    size=$(sed -n 's/^export BSK_PNR_SIZE *= *//p' "$root/syn/pnr/$name.mk")
    hold_ports=$(sed -n 's/^export BSK_PNR_HOLD_PORTS *= *//p' "$root/syn/pnr/$name.mk")
  fi
  unit_keys=$keys
  [ -z "$hold_ports" ] || unit_keys="$keys $port_keys"
  problems=""

  # Read the flow outcome
  code=$(cat "$dir/code" 2>/dev/null || echo missing)
  if [ "$code" = missing ]; then
    state="not laid out"
    [ ! -f "$dir/commit" ] || state="started, flow did not finish"
    printf '%-28s %-30s %s\n' "$name" "${size:-unknown}" "FAIL $state"
    failed=$((failed + 1))
    continue
  fi
  [ "$code" = 0 ] || problems="$problems flow-exit-$code"
  [ -n "$size" ] || problems="$problems no-size"

  # Read the cell count of the flow's own synthesis
  synth=$(awk '/^ *[0-9]+( +[0-9.eE+-]+)? +cells$/ {print $1; exit}' "$reports/synth_stat.txt" 2>/dev/null || true)
  [ -n "$synth" ] || problems="$problems no-synth-cells"
  [ -z "$synth" ] || [ "$synth" -le 40000 ] || problems="$problems over-40000-cells"

  # Check that the layout was made from this tree
  # The unit's own files are those named in its elaborated design. The copy
  # that the flow read and the tree must give the same digest, and the
  # settings, the constraints, the budget and the flow setup must be the same
  # files.
  rtl=-
  sources=$dir/sources.txt
  rtlil=$dir/work/results/asap7/$name/base/1_1_yosys_canonicalize.rtlil
  if [ -s "$rtlil" ]; then
    grep -o 'attribute \\src "[^":]*' "$rtlil" | sed -E 's|^.*"||; s|^(.*/)?tree/||' | sort -u >"$sources"
  fi
  if [ ! -s "$sources" ]; then
    problems="$problems no-source-list"
  elif ! rtl=$(digest "$dir/tree" "$sources"); then
    problems="$problems source-unreadable"
    rtl=-
  elif [ "$(digest "$root" "$sources" || echo unreadable)" != "$rtl" ]; then
    problems="$problems rtl-changed"
  fi
  for file in syn/pnr/$name.mk syn/unit.sdc syn/config.mk; do
    cmp -s "$dir/tree/$file" "$root/$file" || problems="$problems changed-$(basename "$file")"
  done
  for file in syn/pnr/$name.sdc syn/budget/$name.sdc; do
    if [ -f "$dir/tree/$file" ] || [ -f "$root/$file" ]; then
      cmp -s "$dir/tree/$file" "$root/$file" || problems="$problems changed-${file#syn/}"
    fi
  done
  [ -f "$root/syn/budget/$name.sdc" ] || problems="$problems no-budget"

  # Parse the sign-off figures
  declare -A figure=()
  signoff=$reports/6_signoff.rpt
  if [ -s "$signoff" ]; then
    ended=0
    while read -r key value extra; do
      if [ "$key" = end ] && [ -z "$value" ]; then
        ended=1
      elif [[ " $unit_keys " == *" $key "* ]] && [[ "$value" =~ ^-?[0-9]+(\.[0-9]+)?$ ]] && [ -z "$extra" ]; then
        figure[$key]=$value
      else
        problems="$problems unparsed:'$key $value $extra'"
      fi
    done <"$signoff"
    [ "$ended" = 1 ] || problems="$problems signoff-truncated"
    for key in $unit_keys; do
      [ -n "${figure[$key]:-}" ] || problems="$problems no-$key"
    done
  else
    problems="$problems no-6_signoff.rpt"
  fi

  # Count router DRC violations
  # The router's own last count must agree with the violations in its report.
  drc=missing
  if [ -f "$reports/5_route_drc.rpt" ]; then
    drc=$(grep -c '^violation type:' "$reports/5_route_drc.rpt" || true)
    [ "$drc" = 0 ] || problems="$problems drc"
    last=$(grep -o 'Number of violations = [0-9]*' "$logs/5_2_route.log" 2>/dev/null | tail -1 | grep -o '[0-9]*$' || true)
    if [ -z "$last" ]; then
      problems="$problems no-router-count"
    elif [ "$last" != "$drc" ]; then
      problems="$problems router-count-$last"
    fi
  else
    problems="$problems no-5_route_drc.rpt"
  fi

  # Check every limit
  [ "${figure[unrouted_nets]:-0}" = 0 ] || problems="$problems unrouted_nets"
  for corner in $corners; do
    for check in setup hold; do
      value=${figure[${check}_ps_$corner]:-0}
      awk -v slack="$value" 'BEGIN {exit !(slack < 0)}' && problems="$problems $check-$corner"
    done
  done

  # Check the hold of the named input ports
  # The ports must reach at least one endpoint, so a pattern that matches
  # nothing fails instead of passing with no paths.
  if [ -n "$hold_ports" ]; then
    for corner in $corners; do
      value=${figure[port_hold_ps_$corner]:-0}
      awk -v slack="$value" 'BEGIN {exit !(slack < 0)}' && problems="$problems port-hold-$corner"
    done
    [ "${figure[port_hold_endpoints]:-0}" -gt 0 ] || problems="$problems no-port-hold-paths"
    port_line="  hold from $hold_ports: ${figure[port_hold_ps_WC]:--} ps at WC, ${figure[port_hold_ps_BC]:--} ps at BC, ${figure[port_hold_endpoints]:--} endpoints"
  fi

  result=pass
  if [ -n "$problems" ]; then
    result="FAIL$problems"
    failed=$((failed + 1))
  fi
  line=$(printf '%-28s %-30s %7s %7s %6s %10s %5s %9s %9s %9s %9s %5s %8s %12s  %s' "$name" "${size:-unknown}" \
    "${synth:--}" "${figure[cells]:--}" "${figure[macros]:--}" "${figure[area_um2]:--}" "${figure[utilization_pct]:--}" \
    "${figure[setup_ps_WC]:--}" "${figure[hold_ps_WC]:--}" "${figure[setup_ps_BC]:--}" "${figure[hold_ps_BC]:--}" \
    "$drc" "${figure[unrouted_nets]:--}" "$rtl" "$result")
  echo "$line"
  [ -z "$port_line" ] || echo "$port_line"

  # Keep the record of a finished layout in the tree
  # The record names the unit's source files, so the README rows can be
  # checked against the tree after the output folder is gone.
  if [ "$record" = 1 ] && [ "$rtl" != - ]; then
    mkdir -p "$records"
    {
      echo "# $name layout record"
      echo "# Written by syn/pnr_report.sh with PNR_RECORD=1 from the layout in its output folder."
      echo "commit $(cat "$dir/commit")"
      echo "seconds $(cat "$dir/seconds" 2>/dev/null || echo -)"
      echo "cores $(cat "$dir/cores" 2>/dev/null || echo -)"
      echo "report $line"
      [ -z "$port_line" ] || echo "ports $port_line"
      echo "digest $rtl"
      sed 's/^/source /' "$sources"
    } >"$records/$name.txt"
    echo "pnr: $name: record written to syn/pnr/runs/$name.txt"
  fi
  unset figure
done

# Check the README layout rows against the tree
# A row with a source digest must have a record in syn/pnr/runs whose files
# give that digest in the tree today, and a row that claims a pass must have a
# record of a passing layout.
readme=$root/README.md
header=$(grep -n '^| Unit | Size | Cells |' "$readme" | head -1 | cut -d: -f1)
[ -n "$header" ] || fail "no layout table in README.md"
digest_column=$(sed -n "${header}p" "$readme" | awk -F'|' '{for (i = 2; i < NF; i++) if ($i ~ /Source digest/) print i}')
[ -n "$digest_column" ] || fail "no Source digest column in the README layout table"
rows=0
stale=0
echo "pnr: README layout rows"
while IFS= read -r row; do
  [[ $row == "| \`bsk_"* ]] || continue
  rows=$((rows + 1))
  label=$(echo "$row" | cut -d'|' -f2 | tr -d '`' | sed 's/^ *//; s/ *$//')
  name=$(echo "$label" | awk '{print $1}')
  param=$(echo "$label" | awk '{print $2}')
  [ -z "$param" ] || name=${name}__$(echo "$param" | tr '=' '_')
  claimed=$(echo "$row" | awk -F'|' -v column="$digest_column" '{print $column}' | tr -d '` ')
  verdict=$(echo "$row" | awk -F'|' '{print $(NF - 1)}' | sed 's/^ *//; s/ *$//')
  file=$records/$name.txt
  state=""
  if [ -z "$claimed" ]; then
    [[ $verdict != pass* ]] || state="claims a pass with no digest"
  elif [ ! -f "$file" ]; then
    state="no record in syn/pnr/runs"
  else
    list=$(mktemp)
    sed -n 's/^source //p' "$file" >"$list"
    recorded=$(sed -n 's/^digest //p' "$file")
    now=$(digest "$root" "$list" || echo unreadable)
    rm -f "$list"
    if [ "$claimed" != "$recorded" ]; then
      state="digest $claimed differs from the record's $recorded"
    elif [ "$now" != "$claimed" ]; then
      state="sources changed since the layout (tree digest $now)"
    elif [[ $verdict == pass* ]] && ! grep -q '^report .* pass$' "$file"; then
      state="claims a pass that the record does not give"
    fi
  fi
  if [ -n "$state" ]; then
    printf '  %-28s FAIL, %s\n' "$name" "$state"
    stale=$((stale + 1))
  else
    printf '  %-28s %s\n' "$name" "${claimed:-no layout}"
  fi
done < <(tail -n +"$((header + 2))" "$readme" | sed '/^|/!Q')
[ "$rows" -gt 0 ] || fail "no unit rows in the README layout table"
[ "$stale" -eq 0 ] || echo "pnr: $stale README layout rows do not match the tree" >&2

[ "$failed" -eq 0 ] || fail "$failed of $count units not run or failing"
[ "$stale" -eq 0 ] || fail "$stale README layout rows do not match the tree"
echo "pnr: PASS ($count units)"
