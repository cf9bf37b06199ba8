#!/usr/bin/env bash
# Release checks of a block routed by 'make pnr': every clock of the block's
# SDC (flow/<block>/constraint.sdc) present at its period, every signal net
# routed, no detailed-route DRC violation, and no negative setup or hold slack
# (worst and total) at the slow and fast corners on the extracted parasitics
# of the final layout, timed with the block's SDC; the hold of the port paths
# (inputs to flops, flops to outputs) is reported on its own and must be
# there and not negative, and every port delay of the SDC states its minimum
# apart from its maximum, against the same clock edge as the maximum. Any
# missing result, metric or figure fails.
# Usage: flow/pnr_check.sh <block>; FLOW_WORK overrides build/<block>/flow.
set -u
cd "$(dirname "$0")/.."
BLOCK=${1:?usage: flow/pnr_check.sh <block>}
FLOW_WORK=${FLOW_WORK:-build/$BLOCK/flow}
export RESULTS=$FLOW_WORK/results/ihp-sg13g2/$BLOCK/base
export LIBS=${FLOW_HOME:-/missing-FLOW_HOME}/platforms/ihp-sg13g2/lib
export SDC=flow/$BLOCK/constraint.sdc
ROUTE_METRICS=$FLOW_WORK/logs/ihp-sg13g2/$BLOCK/base/5_2_route.json
OUT=$FLOW_WORK/pnr_check.log
export TMPDIR=/tmp

fail=0
for file in "$SDC" "$RESULTS/6_final.odb" "$RESULTS/6_final.spef" "$ROUTE_METRICS" \
  "$LIBS/sg13g2_stdcell_slow_1p08V_125C.lib" "$LIBS/sg13g2_stdcell_fast_1p32V_m40C.lib"; do
  [ -f "$file" ] || { echo "FAIL missing $file"; fail=1; }
done
command -v openroad >/dev/null || { echo "FAIL openroad not on PATH"; fail=1; }
[ "$fail" -eq 0 ] || { echo "pnr-check: FAILED"; exit 1; }

# The clocks the block asks for: its SDC evaluated with every command but
# create_clock stubbed out. Corners as the platform defines them (CORNERS =
# slow fast).
timeout 1200 openroad -exit -no_init -threads 1 -no_splash /dev/stdin >"$OUT" 2>&1 <<'EOF'
set sdc [interp create]
$sdc eval {
  set clocks {}
  proc unknown {args} { return "" }
  proc create_clock {args} {
    set name [lsearch $args -name]
    set period [lsearch $args -period]
    lappend ::clocks [list [lindex $args [expr {$name + 1}]] [lindex $args [expr {$period + 1}]]]
  }
}
$sdc eval [read [open $env(SDC)]]
set expected [$sdc eval {set clocks}]
puts "CHECK sdc_clocks [llength $expected]"
define_corners slow fast
read_liberty -corner slow $env(LIBS)/sg13g2_stdcell_slow_1p08V_125C.lib
read_liberty -corner fast $env(LIBS)/sg13g2_stdcell_fast_1p32V_m40C.lib
read_db $env(RESULTS)/6_final.odb
# Every port delay the SDC sets is recorded, as OpenSTA resolves its ports,
# with the clock edge it is given against (rise, or fall with -clock_fall),
# and then set. A port whose maximum and minimum are given against different
# edges (or clocks) is timed for setup from an arrival that its minimum says
# cannot occur, or the reverse; a delay that names neither -min nor -max sets
# the minimum to the maximum (6 ns here), so that no port hold check can fail.
array set port_edges {}
set delays_min_is_max 0
proc record_port_delay {kind arglist} {
  set clock none
  set edge rise
  set sides {}
  set positional {}
  for {set i 0} {$i < [llength $arglist]} {incr i} {
    set arg [lindex $arglist $i]
    if {$arg in {-clock -reference_pin}} {
      incr i
      if {$arg eq "-clock"} { set clock [get_full_name [get_clocks [lindex $arglist $i]]] }
    } elseif {$arg eq "-clock_fall"} {
      set edge fall
    } elseif {$arg in {-min -max}} {
      lappend sides [string range $arg 1 end]
    } elseif {[string index $arg 0] ne "-" || [string is double -strict $arg]} {
      lappend positional $arg
    }
  }
  if {$sides eq {}} {
    incr ::delays_min_is_max
    set sides {min max}
  }
  foreach pin [sta::get_port_pins_error "pins" [lindex $positional 1]] {
    foreach side $sides {
      set key "$kind,[get_full_name $pin],$side"
      if {![info exists ::port_edges($key)] || "$clock:$edge" ni $::port_edges($key)} {
        lappend ::port_edges($key) "$clock:$edge"
      }
    }
  }
}
foreach kind {input output} {
  rename set_${kind}_delay sta_set_${kind}_delay
  proc set_${kind}_delay {args} [format {
    record_port_delay %s $args
    uplevel 1 [list sta_set_%s_delay {*}$args]
  } $kind $kind]
}
# The block's own SDC, not the flow's copy of it: a constraint changed after
# the layout is timed, not the one the layout was made with.
read_sdc $env(SDC)
set edge_mismatches 0
foreach key [lsort [array names port_edges *,max]] {
  set min_key "[string range $key 0 end-3]min"
  if {![info exists port_edges($min_key)]} { continue }
  if {[lsort $port_edges($key)] ne [lsort $port_edges($min_key)]} {
    incr edge_mismatches
    puts "EDGE_MISMATCH [string range $key 0 end-4] max $port_edges($key) min $port_edges($min_key)"
  }
}
puts "CHECK sdc_port_delay_edge_mismatches $edge_mismatches"
puts "CHECK sdc_port_delays_min_is_max $delays_min_is_max"
puts "CHECK sdc_port_delays_recorded [array size port_edges]"
read_spef $env(RESULTS)/6_final.spef
set_propagated_clock [all_clocks]
foreach clock $expected {
  lassign $clock name period
  if {[catch {get_property [get_clocks $name] period} actual] || $actual == ""} { set actual missing }
  puts "CHECK clock_${name}_ns $actual $period"
}
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr signal_nets
  if {[$net getWire] == "NULL"} { incr unrouted; puts "UNROUTED [$net getName]" }
}
puts "CHECK signal_nets $signal_nets"
puts "CHECK unrouted_nets $unrouted"
foreach corner {slow fast} {
  foreach {check min_max} {setup max hold min} {
    puts [format "CHECK %s_%s_ws_ns %.3f" $corner $check [expr {[sta::worst_slack_scene $corner $min_max] * 1e9}]]
    puts [format "CHECK %s_%s_tns_ns %.3f" $corner $check \
      [expr {[sta::total_negative_slack_scene_cmd $corner $min_max] * 1e9}]]
  }
  # Port hold: the worst hold path from an input and to an output, each with
  # its report; no such path prints no figure.
  foreach {side ports} [list from_inputs [list -from [all_inputs -no_clocks]] to_outputs [list -to [all_outputs]]] {
    set paths [find_timing_paths -path_delay min -scenes $corner -sort_by_slack -group_path_count 1 {*}$ports]
    if {[llength $paths] == 0} { continue }
    puts [format "CHECK %s_hold_%s_ws_ns %.3f" $corner $side [get_property [lindex $paths 0] slack]]
    report_checks -path_delay min -scenes $corner -digits 3 {*}$ports
  }
}
EOF
rc=$?
[ "$rc" -eq 0 ] || { echo "FAIL openroad exited with $rc (see $OUT)"; fail=1; }

need() { # <name> <value> <awk condition on v and e> [expected]: fails if absent or unmet
  if [ -z "$2" ]; then
    echo "FAIL $1: no figure"; fail=1
  elif awk -v v="$2" -v e="${4:-}" "BEGIN { exit !($3) }"; then
    echo "PASS $1 = $2"
  else
    echo "FAIL $1 = $2${4:+ (expected $4)}"; fail=1
  fi
}
figure() { awk -v key="$1" '$1 == "CHECK" && $2 == key { print $3; exit }' "$OUT"; }
need sdc_clocks "$(figure sdc_clocks)" "v >= 1"
need sdc_port_delays_min_is_max "$(figure sdc_port_delays_min_is_max)" "v == 0"
need sdc_port_delays_recorded "$(figure sdc_port_delays_recorded)" "v > 0"
need sdc_port_delay_edge_mismatches "$(figure sdc_port_delay_edge_mismatches)" "v == 0"
need clocks_checked "$(grep -c "^CHECK clock_" "$OUT")" "v == e" "$(figure sdc_clocks)"
while read -r _ name actual period; do
  need "$name" "$actual" "v != \"missing\" && e != \"\" && v + 0 == e + 0" "$period"
done < <(grep "^CHECK clock_" "$OUT")
need signal_nets "$(figure signal_nets)" "v > 0"
need unrouted_nets "$(figure unrouted_nets)" "v == 0"
need route_drc_errors "$(python3 -c "import json, sys; print(json.load(open(sys.argv[1]))['detailedroute__route__drc_errors'])" \
  "$ROUTE_METRICS" 2>/dev/null)" "v == 0"
for corner in slow fast; do
  for check in setup hold; do
    need "${corner}_${check}_ws_ns" "$(figure "${corner}_${check}_ws_ns")" "v >= 0"
    need "${corner}_${check}_tns_ns" "$(figure "${corner}_${check}_tns_ns")" "v == 0"
  done
  for side in from_inputs to_outputs; do
    need "${corner}_hold_${side}_ws_ns" "$(figure "${corner}_hold_${side}_ws_ns")" "v >= 0"
  done
done
if [ "$fail" -eq 0 ]; then echo "pnr-check: PASSED"; else echo "pnr-check: FAILED (see $OUT)"; fi
exit "$fail"
