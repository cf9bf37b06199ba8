# oxbow_ijtag timing constraints: tck_i and clk_i at 50 MHz each, asynchronous
# to each other; maximum delays of 30 % of the period on every port, against
# the clock of the domain the port belongs to (TMS and TDI against the falling
# TCK edge); minimum delays below.
set tck_period 20.0
set clk_period 20.0
create_clock -name tck_i -period $tck_period [get_ports tck_i]
create_clock -name clk_i -period $clk_period [get_ports clk_i]
# Setup uncertainty: jitter plus clock-tree modelling allowance; hold keeps the
# modelling allowance only (launch and capture on the same edge).
set_clock_uncertainty -setup 0.25 [get_clocks {tck_i clk_i}]
set_clock_uncertainty -hold 0.10 [get_clocks {tck_i clk_i}]

# The two clocks come from unrelated sources (probe and chip clock), so no
# phase relation exists to time a crossing against. Every signal between them
# passes a toggle handshake (oxbow_xfer): the first flop of an
# oxbow_sync_cell is the only flop that samples the other domain's toggle, and
# a data word (hold_q to dst_data_q, or the response dst_rsp_q to src_rsp_q)
# launches with its toggle and loads at the third destination edge after the
# toggle arrives at the earliest. These paths are bounded here instead of
# cut: at one destination period, without clock latency, the word is settled
# at least one period before it loads, and the toggles arrive within a period.
# A set_clock_groups -asynchronous is not used because OpenSTA gives clock
# groups precedence over set_max_delay, which would leave the crossings
# unconstrained. Hold between the clocks is not a meaningful check (any phase
# occurs) and is cut; the synchronizers deal with a sample at any phase.
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks tck_i] -to [get_clocks clk_i]
set_max_delay $tck_period -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks tck_i]
set_false_path -hold -from [get_clocks tck_i] -to [get_clocks clk_i]
set_false_path -hold -from [get_clocks clk_i] -to [get_clocks tck_i]

# Ports of the tck_i domain: TAP pins, the static key, and the asynchronous
# instrument levels, which end at tck_i synchronizers or at the Capture-DR
# sample of the thermometer code (stable while the synchronized finish is high).
set tck_in_ports [get_ports {trst_ni tms_i tdi_i key_i* comp_i dm_finish_i* dm_code_i*}]
# Ports of the clk_i domain: rst_ni, the engine drive, the monitor's trims and
# spare requests, the Avalon-MM slave's outputs, and the lock mode AUTH's
# power-on reset (asynchronous assert, released through oxbow_auth's
# synchronizers like rst_ni) and entropy source; in the default lock mode KEY
# por_ni and the entropy inputs reach no flop and entropy_req_o is constant.
set clk_in_ports [get_ports {rst_ni eng_* mon_* avm_waitrequest_i avm_readdata_i* \
  avm_readdatavalid_i por_ni entropy_valid_i entropy_i*}]
set tck_out_ports [get_ports {tdo_o tdo_en_o}]
set clk_out_ports [delete_from_list [all_outputs] $tck_out_ports]

# TMS and TDI come from the probe, which drives them at the falling edge of
# TCK (IEEE 1149.1; specification section 5.3): both their delays are taken
# against that falling edge, so a rising-edge flop they reach has half a period
# less 30 %. The other tck_i ports are timed from the rising edge.
set probe_in_ports [get_ports {tms_i tdi_i}]
set tck_rise_ports [delete_from_list $tck_in_ports $probe_in_ports]
set_input_delay  -max [expr 0.3 * $tck_period] -clock tck_i $tck_rise_ports
set_input_delay  -max [expr 0.3 * $tck_period] -clock tck_i -clock_fall $probe_in_ports
set_input_delay  -max [expr 0.3 * $clk_period] -clock clk_i $clk_in_ports
# TDO and its enable are launched at the falling edge of TCK (IEEE 1149.1) and
# sampled by the tester at the next rising edge: the output delay is taken
# against that rising edge, so the port path has half a period less 30 %.
set_output_delay -max [expr 0.3 * $tck_period] -clock tck_i $tck_out_ports
set_output_delay -max [expr 0.3 * $clk_period] -clock clk_i $clk_out_ports
# Minimum delays: the contract between same-clock neighbours. An input may
# change 0.09 ns after the ideal clock edge: the fastest clock-to-output of
# an SG13G2 flop, sg13g2_sdfrbp_1 CLK to Q_N at the fast corner (1.32 V,
# -40 C; 18.6 ps clock slew, 1 fF: 0.091 ns), with no credit for the
# sender's clock-tree latency. An output keeps its old value until 0.09 ns
# after the ideal edge (-min -0.09), so every receiver's input minimum holds.
# It applies to every clk_i port (the engine drive, trims and spare requests
# from oxbow_monitor, the Avalon-MM master's ports to and from
# oxbow_monitor's slave) and to the tck_i ports but TMS and TDI; the resets,
# the static key and the asynchronous instrument levels get it too, as their
# removal and first-flop hold checks still time a silicon path.
set port_min_delay 0.09
set_input_delay  -min $port_min_delay -clock tck_i $tck_rise_ports
set_input_delay  -min $port_min_delay -clock clk_i $clk_in_ports
# TMS and TDI change half a period from the rising edge that samples them:
# minimum 0 after the falling edge, no credit for the probe's clock-to-output
# or cable.
set_input_delay  -min 0.0 -clock tck_i -clock_fall -add_delay $probe_in_ports
# TDO and its enable change at the falling edge, half a period clear of the
# rising edge that the tester or the next TAP samples them at.
set_output_delay -min [expr -$port_min_delay] -clock tck_i $tck_out_ports
set_output_delay -min [expr -$port_min_delay] -clock clk_i $clk_out_ports
set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [concat $tck_in_ports $clk_in_ports]

# trst_ni and rst_ni are asynchronous assert only; their release is retimed
# by one oxbow_rst_sync per clock. Their AND (the crossing reset) reaches the
# tck_i synchronizers; the clk_i crossing reset (oxbow_rst_join) is cleared by
# rst_ni alone and takes a trst_ni pulse (held in a pending flop until the
# clk_i ends are in reset) through two clk_i flops, so a trst clears the clk_i
# crossing ends at a clk_i edge. A path into the other clock's domain
# (rst_ni to the tck_i synchronizer, the trst_ni tck_i port to the pending
# flop's set and the clk_i flops) is bounded by the cross-clock maximum delay
# above, a path in its own domain is timed at the full period. No false path,
# multicycle path or case analysis is set inside a domain.
# That clear comes from a clk_i flop and must settle at the arbiter and the
# bus master within the cycle, so the asynchronous clear and preset arcs of
# the flops are timed as data arcs (OpenSTA leaves them out by default).
set ::sta_preset_clear_arcs_enabled 1
