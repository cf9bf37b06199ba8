#!/usr/bin/env bash
# Coverage of one block: builds its unit and top benches with tests/run_tests.sh's
# Verilator flags and build.args plus line and user coverage, runs
# tests/cases/<block>/coverage.list on up to 4 jobs, merges the data and checks
# it with cov_report.py. Usage: tests/coverage/run_coverage.sh <block>
set -u
cd "$(dirname "$0")/../.."
BLOCK=${1:?usage: tests/coverage/run_coverage.sh <block>}
CASES=tests/cases/$BLOCK
TB=tests/$BLOCK
BUILD=build/$BLOCK/coverage
JOBS=${JOBS:-4}
[ "$JOBS" -le 4 ] || JOBS=4
RUN_TIMEOUT_S=${RUN_TIMEOUT_S:-900}
VERILATOR=${VERILATOR:-verilator}
VERILATOR_COVERAGE=${VERILATOR_COVERAGE:-verilator_coverage}
export TMPDIR=${TMPDIR:-/tmp}

fail() { echo "coverage $BLOCK: $*"; echo "coverage $BLOCK: FAIL"; exit 1; }
for tool in "$VERILATOR" "$VERILATOR_COVERAGE" python3 timeout; do
  command -v "$tool" >/dev/null 2>&1 || fail "tool '$tool' not found"
done
for file in rtl/$BLOCK.f tests/run_tests.sh $CASES/coverage.list $CASES/cover_points.txt \
  $CASES/coverage_waivers.txt; do
  [ -f "$file" ] || fail "$file missing"
done
# The Verilator flags and the build.args reader of tests/run_tests.sh, read from it
eval "$(awk '/^VFLAGS=\(/ {p = 1} p {print} p && /\)/ {exit}' tests/run_tests.sh)"
eval "$(grep '^extra_args() ' tests/run_tests.sh)"
{ [ "${#VFLAGS[@]}" -gt 0 ] && declare -F extra_args >/dev/null; } ||
  fail "no VFLAGS or extra_args in tests/run_tests.sh"
VFLAGS+=(--coverage-line --coverage-user)

# List lines: '<unit|top> <test> <seed name> <seed> [plusargs]'
declare -a BENCHES RUNS
while read -r scope test seedname seed extra; do
  [[ -z "$scope" || "$scope" == \#* ]] && continue
  case $scope in
    unit) bench=$test ;;
    top) bench=top ;;
    *) fail "$CASES/coverage.list: unknown scope '$scope'" ;;
  esac
  [ -n "$seed" ] || fail "$CASES/coverage.list: '$scope $test' has no seed"
  dir=$TB/unit/$test; [ "$scope" = top ] && dir=$TB/top
  ls "$dir"/*.sv >/dev/null 2>&1 || fail "$CASES/coverage.list: no bench in $dir"
  [[ " ${BENCHES[*]:-} " == *" $bench "* ]] || BENCHES+=("$bench")
  RUNS+=("$scope $test $seedname $seed $extra")
done <"$CASES/coverage.list"
[ "${#RUNS[@]}" -gt 0 ] || fail "$CASES/coverage.list lists no test"
mkdir -p "$BUILD/logs" "$BUILD/dat"
rm -f "$BUILD"/dat/*.dat "$BUILD"/logs/*.rc "$BUILD/merged.dat"

# One binary per bench; rebuilt when an input is newer than it
build() {
  local bench=$1 dir=$TB/unit/$1 top=tb_$1 bdir=$BUILD/$1 csrc
  [ "$bench" = top ] && { dir=$TB/top; top=tb_top; }
  if [ -x "$bdir/V$top" ] && [ -z "$(find rtl "$TB" tests/coverage tests/run_tests.sh -newer \
    "$bdir/V$top" -type f | head -1)" ]; then echo 0 >"$BUILD/logs/build_$bench.rc"; return; fi
  rm -f "$bdir/V$top"
  csrc=$(ls "$dir"/*.c "$dir"/*.cpp 2>/dev/null)
  # shellcheck disable=SC2046,SC2086
  "$VERILATOR" "${VFLAGS[@]}" -j 1 -f "rtl/$BLOCK.f" $(extra_args "$dir") \
    $(ls "$(dirname "$dir")"/common/*.sv 2>/dev/null) "$dir"/*.sv $csrc -CFLAGS "-I$PWD/$dir" \
    --top-module "$top" -Mdir "$bdir" >"$BUILD/logs/build_$bench.log" 2>&1
  echo $? >"$BUILD/logs/build_$bench.rc"
}

# One run, once its bench is built
run() {
  local scope=$1 test=$2 seedname=$3 seed=$4 bench=$2 bin plus=""
  shift 4
  [ "$scope" = top ] && { bench=top; plus="+test=$test"; }
  bin=$BUILD/$bench/V$([ "$scope" = top ] && echo tb_top || echo "tb_$test")
  local name=${scope}_${test}_$seedname
  while [ ! -f "$BUILD/logs/build_$bench.rc" ]; do sleep 2; done
  [ "$(cat "$BUILD/logs/build_$bench.rc")" = 0 ] || { echo 98 >"$BUILD/logs/$name.rc"; return; }
  # shellcheck disable=SC2086
  timeout "$RUN_TIMEOUT_S" "$bin" $plus +verilator+rand+reset+2 +verilator+seed+"$seed" \
    +seed="$seed" "$@" +verilator+coverage+file+"$BUILD/dat/$name.dat" >"$BUILD/logs/$name.log" 2>&1
  echo $? >"$BUILD/logs/$name.rc"
}

# Builds first (the top bench leads), then the runs, JOBS at a time
START=$(date +%s)
for bench in "${BENCHES[@]}"; do [ "$bench" = top ] && { build top & }; done
for bench in "${BENCHES[@]}"; do
  [ "$bench" = top ] && continue
  build "$bench" &
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
done
for task in "${RUNS[@]}"; do
  # shellcheck disable=SC2086
  run $task &
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
done
wait

bad=0
for bench in "${BENCHES[@]}"; do
  [ "$(cat "$BUILD/logs/build_$bench.rc")" = 0 ] ||
    { echo "FAIL build $bench (see $BUILD/logs/build_$bench.log)"; bad=1; }
done
for task in "${RUNS[@]}"; do
  set -- $task
  name=$1_$2_$3
  rc=$(cat "$BUILD/logs/$name.rc" 2>/dev/null || echo 99)
  log=$BUILD/logs/$name.log
  if [ "$rc" = 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "%Error\|TEST FAILED" "$log" &&
    [ -s "$BUILD/dat/$name.dat" ]; then
    echo "PASS $name"
  else
    why="rc=$rc"; [ "$rc" = 124 ] && why="timed out after $RUN_TIMEOUT_S s"
    [ "$rc" = 98 ] && why="its bench did not build"
    [ "$rc" = 0 ] && [ ! -s "$BUILD/dat/$name.dat" ] && why="no coverage data"
    echo "FAIL $name ($why, see $log)"; bad=1
  fi
done
echo "coverage $BLOCK: runs took $(($(date +%s) - START)) s on $JOBS jobs"

if [ "$bad" = 0 ]; then
  "$VERILATOR_COVERAGE" --write "$BUILD/merged.dat" "$BUILD"/dat/*.dat >"$BUILD/logs/merge.log" 2>&1 ||
    { echo "merge failed (see $BUILD/logs/merge.log)"; bad=1; }
fi
if [ "$bad" = 0 ]; then
  python3 tests/coverage/cov_report.py "$BUILD/merged.dat" "rtl/$BLOCK.f" \
    "$CASES/cover_points.txt" "$CASES/coverage_waivers.txt" || bad=1
fi
if [ "$bad" = 0 ]; then echo "coverage $BLOCK: PASS"; else echo "coverage $BLOCK: FAIL"; fi
exit $bad
