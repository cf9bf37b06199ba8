#!/usr/bin/env bash
# Gate-level checks of a block's netlist (make synth): the reset check from X
# in Icarus (tests/<block>/gl/tb_gl_reset.sv on the PDK's cell models) and
# top-level tests of tests/<block>/top in Verilator on the netlist flattened
# over the Liberty cells, run by tests/run_tests.sh in a copy of the tree whose
# file list is the block's own with its top file replaced by the netlist (the
# benches still import the package, and oxbow_ijtag's bench instantiates the
# network top beside it). The bound checkers are left out: they attach to unit
# instances, which the flat netlist does not have; a port-level checker that a
# bench reads is bound again to the netlist's top by tests/<block>/gl/build.args.
# Any missing input, build error, failure or time-out fails.
# Usage: flow/gl_test.sh <block>; FLOW_WORK, GL_NETLIST (e.g. the routed
# 6_final.v) and GL_TESTS (top.list names of the default configuration) override.
set -u
cd "$(dirname "$0")/.."
BLOCK=${1:?usage: flow/gl_test.sh <block>}
FLOW_WORK=${FLOW_WORK:-build/$BLOCK/flow}
NETLIST=${GL_NETLIST:-$FLOW_WORK/results/ihp-sg13g2/$BLOCK/base/1_2_yosys.v}
# Top tests on the netlist: oxbow_ijtag's run both clocks at several ratios
case $BLOCK in
  oxbow_monitor) DEFAULT_TESTS="shadow corner_search reset_mid_search" ;;
  oxbow_spare) DEFAULT_TESTS="csr replace_basic reset_in_step random_ops" ;;
  oxbow_ijtag) DEFAULT_TESTS="clock_ratio update_in_flight resets bridge_slave trst_upd_inflight" ;;
  oxbow_adc_bist) DEFAULT_TESTS="exact_binary abort_every_state" ;;
  oxbow_auth) DEFAULT_TESTS="flow_open reset_in_comp tlr_relock" ;;
  *) DEFAULT_TESTS="" ;;
esac
GL_TESTS=${GL_TESTS:-$DEFAULT_TESTS}
STDCELL=${PDK_ROOT:-/missing-PDK_ROOT}/ihp-sg13g2/libs.ref/sg13g2_stdcell
LIBERTY=$STDCELL/lib/sg13g2_stdcell_typ_1p20V_25C.lib
TOP_FILE=rtl/$BLOCK/$BLOCK.sv
BUILD=$PWD/build/$BLOCK/gl
export TMPDIR=/tmp
rm -rf "$BUILD"
mkdir -p "$BUILD"
fail=0
failed() { echo "FAIL $1"; fail=1; }

for tool in iverilog vvp yosys verilator; do
  command -v "$tool" >/dev/null || failed "tool $tool not on PATH"
done
for file in "$NETLIST" "$STDCELL/verilog/sg13g2_stdcell.v" "$STDCELL/verilog/sg13g2_udp.v" "$LIBERTY" \
  "tests/$BLOCK/gl/tb_gl_reset.sv" "tests/cases/$BLOCK/top.list" "rtl/$BLOCK.f" "$TOP_FILE"; do
  [ -f "$file" ] || failed "missing $file"
done
[ -n "$GL_TESTS" ] || failed "no top-level test named for $BLOCK (GL_TESTS)"
grep -qx "$TOP_FILE" "rtl/$BLOCK.f" || failed "rtl/$BLOCK.f does not list $TOP_FILE"
[ "$fail" -eq 0 ] || { echo "gl-test: FAILED"; exit 1; }

# 1. Reset from X in Icarus; -gno-specify: zero delay, the cells' timing
# checks are not simulated
if iverilog -g2012 -gno-specify -s tb_gl_reset -o "$BUILD/tb_gl_reset.vvp" "tests/$BLOCK/gl/tb_gl_reset.sv" \
  "$NETLIST" "$STDCELL/verilog/sg13g2_stdcell.v" "$STDCELL/verilog/sg13g2_udp.v" >"$BUILD/gl_reset.log" 2>&1 &&
  timeout 600 vvp -n "$BUILD/tb_gl_reset.vvp" >>"$BUILD/gl_reset.log" 2>&1 &&
  grep -q "TEST PASSED" "$BUILD/gl_reset.log" && ! grep -q "ERROR\|TEST FAILED" "$BUILD/gl_reset.log"; then
  echo "PASS gl_reset ($(grep -m1 '^SUMMARY' "$BUILD/gl_reset.log"))"
else
  failed "gl_reset (see $BUILD/gl_reset.log)"
fi

# 2. Top-level tests: cells as Liberty functions (-ignore_miss_func: the
# clock-gate cells, unused, have none), flattened into one module. The copy
# holds every block's RTL and benches, since a bench's build.args may name
# another block's file list or model.
tree=$BUILD/tree
mkdir -p "$tree/tests/cases/$BLOCK"
cp -r rtl "$tree/"
cp tests/run_tests.sh "$tree/tests/"
for dir in tests/*/; do
  case $dir in tests/cases/ | tests/coverage/ | tests/mutants/) ;; *) cp -r "$dir" "$tree/tests/" ;; esac
done
if ! yosys -q -l "$BUILD/flatten.log" -p "read_liberty -ignore_miss_func $LIBERTY; read_verilog $NETLIST; \
  hierarchy -check -top $BLOCK; flatten; opt_clean -purge; write_verilog -noattr $tree/rtl/${BLOCK}_flat.v" \
  >/dev/null 2>&1; then
  failed "flatten netlist (see $BUILD/flatten.log)"
else
  grep -vx "$TOP_FILE" "rtl/$BLOCK.f" >"$tree/rtl/$BLOCK.f"
  echo "rtl/${BLOCK}_flat.v" >>"$tree/rtl/$BLOCK.f"
  # The netlist has no parameters: the bench's, at their defaults, are not passed on
  sed -i "\#tests/$BLOCK/checkers/#d" "$tree/tests/$BLOCK/top/build.args" 2>/dev/null
  # A checker that sees the block's ports only and that the bench reads is
  # bound to the netlist's top again by tests/<block>/gl/build.args
  [ -f "tests/$BLOCK/gl/build.args" ] && cat "tests/$BLOCK/gl/build.args" >>"$tree/tests/$BLOCK/top/build.args"
  echo "-Wno-PINNOTFOUND" >>"$tree/tests/$BLOCK/top/build.args"
  for test in $GL_TESTS; do
    line=$(grep -E "^$test [^ ]+ [0-9]+( |$)" "tests/cases/$BLOCK/top.list" | grep -v -m1 " cfg=")
    [ -n "$line" ] || failed "no default-configuration line of $test in tests/cases/$BLOCK/top.list"
    echo "$line" >>"$tree/tests/cases/$BLOCK/top.list"
  done
  (cd "$tree" && JOBS=${GL_JOBS:-3} timeout 3600 bash tests/run_tests.sh "$BLOCK") >"$BUILD/top.out" 2>&1
  grep "^PASS\|^FAIL" "$BUILD/top.out" | sed "s#(see #(see $tree/#"
  grep -q "^FAIL" "$BUILD/top.out" && fail=1
  [ "$(grep -c "^PASS" "$BUILD/top.out")" -eq "$(wc -w <<<"$GL_TESTS")" ] ||
    failed "$(grep -c "^PASS" "$BUILD/top.out") of $(wc -w <<<"$GL_TESTS") top-level tests passed on the netlist"
fi
if [ "$fail" -eq 0 ]; then echo "gl-test: PASSED (netlist $NETLIST)"; else echo "gl-test: FAILED (netlist $NETLIST)"; fi
exit "$fail"
