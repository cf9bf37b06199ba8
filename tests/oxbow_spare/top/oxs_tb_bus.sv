// oxs_tb_bus: Avalon-MM master of the bench. Signals change after the
// falling clock edge; one write or read per call, read data returned from
// the cycle in which readdatavalid is high (latency one).
module oxs_tb_bus #(
    parameter int AW = 6
) (
    input  logic          clk_i,
    output logic [AW-1:0] address_o,
    output logic          read_o,
    output logic          write_o,
    output logic [  31:0] writedata_o,
    output logic [   3:0] byteenable_o,
    input  logic [  31:0] readdata_i,
    input  logic          readdatavalid_i
);
  import oxbow_spare_tb_pkg::*;

  longint last_write_edge = -1;  // rising edge that sampled the last write
  longint last_read_edge = -1;
  int n_reads = 0;
  int n_writes = 0;

  initial begin
    address_o = '0;
    read_o = 1'b0;
    write_o = 1'b0;
    writedata_o = '0;
    byteenable_o = '0;
  end

  task automatic write(input int addr, input logic [31:0] data, input logic [3:0] be = 4'hF);
    @(negedge clk_i);
    address_o = AW'(addr);
    writedata_o = data;
    byteenable_o = be;
    write_o = 1'b1;
    @(negedge clk_i);
    last_write_edge = edge_now;
    n_writes++;
    write_o = 1'b0;
    byteenable_o = '0;
  endtask

  task automatic read(input int addr, output logic [31:0] data);
    @(negedge clk_i);
    address_o = AW'(addr);
    read_o = 1'b1;
    @(negedge clk_i);
    last_read_edge = edge_now;
    read_o = 1'b0;
    n_reads++;
    if (readdatavalid_i !== 1'b1)
      tb_error($sformatf("read of 0x%02h: readdatavalid not high one cycle after the read", addr));
    data = readdata_i;
  endtask
endmodule
