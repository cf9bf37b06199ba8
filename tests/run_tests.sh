#!/usr/bin/env bash
# Builds and runs one block's unit and top-level tests (tests/cases/<block>/*.list),
# optionally only those named after the block, and prints 'N passed, N failed'.
# Usage: tests/run_tests.sh <block> [test or unit name ...]
set -u
cd "$(dirname "$0")/.."
BLOCK=${1:?usage: tests/run_tests.sh <block> [names]}
shift
CASES=tests/cases/$BLOCK
TB=tests/$BLOCK
BUILD=build/$BLOCK
JOBS=${JOBS:-$(nproc)}
VERILATOR=${VERILATOR:-verilator}
VFLAGS=(--binary --timing --assert -Wno-fatal -Wno-lint -Wno-style
        --x-initial unique --x-assign unique -Irtl/common -CFLAGS -O1)
[ -f "rtl/$BLOCK.f" ] || { echo "no file list rtl/$BLOCK.f"; echo "0 passed, 1 failed"; exit 1; }
mkdir -p "$BUILD/logs"

FILTER=("$@")
selected() { [ ${#FILTER[@]} -eq 0 ] && return 0
  local f; for f in "${FILTER[@]}"; do [ "$f" = "$1" ] && return 0; done; return 1; }

# Configurations: '<name> <verilator -G arguments>' in configs.list; 'default' has none.
config_args() {
  [ "$1" = default ] && return 0
  local line; line=$(awk -v c="$1" '$1 == c { $1 = ""; print; exit }' "$CASES/configs.list" 2>/dev/null)
  [ -n "$line" ] || return 1
  echo "$line"
}
# Extra build arguments of a bench (other blocks' file lists, C models): <bench dir>/build.args
# (@ROOT@ stands for the repository root, since the C compiler runs in the build folder)
extra_args() { [ -f "$1/build.args" ] && grep -v '^\s*#' "$1/build.args" | sed "s#@ROOT@#$PWD#g" | tr '\n' ' '; }

declare -a RUN_NAMES RUN_CMDS RUN_KEYS BUILD_FAILED
declare -A BUILD_SPEC
# build <key> <bench dir> <top module> <config>: one binary per bench and configuration;
# writes $BUILD/logs/build_<key>.rc (0 = built or up to date)
build() {
  local key=$1 dir=$2 top=$3 cfg=$4 bdir="$BUILD/$1" gargs rc=0
  if ! gargs=$(config_args "$cfg"); then
    echo "unknown configuration '$cfg'" >"$BUILD/logs/build_$key.log"; echo 1 >"$BUILD/logs/build_$key.rc"; return
  fi
  # Rebuilt when anything it reads is newer: the RTL, the block's benches and
  # configurations, and every file its build.args names (e.g. another block's model)
  local deps=(rtl "$TB" "$CASES/configs.list") arg
  for arg in $(extra_args "$dir"); do [ -e "$arg" ] && deps+=("$arg"); done
  if [ ! -x "$bdir/V$top" ] || [ -n "$(find "${deps[@]}" -newer "$bdir/V$top" -type f 2>/dev/null | head -1)" ]; then
    echo "build $key"
    local csrc; csrc=$(ls "$dir"/*.c "$dir"/*.cpp 2>/dev/null)
    # shellcheck disable=SC2046,SC2086
    $VERILATOR "${VFLAGS[@]}" -j "$BUILD_THREADS" -f "rtl/$BLOCK.f" $gargs $(extra_args "$dir") \
      $(ls "$(dirname "$dir")"/common/*.sv 2>/dev/null) "$dir"/*.sv $csrc -CFLAGS "-I$PWD/$dir" \
      --top-module "$top" -Mdir "$bdir" >"$BUILD/logs/build_$key.log" 2>&1 || rc=1
  fi
  echo $rc >"$BUILD/logs/build_$key.rc"
}

# List lines: '<name> <seed name> <seed> [cfg=<configuration>] [plusargs]'
# unit.list names tests/<block>/unit/<unit>/tb_<unit>.sv; top.list runs tests/<block>/top/tb_top.sv +test=<name>.
for scope in unit top; do
  [ -f "$CASES/$scope.list" ] || continue
  while read -r name seedname seed rest; do
    [[ -z "$name" || "$name" == \#* ]] && continue
    selected "$name" || continue
    cfg=default
    if [[ "$rest" == cfg=* ]]; then cfg=${rest%% *}; cfg=${cfg#cfg=}; rest=${rest#cfg=$cfg}; fi
    if [ "$scope" = unit ]; then dir=$TB/unit/$name; top=tb_$name; key=unit_${name}_$cfg; plus=""
    else dir=$TB/top; top=tb_top; key=top_$cfg; plus="+test=$name"; fi
    BUILD_SPEC[$key]="$dir $top $cfg"
    tag=${scope}_${name}_${seedname}; [ "$cfg" = default ] || tag=${tag}_$cfg
    RUN_NAMES+=("$tag")
    RUN_KEYS+=("$key")
    RUN_CMDS+=("$BUILD/$key/V$top $plus +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed $rest")
  done <"$CASES/$scope.list"
done

# Builds side by side, BUILD_JOBS at a time, each with BUILD_THREADS compiler jobs
BUILD_JOBS=${BUILD_JOBS:-$(( (JOBS + 1) / 2 ))}
BUILD_THREADS=${BUILD_THREADS:-2}
for key in "${!BUILD_SPEC[@]}"; do
  rm -f "$BUILD/logs/build_$key.rc"
  # shellcheck disable=SC2086
  build "$key" ${BUILD_SPEC[$key]} &
  while [ "$(jobs -rp | wc -l)" -ge "$BUILD_JOBS" ]; do wait -n; done
done
wait
for key in "${!BUILD_SPEC[@]}"; do
  [ "$(cat "$BUILD/logs/build_$key.rc" 2>/dev/null)" = 0 ] || BUILD_FAILED+=("$key")
done

# Run JOBS at a time; each test's log in build/<block>/logs/<name>.log
for i in "${!RUN_NAMES[@]}"; do
  [ "$(cat "$BUILD/logs/build_${RUN_KEYS[$i]}.rc" 2>/dev/null)" = 0 ] || continue
  ( eval "timeout 1200 ${RUN_CMDS[$i]}" >"$BUILD/logs/${RUN_NAMES[$i]}.log" 2>&1
    echo $? >"$BUILD/logs/${RUN_NAMES[$i]}.rc" ) &
  while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
done
wait

known=$(grep -v '^\s*#' "$CASES/known_fail.list" 2>/dev/null | awk 'NF{print $1}')
pass=0; fail=0; kfail=0
for b in "${BUILD_FAILED[@]}"; do echo "FAIL build $b (see $BUILD/logs/build_$b.log)"; fail=$((fail+1)); done
for i in "${!RUN_NAMES[@]}"; do
  n=${RUN_NAMES[$i]}
  [ "$(cat "$BUILD/logs/build_${RUN_KEYS[$i]}.rc" 2>/dev/null)" = 0 ] || continue
  rc=$(cat "$BUILD/logs/$n.rc" 2>/dev/null || echo 99)
  if [ "$rc" = 0 ] && grep -q "TEST PASSED" "$BUILD/logs/$n.log" && ! grep -q "%Error\|TEST FAILED" "$BUILD/logs/$n.log"; then
    echo "PASS $BLOCK $n"; pass=$((pass+1)); continue
  fi
  is_known=0
  for k in $known; do [[ "$n" == *"_${k}_"* ]] && is_known=1; done
  if [ $is_known -eq 1 ]; then echo "KNOWN-FAIL $BLOCK $n (listed in $CASES/known_fail.list)"; kfail=$((kfail+1))
  else echo "FAIL $BLOCK $n (rc=$rc, see $BUILD/logs/$n.log)"; fail=$((fail+1)); fi
done
[ $kfail -gt 0 ] && echo "$kfail known failure(s), listed in README known issues"
if [ $((pass+fail)) -eq 0 ]; then echo "no test ran"; echo "0 passed, 1 failed"; exit 1; fi
echo "$BLOCK: $pass passed, $fail failed"
[ $fail -eq 0 ]
