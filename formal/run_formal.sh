#!/usr/bin/env bash
# Runs every SymbiYosys task of formal/oxbow_monitor/*.sby under build/formal/<task> and prints
# one line per property. Exits non-zero unless every task is a proof (mode prove)
# that ends in PASS: an undecided proof, a time-out, a missing tool, an sby error
# or a listed property missing from the model is a FAIL.
set -u
cd "$(dirname "$0")/.."
export TMPDIR=/tmp
BUILD=build/oxbow_monitor/formal
TASK_TIMEOUT=${FORMAL_TASK_TIMEOUT:-90}
mkdir -p "$BUILD"
fail=0
tasks=0

for tool in sby yosys yosys-smtbmc yices-smt2 yosys-abc timeout; do
  command -v "$tool" >/dev/null || { echo "FAIL tool missing: $tool"; fail=1; }
done
[ $fail -eq 0 ] || { echo "formal: FAIL (tools missing)"; exit 1; }

# The proofs run at the parameters of the package: print them.
params=""
for p in NUM_CH DAC_BITS SETTLE_CYC SM_SETTINGS TDC_TAPS SYNC_OFS FIFO_DEPTH; do
  v=$(sed -n "s/^ *localparam int unsigned $p = \([0-9]*\);.*/\1/p" rtl/oxbow_monitor/oxbow_monitor_pkg.sv)
  [ -n "$v" ] || { echo "FAIL cannot read parameter $p from rtl/oxbow_monitor/oxbow_monitor_pkg.sv"; fail=1; }
  params="$params $p=$v"
done
echo "parameters (rtl/oxbow_monitor/oxbow_monitor_pkg.sv):$params"

shopt -s nullglob
sby_files=(formal/oxbow_monitor/*.sby)
[ ${#sby_files[@]} -gt 0 ] || { echo "FAIL no .sby file in formal/"; exit 1; }

for sby_file in "${sby_files[@]}"; do
  base=$(basename "$sby_file" .sby)
  expected=$(sed -n 's/^# properties://p' "$sby_file")
  [ -n "$expected" ] || { echo "FAIL $base: no '# properties:' line"; fail=1; continue; }
  if ! task_list=$(sby --dumptasks "$sby_file" 2>&1); then
    echo "FAIL $base: sby cannot read the file: $task_list"; fail=1; continue
  fi
  [ -n "$task_list" ] || task_list="-"
  for task in $task_list; do
    if [ "$task" = "-" ]; then name=$base; targs=(); else name=${base}_$task; targs=("$task"); fi
    tasks=$((tasks + 1))
    cfg=$(sby --dumpcfg "$sby_file" "${targs[@]}")
    if ! grep -qx 'mode prove' <<<"$cfg"; then
      echo "FAIL $name: not a proof (no 'mode prove')"; fail=1; continue
    fi
    engine=$(awk '/^\[engines\]/ {e = 1; next} /^\[/ {e = 0} e && NF {print; exit}' <<<"$cfg")
    start=$SECONDS
    timeout "$TASK_TIMEOUT" sby -f -d "$BUILD/$name" "$sby_file" "${targs[@]}" >"$BUILD/$name.log" 2>&1
    rc=$?
    secs=$((SECONDS - start))
    status=$(awk 'NR == 1 {print $1}' "$BUILD/$name/status" 2>/dev/null)
    verdict=FAIL
    if [ $rc -eq 124 ]; then why="time-out after $TASK_TIMEOUT s"
    elif [ $rc -ne 0 ] || [ "$status" != PASS ]; then why="sby rc=$rc, status ${status:-none}"
    elif ! grep -q 'DONE (PASS, rc=0)' "$BUILD/$name.log"; then why="no 'DONE (PASS, rc=0)' in the log"
    else verdict=PASS; why="proved"; fi
    # Every listed property must be an assertion of the model that was proved
    model_props=$(sed -n 's/^ *cell \$assert \\\([A-Za-z0-9_]*\)$/\1/p' "$BUILD/$name/model/design_prep.il" 2>/dev/null)
    for prop in $expected; do
      if grep -qx "$prop" <<<"$model_props"; then
        echo "$verdict $name $prop"
      else
        echo "FAIL $name $prop (not in the model)"
        [ "$verdict" = PASS ] && why="listed property missing from the model"
        verdict=FAIL
      fi
    done
    failed=$(sed -n 's/.*failed assertion \([^ ]*\) .*/\1/p' "$BUILD/$name.log" | sort -u | tr '\n' ' ')
    [ -n "$failed" ] && echo "     $name failed or unproved: $failed"
    helpers=$(grep -c '^h_' <<<"$model_props")
    echo "$verdict $name: properties $(wc -w <<<"$expected"), helper invariants $helpers," \
      "$engine, $secs s: $why (log $BUILD/$name.log)"
    [ "$verdict" = PASS ] || fail=1
  done
done

if [ $fail -eq 0 ] && [ $tasks -gt 0 ]; then
  echo "formal: $tasks proofs, all PASS"
else
  echo "formal: FAIL"
  exit 1
fi
