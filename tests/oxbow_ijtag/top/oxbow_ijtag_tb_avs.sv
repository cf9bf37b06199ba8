// oxbow_ijtag_tb_avs: Avalon-MM slave model for the bridge tests: a word
// memory with programmable waitrequest and readdatavalid latency (fixed or
// random), a stuck-waitrequest and a no-readdatavalid mode, protocol checks
// and a log of every transaction's edges.
module oxbow_ijtag_tb_avs #(
    parameter int unsigned AW = 6
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic [AW-1:0] address_i,
    input  logic          read_i,
    input  logic          write_i,
    input  logic [  31:0] writedata_i,
    input  logic [   3:0] byteenable_i,
    output logic          waitrequest_o,
    output logic [  31:0] readdata_o,
    output logic          readdatavalid_o
);

  // Behaviour, set by the tests
  int wait_min = 0;  // waitrequest-high edges per transaction
  int wait_max = 0;
  int lat_min = 1;  // edges from accept to readdatavalid (>= 1)
  int lat_max = 1;
  bit stuck_wait = 0;  // waitrequest never falls
  bit no_rdv = 0;  // reads are accepted, readdatavalid never comes

  // Memory and log
  logic [31:0] mem[int];
  int n_accept = 0;
  int n_complete = 0;
  int n_write = 0;
  int n_read = 0;
  int errors = 0;
  longint edge_n = 0;
  longint last_start_edge = 0;  // edge S: the request rose
  longint last_accept_edge = 0;  // edge A
  longint last_done_edge = 0;  // edge C
  realtime last_done_time = 0;
  realtime last_start_time = 0;
  int last_wait = 0;  // W of the last transaction
  int last_lat = 0;  // R of the last transaction
  bit last_was_read = 0;
  logic [AW-1:0] last_addr;
  logic [31:0] last_wdata;
  logic [3:0] last_be;
  logic [31:0] last_read_data = 0;  // data of the last readdatavalid since rst_ni

  int wait_cnt;
  int rdv_cnt;
  logic [31:0] rdv_data;
  bit rd_outstanding;
  bit req_q;
  bit wr_seen_q;
  logic [AW-1:0] addr_q;
  logic [31:0] wdata_q;
  logic [3:0] be_q;
  bit read_q, write_q;

  function automatic int draw(int lo, int hi);
    if (hi <= lo) return lo;
    return lo + int'($urandom_range(hi - lo));
  endfunction

  function automatic logic [31:0] peek(int addr);
    return mem.exists(addr) ? mem[addr] : 32'h0;
  endfunction

  // Re-draw the waitrequest level of the idle bus after a mode change
  bit rearm_req = 0;
  task automatic rearm();
    rearm_req = 1;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      readdatavalid_o <= 1'b0;
      readdata_o <= '0;
      rd_outstanding = 0;
      rdv_cnt = 0;
      req_q = 0;
      last_read_data = 0;
      wait_cnt = draw(wait_min, wait_max);
      waitrequest_o <= stuck_wait || (wait_cnt > 0);
    end else begin
      edge_n++;
      readdatavalid_o <= 1'b0;
      readdata_o <= '0;
      // Protocol: never read and write together; request held while waiting
      if (read_i && write_i) begin
        $display("ERROR: avs %0t: read and write together", $realtime);
        errors++;
      end
      // (a stuck slave is left by the master's timeout, as the bridge specifies)
      if (req_q && wr_seen_q && !(read_i || write_i) && !stuck_wait) begin
        $display("ERROR: avs %0t: request dropped while waitrequest was high", $realtime);
        errors++;
      end
      if (req_q && wr_seen_q && (read_i || write_i) &&
          (address_i != addr_q || read_i != read_q || write_i != write_q ||
           (write_i && (writedata_i != wdata_q || byteenable_i != be_q)))) begin
        $display("ERROR: avs %0t: request changed while waitrequest was high", $realtime);
        errors++;
      end
      if ((read_i || write_i) && !req_q) begin
        last_start_edge = edge_n - 1;
        last_start_time = $realtime;
      end
      if ((read_i || write_i) && rd_outstanding) begin
        $display("ERROR: avs %0t: new request while a read response is outstanding", $realtime);
        errors++;
      end
      if ((read_i || write_i) && !waitrequest_o) begin
        // accept edge A
        n_accept++;
        last_accept_edge = edge_n;
        last_was_read = read_i;
        last_addr = address_i;
        last_wdata = writedata_i;
        last_be = byteenable_i;
        last_wait = int'(edge_n - last_start_edge) - 1;
        if (write_i) begin
          logic [31:0] word;
          word = peek(int'(address_i));
          for (int lane = 0; lane < 4; lane++)
          if (byteenable_i[lane]) word[lane*8+:8] = writedata_i[lane*8+:8];
          mem[int'(address_i)] = word;
          n_write++;
          n_complete++;
          last_done_edge = edge_n;
          last_done_time = $realtime;
          last_lat = 0;
        end else begin
          n_read++;
          if (!no_rdv) begin
            rd_outstanding = 1;
            rdv_cnt = draw(lat_min < 1 ? 1 : lat_min, lat_max < 1 ? 1 : lat_max);
            rdv_data = peek(int'(address_i));
            last_lat = rdv_cnt;
          end
        end
        wait_cnt = draw(wait_min, wait_max);
        waitrequest_o <= stuck_wait || (wait_cnt > 0);
      end else if ((read_i || write_i) && waitrequest_o) begin
        if (!stuck_wait && wait_cnt > 0) begin
          wait_cnt--;
          if (wait_cnt == 0) waitrequest_o <= 1'b0;
        end
      end else begin
        if (rearm_req) begin
          wait_cnt  = draw(wait_min, wait_max);
          rearm_req = 0;
        end
        waitrequest_o <= stuck_wait || (wait_cnt > 0);
      end
      if (rd_outstanding) begin
        rdv_cnt--;
        if (rdv_cnt == 0) begin
          // high during the cycle that ends at edge A + R
          readdatavalid_o <= 1'b1;
          readdata_o <= rdv_data;
          last_read_data = rdv_data;
          rd_outstanding = 0;
        end
      end
      if (readdatavalid_o) begin
        n_complete++;
        last_done_edge = edge_n;
        last_done_time = $realtime;
      end
      req_q = read_i || write_i;
      wr_seen_q = waitrequest_o;  // the level the master saw at this edge
      addr_q = address_i;
      read_q = read_i;
      write_q = write_i;
      wdata_q = writedata_i;
      be_q = byteenable_i;
    end
  end

endmodule
