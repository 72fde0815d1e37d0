#!/usr/bin/env bash
set -uo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
synth=$(realpath -m "${1:?usage: gate_test.sh SYNTH_DIR TOP TEST}")
top=${2:?usage: gate_test.sh SYNTH_DIR TOP TEST}
test=${3:?usage: gate_test.sh SYNTH_DIR TOP TEST}
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
jobs=${JOBS:-2}
netlist=$synth/flow/results/asap7/gybe_l2/base/1_2_yosys.v
work=$synth/gate_test

fail() {
  echo "FAIL gate-test $top/$test ($1)"
  exit 1
}

[ -f "$netlist" ] || fail "no netlist at $netlist, run make synth first"
line=$(awk -v t="$test" '$1 == "top" && $2 == t' "$root/dv/tests.list")
[ -n "$line" ] || fail "$test is not a top-level test of dv/tests.list"
read -r _ _ plusargs <<<"${line%%#*}"
rm -rf "$work"
mkdir -p "$work"

# GATE MODEL
flow=(make --no-print-directory -s -C "$FLOW_HOME"
  DESIGN_CONFIG="$root/syn/config.mk"
  GYB_ROOT="$root")
export GATE_CELL_LIBS=$("${flow[@]}" print-WC_NLDM_LIB_FILES | sed -n 's/^WC_NLDM_LIB_FILES: //p')
export GATE_MACRO_LIBS=$("${flow[@]}" print-ADDITIONAL_LIBS | sed -n 's/^ADDITIONAL_LIBS: //p')
[ -n "$GATE_CELL_LIBS" ] && [ -n "$GATE_MACRO_LIBS" ] || fail "the flow names no Liberty files"
export GATE_NETLIST=$netlist GATE_TOP=$top GATE_MODEL=$work/gates.v
t0=$SECONDS
yosys -q -l "$work/yosys.log" -c "$root/syn/gate_model.tcl" >/dev/null 2>&1 ||
  fail "yosys, see $work/yosys.log"
cells=$(sed -n 's/^ *\([0-9]*\) *cells$/\1/p' "$work/yosys.log" | tail -n 1)
echo "  gate model: $cells primitive cells, $((SECONDS - t0)) s"

# BENCH
# The RTL file of the top netlist module is left out; the rest of the RTL supplies the packages
# and, for a unit, the logic around it.
rtl_file=$(cd "$root" && grep -l -E "^module $top\b" $(grep -v '^\s*#' rtl/gyb_l2.f)) ||
  fail "no RTL file defines $top"
grep -v -x -F "$rtl_file" "$root/rtl/gyb_l2.f" >"$work/rtl.f"
t0=$SECONDS
(cd "$root" && verilator --cc --exe --main --timing --assert -Wno-fatal -Werror-USERERROR \
  -Wno-lint -Wno-style -O2 --x-assign unique --x-initial unique -DGYB_GATE_LEVEL \
  -f "$work/rtl.f" "$work/gates.v" -f rtl/macros/macros.f -f dv/tb/tb.f --timescale 1ns/1ps \
  --top-module gyb_tb_top -Mdir "$work/obj" -o sim) >"$work/build.log" 2>&1 ||
  fail "Verilator, see $work/build.log"
t1=$SECONDS
# Everything builds at -O0: the gate model is far bigger than gcc can optimize in time, and the
# test is short
command -v ccache >/dev/null 2>&1 &&
  export OBJCACHE=ccache CCACHE_DIR=${CCACHE_DIR:-$root/build/ccache}
make -C "$work/obj" -f Vgyb_tb_top.mk -j "$jobs" OPT_FAST=-O0 OPT_SLOW=-O0 sim \
  >>"$work/build.log" 2>&1 || fail "C++ build, see $work/build.log"
echo "  build: Verilator $((t1 - t0)) s, C++ $((SECONDS - t1)) s at -O0"

# TEST
t0=$SECONDS
log=$work/$test.log
(cd "$work" && "$work/obj/sim" +verilator+rand+reset+2 +verilator+seed+1 \
  +CASES="$root/dv/tests/cases" $plusargs) </dev/null >"$log" 2>&1
rc=$?
grep -h '^MEASURE' "$log" | sed "s|^|  $top/$test |"
if [ $rc = 0 ] && grep -q '^PASS' "$log" &&
  ! grep -q -E '^FAIL|%Error|Assertion failed' "$log"; then
  echo "PASS gate-test $top/$test [$((SECONDS - t0)) s]"
else
  fail "see $log"
fi
