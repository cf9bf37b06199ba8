// oxbow_ijtag_arbiter_chk: oxbow_ijtag_arbiter against the arbiter of the
// specification (section 11) from the unit's ports: one channel at the macros
// whoever owns (F2), ownership changes only at an edge with both drives open
// and the macros open after it (F3), and owner, conflict and every macro
// output as the table gives them from the inputs before each edge.
module oxbow_ijtag_arbiter_chk
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned NUM_CH   = 16,
    parameter int unsigned DAC_BITS = 10
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic     [  NUM_CH-1:0] eng_sw_i,
    input logic     [DAC_BITS-1:0] eng_dac_beta_i,
    input logic                    eng_dac_sign_i,
    input logic     [    SM_W-1:0] eng_sm_i,
    input logic     [  NUM_CH-1:0] eng_dm_en_i,
    input ofs_upd_t                net_ofs_i,
    input logic     [  NUM_CH-1:0] net_dm_en_i,
    input logic     [  NUM_CH-1:0] sw_o,
    input logic     [DAC_BITS-1:0] dac_beta_o,
    input logic                    dac_sign_o,
    input logic     [    SM_W-1:0] sm_o,
    input logic     [  NUM_CH-1:0] dm_en_o,
    input own_e                    owner_o,
    input arb_sts_t                sts_o
);

  `include "oxbow_assert.svh"

  // The macro drive word: {sw, beta, sign, sm, dm_en}
  localparam int unsigned DRIVE_W = 2 * NUM_CH + DAC_BITS + 1 + SM_W;

  // ---------------------------------------------------------------------------
  // The rules of section 11 at the coming edge, from the inputs before it
  // ---------------------------------------------------------------------------
  logic [ NUM_CH-1:0] net_sw;
  logic               eng_open;
  logic               net_open;
  logic               eng_one;
  logic [DRIVE_W-1:0] net_drive;
  logic [DRIVE_W-1:0] eng_drive;
  logic [DRIVE_W-1:0] drive;
  own_e               owner_next;

  assign net_sw = (net_ofs_i.connect && (32'(net_ofs_i.channel) < NUM_CH)) ?
      NUM_CH'(1) << net_ofs_i.channel : '0;
  assign eng_open = (eng_sw_i == '0) && (eng_dm_en_i == '0);
  assign net_open = (net_sw == '0) && (net_dm_en_i == '0);
  assign eng_one = ((eng_sw_i & (eng_sw_i - NUM_CH'(1))) == '0);
  assign net_drive = {
    net_sw, net_ofs_i.beta[DAC_BITS-1:0], net_ofs_i.sign, net_ofs_i.sm, net_dm_en_i
  };
  assign eng_drive = {
    eng_one ? eng_sw_i : NUM_CH'(0), eng_dac_beta_i, eng_dac_sign_i, eng_sm_i, eng_dm_en_i
  };

  own_e owner_q;  // the reference owner after the last edge
  always_comb begin
    owner_next = owner_q;
    if (eng_open && net_open) begin
      owner_next = net_ofs_i.own_req ? OWN_NET : OWN_ENGINE;
    end
  end
  assign drive = (owner_next == OWN_NET) ? net_drive : eng_drive;

  // History: the reference state, and the unit's owner and the drives'
  // openness before the last edge. Reset values are the unit's in reset.
  logic               conflict_q;
  logic [DRIVE_W-1:0] drive_q;
  own_e               owner_prev_q;
  logic               both_open_prev_q;
  logic               eng_blocked_q;
  logic               eng_multi_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_q          <= OWN_ENGINE;
      conflict_q       <= 1'b0;
      drive_q          <= '0;
      owner_prev_q     <= OWN_ENGINE;
      both_open_prev_q <= 1'b0;
      eng_blocked_q    <= 1'b0;
      eng_multi_q      <= 1'b0;
    end else begin
      owner_q <= owner_next;
      if ((owner_q == OWN_ENGINE) && (owner_next == OWN_NET)) begin
        conflict_q <= 1'b0;
      end else if ((owner_q == OWN_NET) && !eng_open) begin
        conflict_q <= 1'b1;
      end
      drive_q          <= drive;
      owner_prev_q     <= owner_o;
      both_open_prev_q <= eng_open && net_open;
      eng_blocked_q    <= (owner_q == OWN_NET) && !eng_open;
      eng_multi_q      <= (owner_next == OWN_ENGINE) && !eng_one;
    end
  end

  logic owner_changed;
  logic sw_one;
  assign owner_changed = (owner_o != owner_prev_q);
  assign sw_one = ((sw_o & (sw_o - NUM_CH'(1))) == '0);

  logic [DRIVE_W-1:0] drive_out;
  assign drive_out = {sw_o, dac_beta_o, dac_sign_o, sm_o, dm_en_o};

  logic unused_beta_high;
  assign unused_beta_high = ^net_ofs_i.beta;
  // Read by the formal-only cover below
  logic unused_sim;
  assign unused_sim = eng_multi_q;

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions and covers (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  // F2: at most one channel connected, whoever owns
  `OXB_ASSERT(a_macro_one_channel, sw_one, clk_i, rst_ni)
  // F3: break-before-make of the ownership
  `OXB_ASSERT_IMPL(a_owner_change_both_open, owner_changed, both_open_prev_q, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_macro_open_after_change, owner_changed, (sw_o == '0) && (dm_en_o == '0),
                   clk_i, rst_ni)
  // The table of section 11
  `OXB_ASSERT(a_owner_ref, owner_o == owner_q, clk_i, rst_ni)
  `OXB_ASSERT(a_drive_ref, drive_out == drive_q, clk_i, rst_ni)
  `OXB_ASSERT(a_conflict_ref, sts_o.conflict == conflict_q, clk_i, rst_ni)
  `OXB_ASSERT(a_granted_ref, sts_o.granted == (owner_q == OWN_NET), clk_i, rst_ni)

  `OXB_COVER(c_grant, owner_changed && (owner_o == OWN_NET), clk_i, rst_ni)
  `OXB_COVER(c_release, owner_changed && (owner_o == OWN_ENGINE), clk_i, rst_ni)
  `OXB_COVER(c_net_connect, (owner_o == OWN_NET) && (sw_o != '0), clk_i, rst_ni)
  `OXB_COVER(c_engine_blocked, eng_blocked_q && sts_o.conflict, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions, and the covers
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_macro_one_channel : assert (sw_one);
      if (owner_changed) begin
        a_owner_change_both_open : assert (both_open_prev_q);
        a_macro_open_after_change : assert ((sw_o == '0) && (dm_en_o == '0));
      end
      a_owner_ref : assert (owner_o == owner_q);
      a_drive_ref : assert (drive_out == drive_q);
      a_conflict_ref : assert (sts_o.conflict == conflict_q);
      a_granted_ref : assert (sts_o.granted == (owner_q == OWN_NET));
      c_grant : cover (owner_changed && (owner_o == OWN_NET));
      c_release : cover (owner_changed && (owner_o == OWN_ENGINE));
      c_net_connect : cover ((owner_o == OWN_NET) && (sw_o != '0));
      c_engine_blocked : cover (eng_blocked_q && sts_o.conflict);
      // Formal only: oxbow_monitor, the engine of every bench, never drives
      // two channels, so no simulation reaches this cover
      c_engine_two_channels : cover (eng_multi_q && (sw_o == '0));
    end
  end
`endif

endmodule
