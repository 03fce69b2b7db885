#!/usr/bin/env bash
# Build one test simulator
# Usage: build_test.sh <build> <top>, with TEST_FILES, TEST_DEFINES and TEST_COVERAGE
# set. The build goes to <root>/_build/<build> and the script exits 0, so that
# make -k goes on. run_test.sh reports a failed build.
set -uo pipefail

build=$1
top=$2
root=${TEST_ROOT:-build/test}
build_dir=$root/_build/$build
run_id=${BSK_RUN_ID:-none}
verilator_jobs=${VERILATOR_JOBS:-2}
output_groups=${VERILATOR_GROUPS:-8}

# Compile through make's job pool when there is one
# Under make -j the C++ compile takes its jobs from the calling make, so a
# large build uses every free core and never more than the make allows.
# Verilator joins its C++ files into as many groups as it has jobs, so the
# group count is set apart. With two groups the top-level build compiled in two
# processes of several minutes each.
compile_jobs=(-j "$verilator_jobs")
case " ${MAKEFLAGS:-} " in
  *--jobserver-auth=*) compile_jobs=() ;;
esac

# Cache the compiled objects when ccache is there
# Mutant copies of one test share most of their C++. BSK_OBJCACHE names another
# compiler wrapper, and BSK_OBJCACHE=none compiles without one.
object_cache=()
wrapper=${BSK_OBJCACHE:-ccache}
if [ "$wrapper" != none ] && command -v "${wrapper%% *}" >/dev/null; then
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_BASEDIR=${CCACHE_BASEDIR:-$PWD}
  object_cache=(OBJCACHE="$wrapper")
fi

# Build once per make run
# Tests that name the same TEST_BUILD share one binary. The first caller of a
# make run builds it under the lock, and the others wait for it.
# Uninitialized state is randomized at run time through the X options below.
mkdir -p "$build_dir"
(
  flock 9
  if [ "$(cat "$build_dir/stamp" 2>/dev/null)" != "$run_id" ] || [ "$run_id" = none ]; then
    rm -f "$build_dir/stamp" "$build_dir/ok" "$build_dir/seconds"
    echo "build: $build started"
    start=$(date +%s)
    # shellcheck disable=SC2086
    if verilator --cc --exe --main --timing --assert -Wall -Wno-fatal -O2 -Irtl \
      -j "$verilator_jobs" --output-groups "$output_groups" --x-assign unique --x-initial unique \
      --top-module "$top" --Mdir "$build_dir/obj" -o sim \
      ${TEST_COVERAGE:-} lint/verilator.vlt ${TEST_DEFINES:-} ${TEST_FILES:-} >"$build_dir/build.log" 2>&1 &&
      make --no-print-directory -C "$build_dir/obj" -f "V$top.mk" "${compile_jobs[@]}" \
        "${object_cache[@]}" >>"$build_dir/build.log" 2>&1; then
      touch "$build_dir/ok"
    fi
    seconds=$(($(date +%s) - start))
    echo "$seconds" >"$build_dir/seconds"
    echo "$run_id" >"$build_dir/stamp"
    echo "build: $build $([ -f "$build_dir/ok" ] && echo built || echo FAILED) in $seconds s"
  fi
) 9>"$build_dir.lock"
exit 0
