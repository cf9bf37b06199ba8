// oxbow_ram_1r1w: one-write, one-read storage wrapper (flop array, below the
// PDK macro threshold). Synchronous write; read data is combinational from
// the read address. No reset: datapath storage.
module oxbow_ram_1r1w #(
    parameter int unsigned WIDTH = 64,
    parameter int unsigned DEPTH = 32,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             wr_en_i,
    input  logic [   AW-1:0] wr_addr_i,
    input  logic [WIDTH-1:0] wr_data_i,
    input  logic [   AW-1:0] rd_addr_i,
    output logic [WIDTH-1:0] rd_data_o
);
endmodule
