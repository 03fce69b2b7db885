#!/usr/bin/env bash
# Build and run one test
# The result goes to the status file and the script exits 0, so that make -k
# runs every other test.
set -uo pipefail

name=$1
top=$2
dir=build/test/$name
known_issues=dv/known_issues.txt
verilator_jobs=${VERILATOR_JOBS:-2}
run_timeout=${TEST_TIMEOUT:-900}

mkdir -p "$dir"
rm -f "$dir/status" "$dir/run.log"

# Report one result line
finish() {
  local result=$1
  local log=$2
  if [ "$result" != PASS ] && grep -Eq "^${name}[[:space:]]*:" "$known_issues" 2>/dev/null; then
    result=KNOWN-FAIL
  fi
  echo "$result" >"$dir/status"
  printf '%-10s %-28s %s\n' "$result" "$name" "$log"
  exit 0
}

# Build with Verilator
# Uninitialized state is randomized at run time through the X options below.
# shellcheck disable=SC2086
if ! verilator --binary --timing --assert -Wall -Wno-fatal -O2 -Irtl \
  -j "$verilator_jobs" --build-jobs "$verilator_jobs" \
  --x-assign unique --x-initial unique \
  --top-module "$top" --Mdir "$dir/obj" -o sim \
  lint/verilator.vlt ${TEST_DEFINES:-} ${TEST_FILES:-} >"$dir/build.log" 2>&1; then
  finish BUILD-FAIL "$dir/build.log"
fi

# Run with fixed seeds
# shellcheck disable=SC2086
timeout "$run_timeout" "$dir/obj/sim" +verilator+seed+1 +verilator+rand+reset+2 \
  ${TEST_PLUSARGS:-} >"$dir/run.log" 2>&1
exit_code=$?

if [ "$exit_code" -eq 0 ] && grep -Eq '^TEST PASSED[[:space:]]*$' "$dir/run.log"; then
  finish PASS "$dir/run.log"
fi
finish FAIL "$dir/run.log"
