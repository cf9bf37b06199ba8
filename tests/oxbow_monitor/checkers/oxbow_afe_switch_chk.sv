// oxbow_afe_switch_chk: switch drive, monitor enables and slot strobe of
// oxbow_afe_switch against the timebase and the channel masks at its ports:
// one channel at most, only the slot's own channel, only at the connect and
// disconnect edges, and break before make with the report gap.
module oxbow_afe_switch_chk
  import oxbow_monitor_pkg::*;
#(
    parameter int unsigned NUM_CH = 16
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input timebase_t              tb_i,
    input cfg_t                   cfg_i,
    input logic      [NUM_CH-1:0] sw_o,
    input logic      [NUM_CH-1:0] dm_en_o,
    input logic                   slot_strobe_o
);

  `include "oxbow_assert.svh"

  // Report gap SLOT_CYC - C_DISCONNECT = REPORT_CYC of the specification
  // (section 2), the same in every configuration
  localparam int unsigned REPORT_CYC_SPEC = 32;
  localparam int unsigned OPEN_W = 14;  // over the largest legal slot
  localparam logic [OPEN_W-1:0] OPEN_MAX = '1;
  localparam logic [OPEN_W-1:0] OPEN_GAP = OPEN_W'(REPORT_CYC_SPEC);

  // What a connect at the coming edge must drive: the slot's own channel, if
  // enabled in the active masks
  logic [NUM_CH-1:0] slot_onehot;
  logic [NUM_CH-1:0] sw_close;
  logic [NUM_CH-1:0] dm_en_rise;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      slot_onehot[ch] = (int'(tb_i.slot_idx) == ch);
    end
  end
  assign sw_close   = slot_onehot & cfg_i.ofs_mask[NUM_CH-1:0];
  assign dm_en_rise = slot_onehot & cfg_i.dly_mask[NUM_CH-1:0];

  // History of the last edge: its timebase strobes and what a connect there
  // had to close, the outputs before it, and the edges before it, counted
  // back from the one before, after which every switch was open. Reset opens
  // every switch, so it counts as open for ever.
  logic              connect_q;
  logic              disconnect_q;
  logic [NUM_CH-1:0] sw_close_q;
  logic [NUM_CH-1:0] dm_en_rise_q;
  logic [NUM_CH-1:0] sw_prev_q;
  logic [NUM_CH-1:0] dm_en_prev_q;
  logic [OPEN_W-1:0] open_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      connect_q    <= 1'b0;
      disconnect_q <= 1'b0;
      sw_close_q   <= '0;
      dm_en_rise_q <= '0;
      sw_prev_q    <= '0;
      dm_en_prev_q <= '0;
      open_age_q   <= OPEN_MAX;
    end else begin
      connect_q    <= tb_i.connect;
      disconnect_q <= tb_i.disconnect;
      sw_close_q   <= sw_close;
      dm_en_rise_q <= dm_en_rise;
      sw_prev_q    <= sw_o;
      dm_en_prev_q <= dm_en_o;
      if (sw_o != '0) begin
        open_age_q <= '0;
      end else if (open_age_q != OPEN_MAX) begin
        open_age_q <= open_age_q + OPEN_W'(1);
      end
    end
  end

  logic sw_rise;
  logic changed;

  assign sw_rise = (sw_o & ~sw_prev_q) != '0;
  assign changed = (sw_o != sw_prev_q) || (dm_en_o != dm_en_prev_q);

  // Timebase and configuration fields this checker does not look at
  logic unused_inputs;
  assign unused_inputs = ^{tb_i, cfg_i};

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  `OXB_ASSERT_ONEHOT0(a_sw_onehot0, sw_o, clk_i, rst_ni)
  `OXB_ASSERT_ONEHOT0(a_dm_en_onehot0, dm_en_o, clk_i, rst_ni)
  // The slot's own channel closes at its connect, if enabled; every switch
  // is open after the disconnect; nothing changes at any other edge
  `OXB_ASSERT_IMPL(a_sw_close_slot_channel, connect_q, sw_o == sw_close_q, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_dm_en_rise_slot_channel, connect_q, dm_en_o == dm_en_rise_q, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_open_at_disconnect, disconnect_q, (sw_o == '0) && (dm_en_o == '0), clk_i,
                   rst_ni)
  `OXB_ASSERT_IMPL(a_sw_held, !connect_q && !disconnect_q, !changed, clk_i, rst_ni)
  `OXB_ASSERT(a_strobe_at_connect, slot_strobe_o == connect_q, clk_i, rst_ni)
  // A switch closes only after every switch has been open for the report gap
  `OXB_ASSERT_IMPL(a_sw_break_before_make, sw_rise, (sw_prev_q == '0) && (open_age_q >= OPEN_GAP),
                   clk_i, rst_ni)
  `OXB_COVER(c_sw_close, sw_rise, clk_i, rst_ni)
  `OXB_COVER(c_connect_disabled, connect_q && (sw_close_q == '0), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_sw_onehot0 : assert ((sw_o & (sw_o - NUM_CH'(1))) == '0);
      a_dm_en_onehot0 : assert ((dm_en_o & (dm_en_o - NUM_CH'(1))) == '0);
      if (connect_q) begin
        a_sw_close_slot_channel : assert (sw_o == sw_close_q);
        a_dm_en_rise_slot_channel : assert (dm_en_o == dm_en_rise_q);
      end
      if (disconnect_q) begin
        a_open_at_disconnect : assert ((sw_o == '0) && (dm_en_o == '0));
      end
      if (!connect_q && !disconnect_q) begin
        a_sw_held : assert (!changed);
      end
      a_strobe_at_connect : assert (slot_strobe_o == connect_q);
      if (sw_rise) begin
        a_sw_break_before_make : assert ((sw_prev_q == '0) && (open_age_q >= OPEN_GAP));
      end
    end
  end
`endif

endmodule
