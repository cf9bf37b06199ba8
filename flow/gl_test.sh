#!/usr/bin/env bash
# Gate-level checks of the oxbow_monitor netlist from the OpenROAD flow: the
# reset check from X in Icarus (tests/oxbow_monitor/gl/tb_gl_reset.sv, PDK cell models) and
# top-level tests of tests/oxbow_monitor/top/tb_top.sv in Verilator on the netlist flattened
# over the Liberty cells. Any missing input, build error or time-out fails.
set -u
cd "$(dirname "$0")/.."
BUILD=build/oxbow_monitor/gl
BLOCK=${1:-oxbow_monitor}
FLOW_WORK=${FLOW_WORK:-build/$BLOCK/flow}
# Synthesis result by default; GL_NETLIST=.../6_final.v checks the routed one.
NETLIST=${GL_NETLIST:-$FLOW_WORK/results/ihp-sg13g2/oxbow_monitor/base/1_2_yosys.v}
GL_TESTS=${GL_TESTS:-shadow corner_search reset_mid_search}
STDCELL=${PDK_ROOT:-/missing-PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_stdcell
LIBERTY=$STDCELL/lib/sg13g2_stdcell_typ_1p20V_25C.lib
export TMPDIR=/tmp
mkdir -p "$BUILD"

pass=0
fail=0
failed() { echo "FAIL $1"; fail=$((fail + 1)); }
passed() { echo "PASS $1"; pass=$((pass + 1)); }
verdict() { # <name> <rc> <log>: exit 0, TEST PASSED, and no failure line
  if [ "$2" = 0 ] && grep -q "TEST PASSED" "$3" && ! grep -q "%Error\|TEST FAILED" "$3"; then
    passed "$1"
  else failed "$1 (rc=$2, see $3)"; fi
}
finish() {
  echo "gl-test: $pass passed, $fail failed (netlist $NETLIST)"
  [ "$fail" -eq 0 ] && [ "$pass" -gt 0 ]
  exit
}

missing=0
for tool in iverilog vvp yosys verilator timeout; do
  command -v "$tool" >/dev/null || { failed "tool $tool not on PATH"; missing=1; }
done
for file in "$NETLIST" "$STDCELL/verilog/sg13g2_stdcell.v" "$STDCELL/verilog/sg13g2_udp.v" \
  "$LIBERTY" tests/oxbow_monitor/gl/tb_gl_reset.sv tests/oxbow_monitor/top/tb_top.sv tests/cases/oxbow_monitor/top.list; do
  [ -f "$file" ] || { failed "missing $file"; missing=1; }
done
[ "$missing" -eq 0 ] || finish

# 1. Reset from X in Icarus. -gno-specify: the cell models' timing checks are
# not simulated (zero delay); their delayed nets alias the pins.
if iverilog -g2012 -gno-specify -s tb_gl_reset -o "$BUILD/tb_gl_reset.vvp" tests/oxbow_monitor/gl/tb_gl_reset.sv \
  "$NETLIST" "$STDCELL/verilog/sg13g2_stdcell.v" "$STDCELL/verilog/sg13g2_udp.v" \
  >"$BUILD/build_gl_reset.log" 2>&1; then
  timeout 600 vvp -n "$BUILD/tb_gl_reset.vvp" >"$BUILD/gl_reset.log" 2>&1
  verdict gl_reset $? "$BUILD/gl_reset.log"
else failed "build gl_reset (see $BUILD/build_gl_reset.log)"; fi

# 2. Top-level tests in Verilator: cells as Liberty functions, flattened.
# -ignore_miss_func: the clock-gate cells (unused here) lack a function.
FLAT=$BUILD/oxbow_monitor_flat.v
if ! yosys -q -l "$BUILD/flatten.log" -p "read_liberty -ignore_miss_func $LIBERTY; \
  read_verilog $NETLIST; hierarchy -check -top oxbow_monitor; flatten; opt_clean -purge; \
  write_verilog -noattr $FLAT" >/dev/null 2>&1; then
  failed "flatten netlist (see $BUILD/flatten.log)"
  finish
fi
VFLAGS=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
  --x-initial unique --x-assign unique -Irtl/common -CFLAGS -O1)
if ! verilator "${VFLAGS[@]}" -j "${GL_JOBS:-3}" rtl/oxbow_monitor/oxbow_monitor_pkg.sv "$FLAT" tests/oxbow_monitor/top/*.sv \
  tests/oxbow_monitor/model/*.c -CFLAGS -I"$PWD/tests/oxbow_monitor/model" -LDFLAGS -lm --top-module tb_top \
  -Mdir "$BUILD/top" >"$BUILD/build_top.log" 2>&1; then
  failed "build top on the netlist (see $BUILD/build_top.log)"
  finish
fi
for test in $GL_TESTS; do
  line=$(awk -v name="$test" '$1 == name {print; exit}' tests/cases/oxbow_monitor/top.list)
  [ -n "$line" ] || { failed "top test $test not in tests/cases/oxbow_monitor/top.list"; continue; }
  read -r _ seedname seed extra <<<"$line"
  log=$BUILD/top_${test}_$seedname.log
  # shellcheck disable=SC2086
  timeout 1200 "$BUILD/top/Vtb_top" +test="$test" +verilator+rand+reset+2 \
    +verilator+seed+"$seed" +seed="$seed" $extra >"$log" 2>&1
  verdict "top_${test}_$seedname" $? "$log"
done
finish
