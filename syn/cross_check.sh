#!/usr/bin/env bash
# Check the paths between units of the stitched netlist
# Usage: cross_check.sh <crossing.tsv> <margin in ps>
# Prints every path under the margin as a table row and exits 1 if there is
# one, or if a line of the list cannot be read.
set -euo pipefail

list=$1
margin=$2

if [ ! -f "$list" ]; then
  echo "cross_check: $list not found" >&2
  exit 1
fi
[[ $margin =~ ^[0-9]+(\.[0-9]+)?$ ]] || {
  echo "cross_check: margin '$margin' is not a number" >&2
  exit 1
}

# Read every line, and list the paths under the margin
awk -v margin="$margin" '
  BEGIN {
    FS = "\t"
    print "| Slack (ps) | From | To | Units passed | Startpoint | Endpoint |"
    print "|-----------:|------|----|--------------|------------|----------|"
  }
  NF != 6 || $1 !~ /^-?[0-9]+(\.[0-9]+)?$/ {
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
  }' "$list"
