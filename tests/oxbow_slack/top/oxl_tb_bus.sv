// oxl_tb_bus: Avalon-MM master of the bench. Signals change after the
// falling clock edge; a command is held while waitrequest is high and is
// accepted at the first rising edge that sees waitrequest low; read data is
// taken from the cycle in which readdatavalid is high, one edge after the
// acceptance. A monitor counts every accepted read against readdatavalid.
module oxl_tb_bus #(
    parameter int AW = 8
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    output logic [AW-1:0] address_o,
    output logic          read_o,
    output logic          write_o,
    output logic [  31:0] writedata_o,
    output logic [   3:0] byteenable_o,
    input  logic [  31:0] readdata_i,
    input  logic          readdatavalid_i,
    input  logic          waitrequest_i
);
  import oxbow_slack_tb_pkg::*;

  longint last_write_edge = -1;  // rising edge that accepted the last write
  longint last_read_edge = -1;
  realtime last_write_time = 0;  // time of the edge that accepted the last write
  int last_wait = 0;  // waitrequest edges of the last command
  int worst_wait = 0;
  int n_reads = 0;
  int n_writes = 0;
  int n_waits = 0;  // commands that saw waitrequest at least once
  int wait_limit = 5000;
  semaphore lock;

  initial begin
    address_o = '0;
    read_o = 1'b0;
    write_o = 1'b0;
    writedata_o = '0;
    byteenable_o = '0;
    lock = new(1);
  end

  // Hold the command until an edge accepts it; returns that edge
  realtime accept_time = 0;
  task automatic wait_accept(output longint accept_edge);
    int waited = 0;
    forever begin
      #(1ps);
      if (waitrequest_i !== 1'b1) begin
        @(posedge clk_i);
        accept_edge = edge_now;
        accept_time = $realtime;
        break;
      end
      @(negedge clk_i);
      waited++;
      if (waited > wait_limit) begin
        tb_error($sformatf("address 0x%02h: waitrequest high for %0d cycles", address_o, waited));
        accept_edge = edge_now;
        break;
      end
    end
    last_wait = waited;
    if (waited > worst_wait) worst_wait = waited;
    if (waited > 0) n_waits++;
  endtask

  task automatic write(input int addr, input logic [31:0] data, input logic [3:0] be = 4'hF);
    lock.get(1);
    @(negedge clk_i);
    write_now(addr, data, be);
    lock.put(1);
  endtask

  // A write driven at once by a caller that holds the lock, just after a
  // falling edge: a register write is then accepted at the next rising edge.
  // Returns after the falling edge that follows the acceptance.
  task automatic write_now(input int addr, input logic [31:0] data, input logic [3:0] be = 4'hF);
    longint acc;
    address_o = AW'(addr);
    writedata_o = data;
    byteenable_o = be;
    write_o = 1'b1;
    wait_accept(acc);
    @(negedge clk_i);
    last_write_edge = acc;
    last_write_time = accept_time;
    n_writes++;
    write_o = 1'b0;
    byteenable_o = '0;
  endtask

  task automatic read(input int addr, output logic [31:0] data);
    lock.get(1);
    @(negedge clk_i);
    read_now(addr, data);
    lock.put(1);
  endtask

  // A read driven at once by a caller that holds the lock, just after a
  // falling edge (as write_now)
  task automatic read_now(input int addr, output logic [31:0] data);
    longint acc;
    address_o = AW'(addr);
    read_o = 1'b1;
    wait_accept(acc);
    @(negedge clk_i);
    last_read_edge = acc;
    read_o = 1'b0;
    n_reads++;
    if (readdatavalid_i !== 1'b1)
      tb_error($sformatf(
               "read of 0x%02h: readdatavalid not high one cycle after the acceptance", addr));
    data = readdata_i;
  endtask

  // Every accepted read gives exactly one readdatavalid, the edge after
  int pending_rdv = 0;
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) pending_rdv = 0;
    else begin
      if (readdatavalid_i === 1'b1 && pending_rdv == 0) tb_error("readdatavalid without a read");
      pending_rdv = (read_o === 1'b1 && waitrequest_i !== 1'b1) ? 1 : 0;
    end
  end
endmodule
