#!/usr/bin/env bash
# Runs the deliberate test bugs of tests/cases/oxbow_monitor/mutants.tsv, each on a copy of
# rtl/ against the test its row names, after that test has passed unmutated.
# Prints one line per mutant and 'N killed, N survived, N errors'.
set -u
cd "$(dirname "$0")/../.."
ROOT=$PWD
TABLE=${MUTANT_TABLE:-tests/cases/oxbow_monitor/mutants.tsv}
OUT=build/oxbow_monitor/mutants
JOBS=${MUTANT_JOBS:-2}
RUN_LIMIT=${MUTANT_RUN_LIMIT:-300}     # wall-clock seconds per test run
BUILD_LIMIT=${MUTANT_BUILD_LIMIT:-600} # wall-clock seconds per build
MAX_WAIVED=2
VERILATOR=${VERILATOR:-verilator}
export TMPDIR=/tmp

# The Verilator flags of tests/run_tests.sh, read from it so they never drift;
# mutant builds add -O0 because they run once.
eval "$(sed -n '/^VFLAGS=(/,/)$/p' tests/run_tests.sh)"
if [ "${VFLAGS[*]:-}" = "" ] || [[ " ${VFLAGS[*]} " != *" --assert "* ]]; then
  echo "mutants: cannot read VFLAGS from tests/run_tests.sh"; exit 1
fi
VFLAGS+=(-CFLAGS -O0)
[ -f "$TABLE" ] || { echo "mutants: table $TABLE not found"; exit 1; }
mkdir -p "$OUT"

# Test names as in tests/run_tests.sh: unit_<unit>_<seed name>, top_<test>_<seed name>.
# Prints '<build key> <run arguments>' or fails when the list has no such seed.
resolve_test() {
  local name=$1 kind rest tname sname list key found
  kind=${name%%_*}; rest=${name#*_}; tname=${rest%_*}; sname=${rest##*_}
  case $kind in
    unit) list=tests/cases/oxbow_monitor/unit.list; key=$tname ;;
    top) list=tests/cases/oxbow_monitor/top.list; key=top ;;
    *) return 1 ;;
  esac
  found=$(awk -v t="$tname" -v s="$sname" '$1 == t && $2 == s { $1 = ""; $2 = ""; print; exit }' "$list")
  [ -n "$found" ] || return 1
  set -- $found
  local seed=$1; shift
  if [ "$kind" = top ]; then
    echo "$key +test=$tname +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed $*"
  else
    echo "$key +verilator+rand+reset+2 +verilator+seed+$seed +seed=$seed $*"
  fi
}

# Builds the testbench of <key> from the rtl/ copy in <dir>. Verilator's runtime
# objects are taken from the unmutated build of the same key when it exists.
build_in() {
  local dir=$1 key=$2 base=$OUT/base_$2/obj obj
  local reuse=()
  mkdir -p "$dir/obj"
  if [ "$dir" != "$OUT/base_$key" ] && ls "$base"/verilated*.o >/dev/null 2>&1; then
    # make would rebuild them because they depend on the regenerated makefile
    for obj in "$base"/verilated*.o; do
      cp -p "$obj" "${obj%.o}.d" "$dir/obj/"
      reuse+=(-MAKEFLAGS "--old-file=$(basename "$obj")")
    done
  fi
  local srcs=()
  if [ "$key" = top ]; then
    srcs=("$ROOT"/tests/oxbow_monitor/top/*.sv "$ROOT"/tests/oxbow_monitor/model/*.c -CFLAGS "-I$ROOT/tests/oxbow_monitor/model" -LDFLAGS -lm
          --top-module tb_top)
  else
    srcs=("$ROOT"/tests/oxbow_monitor/unit/common/*.sv "$ROOT"/tests/oxbow_monitor/unit/"$key"/*.sv $(ls "$ROOT"/tests/oxbow_monitor/unit/"$key"/*.c "$ROOT"/tests/oxbow_monitor/unit/"$key"/*.cpp 2>/dev/null)
          --top-module "tb_$key")
  fi
  (cd "$dir" && timeout "$BUILD_LIMIT" "$VERILATOR" "${VFLAGS[@]}" -j 1 -f rtl/oxbow_monitor.f "${srcs[@]}" \
    "${reuse[@]}" -Mdir obj) >"$dir/build.log" 2>&1
}

# Runs one test binary; writes <dir>/verdict as 'PASS|FAIL|ERROR <evidence>'.
run_in() {
  local dir=$1 key=$2; shift 2
  local bin=$dir/obj/Vtb_$key rc evidence
  timeout "$RUN_LIMIT" "$bin" "$@" >"$dir/run.log" 2>&1
  rc=$?
  if [ $rc -eq 124 ]; then
    echo "ERROR wall-clock time-out after ${RUN_LIMIT} s" >"$dir/verdict"
  elif grep -q "TEST FAILED\|%Error\|WATCHDOG\|watchdog" "$dir/run.log"; then
    # evidence: the first error the bench printed, else its verdict line
    evidence=$(grep -m1 "%Error\|ERROR\|WATCHDOG\|watchdog\|MISMATCH\|mismatch:" "$dir/run.log" ||
      grep -m1 "TEST FAILED" "$dir/run.log")
    echo "FAIL ${evidence:0:120}" >"$dir/verdict"
  elif [ $rc -eq 0 ] && grep -q "TEST PASSED" "$dir/run.log"; then
    echo "PASS" >"$dir/verdict"
  else
    echo "ERROR exit code $rc without a verdict" >"$dir/verdict"
  fi
}

# Copies rtl/ to <dir>/rtl and replaces the row's line there, keeping its
# indentation; a line that no longer holds the old text means a stale table.
apply_mutant() {
  local dir=$1 file=$2 line=$3 old=$4 new=$5
  rm -rf "$dir"; mkdir -p "$dir"; cp -r rtl "$dir/rtl"
  if ! OLD="$old" NEW="$new" awk -v n="$line" '
      NR == n { text = $0; sub(/^[ \t]+/, "", text); sub(/[ \t]+$/, "", text)
                if (text != ENVIRON["OLD"]) exit 3
                match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]; hit = 1 }
      { print }
      END { if (!hit) exit 3 }' "$file" >"$dir/$file.new"; then
    echo "ERROR stale table: old text not at $file:$line" >"$dir/verdict"; return 1
  fi
  mv "$dir/$file.new" "$dir/$file"
  if cmp -s "$file" "$dir/$file"; then
    echo "ERROR the new text equals the old" >"$dir/verdict"; return 1
  fi
}

# One job: apply the row's fault to a copy, build the test against it, run.
job() {
  local dir=$1 key=$2; shift 2
  apply_mutant "$dir" "$1" "$2" "$3" "$4" || return
  shift 4
  if ! build_in "$dir" "$key"; then
    echo "ERROR build failed or timed out (see $dir/build.log)" >"$dir/verdict"; return
  fi
  run_in "$dir" "$key" "$@"
}

throttle() { while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done; }

# ---------------------------------------------------------------------------
# Read the table
# ---------------------------------------------------------------------------
ids=(); declare -A R_FILE R_LINE R_CLASS R_OLD R_NEW R_TEST R_EXPECT R_REASON R_KEY R_ARGS
bad_rows=0
while IFS=$'\t' read -r id file line class fault old new test expect reason; do
  [[ -z "$id" || "$id" == \#* || "$id" == id ]] && continue
  if [ -z "${reason:-}" ] || [[ ! "$class" =~ ^(control|datapath)$ ]] || [ ! -f "$file" ] ||
     [[ ! "$expect" =~ ^(KILLED|EQUIVALENT|WAIVED)$ ]] || { [ "$expect" = WAIVED ] && [ "$reason" = - ]; }; then
    echo "ERROR $id: malformed row"; bad_rows=$((bad_rows + 1)); continue
  fi
  R_FILE[$id]=$file; R_LINE[$id]=$line; R_CLASS[$id]=$class; R_OLD[$id]=$old; R_NEW[$id]=$new
  R_TEST[$id]=$test; R_EXPECT[$id]=$expect; R_REASON[$id]=$reason
  if [ "$expect" != EQUIVALENT ]; then
    if ! resolved=$(resolve_test "$test"); then
      echo "ERROR $id: test $test not in tests/cases/oxbow_monitor/*.list"; bad_rows=$((bad_rows + 1)); continue
    fi
    R_KEY[$id]=${resolved%% *}; R_ARGS[$id]=${resolved#* }
  fi
  ids+=("$id")
done <"$TABLE"
[ ${#ids[@]} -gt 0 ] || { echo "mutants: no rows in $TABLE"; exit 1; }

start=$(date +%s)

# ---------------------------------------------------------------------------
# Unmutated runs first: a kill only counts when its test passes unmutated.
# One build per key, the long ones (top level, csr) first.
# ---------------------------------------------------------------------------
is_long() { [[ "$1" =~ ^(top|csr|offset_search)$ ]]; }
tests=(); keys=()
for id in "${ids[@]}"; do
  [ -n "${R_KEY[$id]:-}" ] || continue
  [[ " ${tests[*]} " == *" ${R_TEST[$id]} "* ]] || tests+=("${R_TEST[$id]}")
  [[ " ${keys[*]} " == *" ${R_KEY[$id]} "* ]] || keys+=("${R_KEY[$id]}")
done
for key in "${keys[@]}"; do is_long "$key" && echo "$key"; done >"$OUT/.keys"
for key in "${keys[@]}"; do is_long "$key" || echo "$key"; done >>"$OUT/.keys"
while read -r key; do
  throttle
  (rm -rf "$OUT/base_$key"; mkdir -p "$OUT/base_$key"; cp -r rtl "$OUT/base_$key/rtl"
   build_in "$OUT/base_$key" "$key" || echo "build failed" >"$OUT/base_$key/build_failed") &
done <"$OUT/.keys"
wait
for t in "${tests[@]}"; do
  r=$(resolve_test "$t"); key=${r%% *}; args=${r#* }
  rm -rf "$OUT/base_run_$t"; mkdir -p "$OUT/base_run_$t"
  if [ -f "$OUT/base_$key/build_failed" ]; then
    echo "ERROR unmutated build failed (see $OUT/base_$key/build.log)" >"$OUT/base_run_$t/verdict"
    continue
  fi
  throttle
  (ln -sfn "$ROOT/$OUT/base_$key/obj" "$OUT/base_run_$t/obj"; run_in "$OUT/base_run_$t" "$key" $args) &
done
wait

# ---------------------------------------------------------------------------
# Mutants, JOBS at a time; the long builds (top level, csr) start first
# ---------------------------------------------------------------------------
order=()
for id in "${ids[@]}"; do is_long "${R_KEY[$id]:-}" && order+=("$id"); done
for id in "${ids[@]}"; do [ -n "${R_KEY[$id]:-}" ] && ! is_long "${R_KEY[$id]}" && order+=("$id"); done
for id in "${order[@]}"; do
  base_verdict=$(cat "$OUT/base_run_${R_TEST[$id]}/verdict" 2>/dev/null || echo "ERROR missing")
  if [ "${base_verdict%% *}" != PASS ]; then
    mkdir -p "$OUT/$id"
    echo "ERROR ${R_TEST[$id]} fails unmutated: ${base_verdict#* }" >"$OUT/$id/verdict"
    continue
  fi
  throttle
  job "$OUT/$id" "${R_KEY[$id]}" "${R_FILE[$id]}" "${R_LINE[$id]}" "${R_OLD[$id]}" "${R_NEW[$id]}" \
    ${R_ARGS[$id]} &
done
wait

# Mutants proved equivalent: the eqy configuration named in the row, run in
# build/mutants/<id> with the mutated copy as rtl/ (gate), must prove it
for id in "${ids[@]}"; do
  [ "${R_EXPECT[$id]}" = EQUIVALENT ] || continue
  cfg=${R_TEST[$id]}
  apply_mutant "$OUT/$id" "${R_FILE[$id]}" "${R_LINE[$id]}" "${R_OLD[$id]}" "${R_NEW[$id]}" || continue
  if [ ! -f "$cfg" ] || ! command -v eqy >/dev/null; then
    echo "ERROR equivalence check $cfg cannot run" >"$OUT/$id/verdict"; continue
  fi
  if (cd "$OUT/$id" && timeout "$BUILD_LIMIT" eqy -d eqy "$ROOT/$cfg" >eqy.log 2>&1) &&
     grep -q "Successfully proved designs equivalent" "$OUT/$id/eqy.log"; then
    echo "EQUIVALENT proved by $cfg" >"$OUT/$id/verdict"
  else
    echo "ERROR equivalence not proved by $cfg (see $OUT/$id/eqy.log)" >"$OUT/$id/verdict"
  fi
done

# ---------------------------------------------------------------------------
# Report
# ---------------------------------------------------------------------------
killed=0; survived=0; errors=$bad_rows; waived=0; equivalent=0; control=0; datapath=0
printf '%-4s %-8s %-30s %-34s %-9s %s\n' id class line test result evidence
for id in "${ids[@]}"; do
  v=$(cat "$OUT/$id/verdict" 2>/dev/null || echo "ERROR no verdict")
  word=${v%% *}; evidence=${v#"$word"}
  case $word in
    FAIL) result=KILLED; killed=$((killed + 1)) ;;
    PASS) result=SURVIVED; survived=$((survived + 1)) ;;
    EQUIVALENT) result=EQUIVALENT; equivalent=$((equivalent + 1)) ;;
    *) result=ERROR; errors=$((errors + 1)) ;;
  esac
  if [ "${R_EXPECT[$id]}" = WAIVED ] && [ "$result" = SURVIVED ]; then
    waived=$((waived + 1)); evidence="$evidence (waived: ${R_REASON[$id]})"
  fi
  [ "${R_CLASS[$id]}" = control ] && control=$((control + 1)) || datapath=$((datapath + 1))
  printf '%-4s %-8s %-30s %-34s %-9s %s\n' "$id" "${R_CLASS[$id]}" \
    "$(basename "${R_FILE[$id]}"):${R_LINE[$id]}" "${R_TEST[$id]}" "$result" "${evidence# }"
done
echo "unmutated runs:"; for t in "${tests[@]}"; do echo "  $t $(cat "$OUT/base_run_$t/verdict")"; done
echo "mutants: ${#ids[@]} ($control control, $datapath datapath), wall time $(( $(date +%s) - start )) s, $JOBS jobs"
echo "$killed killed, $survived survived, $errors errors ($equivalent proved equivalent, $waived waived)"

unexcused=0
for id in "${ids[@]}"; do
  v=$(cat "$OUT/$id/verdict" 2>/dev/null); [ "${v%% *}" = PASS ] && [ "${R_EXPECT[$id]}" != WAIVED ] &&
    unexcused=$((unexcused + 1))
done
balanced=1
if [ ${#ids[@]} -lt 30 ] || [ $control -ne $datapath ]; then
  echo "mutants: the table needs at least 30 rows, half of them control"; balanced=0
fi
[ $waived -le $MAX_WAIVED ] || echo "mutants: $waived waivers, at most $MAX_WAIVED allowed"
[ $errors -eq 0 ] && [ $unexcused -eq 0 ] && [ $waived -le $MAX_WAIVED ] && [ $balanced -eq 1 ]
