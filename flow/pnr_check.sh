#!/usr/bin/env bash
# Release checks of the routed oxbow_monitor from 'make pnr': the 20 ns clock,
# every signal net routed, no detailed-route DRC violation, and no negative
# setup or hold slack at the slow and fast corners on the extracted parasitics
# of the final layout. Any missing result, metric or figure fails.
set -u
cd "$(dirname "$0")/.."
BLOCK=${1:-oxbow_monitor}
FLOW_WORK=${FLOW_WORK:-build/$BLOCK/flow}
BASE=ihp-sg13g2/$BLOCK/base
RESULTS=$FLOW_WORK/results/$BASE
ROUTE_METRICS=$FLOW_WORK/logs/$BASE/5_2_route.json
LIBS=${FLOW_HOME:-/missing-FLOW_HOME}/platforms/ihp-sg13g2/lib
OUT=$FLOW_WORK/pnr_check.log
TCL=$FLOW_WORK/pnr_check.tcl
export TMPDIR=/tmp

missing=0
for file in "$RESULTS/6_final.odb" "$RESULTS/6_final.sdc" "$RESULTS/6_final.spef" \
  "$ROUTE_METRICS" "$LIBS/sg13g2_stdcell_slow_1p08V_125C.lib" \
  "$LIBS/sg13g2_stdcell_fast_1p32V_m40C.lib"; do
  [ -f "$file" ] || { echo "FAIL missing $file"; missing=1; }
done
command -v openroad >/dev/null || { echo "FAIL openroad not on PATH"; missing=1; }
[ "$missing" -eq 0 ] || { echo "pnr-check: FAILED"; exit 1; }

# Corner libraries as the flow's platform defines them (CORNERS = slow fast).
cat >"$TCL" <<EOF
define_corners slow fast
read_liberty -corner slow $LIBS/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $LIBS/sg13g2_stdcell_fast_1p32V_m40C.lib
read_db $RESULTS/6_final.odb
read_sdc $RESULTS/6_final.sdc
read_spef $RESULTS/6_final.spef
set_propagated_clock [all_clocks]
puts "CHECK clock_period_ns [get_property [get_clocks clk_i] period]"
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[\$net isSpecial] || [\$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [\$net getITerms]] + [llength [\$net getBTerms]] < 2} { continue }
  incr signal_nets
  if {[\$net getWire] == "NULL"} { incr unrouted; puts "UNROUTED [\$net getName]" }
}
puts "CHECK signal_nets \$signal_nets"
puts "CHECK unrouted_nets \$unrouted"
foreach corner {slow fast} {
  foreach {check min_max} {setup max hold min} {
    set ws [expr {[sta::worst_slack_scene \$corner \$min_max] * 1e9}]
    set tns [expr {[sta::total_negative_slack_scene_cmd \$corner \$min_max] * 1e9}]
    puts [format "CHECK %s_%s_ws_ns %.3f" \$corner \$check \$ws]
    puts [format "CHECK %s_%s_tns_ns %.3f" \$corner \$check \$tns]
  }
}
EOF
timeout 1200 openroad -exit -no_init -threads 1 -no_splash "$TCL" >"$OUT" 2>&1
rc=$?
[ "$rc" -eq 0 ] || echo "FAIL openroad exited with $rc (see $OUT)"

drc=$(python3 -c "import json,sys; print(json.load(open(sys.argv[1]))['detailedroute__route__drc_errors'])" \
  "$ROUTE_METRICS" 2>/dev/null)
fail=0
[ "$rc" -eq 0 ] || fail=1
figure() { awk -v key="$1" '$1 == "CHECK" && $2 == key {print $3}' "$OUT"; }
need() { # <name> <value> <awk condition on v>: prints the figure, fails if absent or unmet
  if [ -z "$2" ]; then
    echo "FAIL $1: no figure"
    fail=1
  elif awk -v v="$2" "BEGIN {exit !($3)}"; then
    echo "PASS $1 = $2"
  else
    echo "FAIL $1 = $2"
    fail=1
  fi
}
need clock_period_ns "$(figure clock_period_ns)" "v == 20"
need signal_nets "$(figure signal_nets)" "v > 0"
need unrouted_nets "$(figure unrouted_nets)" "v == 0"
need route_drc_errors "$drc" "v == 0"
for corner in slow fast; do
  for check in setup hold; do
    need "${corner}_${check}_ws_ns" "$(figure "${corner}_${check}_ws_ns")" "v >= 0"
    need "${corner}_${check}_tns_ns" "$(figure "${corner}_${check}_tns_ns")" "v == 0"
  done
done
if [ "$fail" -eq 0 ]; then echo "pnr-check: PASSED"; else echo "pnr-check: FAILED (see $OUT)"; fi
exit "$fail"
