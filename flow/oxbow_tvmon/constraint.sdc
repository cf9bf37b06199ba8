# oxbow_tvmon timing constraints: clk_i at 50 MHz; every ring oscillator
# (ts_clk_i[k], vs_clk_i) as its own clock at 200 MHz, the fastest the
# instruments run, asynchronous to clk_i and to each other. Maximum delays of
# 30 % of the period on every port, against the clock of the port's domain;
# minimum delays below.
set clk_period 20.0
set osc_period 5.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]
set osc_clocks {}
# One clock per oscillator, named after its port (ts_clk_i[k], vs_clk_i)
foreach port [concat [get_ports ts_clk_i*] [get_ports vs_clk_i]] {
  set name [get_full_name $port]
  create_clock -name $name -period $osc_period $port
  lappend osc_clocks $name
}
# Setup uncertainty: jitter plus clock-tree modelling allowance; hold keeps the
# modelling allowance only.
set_clock_uncertainty -setup 0.25 [get_clocks clk_i]
set_clock_uncertainty -hold 0.10 [get_clocks clk_i]
set_clock_uncertainty -setup 0.25 [get_clocks $osc_clocks]
set_clock_uncertainty -hold 0.10 [get_clocks $osc_clocks]

# Crossings. Oscillator to clk_i: the Gray counter bits (and nothing else)
# end at the first flops of the sampler's oxbow_sync_cell; a Gray word may be
# synchronized bit by bit only if the bits of consecutive increments reach
# the synchronizer in order, so every such path is bounded at 4 ns, below the
# oscillator period of 5 ns (specification 4.3). The domain reset inputs
# ts_rst_ni / vs_rst_ni, timed against their oscillator, reach a clk_i
# synchronizer under the same bound.
# clk_i to oscillator: the enable (to the first flop of an oxbow_sync_cell)
# and the prescaler word (quasi-static, changing only at a start edge while
# its channel's sample is not used); one clk_i period bounds their latency.
# No path runs between two oscillators. Clock groups are not used: OpenSTA
# gives them precedence over set_max_delay, which would leave the crossings
# unconstrained. Hold between unrelated clocks is not a meaningful check and
# is cut; the synchronizers take a sample at any phase.
foreach osc $osc_clocks {
  set_max_delay 4.0 -ignore_clock_latency -from [get_clocks $osc] -to [get_clocks clk_i]
  set_max_delay $clk_period -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks $osc]
  set_false_path -hold -from [get_clocks $osc] -to [get_clocks clk_i]
  set_false_path -hold -from [get_clocks clk_i] -to [get_clocks $osc]
}

# Ports. clk_i domain: reset, sync (asynchronous, ends at an oxbow_sync_cell),
# Avalon-MM and Avalon-ST inputs.
set clk_in_ports [get_ports {rst_ni sync_i avs_address_i* avs_read_i avs_write_i avs_writedata_i* \
  avs_byteenable_i* st_ready_i}]
# Minimum delays: the contract between same-clock neighbours. An input may
# change 0.09 ns after the ideal clock edge: the fastest clock-to-output of
# an SG13G2 flop, sg13g2_sdfrbp_1 CLK to Q_N at the fast corner (1.32 V,
# -40 C; 18.6 ps clock slew, 1 fF: 0.091 ns), with no credit for the
# sender's clock-tree latency. An output keeps its old value until 0.09 ns
# after the ideal edge (-min -0.09), so every receiver's input minimum holds.
# Resets and asynchronous inputs get the same minimum: their removal and
# first-synchronizer-flop hold checks still time a silicon path.
set port_min_delay 0.09
set_input_delay -max [expr 0.3 * $clk_period] -clock clk_i $clk_in_ports
set_input_delay -min $port_min_delay -clock clk_i $clk_in_ports
# The domain resets, each against its own oscillator
foreach port [get_ports ts_rst_ni*] {
  regexp {\[([0-9]+)\]} [get_full_name $port] -> index
  set_input_delay -max [expr 0.3 * $osc_period] -clock [get_clocks "ts_clk_i\[$index\]"] $port
  set_input_delay -min $port_min_delay -clock [get_clocks "ts_clk_i\[$index\]"] $port
}
set_input_delay -max [expr 0.3 * $osc_period] -clock [get_clocks vs_clk_i] [get_ports vs_rst_ni]
set_input_delay -min $port_min_delay -clock [get_clocks vs_clk_i] [get_ports vs_rst_ni]
# Every output is a clk_i output.
set_output_delay -max [expr 0.3 * $clk_period] -clock clk_i [all_outputs]
set_output_delay -min [expr -$port_min_delay] -clock clk_i [all_outputs]
set_load 0.02 [all_outputs]
set_driving_cell -lib_cell sg13g2_buf_2 -pin X [concat $clk_in_ports [get_ports {ts_rst_ni* vs_rst_ni}]]

# rst_ni, ts_rst_ni and vs_rst_ni assert asynchronously; their release is
# retimed by one oxbow_rst_sync per clock. rst_ni reaches the oscillator
# domains' synchronizers through the clk_i-to-oscillator bound above. No
# false path, multicycle path or case analysis is set inside a domain.
