# oxbow_slack timing constraints: clk_i at 50 MHz and core_clk_i at 100 MHz,
# asynchronous to each other; maximum delays of 30 % of the period on every
# port, against the clock of the domain the port belongs to; minimum delays
# below.
set clk_period 20.0
set core_period 10.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]
create_clock -name core_clk_i -period $core_period [get_ports core_clk_i]
# Setup uncertainty: jitter plus clock-tree modelling allowance; hold keeps the
# modelling allowance only.
set_clock_uncertainty -setup 0.25 [get_clocks {clk_i core_clk_i}]
set_clock_uncertainty -hold 0.10 [get_clocks {clk_i core_clk_i}]

# The core clock belongs to the monitored core, unrelated to clk_i, so no
# phase relation exists to time a crossing against. Every crossing is one of:
# - a toggle (window request req_q to the core, done_q back) whose only
#   sampling flop is the first flop of an oxbow_sync_cell;
# - a quasi-static word: the active OBS_CYC (obs_q), loaded at least one clk_i
#   edge before the request toggles and used by the core from its third edge
#   after the toggle arrives; and the window counters, final at the core edge
#   that toggles done_q and read in clk_i from the second edge after that
#   toggle is sampled, until the next window (spec sections 5 and 6);
# - the resets, through oxbow_rst_sync per clock.
# The paths are bounded, not cut: at the destination period without clock
# latency, a toggle arrives within one destination period and a word is
# settled at least one period before it is used. set_clock_groups
# -asynchronous is not used because OpenSTA gives clock groups precedence over
# set_max_delay, which would leave the crossings unconstrained. Hold between
# the clocks is not a meaningful check (any phase occurs) and is cut.
set_max_delay $core_period -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks core_clk_i]
set_max_delay $clk_period -ignore_clock_latency -from [get_clocks core_clk_i] -to [get_clocks clk_i]
set_false_path -hold -from [get_clocks clk_i] -to [get_clocks core_clk_i]
set_false_path -hold -from [get_clocks core_clk_i] -to [get_clocks clk_i]

# Ports of the core_clk_i domain: the instruments' per-cycle outputs and the
# core reset. Every other input belongs to clk_i.
set core_in_ports [get_ports {core_rst_ni viol_i* act_i*}]
set clk_in_ports [get_ports {rst_ni avs_address_i* avs_read_i avs_write_i avs_writedata_i* \
  avs_byteenable_i*}]
set_input_delay -max [expr 0.3 * $core_period] -clock core_clk_i $core_in_ports
set_input_delay -max [expr 0.3 * $clk_period] -clock clk_i $clk_in_ports
# Every output is a clk_i output (delay codes, enables, bus, irq, warning).
set_output_delay -max [expr 0.3 * $clk_period] -clock clk_i [all_outputs]
# Minimum delays: the contract between same-clock neighbours. An input may
# change 0.09 ns after the ideal clock edge: the fastest clock-to-output of
# an SG13G2 flop, sg13g2_sdfrbp_1 CLK to Q_N at the fast corner (1.32 V,
# -40 C; 18.6 ps clock slew, 1 fF: 0.091 ns), with no credit for the
# sender's clock-tree latency. An output keeps its old value until 0.09 ns
# after the ideal edge (-min -0.09), so every receiver's input minimum holds.
# Resets and asynchronous inputs get the same minimum: their removal and
# first-synchronizer-flop hold checks still time a silicon path.
set port_min_delay 0.09
set_input_delay -min $port_min_delay -clock core_clk_i $core_in_ports
set_input_delay -min $port_min_delay -clock clk_i $clk_in_ports
set_output_delay -min [expr -$port_min_delay] -clock clk_i [all_outputs]
set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [concat $core_in_ports $clk_in_ports]

# rst_ni and core_rst_ni assert asynchronously; their release is retimed by
# one oxbow_rst_sync per clock and a third (clk_i) for the crossing. Their AND
# reaches the synchronizers of both clocks; the path to the other clock's
# synchronizer is bounded by the cross-clock maximum delay above, the path in
# its own domain is timed at the full period. avs_waitrequest_o is the
# combinational decode of the history window (address and read in, 40 % of
# the period left for it). No false path, multicycle path or case analysis is
# set inside a domain.
