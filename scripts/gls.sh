#!/usr/bin/env bash
# Gate-level test of the reduced-size netlist
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"
out=${GLS_OUT:-build/gls}
netlist=${GLS_NETLIST:-$out/synth/bsk_lsu_gls.v}
defines=${GLS_DEFINES:-$(cat "$out/synth/defines" 2>/dev/null || true)}
test_args=${GLS_TEST_ARGS:-"+test=random +seed=11 +l2_unc_base=0 +l2_unc_size=10000000 +l2_agent_permille=5"}
trace_cycles=${GLS_TRACE_CYCLES:-20000}
replay_cycles=${GLS_REPLAY_CYCLES:-1000}
run_timeout=${GLS_TIMEOUT:-3600}
build_timeout=${GLS_BUILD_TIMEOUT:-5400}
jobs=${GLS_JOBS:-2}
memory_kb=${GLS_MEMORY_KB:-9437184}
cells=${FLOW_HOME:-}/platforms/asap7/verilog/stdcell

fail() {
  echo "gls: FAIL: $*" >&2
  exit 1
}

# Check the tools, the netlist and the cell models
command -v verilator >/dev/null || fail "verilator not found"
command -v iverilog >/dev/null || fail "iverilog not found"
command -v vvp >/dev/null || fail "vvp not found"
command -v python3 >/dev/null || fail "python3 not found"
[ -x /usr/bin/time ] || fail "/usr/bin/time not found"
[ -n "${FLOW_HOME:-}" ] && [ -d "$cells" ] || fail "no ASAP7 cell models under \$FLOW_HOME"
[ -s "$netlist" ] || fail "no netlist at $netlist (run make gls-synth)"
[ -n "$defines" ] || fail "no size defines for $netlist (set GLS_DEFINES or run make gls-synth)"
liberty=("$out"/synth/lib/asap7sc7p5t_*.lib)
[ -f "${liberty[0]}" ] || fail "no Liberty files in $out/synth/lib (run make gls-synth)"
comb_models=()
for group in AO OA INVBUF SIMPLE; do
  model=$(ls "$cells"/asap7sc7p5t_"${group}"_RVT_*.v 2>/dev/null | head -n 1)
  [ -n "$model" ] || fail "no $group cell model in $cells"
  comb_models+=("$model")
done
seq_model=$(ls "$cells"/asap7sc7p5t_SEQ_RVT_*.v 2>/dev/null | head -n 1)
[ -n "$seq_model" ] || fail "no SEQ cell model in $cells"
for model in dff.v empty.v; do
  [ -f "$cells/$model" ] || fail "no $model in $cells"
done
echo "gls: netlist $netlist"

# Check that the netlist is of this tree's RTL
[ -f "$out/synth/commit" ] || fail "no commit file beside $netlist (run make gls-synth)"
commit=$(cat "$out/synth/commit")
case $commit in
  *" "*) fail "the netlist was synthesized from uncommitted RTL ($commit)" ;;
esac
git diff --quiet "$commit" HEAD -- rtl ||
  fail "rtl/ changed since commit $commit of the netlist (run make gls-synth)"
git diff --quiet HEAD -- rtl || fail "rtl/ has uncommitted changes, which the netlist does not hold"
echo "gls: synthesized from commit $commit with $defines, same RTL as this tree"

# Check that every sequential cell of the netlist has a Verilator model
# The platform's sequential models are UDP tables, which Verilator does not
# read, so the Verilator netlist models each flop as the flow's dff.v does.
used=$(grep -oE '^ *(DFF|DHL|DLL|SDF|ICG|ASYNC)[A-Za-z0-9_]+' "$netlist" | sort -u | tr -d ' ' || true)
for cell in $used; do
  grep -q "^module $cell\b" "$cells/dff.v" || fail "sequential cell $cell has no model in dff.v"
done
echo "gls: sequential cells: $(echo $used | tr ' ' ',')"

verilator_defines=()
icarus_defines=()
for define in $defines; do
  verilator_defines+=("+define+$define")
  icarus_defines+=("-D$define")
done

# Reset from X and stay idle in Icarus
echo "gls: building the Icarus testbench"
iverilog -g2012 -o "$out/icarus.vvp" -s tb_gls -Irtl -Idv/gls "${icarus_defines[@]}" \
  "${comb_models[@]}" "$seq_model" "$cells/empty.v" dv/gls/bsk_gls_macros.v "$netlist" \
  dv/gls/tb_gls.v >"$out/icarus_build.log" 2>&1 ||
  fail "Icarus build failed, see $out/icarus_build.log"
echo "gls: reset from X and idle in Icarus (log in $out/icarus_idle.log)"
start=$(date +%s)
code=0
timeout "$run_timeout" vvp -n "$out/icarus.vvp" +idle_only | tee "$out/icarus_idle.log" || code=$?
[ "$code" -ne 124 ] || fail "the Icarus reset check did not finish in $run_timeout s"
grep -Eq '^TEST PASSED[[:space:]]*$' "$out/icarus_idle.log" ||
  fail "the Icarus reset check failed, see $out/icarus_idle.log"
echo "gls: Icarus reset check passed in $(($(date +%s) - start)) s"

# Write every cell as a statement for Verilator
# With one module instance per cell, Verilator's inlining pass counts the
# instances of a cell again for each of them (65,565 AO21x1 cells), and it was
# still counting after 20 minutes. Each cell is therefore written as an
# assignment of its Liberty function, or a register for a flop. The Icarus
# steps keep the platform's cell models.
build=$out/verilator
mkdir -p "$build"
echo "gls: writing the cells as statements for Verilator"
python3 syn/gls_cell_assigns.py "$netlist" "$build/bsk_lsu_gls_assign.v" "${liberty[@]}" ||
  fail "the cells could not be written as statements"

# Build the top testbench on the netlist
tb_files=(dv/tb/bsk_mem_pkg.sv dv/tb/bsk_tb_pkg.sv dv/tb/ref/bsk_vm_pkg.sv dv/tb/ref/bsk_ref_pkg.sv
  dv/tb/core/bsk_core_pkg.sv dv/tb/core/bsk_core_if.sv dv/tb/core/bsk_mode_pkg.sv
  dv/tb/ref/bsk_mode_ref_pkg.sv dv/tb/l2/bsk_l2_model.sv dv/tb/walker/bsk_walker_model.sv
  dv/tb/tb_top.sv)
echo "gls: building tb_top on the netlist with Verilator (log in $build/build.log)"
echo "gls: $jobs compile job(s), address space capped at $((memory_kb / 1048576)) GiB"
start=$(date +%s)
code=0
# Keep Verilator's own optimization and compile the C++ at -O0.
# Verilator at -O0 wrote nine times more C++ for one unit, and the C++
# optimizer quadruples the compile time, so the model runs slowly but builds
# in reasonable time. The peak is Verilator's own, because a compile job at
# -O0 takes well under 1 GiB. The address space of the build is capped, so an
# oversized build fails here instead of waking the kernel's out-of-memory
# killer. Verilator would join the C++ into one file per build job, which is
# one compile of over 100 MB at two jobs, so each file is compiled alone.
(
  ulimit -v "$memory_kb"
  exec /usr/bin/time -v -o "$build/time.log" timeout "$build_timeout" verilator --binary --timing \
    -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD --x-assign unique --x-initial unique \
    -Irtl -Idv/gls -j 1 --build-jobs "$jobs" --output-split 20000 --output-split-cfuncs 2000 \
    --output-groups 0 \
    -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" \
    --top-module tb_top --Mdir "$build/obj" -o sim +define+BSK_GLS "${verilator_defines[@]}" \
    dv/gls/bsk_gls_macros.v "$build/bsk_lsu_gls_assign.v" dv/gls/bsk_gls_trace.sv "${tb_files[@]}"
) >"$build/build.log" 2>&1 || code=$?
[ "$code" -ne 124 ] || fail "the Verilator build did not finish in $build_timeout s"
[ "$code" -eq 0 ] || fail "Verilator build failed (exit $code), see $build/build.log"
[ -x "$build/obj/sim" ] || fail "the Verilator build left no simulator"
peak_kb=$(awk -F': ' '/Maximum resident set size/ {print $2}' "$build/time.log")
[ -n "$peak_kb" ] || fail "no peak memory in $build/time.log"
echo "gls: built in $(($(date +%s) - start)) s, peak resident memory $((peak_kb / 1024)) MiB"

# Run the random test against the reference model and trace the ports
trace=$out/trace
rm -rf "$trace"
mkdir -p "$trace"
echo "gls: running tb_top $test_args (log in $out/verilator.log)"
start=$(date +%s)
code=0
# shellcheck disable=SC2086
timeout "$run_timeout" "$build/obj/sim" +verilator+seed+1 +verilator+rand+reset+2 $test_args \
  +gls_trace="$trace" +gls_trace_cycles="$trace_cycles" >"$out/verilator.log" 2>&1 || code=$?
[ "$code" -ne 124 ] || fail "tb_top did not finish in $run_timeout s"
grep -E '^\[tb\] cycle [0-9]+: program done' "$out/verilator.log" || true
grep -Eq '^TEST PASSED[[:space:]]*$' "$out/verilator.log" && [ "$code" -eq 0 ] ||
  fail "tb_top failed on the netlist, see $out/verilator.log"
echo "gls: tb_top passed on the netlist in $(($(date +%s) - start)) s"

# Replay from an unknown start in Icarus
traced=$(wc -l <"$trace/inputs.hex")
[ "$traced" -gt 0 ] || fail "the Verilator run left an empty trace"
echo "gls: replaying $replay_cycles of $traced traced cycles in Icarus (log in $out/icarus.log)"
start=$(date +%s)
code=0
timeout "$run_timeout" vvp -n "$out/icarus.vvp" +trace="$trace" +trace_cycles="$traced" \
  +replay_cycles="$replay_cycles" | tee "$out/icarus.log" || code=$?
[ "$code" -ne 124 ] || fail "the Icarus replay did not finish in $run_timeout s"
grep -Eq '^TEST PASSED[[:space:]]*$' "$out/icarus.log" || fail "the Icarus replay failed, see $out/icarus.log"
echo "gls: Icarus replay passed in $(($(date +%s) - start)) s"
echo "gls: PASS"
