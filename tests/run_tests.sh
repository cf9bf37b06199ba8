#!/usr/bin/env bash
# Builds and runs the unit and top-level tests listed in tests/cases/*.list
# (optionally only those named on the command line) and prints 'N passed, N failed'.
set -u
cd "$(dirname "$0")/.."
BUILD=build
JOBS=$(nproc)
VERILATOR=${VERILATOR:-verilator}
VFLAGS=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
        --x-initial unique --x-assign unique -Irtl -CFLAGS -O1)
mkdir -p "$BUILD/logs"

selected() { local name=$1; shift; [ ${#FILTER[@]} -eq 0 ] && return 0
  for f in "${FILTER[@]}"; do [ "$f" = "$name" ] && return 0; done; return 1; }
FILTER=("$@")

declare -a RUN_NAMES RUN_CMDS
build_failed=()
known=$(grep -v '^\s*#' tests/cases/known_fail.list 2>/dev/null | awk 'NF{print $1}')

# Unit tests: tests/unit/<unit>/tb_<unit>.sv, listed as '<unit> <seed-name> <seed>'
while read -r unit seedname seed extra; do
  [[ -z "$unit" || "$unit" == \#* ]] && continue
  selected "$unit" || continue
  bdir="$BUILD/unit_$unit"
  if [ ! -x "$bdir/Vtb_$unit" ] || [ -n "$(find rtl tests/unit/common tests/unit/$unit -newer "$bdir/Vtb_$unit" -type f 2>/dev/null | head -1)" ]; then
    echo "build unit $unit"
    # The shared bench package first, then the unit's own bench
    srcs=(tests/unit/common/*.sv tests/unit/$unit/*.sv)
    csrc=$(ls tests/unit/$unit/*.c tests/unit/$unit/*.cpp 2>/dev/null)
    if ! $VERILATOR "${VFLAGS[@]}" -j "$JOBS" -f rtl/oxbow.f "${srcs[@]}" $csrc \
         --top-module "tb_$unit" -Mdir "$bdir" >"$BUILD/logs/build_unit_$unit.log" 2>&1; then
      build_failed+=("unit_$unit"); continue
    fi
  fi
  RUN_NAMES+=("unit_${unit}_$seedname")
  RUN_CMDS+=("$bdir/Vtb_$unit +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed $extra")
done < tests/cases/unit.list

# Top-level tests: one testbench, '<test> <seed-name> <seed> [plusargs]'
if [ -f tests/cases/top.list ] && ls tests/top/*.sv >/dev/null 2>&1; then
  topsel=0
  while read -r t _; do [[ -z "$t" || "$t" == \#* ]] && continue; selected "$t" && topsel=1; done < tests/cases/top.list
  if [ $topsel -eq 1 ]; then
    bdir="$BUILD/top"
    if [ ! -x "$bdir/Vtb_top" ] || [ -n "$(find rtl tests/top tests/model -newer "$bdir/Vtb_top" -type f | head -1)" ]; then
      echo "build top"
      if ! $VERILATOR "${VFLAGS[@]}" -j "$JOBS" -f rtl/oxbow.f tests/top/*.sv tests/model/*.c \
           -CFLAGS -Itests/model -CFLAGS -I../../tests/model -LDFLAGS -lm \
           --top-module tb_top -Mdir "$bdir" >"$BUILD/logs/build_top.log" 2>&1; then
        build_failed+=("top")
      fi
    fi
    if [ -x "$bdir/Vtb_top" ]; then
      while read -r t seedname seed extra; do
        [[ -z "$t" || "$t" == \#* ]] && continue
        selected "$t" || continue
        RUN_NAMES+=("top_${t}_$seedname")
        RUN_CMDS+=("$bdir/Vtb_top +test=$t +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed $extra")
      done < tests/cases/top.list
    fi
  fi
fi

# Run in parallel, JOBS at a time; each test's log in build/logs/<name>.log
pids=()
for i in "${!RUN_NAMES[@]}"; do
  ( eval "timeout 1200 ${RUN_CMDS[$i]}" >"$BUILD/logs/${RUN_NAMES[$i]}.log" 2>&1
    echo $? >"$BUILD/logs/${RUN_NAMES[$i]}.rc" ) &
  pids+=($!)
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
done
wait

pass=0; fail=0; kfail=0
for b in "${build_failed[@]}"; do echo "FAIL build $b (see $BUILD/logs/build_$b.log)"; fail=$((fail+1)); done
for n in "${RUN_NAMES[@]}"; do
  rc=$(cat "$BUILD/logs/$n.rc" 2>/dev/null || echo 99)
  base=${n#top_}; base=${base#unit_}
  if [ "$rc" = 0 ] && grep -q "TEST PASSED" "$BUILD/logs/$n.log" && ! grep -q "%Error\|TEST FAILED" "$BUILD/logs/$n.log"; then
    echo "PASS $n"; pass=$((pass+1))
  else
    is_known=0
    for k in $known; do [[ "$n" == *"_${k}_"* || "$n" == "top_${k}_"* || "$n" == "unit_${k}_"* ]] && is_known=1; done
    if [ $is_known -eq 1 ]; then echo "KNOWN-FAIL $n (listed in tests/cases/known_fail.list)"; kfail=$((kfail+1))
    else echo "FAIL $n (rc=$rc, see $BUILD/logs/$n.log)"; fail=$((fail+1)); fi
  fi
done
[ $kfail -gt 0 ] && echo "$kfail known failure(s), listed in README known issues"
if [ $((pass+fail)) -eq 0 ]; then echo "no test ran"; echo "0 passed, 1 failed"; exit 1; fi
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
