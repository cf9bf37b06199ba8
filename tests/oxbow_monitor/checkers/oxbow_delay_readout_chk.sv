// oxbow_delay_readout_chk: a model of the delay readout of the specification
// (section 6: finish synchronizers, early check, timeout, capture one edge
// after the finish is seen, decode) checked against oxbow_delay_readout's
// result port, with the result's range and update edge.
module oxbow_delay_readout_chk
  import oxbow_monitor_pkg::*;
#(
    parameter int unsigned NUM_CH = 16,
    parameter int unsigned DAC_BITS = 10,
    parameter int unsigned SETTLE_CYC = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned TDC_TAPS = 8
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input timebase_t                              tb_i,
    input cfg_t                                   cfg_i,
    input logic        [NUM_CH-1:0]               dm_finish_i,
    input logic        [NUM_CH-1:0][TDC_TAPS-1:0] dm_code_i,
    input dly_result_t                            result_o
);

  `include "oxbow_assert.svh"

  // Slot cycles from the specification's formulas (sections 2 and 6.2)
  localparam int unsigned STEPS_SPEC = SM_SETTINGS * 2 * DAC_BITS;
  localparam int unsigned DISCONNECT_SPEC = 32 + STEPS_SPEC * SETTLE_CYC;
  localparam int unsigned TIMEOUT_MAX_SPEC = DISCONNECT_SPEC - 2;
  localparam int unsigned C_EARLY_CHECK = 2;  // finish seen here: pin high at the enable edge
  localparam int unsigned C_FIRST_FINISH = C_EARLY_CHECK + 1;
  // The result is valid from C_DISCONNECT + 2: loaded at the edge before
  localparam int unsigned C_RESULT_UPD = DISCONNECT_SPEC + 1;
  localparam int unsigned C_RESULT_VALID = DISCONNECT_SPEC + 2;
  localparam logic [TDC_TAPS-1:0] CODE_ALL_ONES = '1;
  localparam int unsigned RES_TAPS_W = $bits(result_o.taps);

  // ---------------------------------------------------------------------------
  // Model. fin_meta_q / fin_sync_q: the finish pins through two flops, so
  // fin_sync_q before edge c holds the pin at edge c - 2 ("seen at c").
  // Per slot, updated at each edge with the timebase of that edge:
  // m_en_q the slot has a delay measurement, m_done_q its outcome is
  // decided, m_arm_q the code is captured at the coming edge, m_timeout_q
  // T = min(DM_TIMEOUT, DM_TIMEOUT_MAX) latched at the connect.
  // ---------------------------------------------------------------------------
  logic        [  NUM_CH-1:0] fin_meta_q;
  logic        [  NUM_CH-1:0] fin_sync_q;
  logic                       m_en_q;
  logic                       m_done_q;
  logic                       m_arm_q;
  int unsigned                m_timeout_q;
  dly_result_t                m_result_q;
  dly_result_t                exp_result_q;
  logic                       exp_valid_q;
  logic                       upd_prev_q;
  dly_result_t                result_prev_q;

  int unsigned                cyc;
  logic                       seen;
  logic                       dly_sel;
  logic        [TDC_TAPS-1:0] code_sel;
  int unsigned                timeout_clamped;
  logic                       at_update;
  dly_result_t                code_decoded;

  always_comb begin
    seen     = 1'b0;
    dly_sel  = 1'b0;
    code_sel = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (int'(tb_i.slot_idx) == ch) begin
        seen     = fin_sync_q[ch];
        dly_sel  = cfg_i.dly_mask[ch];
        code_sel = dm_code_i[ch];
      end
    end
  end

  assign cyc = int'(tb_i.slot_cyc);
  assign timeout_clamped = (int'(cfg_i.dm_timeout) > TIMEOUT_MAX_SPEC) ? TIMEOUT_MAX_SPEC
                                                                       : int'(cfg_i.dm_timeout);
  assign at_update = tb_i.in_slot && (cyc == C_RESULT_UPD) && m_en_q;

  // Decode of section 6.3: 2^n - 1 is OK with n taps, all ones OVERRANGE,
  // anything else BUBBLE with the number of ones
  always_comb begin
    int unsigned ones;
    ones = 0;
    for (int tap = 0; tap < TDC_TAPS; tap++) begin
      ones += int'(code_sel[tap]);
    end
    code_decoded.taps = RES_TAPS_W'(ones);
    if (code_sel == CODE_ALL_ONES) begin
      code_decoded.status = DLY_OVERRANGE;
    end else if ((code_sel & (code_sel + TDC_TAPS'(1))) == '0) begin
      code_decoded.status = DLY_OK;
    end else begin
      code_decoded.status = DLY_BUBBLE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fin_meta_q    <= '0;
      fin_sync_q    <= '0;
      m_en_q        <= 1'b0;
      m_done_q      <= 1'b0;
      m_arm_q       <= 1'b0;
      m_timeout_q   <= 0;
      m_result_q    <= '{status: DLY_INCOMPLETE, taps: '0};
      exp_result_q  <= '{status: DLY_OK, taps: '0};
      exp_valid_q   <= 1'b0;
      upd_prev_q    <= 1'b0;
      result_prev_q <= '{status: DLY_OK, taps: '0};
    end else begin
      fin_meta_q <= dm_finish_i;
      fin_sync_q <= fin_meta_q;
      if (!tb_i.in_slot) begin
        m_en_q  <= 1'b0;
        m_arm_q <= 1'b0;
      end else if (tb_i.connect) begin
        m_en_q      <= dly_sel;
        m_done_q    <= 1'b0;
        m_arm_q     <= 1'b0;
        m_timeout_q <= timeout_clamped;
        m_result_q  <= '{status: DLY_INCOMPLETE, taps: '0};
      end else if (m_en_q) begin
        if (m_arm_q) begin
          m_result_q <= code_decoded;
          m_arm_q    <= 1'b0;
        end
        if (!m_done_q && (cyc == C_EARLY_CHECK) && seen) begin
          m_result_q <= '{status: DLY_EARLY_FINISH, taps: '0};
          m_done_q   <= 1'b1;
        end else if (!m_done_q && (cyc >= C_FIRST_FINISH) && (cyc <= m_timeout_q) && seen) begin
          m_arm_q  <= 1'b1;
          m_done_q <= 1'b1;
        end
      end
      if (at_update) begin
        exp_result_q <= m_result_q;
        exp_valid_q  <= 1'b1;
      end
      upd_prev_q    <= at_update;
      result_prev_q <= result_o;
    end
  end

  // The result of the slot is on the port from C_DISCONNECT + 2 to the end
  // of the slot (the timebase describes the coming edge)
  logic result_due;
  assign result_due = exp_valid_q && tb_i.in_slot && (cyc >= C_RESULT_VALID);

  logic status_legal;
  assign status_legal = result_o.status inside {DLY_OK, DLY_OVERRANGE, DLY_BUBBLE, DLY_INCOMPLETE,
                                                DLY_EARLY_FINISH};

  // Timebase and configuration fields this checker does not look at
  logic unused_inputs;
  assign unused_inputs = ^{tb_i, cfg_i};

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  `OXB_ASSERT_IMPL(a_result_ref, result_due, result_o == exp_result_q, clk_i, rst_ni)
  `OXB_ASSERT(a_status_legal, status_legal, clk_i, rst_ni)
  `OXB_ASSERT(a_taps_range, int'(result_o.taps) <= int'(TDC_TAPS), clk_i, rst_ni)
  // The result changes only at the update edge of a slot with a delay
  // measurement, so it is stable from C_DISCONNECT + 2 to the next update
  `OXB_ASSERT(a_result_stable, upd_prev_q || (result_o == result_prev_q), clk_i, rst_ni)
  `OXB_COVER(c_early, at_update && (m_result_q.status == DLY_EARLY_FINISH), clk_i, rst_ni)
  `OXB_COVER(c_timeout, at_update && (m_result_q.status == DLY_INCOMPLETE), clk_i, rst_ni)
  `OXB_COVER(c_captured,
             at_update && (m_result_q.status inside {DLY_OK, DLY_OVERRANGE, DLY_BUBBLE}), clk_i,
             rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (result_due) begin
        a_result_ref : assert (result_o == exp_result_q);
      end
      a_status_legal : assert (status_legal);
      a_taps_range : assert (int'(result_o.taps) <= int'(TDC_TAPS));
      a_result_stable : assert (upd_prev_q || (result_o == result_prev_q));
    end
  end
`endif

endmodule
