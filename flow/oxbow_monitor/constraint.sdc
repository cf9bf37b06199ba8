# oxbow_monitor timing constraints: one 50 MHz clock, delays on every port.
# Maximum port delays are 30 % of the period on each side, leaving the block
# 14 ns; minimum delays as a same-clock neighbour gives them (below).
set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]
# Setup uncertainty: clock jitter plus an allowance for clock-tree modelling
# error. Jitter does not act on a hold check (launch and capture on the same
# edge), so hold keeps the modelling allowance only.
set_clock_uncertainty -setup 0.25 [get_clocks clk_i]
set_clock_uncertainty -hold 0.10 [get_clocks clk_i]

set in_ports [delete_from_list [all_inputs] [get_ports {clk_i}]]
# Minimum delays: the contract between same-clock neighbours. An input may
# change 0.09 ns after the ideal clock edge: the fastest clock-to-output of
# an SG13G2 flop, sg13g2_sdfrbp_1 CLK to Q_N at the fast corner (1.32 V,
# -40 C; 18.6 ps clock slew, 1 fF: 0.091 ns), with no credit for the
# sender's clock-tree latency. An output keeps its old value until 0.09 ns
# after the ideal edge (-min -0.09), so every receiver's input minimum holds.
set port_min_delay 0.09
# rst_ni and the asynchronous sync_i, comp_i and dm_finish_i get the same
# minimum: their removal and first-synchronizer-flop hold checks still time
# a silicon path, and a flop-driven source can change that early.
set_input_delay  -max [expr 0.3 * $clk_period] -clock clk_i $in_ports
set_input_delay  -min $port_min_delay -clock clk_i $in_ports
set_output_delay -max [expr 0.3 * $clk_period] -clock clk_i [all_outputs]
set_output_delay -min [expr -$port_min_delay] -clock clk_i [all_outputs]
set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $in_ports

# rst_ni is asynchronous assert only; its release is retimed by oxbow_rst_sync.
# The asynchronous inputs sync_i, comp_i and dm_finish_i end at their first
# synchronizer flop; the input delays above still bound that path.
# No false path, multicycle path or case analysis is set: every path above,
# the reset recovery and removal checks included, is timed at the full period.
