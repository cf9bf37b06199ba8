// oxbow_rst_sync: reset synchronizer, asynchronous assert, synchronous release.
module oxbow_rst_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);
endmodule
