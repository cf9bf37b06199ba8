// oxbow_trim_bank_chk: trims and spare requests of oxbow_trim_bank against
// the recalibration rule of the specification (section 7), from its ports:
// the trim changes only by a preload or a usable result at the trim update
// strobe of the channel's slot (its position, C_PUSH_OFS, is checked by
// oxbow_frame_ref_chk), to the specified value; a spare request rises only
// by such an update at or over TRIM_LIMIT and falls only by a clear.
module oxbow_trim_bank_chk
  import oxbow_monitor_pkg::*;
#(
    parameter int unsigned NUM_CH   = 16,
    parameter int unsigned DAC_BITS = 10
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input timebase_t                            tb_i,
    input cfg_t                                 cfg_i,
    input ofs_result_t                          ofs_result_i,
    input logic        [NUM_CH-1:0][DAC_BITS:0] preload_i,
    input logic        [NUM_CH-1:0]             preload_en_i,
    input logic        [NUM_CH-1:0]             spare_clr_i,
    input logic        [NUM_CH-1:0][DAC_BITS:0] trim_o,
    input logic        [NUM_CH-1:0]             spare_req_o,
    input logic                                 spare_event_o
);

  `include "oxbow_assert.svh"

  localparam logic [DAC_BITS-1:0] MAG_FULL = '1;

  // What the coming edge must do (the timebase describes it)
  logic                usable;
  logic                at_trim_edge;
  logic [DAC_BITS-1:0] mag;
  logic [  DAC_BITS:0] trim_new;
  logic [  NUM_CH-1:0] upd_en;
  logic [  NUM_CH-1:0] spare_set;

  assign usable = ofs_result_i.status inside {OFS_OK, OFS_BELOW_FLOOR};
  assign at_trim_edge = tb_i.in_slot && tb_i.trim_upd;
  assign mag = (ofs_result_i.setting == '0) ? ofs_result_i.beta[DAC_BITS-1:0] : MAG_FULL;
  assign trim_new = {ofs_result_i.sign, mag};

  // TRIM_LIMIT is taken at its full field width: the active bank holds the
  // bits above DAC_BITS at zero, and a bench may drive any value
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      upd_en[ch] = at_trim_edge && usable && (int'(tb_i.slot_idx) == ch)
                 && cfg_i.ofs_mask[ch] && cfg_i.recal_mask[ch];
      spare_set[ch] = upd_en[ch] && (int'(mag) >= int'(cfg_i.trim_limit));
    end
  end

  // History of the last edge, reset with the unit so that a reset between
  // two edges leaves history and state consistent
  logic [NUM_CH-1:0]             spare_prev_q;
  logic [NUM_CH-1:0]             spare_clr_prev_q;
  logic [NUM_CH-1:0]             spare_set_prev_q;
  logic                          spare_event_prev_q;
  logic [NUM_CH-1:0][DAC_BITS:0] trim_prev_q;
  logic [NUM_CH-1:0]             upd_prev_q;
  logic [NUM_CH-1:0]             preload_en_prev_q;
  logic [NUM_CH-1:0][DAC_BITS:0] preload_prev_q;
  logic [DAC_BITS:0]             trim_new_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spare_prev_q       <= '0;
      spare_clr_prev_q   <= '0;
      spare_set_prev_q   <= '0;
      spare_event_prev_q <= 1'b0;
      trim_prev_q        <= '0;
      upd_prev_q         <= '0;
      preload_en_prev_q  <= '0;
      preload_prev_q     <= '0;
      trim_new_prev_q    <= '0;
    end else begin
      spare_prev_q       <= spare_req_o;
      spare_clr_prev_q   <= spare_clr_i;
      spare_set_prev_q   <= spare_set;
      spare_event_prev_q <= spare_event_o;
      trim_prev_q        <= trim_o;
      upd_prev_q         <= upd_en;
      preload_en_prev_q  <= preload_en_i;
      preload_prev_q     <= preload_i;
      trim_new_prev_q    <= trim_new;
    end
  end

  // Per channel: the trim after the last edge is the preload (the host's
  // value wins), else the update, else the trim before
  logic [NUM_CH-1:0][DAC_BITS:0] trim_exp;
  logic [NUM_CH-1:0]             trim_cause_prev;
  logic [NUM_CH-1:0]             trim_cause_ok;
  logic [NUM_CH-1:0]             trim_ok;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (preload_en_prev_q[ch]) begin
        trim_exp[ch] = preload_prev_q[ch];
      end else if (upd_prev_q[ch]) begin
        trim_exp[ch] = trim_new_prev_q;
      end else begin
        trim_exp[ch] = trim_prev_q[ch];
      end
      trim_cause_prev[ch] = preload_en_prev_q[ch] || upd_prev_q[ch];
      trim_cause_ok[ch] = (trim_o[ch] == trim_prev_q[ch]) || trim_cause_prev[ch];
      trim_ok[ch] = (trim_o[ch] == trim_exp[ch]);
    end
  end

  // Timebase and configuration fields this checker does not look at
  logic unused_inputs;
  assign unused_inputs = ^{tb_i, cfg_i, ofs_result_i};

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  `OXB_ASSERT(a_spare_no_fall, (~spare_req_o & spare_prev_q & ~spare_clr_prev_q) == '0, clk_i,
              rst_ni)
  `OXB_ASSERT(a_spare_rise_by_update, (spare_req_o & ~spare_prev_q & ~spare_set_prev_q) == '0,
              clk_i, rst_ni)
  // A set and a clear at the same edge leave the request set
  `OXB_ASSERT(a_spare_set_wins, (spare_set_prev_q & ~spare_req_o) == '0, clk_i, rst_ni)
  `OXB_ASSERT(a_event_with_rise, spare_event_prev_q == |(spare_req_o & ~spare_prev_q), clk_i,
              rst_ni)
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_trim_check
    `OXB_ASSERT(a_trim_change_cause, trim_cause_ok[ch], clk_i, rst_ni)
    `OXB_ASSERT(a_trim_value, trim_ok[ch], clk_i, rst_ni)
  end
  `OXB_COVER(c_trim_update, upd_prev_q != '0, clk_i, rst_ni)
  `OXB_COVER(c_spare_set, spare_set_prev_q != '0, clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      a_spare_no_fall : assert ((~spare_req_o & spare_prev_q & ~spare_clr_prev_q) == '0);
      a_spare_rise_by_update : assert ((spare_req_o & ~spare_prev_q & ~spare_set_prev_q) == '0);
      a_spare_set_wins : assert ((spare_set_prev_q & ~spare_req_o) == '0);
      a_event_with_rise : assert (spare_event_prev_q == |(spare_req_o & ~spare_prev_q));
      a_trim_change_cause : assert (&trim_cause_ok);
      a_trim_value : assert (&trim_ok);
    end
  end
`endif

endmodule
