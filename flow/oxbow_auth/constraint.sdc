# oxbow_auth timing constraints: tck_i and clk_i at 50 MHz each, asynchronous
# to each other; maximum delays of 30 % of the period on every port, against
# the clock of the domain the port belongs to; minimum delays below.
set tck_period 20.0
set clk_period 20.0
create_clock -name tck_i -period $tck_period [get_ports tck_i]
create_clock -name clk_i -period $clk_period [get_ports clk_i]
# Setup uncertainty: jitter plus clock-tree modelling allowance; hold keeps the
# modelling allowance only (launch and capture on the same edge).
set_clock_uncertainty -setup 0.25 [get_clocks {tck_i clk_i}]
set_clock_uncertainty -hold 0.10 [get_clocks {tck_i clk_i}]

# The probe's TCK and the chip clock come from unrelated sources, so no phase
# relation exists to time a crossing against. Every signal between them passes
# a toggle handshake (oxbow_xfer): the command word tck_i -> clk_i with its
# response back, and the status snapshot clk_i -> tck_i. The first flop of an
# oxbow_sync_cell is the only flop that samples the other domain's toggle, and
# a data word (hold_q to dst_data_q, or the response dst_rsp_q to src_rsp_q)
# is stable from before its toggle leaves until at least the third
# destination edge after the toggle arrives. The crossings are bounded here
# instead of cut: at one destination period, without clock latency, a word is
# settled at least one period before it loads and a toggle arrives within a
# period. set_clock_groups -asynchronous is not used because OpenSTA gives
# clock groups precedence over set_max_delay, which would leave the crossings
# unconstrained. Hold between the clocks is not a meaningful check (any phase
# occurs) and is cut; the synchronizers take a sample at any phase.
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks tck_i] -to [get_clocks clk_i]
set_max_delay $tck_period -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks tck_i]
set_false_path -hold -from [get_clocks tck_i] -to [get_clocks clk_i]
set_false_path -hold -from [get_clocks clk_i] -to [get_clocks tck_i]

# Ports of the tck_i domain: the 1687 client scan port and trst_ni.
set tck_in_ports [get_ports {trst_ni scan_in_i select_i capture_en_i shift_en_i update_en_i \
  scan_reset_i}]
# Ports of the clk_i domain: the resets of the chip, the fuse key (static
# after por_ni, read by the protocol in clk_i) and the entropy source.
set clk_in_ports [get_ports {rst_ni por_ni key_i* entropy_valid_i entropy_i*}]
set tck_out_ports [get_ports {scan_out_o unlock_o*}]
set clk_out_ports [get_ports {entropy_req_o}]

set_input_delay  -max [expr 0.3 * $tck_period] -clock tck_i $tck_in_ports
set_input_delay  -max [expr 0.3 * $clk_period] -clock clk_i $clk_in_ports
# scan_out_o goes to the network's scan path and the TAP's TDO retiming flop;
# unlock_o goes to the lockable SIBs' tck_i logic.
set_output_delay -max [expr 0.3 * $tck_period] -clock tck_i $tck_out_ports
set_output_delay -max [expr 0.3 * $clk_period] -clock clk_i $clk_out_ports
# Minimum delays: the contract between same-clock neighbours. An input may
# change 0.09 ns after the ideal clock edge: the fastest clock-to-output of
# an SG13G2 flop, sg13g2_sdfrbp_1 CLK to Q_N at the fast corner (1.32 V,
# -40 C; 18.6 ps clock slew, 1 fF: 0.091 ns), with no credit for the
# sender's clock-tree latency. An output keeps its old value until 0.09 ns
# after the ideal edge (-min -0.09), so every receiver's input minimum holds.
# The client scan port comes from the network's tck_i flops. Resets, the
# static key and the entropy source get the same minimum: their
# removal and first-flop hold checks still time a silicon path.
set port_min_delay 0.09
set_input_delay  -min $port_min_delay -clock tck_i $tck_in_ports
set_input_delay  -min $port_min_delay -clock clk_i $clk_in_ports
set_output_delay -min [expr -$port_min_delay] -clock tck_i $tck_out_ports
set_output_delay -min [expr -$port_min_delay] -clock clk_i $clk_out_ports
set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [concat $tck_in_ports $clk_in_ports]

# trst_ni, rst_ni and por_ni are asynchronous assert only; their release is
# retimed by one oxbow_rst_sync per clock. Their AND (the reset of both ends
# of every crossing) reaches the synchronizers of both clocks; the path to
# the other clock's synchronizer is bounded by the cross-clock maximum delay
# above, the path in its own domain is timed at the full period. No false
# path, multicycle path or case analysis is set inside a domain.
