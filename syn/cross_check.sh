#!/usr/bin/env bash
# Check the paths between units of the stitched netlist
# Usage: cross_check.sh <crossing.tsv> <margin in ps> [paths.tsv]
# Prints every path under the margin as a table row and exits 1 if there is
# one, or 2 if a line of a list cannot be read or the list misses a path.
set -euo pipefail

list=$1
margin=$2
ranked=${3:-}

for file in "$list" $ranked; do
  if [ ! -f "$file" ]; then
    echo "cross_check: $file not found" >&2
    exit 2
  fi
done
[[ $margin =~ ^[0-9]+(\.[0-9]+)?$ ]] || {
  echo "cross_check: margin '$margin' is not a number" >&2
  exit 2
}

# Read every line, and list the paths under the margin
code=0
awk -v margin="$margin" '
  BEGIN {
    FS = "\t"
    print "| Slack (ps) | From | To | Units passed | Startpoint | Endpoint |"
    print "|-----------:|------|----|--------------|------------|----------|"
  }
  NF != 6 || $1 !~ /^-?[0-9]+(\.[0-9]+)?$/ || $6 !~ /^[A-Za-z0-9_]+(>[A-Za-z0-9_]+)*$/ {
    print "cross_check: unread line " NR ": " $0 > "/dev/stderr"
    bad = 1
    next
  }
  $1 + 0 < margin + 0 {
    printf "| %s | %s | %s | %s | `%s` | `%s` |\n", $1, $4, $5, $6, $2, $3
    under++
  }
  END {
    if (under == 0) print "| none | | | | | |"
    print ""
    printf "%d paths between units keep less than %s ps of setup slack.\n", under, margin
    exit (bad ? 2 : under > 0)
  }' "$list" || code=$?

# Find the ranked paths between two units that the list misses
# A path of the per-unit ranking that starts and ends in different units
# crosses a unit pin, so its endpoint must be in the list at no more slack.
if [ -n "$ranked" ] && [ "$code" -ne 2 ]; then
  awk -v margin="$margin" '
    BEGIN {FS = "\t"}
    FNR == NR {listed[$3] = $1; next}
    NF != 5 || $1 !~ /^-?[0-9]+(\.[0-9]+)?$/ {
      print "cross_check: unread line " FNR " of the ranking: " $0 > "/dev/stderr"
      bad = 1
      next
    }
    $1 + 0 < margin + 0 && $4 != $5 {
      if (!($3 in listed) || listed[$3] + 0 > $1 + 0.05) {
        print "cross_check: the list misses the path from " $2 " to " $3 " at " $1 " ps" > "/dev/stderr"
        bad = 1
      }
    }
    END {exit bad ? 2 : 0}' "$list" "$ranked" || code=2
fi
exit "$code"
