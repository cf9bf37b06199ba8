// oxbow_slack_dly_drive: registered delay codes and enables, the settle
// counter, the window gate and the window time-out (spec section 7).
module oxbow_slack_dly_drive
  import oxbow_slack_pkg::*;
#(
    parameter int unsigned NUM_MON  = 16,
    parameter int unsigned DLY_BITS = 5
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    // request of the window owner (sweep or guard)
    input  logic [  NUM_MON-1:0][DLY_BITS-1:0] code_req_i,
    input  logic [  NUM_MON-1:0]               en_req_i,
    input  logic                               open_req_i,
    input  logic                               abort_i,
    input  logic [ SETTLE_W-1:0]               settle_cyc_i,
    input  logic [TIMEOUT_W-1:0]               win_timeout_i,
    // crossing
    input  logic                               xfer_idle_i,
    input  logic                               xfer_done_i,
    output logic                               opened_o,       // opening edge follows
    output logic                               abandon_o,      // time-out or abort
    // to the owner
    output logic                               win_open_o,
    output logic                               done_o,
    output logic                               timeout_o,
    // instrument
    output logic [  NUM_MON-1:0][DLY_BITS-1:0] dly_code_o,
    output logic [  NUM_MON-1:0]               mon_en_o
);

  `include "oxbow_assert.svh"

  logic [  NUM_MON-1:0][DLY_BITS-1:0] code_q;
  logic [  NUM_MON-1:0][DLY_BITS-1:0] code_d;
  logic [  NUM_MON-1:0]               en_q;
  logic                               win_q;
  logic [ SETTLE_W-1:0]               since_q;
  logic [TIMEOUT_W-1:0]               timer_q;
  logic [TIMEOUT_W-1:0]               timeout_eff;
  logic                               pending;
  logic                               settled;
  logic                               ready;
  logic                               open;
  logic                               held;
  logic                               timing;
  logic                               expire;

  // A disabled monitor sits at code 0
  for (genvar m = 0; m < NUM_MON; m++) begin : g_code_d
    assign code_d[m] = en_req_i[m] ? code_req_i[m] : '0;
  end

  assign pending     = (code_d != code_q) || (en_req_i != en_q);
  // since_q + 1 >= SETTLE_CYC, with SETTLE_CYC 0 acting as 1
  assign settled     = ({1'b0, since_q} + 1'b1) >= {1'b0, settle_cyc_i};
  assign ready       = open_req_i && !win_q && !pending && settled && !abort_i;
  assign open        = ready && xfer_idle_i;
  // The request waits only on a crossing still busy with an abandoned window
  assign held        = ready && !xfer_idle_i;
  assign timing      = win_q || held;
  assign timeout_eff = (win_timeout_i < TIMEOUT_MIN) ? TIMEOUT_MIN : win_timeout_i;
  assign expire      = timing && ((timer_q + 1'b1) >= timeout_eff) && !(win_q && xfer_done_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q  <= '0;
      en_q    <= '0;
      win_q   <= 1'b0;
      since_q <= '0;
      timer_q <= '0;
    end else begin
      // Codes and enables move only between windows
      if (!win_q) begin
        code_q <= code_d;
        en_q   <= en_req_i;
      end
      if (!win_q && pending) begin
        since_q <= '0;
      end else if (since_q != '1) begin
        since_q <= since_q + 1'b1;
      end
      if (open) begin
        win_q <= 1'b1;
      end else if (win_q && (xfer_done_i || expire || abort_i)) begin
        win_q <= 1'b0;
      end
      if (open || !timing || expire) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
      end
    end
  end

  assign opened_o   = open;
  assign abandon_o  = expire || abort_i;
  assign win_open_o = win_q;
  assign done_o     = win_q && xfer_done_i;
  assign timeout_o  = expire;
  assign dly_code_o = code_q;
  assign mon_en_o   = en_q;

  // ---------------------------------------------------------------------------
  // Assertions: the two rules of section 7, and the window bookkeeping
  // ---------------------------------------------------------------------------
  `OXB_ASSERT_NEXT(a_codes_only_outside_window, win_q, $stable(code_q) && $stable(en_q), clk_i,
                   rst_ni)
  `OXB_ASSERT_IMPL(a_open_after_settle, open,
                   !pending && ((9'(since_q) + 9'd1) >= 9'(settle_cyc_i)) && !win_q, clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_window_closes_on_event, win_q && !xfer_done_i && !expire && !abort_i, win_q,
                   clk_i, rst_ni)
  // WIN_TIMEOUT acts at once (section 13.1), so a write may lower the bound
  // below the running timer: the timer stays below the bound in force at the
  // edge it last counted, and a window or held request at or past the bound
  // with no done times out, closes and restarts its timer at that edge.
  `OXB_ASSERT_IMPL(a_timer_below_bound, timing, timer_q < $past(timeout_eff), clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_timeout_closes, timing && ((timer_q + 1'b1) >= timeout_eff) && !done_o,
                   !win_q && (timer_q == '0), clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_done_only_in_window, xfer_done_i, win_q || abort_i, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_codes_known, {code_q, en_q, win_q}, clk_i, rst_ni)

endmodule
