// oxbow_ijtag_avmm_bridge_chk: the Avalon-MM master of oxbow_ijtag_avmm_bridge
// against the specification (section 10.2) from the unit's bus ports: one
// transaction from the rise of read or write to its completion (write accept,
// or readdatavalid at or after the read's accept) or to the timeout edge S +
// BRIDGE_TIMEOUT; read and write low after it. Covers the completions, wait
// states, read latency and both kinds of timeout.
module oxbow_ijtag_avmm_bridge_chk
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned BRIDGE_TIMEOUT = 64
) (
    input logic clk_i,
    input logic bus_rst_ni,
    input logic avm_read_o,
    input logic avm_write_o,
    input logic avm_waitrequest_i,
    input logic avm_readdatavalid_i
);

  `include "oxbow_assert.svh"

  localparam int unsigned AGE_W = TIMER_W + 1;
  localparam logic [AGE_W-1:0] AGE_ONE = AGE_W'(1);
  localparam logic [AGE_W-1:0] SPEC_TIMEOUT = AGE_W'(BRIDGE_TIMEOUT);

  // History: a transaction open since its start edge S, the age of the coming
  // edge (edge - S), whether it is a read, and whether the read was accepted
  logic             open_q;
  logic [AGE_W-1:0] age_q;
  logic             is_read_q;
  logic             accepted_q;
  logic             ended_q;

  logic             request;
  logic             live;
  logic [AGE_W-1:0] age;
  logic             is_read;
  logic             accept;
  logic             complete;
  logic             timeout;

  assign request  = avm_read_o || avm_write_o;
  // A transaction is seen from the first edge after S (read or write high)
  assign live     = open_q || request;
  assign age      = open_q ? age_q : AGE_ONE;
  assign is_read  = open_q ? is_read_q : avm_read_o;
  assign accept   = request && !avm_waitrequest_i;
  assign complete = live && (is_read ? (avm_readdatavalid_i && (accepted_q || accept)) : accept);
  assign timeout  = live && (age == SPEC_TIMEOUT) && !complete;

  always_ff @(posedge clk_i or negedge bus_rst_ni) begin
    if (!bus_rst_ni) begin
      open_q     <= 1'b0;
      age_q      <= '0;
      is_read_q  <= 1'b0;
      accepted_q <= 1'b0;
      ended_q    <= 1'b0;
    end else begin
      ended_q <= complete || timeout;
      if (complete || timeout || !live) begin
        open_q     <= 1'b0;
        accepted_q <= 1'b0;
      end else begin
        open_q     <= 1'b1;
        age_q      <= age + AGE_ONE;
        is_read_q  <= is_read;
        accepted_q <= accepted_q || accept;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions and covers (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  // Read and write are high only in an open transaction of their kind, never
  // past the timeout edge, and low at the edge after its end
  `OXB_ASSERT_IMPL(a_bus_age_max, open_q, age_q <= SPEC_TIMEOUT, clk_i, bus_rst_ni)
  `OXB_ASSERT_IMPL(a_bus_low_after_end, ended_q, !request, clk_i, bus_rst_ni)
  `OXB_ASSERT_IMPL(a_bus_kind_held, open_q && request, avm_read_o == is_read_q, clk_i, bus_rst_ni)

  `OXB_COVER(c_write_done, complete && !is_read, clk_i, bus_rst_ni)
  `OXB_COVER(c_read_done, complete && is_read, clk_i, bus_rst_ni)
  `OXB_COVER(c_wait_state, request && avm_waitrequest_i, clk_i, bus_rst_ni)
  `OXB_COVER(c_read_latency, complete && is_read && accepted_q, clk_i, bus_rst_ni)
  `OXB_COVER(c_timeout_write, timeout && !is_read, clk_i, bus_rst_ni)
  `OXB_COVER(c_timeout_read, timeout && is_read, clk_i, bus_rst_ni)

endmodule
