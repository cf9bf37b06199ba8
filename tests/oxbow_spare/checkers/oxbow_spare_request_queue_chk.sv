// oxbow_spare_request_queue_chk: command results of oxbow_spare_request_queue
// (section 9.3): CMD_STATUS takes each command's op and index at the edge
// after its write, and the error event pulses exactly for a rejected one.
module oxbow_spare_request_queue_chk
  import oxbow_spare_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        cmd_valid_i,
    input cmd_t        cmd_i,
    input cmd_status_t cmd_status_o,
    input logic        cmd_err_ev_o
);

  `include "oxbow_assert.svh"

  // The command decided at the last edge
  logic cmd_valid_q;
  cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
    end else begin
      cmd_valid_q <= cmd_valid_i;
      cmd_q       <= cmd_i;
    end
  end

  logic result_known;
  logic accepted;
  assign result_known = (cmd_status_o.result >= RES_ACCEPTED) &&
      (cmd_status_o.result <= RES_ERR_STATE);
  assign accepted = cmd_valid_q && (cmd_status_o.result == RES_ACCEPTED);

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions and the test plan's command results
  // ---------------------------------------------------------------------------
  `OXB_ASSERT_IMPL(a_cmd_status_taken, cmd_valid_q,
                   result_known && (cmd_status_o.op == cmd_q.op) && (cmd_status_o.idx == cmd_q.idx),
                   clk_i, rst_ni)
  `OXB_ASSERT(a_cmd_err_ev, cmd_err_ev_o == (cmd_valid_q && !accepted), clk_i, rst_ni)
  `OXB_COVER(c_cmd_accepted_replace, accepted && (cmd_q.op == CMD_REPLACE), clk_i, rst_ni)
  `OXB_COVER(c_cmd_accepted_restore, accepted && (cmd_q.op == CMD_RESTORE), clk_i, rst_ni)
  `OXB_COVER(c_cmd_accepted_retire, accepted && (cmd_q.op == CMD_RETIRE), clk_i, rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      if (cmd_valid_q) begin
        a_cmd_status_taken :
        assert (result_known && (cmd_status_o.op == cmd_q.op) && (cmd_status_o.idx == cmd_q.idx));
      end
      a_cmd_err_ev : assert (cmd_err_ev_o == (cmd_valid_q && !accepted));
    end
  end
`endif

endmodule
