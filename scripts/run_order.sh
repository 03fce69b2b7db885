#!/usr/bin/env bash
# Print make goals with the longest builds and tests first
# Usage: run_order.sh <build>... -- <test>...
# The seconds come from dv/coverage/times.txt. A build or test without a
# recorded time goes first, because it may be long.
set -euo pipefail

times=${RUN_TIMES:-dv/coverage/times.txt}
builds=()
while [ "$#" -gt 0 ] && [ "$1" != -- ]; do
  builds+=("$1")
  shift
done
if [ "$#" -gt 0 ]; then
  shift
fi

# Order the names of one kind by their recorded seconds
order() {
  local kind=$1 prefix=$2
  shift 2
  printf '%s\n' "$@" | awk -v kind="$kind" -v prefix="$prefix" '
    FILENAME != "-" { if ($1 == kind) seconds[$2] = $3; next }
    NF { print (($1 in seconds) ? seconds[$1] : "new"), NR, prefix $1 }' "$times" - |
    sort -k1,1 -k2,2n | awk '$1 == "new"' | cut -d' ' -f3
  printf '%s\n' "$@" | awk -v kind="$kind" -v prefix="$prefix" '
    FILENAME != "-" { if ($1 == kind) seconds[$2] = $3; next }
    NF && ($1 in seconds) { print seconds[$1], prefix $1 }' "$times" - |
    sort -k1,1nr -k2,2 | cut -d' ' -f2
}

if [ ! -f "$times" ]; then
  echo "run_order: $times not found, keeping the registered order" >&2
  printf 'build-%s\n' "${builds[@]}"
  printf 'run-%s\n' "$@"
  exit 0
fi
if [ "${#builds[@]}" -gt 0 ]; then
  order build build- "${builds[@]}"
fi
if [ "$#" -gt 0 ]; then
  order test run- "$@"
fi
