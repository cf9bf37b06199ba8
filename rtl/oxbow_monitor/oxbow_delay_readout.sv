// oxbow_delay_readout: per-channel finish synchronizers, slot-channel select,
// timeout, thermometer-code capture and decode.
module oxbow_delay_readout
  import oxbow_monitor_pkg::*;
#(
    parameter int unsigned NUM_CH      = 16,
    parameter int unsigned DAC_BITS    = 10,
    parameter int unsigned SETTLE_CYC  = 16,
    parameter int unsigned SM_SETTINGS = 4,
    parameter int unsigned TDC_TAPS    = 8
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  timebase_t                              tb_i,
    input  cfg_t                                   cfg_i,
    input  logic        [NUM_CH-1:0]               dm_finish_i,  // asynchronous
    input  logic        [NUM_CH-1:0][TDC_TAPS-1:0] dm_code_i,    // stable while finish high
    output dly_result_t                            result_o
);

  `include "oxbow_assert.svh"

  // Schedule of this configuration (specification section 2)
  localparam int unsigned C_DISCONNECT = c_disconnect(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned DM_TIMEOUT_MAX = dm_timeout_max(DAC_BITS, SETTLE_CYC, SM_SETTINGS);

  // First slot cycle at which a finish seen high is a measurement, not an
  // early finish (the early check covers the edge at which the enable rose).
  localparam int unsigned C_FIRST_FINISH = DM_FIRST_CHECK + 1;
  // The result register loads one edge after the disconnect, so it is valid
  // to every consumer sampling from C_DISCONNECT + 2 on.
  localparam int unsigned C_RESULT_UPD = C_DISCONNECT + 1;
  localparam logic [TDC_TAPS-1:0] CODE_ALL_ONES = {TDC_TAPS{1'b1}};
  localparam logic [TAPS_W-1:0] TAPS_NONE = '0;

  // Per-slot measurement state. ARMED lasts exactly one edge: the capture.
  typedef enum logic [2:0] {
    DR_IDLE     = 3'd0,  // no delay measurement in this slot
    DR_WAIT     = 3'd1,  // monitor enabled, waiting for the finish
    DR_ARMED    = 3'd2,  // finish seen: capture the code at the next edge
    DR_CAPTURED = 3'd3,  // code captured, decode pending
    DR_EARLY    = 3'd4,  // finish was already high when the enable rose
    DR_TIMEOUT  = 3'd5   // no finish by the timeout
  } dr_state_e;

  logic        [    NUM_CH-1:0] finish_sync;
  logic                         finish_seen;
  logic                         dly_enabled;
  logic        [  TDC_TAPS-1:0] code_sel;
  logic        [SLOT_CYC_W-1:0] timeout_clamped;
  logic                         at_connect;
  logic                         at_early_check;
  logic                         in_finish_window;
  logic                         past_timeout;
  logic                         at_result_upd;
  logic                         code_is_therm;
  logic        [    TAPS_W-1:0] code_ones;
  dly_result_t                  result_decoded;

  dr_state_e                    state_d;
  dr_state_e                    state_q;
  logic        [SLOT_CYC_W-1:0] timeout_d;
  logic        [SLOT_CYC_W-1:0] timeout_q;
  logic        [  TDC_TAPS-1:0] code_d;
  logic        [  TDC_TAPS-1:0] code_q;
  dly_result_t                  result_d;
  dly_result_t                  result_q;

  // Synchronize every finish first and select the slot's channel after, so a
  // channel switch never samples a metastable first stage.
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_finish_sync
    oxbow_sync_cell u_finish_sync (
        .clk_i (clk_i),
        .rst_ni(rst_ni),
        .d_i   (dm_finish_i[ch]),
        .q_o   (finish_sync[ch])
    );
  end

  // AND-OR selects of the slot's channel; no index out of range for
  // NUM_CH < 2^CH_W.
  always_comb begin
    finish_seen = 1'b0;
    dly_enabled = 1'b0;
    code_sel    = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (tb_i.slot_idx == CH_W'(ch)) begin
        finish_seen = finish_sync[ch];
        dly_enabled = cfg_i.dly_mask[ch];
        code_sel    = dm_code_i[ch];
      end
    end
  end

  // T = min(DM_TIMEOUT, DM_TIMEOUT_MAX), latched at the connect edge.
  always_comb begin
    if (int'(cfg_i.dm_timeout) > int'(DM_TIMEOUT_MAX)) begin
      timeout_clamped = SLOT_CYC_W'(DM_TIMEOUT_MAX);
    end else begin
      timeout_clamped = SLOT_CYC_W'(cfg_i.dm_timeout);
    end
  end

  assign at_connect = tb_i.in_slot && tb_i.connect;
  assign at_early_check = tb_i.in_slot && (tb_i.slot_cyc == SLOT_CYC_W'(DM_FIRST_CHECK));
  assign in_finish_window = tb_i.in_slot
                          && (tb_i.slot_cyc >= SLOT_CYC_W'(C_FIRST_FINISH))
                          && (tb_i.slot_cyc <= timeout_q);
  assign past_timeout     = tb_i.in_slot
                          && (tb_i.slot_cyc >= SLOT_CYC_W'(DM_FIRST_CHECK))
                          && (tb_i.slot_cyc >= timeout_q);
  assign at_result_upd = tb_i.in_slot && (tb_i.slot_cyc == SLOT_CYC_W'(C_RESULT_UPD));

  always_comb begin
    state_d   = state_q;
    timeout_d = timeout_q;
    code_d    = code_q;
    if (at_connect) begin
      timeout_d = timeout_clamped;
      state_d   = dly_enabled ? DR_WAIT : DR_IDLE;
    end else if (!tb_i.in_slot) begin
      state_d = DR_IDLE;
    end else begin
      unique case (state_q)
        DR_WAIT: begin
          if (at_early_check && finish_seen) begin
            state_d = DR_EARLY;
          end else if (in_finish_window && finish_seen) begin
            state_d = DR_ARMED;
          end else if (past_timeout) begin
            state_d = DR_TIMEOUT;
          end
        end
        DR_ARMED: begin
          // One register for the whole code: the instrument holds it stable
          // from the finish rise, at least two cycles before this edge.
          code_d  = code_sel;
          state_d = DR_CAPTURED;
        end
        default: begin
          state_d = state_q;
        end
      endcase
    end
  end

  // Decode of the captured code: a thermometer code has no set bit above a
  // clear one. For every captured code the taps are the number of ones.
  always_comb begin
    code_is_therm = 1'b1;
    code_ones     = '0;
    for (int tap = 0; tap < TDC_TAPS; tap++) begin
      code_ones = code_ones + TAPS_W'(code_q[tap]);
    end
    for (int tap = 1; tap < TDC_TAPS; tap++) begin
      if (code_q[tap] && !code_q[tap-1]) begin
        code_is_therm = 1'b0;
      end
    end
  end

  always_comb begin
    result_decoded.taps = TAPS_NONE;
    unique case (state_q)
      DR_CAPTURED: begin
        result_decoded.taps = code_ones;
        if (code_q == CODE_ALL_ONES) begin
          result_decoded.status = DLY_OVERRANGE;
        end else if (code_is_therm) begin
          result_decoded.status = DLY_OK;
        end else begin
          result_decoded.status = DLY_BUBBLE;
        end
      end
      DR_EARLY: begin
        result_decoded.status = DLY_EARLY_FINISH;
      end
      default: begin
        // DR_TIMEOUT; WAIT and ARMED cannot remain after T <= DM_TIMEOUT_MAX.
        result_decoded.status = DLY_INCOMPLETE;
      end
    endcase
  end

  // A slot without a delay measurement leaves the last result untouched; no
  // delay record is pushed for it.
  always_comb begin
    result_d = result_q;
    if (at_result_upd && (state_q != DR_IDLE)) begin
      result_d = result_decoded;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= DR_IDLE;
      timeout_q <= '0;
      code_q    <= '0;
      result_q  <= '{status: DLY_OK, taps: TAPS_NONE};
    end else begin
      state_q   <= state_d;
      timeout_q <= timeout_d;
      code_q    <= code_d;
      result_q  <= result_d;
    end
  end

  assign result_o = result_q;

  // Fields of the shared timebase and configuration this unit does not use.
  logic unused_inputs;
  assign unused_inputs = ^{
    tb_i.frame_start,
    tb_i.phase,
    tb_i.step_start,
    tb_i.step_idx,
    tb_i.step_set,
    tb_i.step_sign,
    tb_i.step_bit,
    tb_i.step_cyc,
    tb_i.disconnect,
    tb_i.push_ofs,
    tb_i.push_dly,
    tb_i.trim_upd,
    cfg_i.filter,
    cfg_i.frame_period,
    cfg_i.ofs_mask,
    cfg_i.recal_mask,
    cfg_i.trim_limit,
    cfg_i.floor_code,
    cfg_i.sm_table
  };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The capture lands after the early check and before the disconnect.
  `OXB_ASSERT_IMPL(
      a_capture_window, (state_q == DR_ARMED) && tb_i.in_slot && !at_connect,
      (tb_i.slot_cyc > SLOT_CYC_W'(C_FIRST_FINISH)) && (tb_i.slot_cyc <= SLOT_CYC_W'(DM_TIMEOUT_MAX + DM_CAPTURE_DLY)),
      clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_decided_by_result, at_result_upd,
                   state_q inside {DR_IDLE, DR_CAPTURED, DR_EARLY, DR_TIMEOUT}, clk_i, rst_ni)
  `OXB_ASSERT(
      a_status_legal,
      result_q.status inside {DLY_OK, DLY_OVERRANGE, DLY_BUBBLE, DLY_INCOMPLETE, DLY_EARLY_FINISH},
      clk_i, rst_ni)
  `OXB_ASSERT(a_taps_range, int'(result_q.taps) <= int'(TDC_TAPS), clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_state_known, state_q, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_result_known, result_o, clk_i, rst_ni)
  `OXB_COVER(c_early, at_result_upd && (state_q == DR_EARLY), clk_i, rst_ni)
  `OXB_COVER(c_timeout, at_result_upd && (state_q == DR_TIMEOUT), clk_i, rst_ni)
  `OXB_COVER(c_captured, at_result_upd && (state_q == DR_CAPTURED), clk_i, rst_ni)

endmodule
