#!/usr/bin/env bash
# Coverage target: builds the unit and top testbenches with Verilator line and
# user coverage, runs tests/cases/oxbow_monitor/coverage.list on two jobs, merges the data
# and checks rtl/ line and branch coverage and the test plan's cover points.
set -u
cd "$(dirname "$0")/../.."
export TMPDIR=/tmp
START=$(date +%s)
BUILD=build/oxbow_monitor/coverage
JOBS=2
WALL_LIMIT_S=600
RUN_TIMEOUT_S=600
LIST=tests/cases/oxbow_monitor/coverage.list
VERILATOR=${VERILATOR:-verilator}
VERILATOR_COVERAGE=${VERILATOR_COVERAGE:-verilator_coverage}
# The flags of tests/run_tests.sh plus coverage. Verilator 5.052 gives line
# points (statement blocks, case items and else-if arms) and branch points
# (both arms of each if without else-if and of each ?:) with --coverage-line;
# cover properties and covergroup bins with --coverage-user.
VFLAGS=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
        --x-initial unique --x-assign unique -Irtl/common -CFLAGS -O1
        --coverage-line --coverage-user -j 1)

fail() { echo "coverage: $*"; echo "coverage: FAIL"; exit 1; }
for tool in "$VERILATOR" "$VERILATOR_COVERAGE" python3 timeout; do
  command -v "$tool" >/dev/null 2>&1 || fail "required tool '$tool' not found"
done
"$VERILATOR" --version | grep -q '^Verilator 5\.052' || fail "Verilator 5.052 required (point types are its own)"
[ -f "$LIST" ] || fail "$LIST missing"
mkdir -p "$BUILD/logs" "$BUILD/dat"
# Data from two versions of the sources cannot be merged into one figure
sources_sum() { cat rtl/*.f rtl/*/* tests/oxbow_monitor/top/* tests/oxbow_monitor/model/* tests/oxbow_monitor/unit/*/* "$LIST" | cksum; }
SOURCES_AT_START=$(sources_sum)
rm -f "$BUILD"/dat/*.dat "$BUILD"/logs/*.rc "$BUILD"/logs/*.done

# Tasks, two at a time: every build first (the top and the largest unit
# benches lead), then the top runs, then the unit runs; a run waits for its
# build. A build is skipped when its binary is newer than every input.
declare -a TASKS
units=$(awk '$1 == "unit" {print "tests/oxbow_monitor/unit/" $2 "/tb_" $2 ".sv"}' "$LIST" | sort -u |
        xargs -r ls -S | sed 's|tests/oxbow_monitor/unit/\([^/]*\)/.*|\1|')
TASKS+=("build top")
for unit in $units; do TASKS+=("build $unit"); done
for pass_scope in top unit; do
  while read -r scope test seedname seed extra; do
    [[ -z "$scope" || "$scope" == \#* ]] && continue
    [[ "$scope" == unit || "$scope" == top ]] || fail "$LIST: unknown scope '$scope'"
    [ -n "$seed" ] || fail "$LIST: '$scope $test' has no seed"
    [ "$scope" = top ] || [ -f "tests/oxbow_monitor/unit/$test/tb_$test.sv" ] || fail "$LIST: no unit bench '$test'"
    [ "$scope" = "$pass_scope" ] && TASKS+=("run $scope $test $seedname $seed $extra")
  done < "$LIST"
done

build() {
  local name=$1 bdir="$BUILD/$1" srcs top inputs
  if [ "$name" = top ]; then
    srcs=(tests/oxbow_monitor/top/*.sv tests/oxbow_monitor/model/*.c -CFLAGS -Itests/oxbow_monitor/model -CFLAGS -I../../../tests/oxbow_monitor/model -LDFLAGS -lm)
    top=tb_top; inputs="rtl tests/oxbow_monitor/top tests/oxbow_monitor/model"
  else
    srcs=(tests/oxbow_monitor/unit/common/*.sv tests/oxbow_monitor/unit/$name/*.sv $(ls tests/oxbow_monitor/unit/$name/*.c tests/oxbow_monitor/unit/$name/*.cpp 2>/dev/null))
    top=tb_$name; inputs="rtl tests/oxbow_monitor/unit/common tests/oxbow_monitor/unit/$name"
  fi
  if [ ! -x "$bdir/V$top" ] || [ -n "$(find $inputs tests/coverage/run_coverage.sh -newer "$bdir/V$top" -type f | head -1)" ]; then
    rm -f "$bdir/V$top"
    "$VERILATOR" "${VFLAGS[@]}" -f rtl/oxbow_monitor.f "${srcs[@]}" --top-module "$top" -Mdir "$bdir" \
      >"$BUILD/logs/build_$name.log" 2>&1 || { echo 1 >"$BUILD/logs/build_$name.rc"; return; }
  fi
  echo 0 >"$BUILD/logs/build_$name.rc"
}

run() {
  local scope=$1 test=$2 seedname=$3 seed=$4; shift 4
  local name="${scope}_${test}_$seedname" bin
  if [ "$scope" = top ]; then bin="$BUILD/top/Vtb_top +test=$test"; else bin="$BUILD/$test/Vtb_$test"; fi
  local key=$test; [ "$scope" = top ] && key=top
  while [ ! -f "$BUILD/logs/build_$key.rc" ]; do sleep 1; done
  if [ "$(cat "$BUILD/logs/build_$key.rc")" != 0 ]; then echo 98 >"$BUILD/logs/$name.rc"; return; fi
  timeout "$RUN_TIMEOUT_S" $bin +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed "$@" \
    +verilator+coverage+file+"$BUILD/dat/$name.dat" >"$BUILD/logs/$name.log" 2>&1
  echo $? >"$BUILD/logs/$name.rc"
}

for task in "${TASKS[@]}"; do
  # shellcheck disable=SC2086
  ( set -- $task; kind=$1; shift; "$kind" "$@" ) &
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
done
wait

# Verdicts, as tests/run_tests.sh gives them
bad=0
for unit in top $units; do
  [ "$(cat "$BUILD/logs/build_$unit.rc" 2>/dev/null)" = 0 ] ||
    { echo "FAIL build $unit (see $BUILD/logs/build_$unit.log)"; bad=1; }
done
pass=0; failed=0
for task in "${TASKS[@]}"; do
  set -- $task; [ "$1" = run ] || continue
  name="$2_$3_$4"; log="$BUILD/logs/$name.log"
  rc=$(cat "$BUILD/logs/$name.rc" 2>/dev/null || echo 99)
  if [ "$rc" = 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q "%Error\|TEST FAILED" "$log" &&
     [ -s "$BUILD/dat/$name.dat" ]; then
    echo "PASS $name"; pass=$((pass + 1))
  else
    echo "FAIL $name (rc=$rc, see $log)"; failed=$((failed + 1))
  fi
done
echo "coverage runs: $pass passed, $failed failed"
[ $failed -eq 0 ] && [ $pass -gt 0 ] || bad=1

# Merge every run's data, then the figures and cover points of rtl/
report_rc=1
if ls "$BUILD"/dat/*.dat >/dev/null 2>&1 &&
   "$VERILATOR_COVERAGE" --write "$BUILD/merged.dat" "$BUILD"/dat/*.dat >"$BUILD/logs/merge.log" 2>&1; then
  python3 tests/coverage/cov_report.py "$BUILD/merged.dat" tests/cases/oxbow_monitor/coverage_waivers.txt \
    tests/cases/oxbow_monitor/cover_points.txt "$BUILD/rtl.dat" "$VERILATOR_COVERAGE"
  report_rc=$?
  # Annotated sources of rtl/ for reading: build/coverage/annotate
  "$VERILATOR_COVERAGE" --annotate "$BUILD/annotate" --annotate-min 1 "$BUILD/rtl.dat" \
    >>"$BUILD/logs/merge.log" 2>&1
else
  echo "coverage: no coverage data merged (see $BUILD/logs/merge.log)"
fi
[ $report_rc -eq 0 ] || bad=1

[ "$(sources_sum)" = "$SOURCES_AT_START" ] ||
  { echo "coverage: sources changed during the run; the merged data mixes versions"; bad=1; }

wall=$(($(date +%s) - START))
echo "coverage: wall time $((wall / 60)) min $((wall % 60)) s on $JOBS jobs (limit $((WALL_LIMIT_S / 60)) min)"
[ $wall -lt $WALL_LIMIT_S ] || { echo "coverage: wall time over the limit"; bad=1; }
if [ $bad -eq 0 ]; then echo "coverage: PASS"; else echo "coverage: FAIL"; fi
exit $bad
