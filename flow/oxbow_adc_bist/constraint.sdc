# oxbow_adc_bist timing constraints: one 50 MHz clock, delays on every port.
# Maximum port delays are 30 % of the period on each side, leaving the
# block 14 ns for any path from an input or to an output; minimum delays
# as a same-clock neighbour gives them (below).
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
# Resets and asynchronous inputs get the same minimum: their removal and
# first-synchronizer-flop hold checks still time a silicon path.
set port_min_delay 0.09
set_input_delay  -max [expr 0.3 * $clk_period] -clock clk_i $in_ports
set_input_delay  -min $port_min_delay -clock clk_i $in_ports
set_output_delay -max [expr 0.3 * $clk_period] -clock clk_i [all_outputs]
set_output_delay -min [expr -$port_min_delay] -clock clk_i [all_outputs]
set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X $in_ports

# rst_ni is asynchronous assert only; its release is retimed by oxbow_rst_sync.
# iadc_cmp_i is the only asynchronous data input and ends at the first flop of
# its oxbow_sync_cell; the input delay above bounds that path, and no other
# clock exists, so no set_max_delay is needed. The Avalon-MM and Avalon-ST
# inputs are synchronous to clk_i; a write reaches the sequencer's next state
# (start, abort) and the switch and IADC flops in the same cycle, which this
# input delay times. No false path, multicycle path or case analysis is set.
