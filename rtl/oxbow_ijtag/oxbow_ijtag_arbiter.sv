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

  own_e                owner_d;
  own_e                owner_q;
  logic                conflict_d;
  logic                conflict_q;
  logic [  NUM_CH-1:0] net_sw;
  logic [  NUM_CH-1:0] eng_sw_safe;
  logic                eng_open;
  logic                net_open;
  logic                both_open;
  logic                grant;
  logic [  NUM_CH-1:0] sw_d;
  logic [  NUM_CH-1:0] sw_q;
  logic [DAC_BITS-1:0] beta_d;
  logic [DAC_BITS-1:0] beta_q;
  logic                sign_d;
  logic                sign_q;
  logic [    SM_W-1:0] sm_d;
  logic [    SM_W-1:0] sm_q;
  logic [  NUM_CH-1:0] dm_en_d;
  logic [  NUM_CH-1:0] dm_en_q;

  // One-hot channel decode; a channel field of NUM_CH or more closes nothing
  always_comb begin
    net_sw = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (net_ofs_i.connect && (net_ofs_i.channel == CH_W'(ch))) begin
        net_sw[ch] = 1'b1;
      end
    end
  end

  // The engine's switch word passes only when at most one bit is set, so the
  // macros never see two channels connected whoever drives.
  assign eng_sw_safe = ((eng_sw_i & (eng_sw_i - 1'b1)) == '0) ? eng_sw_i : '0;

  assign eng_open = (eng_sw_i == '0) && (eng_dm_en_i == '0);
  assign net_open = (net_sw == '0) && (net_dm_en_i == '0);
  assign both_open = eng_open && net_open;
  assign grant = (owner_q == OWN_ENGINE) && net_ofs_i.own_req && both_open;

  always_comb begin
    owner_d = owner_q;
    if (both_open) begin
      owner_d = net_ofs_i.own_req ? OWN_NET : OWN_ENGINE;
    end
  end

  // Sticky until the next grant; no transition happens with the engine's
  // drive closed, so the owner before and after the edge agree here.
  always_comb begin
    conflict_d = conflict_q;
    if (grant) begin
      conflict_d = 1'b0;
    end else if ((owner_q == OWN_NET) && !eng_open) begin
      conflict_d = 1'b1;
    end
  end

  // The macro drive follows the owner after this edge
  always_comb begin
    if (owner_d == OWN_NET) begin
      sw_d    = net_sw;
      beta_d  = net_ofs_i.beta[DAC_BITS-1:0];
      sign_d  = net_ofs_i.sign;
      sm_d    = net_ofs_i.sm;
      dm_en_d = net_dm_en_i;
    end else begin
      sw_d    = eng_sw_safe;
      beta_d  = eng_dac_beta_i;
      sign_d  = eng_dac_sign_i;
      sm_d    = eng_sm_i;
      dm_en_d = eng_dm_en_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q    <= OWN_ENGINE;
      conflict_q <= 1'b0;
      sw_q       <= '0;
      beta_q     <= '0;
      sign_q     <= 1'b0;
      sm_q       <= '0;
      dm_en_q    <= '0;
    end else begin
      owner_q    <= owner_d;
      conflict_q <= conflict_d;
      sw_q       <= sw_d;
      beta_q     <= beta_d;
      sign_q     <= sign_d;
      sm_q       <= sm_d;
      dm_en_q    <= dm_en_d;
    end
  end

  assign sw_o       = sw_q;
  assign dac_beta_o = beta_q;
  assign dac_sign_o = sign_q;
  assign sm_o       = sm_q;
  assign dm_en_o    = dm_en_q;
  assign owner_o    = owner_q;
  assign sts_o      = '{conflict: conflict_q, granted: (owner_q == OWN_NET)};

  // Beta bits above DAC_BITS are shifted and read back but drive nothing
  logic unused_beta_high;
  assign unused_beta_high = ^net_ofs_i.beta;

  `OXB_ASSERT_ONEHOT0(a_one_channel, sw_o, clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_owner_change_open, !both_open, $stable(owner_q), clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_open_after_change, owner_d != owner_q, (sw_o == '0) && (dm_en_o == '0), clk_i,
                   rst_ni)
  `OXB_ASSERT_NEXT(a_conflict_from_net, !conflict_q && (owner_q != OWN_NET), !conflict_q, clk_i,
                   rst_ni)
  `OXB_ASSERT_KNOWN(a_owner_known, owner_q, clk_i, rst_ni)

endmodule
