// oxbow_ijtag_arbiter: instrument ownership in clk_i between oxbow_monitor's
// drive and the network's. Grants and releases only at an edge with both
// drives open; blocks the engine while the network owns; registered outputs.
module oxbow_ijtag_arbiter
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned NUM_CH   = 16,
    parameter int unsigned DAC_BITS = 10
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,          // rst_ni, synchronized in clk_i
    // engine drive (oxbow_monitor)
    input  logic     [  NUM_CH-1:0] eng_sw_i,
    input  logic     [DAC_BITS-1:0] eng_dac_beta_i,
    input  logic                    eng_dac_sign_i,
    input  logic     [    SM_W-1:0] eng_sm_i,
    input  logic     [  NUM_CH-1:0] eng_dm_en_i,
    // network drive (crossed from tck_i)
    input  ofs_upd_t                net_ofs_i,
    input  logic     [  NUM_CH-1:0] net_dm_en_i,
    // macros
    output logic     [  NUM_CH-1:0] sw_o,
    output logic     [DAC_BITS-1:0] dac_beta_o,
    output logic                    dac_sign_o,
    output logic     [    SM_W-1:0] sm_o,
    output logic     [  NUM_CH-1:0] dm_en_o,
    // state
    output own_e                    owner_o,
    output arb_sts_t                sts_o
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{clk_i, rst_ni, eng_sw_i, eng_dac_beta_i, eng_dac_sign_i, eng_sm_i,
                           eng_dm_en_i, net_ofs_i, net_dm_en_i};

  assign sw_o = '0;
  assign dac_beta_o = '0;
  assign dac_sign_o = 1'b0;
  assign sm_o = '0;
  assign dm_en_o = '0;
  assign owner_o = OWN_ENGINE;
  assign sts_o = '0;

endmodule
