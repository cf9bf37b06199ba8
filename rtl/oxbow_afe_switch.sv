// oxbow_afe_switch: registered one-hot SW1/SW2 drive, delay-monitor enables
// and the slot strobe, from the timebase and the active channel masks.
module oxbow_afe_switch
  import oxbow_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  timebase_t              tb_i,
    input  cfg_t                   cfg_i,
    output logic      [NUM_CH-1:0] sw_o,
    output logic      [NUM_CH-1:0] dm_en_o,
    output logic                   slot_strobe_o
);
endmodule
