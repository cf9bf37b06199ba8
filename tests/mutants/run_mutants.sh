#!/usr/bin/env bash
# Runs the deliberate test bugs of tests/cases/<block>/mutants.tsv. Each row's
# one-line fault is applied to a copy of rtl/ and run against the test the row
# names by tests/run_tests.sh itself, run in a copy of the tree whose lists hold
# only that test (so flags, build.args, configurations and the pass rule are
# the runner's own), after the test has passed on an unmutated copy.
# Usage: tests/mutants/run_mutants.sh <block>. Prints one line per mutant and
# 'N killed, N survived, N errors'; fails on an error (stale row, missing test,
# build error, wall-clock time-out, unmutated failure) or on a survivor beyond
# the waived rows (note 'waived: <reason>', at most two).
set -u
cd "$(dirname "$0")/../.."
BLOCK=${1:?usage: tests/mutants/run_mutants.sh <block>}
TABLE=${MUTANT_TABLE:-tests/cases/$BLOCK/mutants.tsv}
OUT=$PWD/build/$BLOCK/mutants
JOBS=${MUTANT_JOBS:-4}
LIMIT=${MUTANT_LIMIT:-900} # wall-clock seconds for one build and run
MAX_WAIVED=2
# Builds run once, so the C++ compiler gets -O0 appended (make's OBJCACHE
# prefix of every compile); Verilator's runtime and the C model objects of the
# unmutated build are reused by each mutant build of the same binary.
export OBJCACHE='sh -c '\''"$$@" -O0'\'' sh'
shopt -u patsub_replacement 2>/dev/null
[ -f "$TABLE" ] || { echo "mutants: no table $TABLE"; exit 1; }
rm -rf "$OUT"
mkdir -p "$OUT"
cp -r rtl "$OUT/rtl" # one RTL and one bench version for every run
cp -r "tests/$BLOCK" "$OUT/bench"

# list_line <test>: '<scope> <build key> <list line>' of a name as tests/run_tests.sh
# forms it: <scope>_<name>_<seed name>[_<cfg>]
list_line() {
  awk -v want="$1" '$1 !~ /^#/ && NF >= 3 {
      cfg = ($4 ~ /^cfg=/) ? substr($4, 5) : "default"
      tag = scope "_" $1 "_" $2 (cfg == "default" ? "" : "_" cfg)
      key = (scope == "unit" ? "unit_" $1 "_" : "top_") cfg
      if (tag == want) { print scope, key, $0; exit } }' \
    scope=unit "tests/cases/$BLOCK/unit.list" scope=top "tests/cases/$BLOCK/top.list" 2>/dev/null
}

# tree <dir> <test>...: a copy of what tests/run_tests.sh reads, lists cut to the tests
tree() {
  local dir=$1 t line
  shift
  mkdir -p "$dir/tests/cases/$BLOCK"
  cp -r "$OUT/rtl" "$dir/rtl"
  cp tests/run_tests.sh "$dir/tests/"
  cp -r "$OUT/bench" "$dir/tests/$BLOCK"
  # Other blocks' benches and models that a build.args names (e.g. the monitor's C model)
  for other in tests/*/; do
    other=${other%/}
    [ -e "$dir/$other" ] || [ "$other" = tests/cases ] || ln -s "$PWD/$other" "$dir/$other"
  done
  [ -f "tests/cases/$BLOCK/configs.list" ] && cp "tests/cases/$BLOCK/configs.list" "$dir/tests/cases/$BLOCK/"
  : >"$dir/tests/cases/$BLOCK/unit.list"
  : >"$dir/tests/cases/$BLOCK/top.list"
  for t in "$@"; do
    line=$(list_line "$t")
    echo "${line#* * }" >>"$dir/tests/cases/$BLOCK/${line%% *}.list"
  done
}

# verdict <dir> <test>: KILLED, SURVIVED or ERROR with evidence, from run_tests.sh's output
verdict() {
  local out=$1/run.out log=$1/build/$BLOCK/logs/$2.log
  if grep -q "^PASS $BLOCK $2\$" "$out"; then
    echo SURVIVED
  elif grep -q "^FAIL build" "$out"; then
    echo "ERROR build failed (see $(grep -o 'build/[^)]*' "$out" | head -1))"
  elif grep -q "^FAIL $BLOCK $2 (rc=124" "$out" || ! grep -q "^$BLOCK: " "$out"; then
    echo "ERROR wall-clock time-out or aborted run (see $out)"
  elif grep -q "^FAIL $BLOCK $2 " "$out" && grep -q "TEST FAILED\|%Error\|%Fatal" "$log"; then
    echo "KILLED $(grep -m1 "ERROR\|MISMATCH\|mismatch\|WATCHDOG\|%Error\|%Fatal\|TEST FAILED" "$log" | cut -c1-110)"
  else
    echo "ERROR no verdict (see $out)"
  fi
}

# Read the table: id, file, class, old, new, test, note (tab-separated)
ids=()
declare -A FILE CLASS OLD NEW TEST NOTE
errors=0
while IFS=$'\t' read -r id file class old new test note; do
  [[ -z "$id" || "$id" == \#* || "$id" == id ]] && continue
  FILE[$id]=$file CLASS[$id]=$class OLD[$id]=$old NEW[$id]=$new TEST[$id]=$test NOTE[$id]=${note:-}
  ids+=("$id")
done <"$TABLE"

# Unmutated runs of every named test in one tree
tests=$(for id in "${ids[@]}"; do [ -n "$(list_line "${TEST[$id]}")" ] && echo "${TEST[$id]}"; done | sort -u)
start=$(date +%s)
# shellcheck disable=SC2086
tree "$OUT/base" $tests
# timeout runs each build and test in its own process group: stop them on an interrupt
trap 'for f in "$OUT"/*/pid; do kill "$(cat "$f")"; done 2>/dev/null; exit 1' INT TERM
run() { # <dir> <environment>...: tests/run_tests.sh in the tree <dir>
  local dir=$1
  shift
  (cd "$dir" && exec env "$@" timeout "$LIMIT" bash tests/run_tests.sh "$BLOCK" >run.out 2>&1) &
  echo $! >"$dir/pid"
  wait $!
}
run "$OUT/base" MAKEFLAGS= JOBS="$JOBS"

job() { # <id>: apply, build and run one mutant
  local id=$1 dir=$OUT/$1 file=$OUT/$1/${FILE[$1]} key obj old content
  tree "$dir" "${TEST[$id]}"
  content=$(<"$file")
  printf '%s\n' "${content/"${OLD[$id]}"/"${NEW[$id]}"}" >"$file"
  key=$(list_line "${TEST[$id]}" | cut -d' ' -f2)
  mkdir -p "$dir/build/$BLOCK/$key"
  old=()
  for obj in "$OUT/base/build/$BLOCK/$key"/*.o; do
    [[ "$(basename "$obj")" == V* ]] && continue
    cp -p "$obj" "${obj%.o}.d" "$dir/build/$BLOCK/$key/" 2>/dev/null
    old+=("--old-file=$(basename "$obj")")
  done
  run "$dir" MAKEFLAGS="${old[*]}" JOBS=1
  verdict "$dir" "${TEST[$id]}" >"$dir/verdict"
  # Keep the verdict, run.out and the logs; the copy and its binary (about
  # 200 MB) are not needed again
  rm -rf "$dir/build/$BLOCK/$key" "$dir/rtl" "$dir/tests"
}

for id in "${ids[@]}"; do
  mkdir -p "$OUT/$id"
  base=$(verdict "$OUT/base" "${TEST[$id]}")
  if [[ ! "${CLASS[$id]}" =~ ^(control|datapath)$ ]] || [ ! -f "$OUT/${FILE[$id]}" ] || [ "${OLD[$id]}" = "${NEW[$id]}" ]; then
    echo "ERROR malformed row" >"$OUT/$id/verdict"
  elif [ "$(grep -o -F -- "${OLD[$id]}" "$OUT/${FILE[$id]}" | wc -l)" -ne 1 ]; then
    echo "ERROR stale row: the old text is not found exactly once in ${FILE[$id]}" >"$OUT/$id/verdict"
  elif [ -z "$(list_line "${TEST[$id]}")" ]; then
    echo "ERROR test ${TEST[$id]} not in tests/cases/$BLOCK/*.list" >"$OUT/$id/verdict"
  elif [ "$base" != SURVIVED ]; then
    echo "ERROR ${TEST[$id]} fails unmutated: ${base#* }" >"$OUT/$id/verdict"
  else
    while [ "$(jobs -rp | wc -l)" -ge "$JOBS" ]; do wait -n; done
    job "$id" &
  fi
done
wait

killed=0 survived=0 waived=0 control=0
for id in "${ids[@]}"; do
  v=$(cat "$OUT/$id/verdict")
  case ${v%% *} in
    KILLED) killed=$((killed + 1)) ;;
    SURVIVED)
      survived=$((survived + 1))
      [[ "${NOTE[$id]}" == waived:* ]] && waived=$((waived + 1)) && v="SURVIVED (${NOTE[$id]})" ;;
    *) errors=$((errors + 1)) ;;
  esac
  [ "${CLASS[$id]}" = control ] && control=$((control + 1))
  printf '%-4s %-8s %-40s %s\n' "$id" "${CLASS[$id]}" "${TEST[$id]}" "$v"
done
marked=$(for id in "${ids[@]}"; do [[ "${NOTE[$id]}" == waived:* ]] && echo "$id"; done | wc -l)
[ "$marked" -le "$MAX_WAIVED" ] || { echo "ERROR $marked rows waived, at most $MAX_WAIVED"; errors=$((errors + 1)); }
echo "${#ids[@]} mutants ($control control), $waived waived, $(($(date +%s) - start)) s on $JOBS jobs"
echo "$killed killed, $survived survived, $errors errors"
[ "$errors" -eq 0 ] && [ "$survived" -eq "$waived" ]
