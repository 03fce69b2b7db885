#!/usr/bin/env bash
# Summarize test results
# Usage: test_summary.sh <test>... Reads <root>/<test>/status, where the root
# is TEST_ROOT or build/test.
set -uo pipefail

known_issues=dv/known_issues.txt
root=${TEST_ROOT:-build/test}
measurements=$root/measurements.txt
passed=0
failed=0
failed_names=()
known_names=()
listed_passed=()

if [ "$#" -eq 0 ]; then
  echo "No test is registered."
  echo "0 passed, 0 failed"
  exit 1
fi

# Look up a test in the known issues
reason_of() {
  grep -E "^$1[[:space:]]*:" "$known_issues" 2>/dev/null | head -n 1 | sed -E 's/^[^:]*:[[:space:]]*//'
}

# Count results
for name in "$@"; do
  status=$(cat "$root/$name/status" 2>/dev/null || echo MISSING)
  if [ "$status" = PASS ]; then
    passed=$((passed + 1))
    if grep -Eq "^$name[[:space:]]*:" "$known_issues" 2>/dev/null; then
      listed_passed+=("$name")
    fi
  elif grep -Eq "^$name[[:space:]]*:" "$known_issues" 2>/dev/null; then
    known_names+=("$name")
  else
    failed=$((failed + 1))
    failed_names+=("$name ($status)")
  fi
done

# Collect measurements
mkdir -p "$root"
: >"$measurements"
for name in "$@"; do
  if [ -f "$root/$name/run.log" ]; then
    grep -h '^MEASURE:' "$root/$name/run.log" | sed "s|^|$name: |" >>"$measurements"
  fi
done
if [ -s "$measurements" ]; then
  echo
  echo "Measurements ($measurements):"
  cat "$measurements"
fi

# Print the build times and the longest tests
if [ -n "$(ls "$root"/_build/*/seconds 2>/dev/null)" ]; then
  echo
  echo "Build seconds, and the ten longest tests in processor seconds (scripts/run_times.sh lists all):"
  TEST_ROOT=$root scripts/run_times.sh | awk '$1 == "build" || (++tests <= 10)'
fi

# Print the summary
echo
for name in "${known_names[@]+"${known_names[@]}"}"; do
  echo "known failing: $name: $(reason_of "$name")"
done
for name in "${listed_passed[@]+"${listed_passed[@]}"}"; do
  echo "listed as known failing but passed: $name"
done
for name in "${failed_names[@]+"${failed_names[@]}"}"; do
  echo "failed: $name"
done
echo "$passed passed, $failed failed"

[ "$failed" -eq 0 ]
