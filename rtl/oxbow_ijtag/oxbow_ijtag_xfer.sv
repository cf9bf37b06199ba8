// oxbow_ijtag_xfer: multi-bit toggle request/acknowledge crossing between two
// asynchronous clocks. The word is held stable from launch to load; a send
// while one is in flight is held and launched after the acknowledge.
module oxbow_ijtag_xfer #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned RSP_W = 1,
    parameter logic [WIDTH-1:0] RST_VAL = '0,
    // 0: acknowledge at load; 1: acknowledge at dst_done_i with dst_rsp_i
    parameter bit ACK_ON_DONE = 1'b0
) (
    // source domain
    input  logic             src_clk_i,
    input  logic             src_rst_ni,
    input  logic             src_send_i,
    input  logic [WIDTH-1:0] src_data_i,
    output logic             src_busy_o,
    output logic             src_held_o,
    output logic             src_done_o,
    output logic [RSP_W-1:0] src_rsp_o,
    // destination domain
    input  logic             dst_clk_i,
    input  logic             dst_rst_ni,
    input  logic             dst_ready_i,
    output logic             dst_valid_o,
    output logic [WIDTH-1:0] dst_data_o,
    input  logic             dst_done_i,
    input  logic [RSP_W-1:0] dst_rsp_i
);

  `include "oxbow_assert.svh"

  // Port-list skeleton: the body is not written yet.
  logic unused_inputs;
  assign unused_inputs = ^{src_clk_i, src_rst_ni, src_send_i, src_data_i, dst_clk_i, dst_rst_ni,
                           dst_ready_i, dst_done_i, dst_rsp_i, ACK_ON_DONE};

  assign src_busy_o = 1'b0;
  assign src_held_o = 1'b0;
  assign src_done_o = 1'b0;
  assign src_rsp_o = '0;
  assign dst_valid_o = 1'b0;
  assign dst_data_o = RST_VAL;

endmodule
