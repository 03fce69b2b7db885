#!/usr/bin/env bash
# Build and run one test
# The result goes to the status file and the script exits 0, so that make -k
# runs every other test.
set -uo pipefail

name=$1
top=$2
root=${TEST_ROOT:-build/test}
dir=$root/$name
known_issues=dv/known_issues.txt
run_timeout=${TEST_TIMEOUT:-900}

mkdir -p "$dir"
rm -f "$dir/status" "$dir/run.log" "$dir/seconds" "$dir/cpu"

# Report one result line
finish() {
  local result=$1
  local log=$2
  if [ "$result" != PASS ] && grep -Eq "^${name}[[:space:]]*:" "$known_issues" 2>/dev/null; then
    result=KNOWN-FAIL
  fi
  echo "$result" >"$dir/status"
  echo "$name ${run_seconds:-0} ${cpu_seconds:-0} ${build_seconds:-0}" >"$dir/seconds"
  printf '%-10s %-28s %5s s  %s\n' "$result" "$name" "${run_seconds:-0}" "$log"
  exit 0
}

# Build, or wait for the build of another test of the same build
# The seconds file holds the run's wall and processor time, then the wait for
# the build.
build_name=${TEST_BUILD:-$name}
build_dir=$root/_build/$build_name
build_start=$(date +%s)
scripts/build_test.sh "$build_name" "$top"
build_seconds=$(($(date +%s) - build_start))
cp "$build_dir/build.log" "$dir/build.log" 2>/dev/null || true
if [ ! -f "$build_dir/ok" ]; then
  finish BUILD-FAIL "$dir/build.log"
fi

# Run with fixed seeds
coverage_file=()
if [ -n "${TEST_COVERAGE:-}" ]; then
  rm -f "$dir/coverage.dat"
  coverage_file=("+verilator+coverage+file+$dir/coverage.dat")
fi
# The run time is taken in wall and in processor seconds, because the latter
# does not grow on a loaded machine.
run_start=$(date +%s)
TIMEFORMAT='%U %S'
{
  # shellcheck disable=SC2086
  time timeout "$run_timeout" "$build_dir/obj/sim" +verilator+seed+1 +verilator+rand+reset+2 \
    "${coverage_file[@]}" ${TEST_PLUSARGS:-} >"$dir/run.log" 2>&1
} 2>"$dir/cpu"
exit_code=$?
run_seconds=$(($(date +%s) - run_start))
cpu_seconds=$(awk '{printf "%.0f", $1 + $2}' "$dir/cpu" 2>/dev/null || echo 0)

if [ "$exit_code" -eq 0 ] && grep -Eq '^TEST PASSED[[:space:]]*$' "$dir/run.log"; then
  finish PASS "$dir/run.log"
fi
finish FAIL "$dir/run.log"
