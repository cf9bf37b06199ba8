// oxbow_sync_cell: two-flop synchronizer for one asynchronous level.
// The only place an asynchronous input meets a clk_i flop; resets low.
module oxbow_sync_cell (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic d_i,
    output logic q_o
);
endmodule
