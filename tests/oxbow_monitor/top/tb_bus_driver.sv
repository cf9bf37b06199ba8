// tb_bus_driver: Avalon-MM host of the top bench. Directed requests
// (from the test tasks, optionally pinned to an edge) and random traffic are
// driven after the falling edge; read data is collected one edge later.
module tb_bus_driver
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"
  `include "oxbow_assert.svh"

  localparam time CLK_PERIOD = 20ns;
  localparam int RESET_SETTLE_EDGES = 4;  // bus idle after release (two-flop sync + margin)
  // Random FRAME_PERIOD writes of the soak: from 1,000 cycles under
  // FRAME_SPACING (clamped up to it) through the previous frame's tail
  // (FRAME_SPACING .. FRAME_BUSY) to 25,000 at the defaults, a little above
  // FRAME_BUSY when it is longer; never negative where FRAME_SPACING is
  // shorter than 1,000
  localparam int PERIOD_RAND_LO = (int'(FRAME_SPACING) > 1000) ? int'(FRAME_SPACING) - 1000 : 0;
  localparam int PERIOD_RAND_HI = (int'(FRAME_BUSY) + 3240 > 25_000) ? int'(FRAME_BUSY) + 3240 :
      25_000;

  bus_req_t bus_q[$];
  read_pending_t read_pend_q[$];
  int bus_next_id;
  int bus_done_id;
  logic [31:0] bus_done_data;
  bit rand_bus_en;
  int rand_bus_pct;
  int rand_reads;
  int rand_writes;
  // Interrupt edges as the host sees them
  logic irq_prev;
  longint irq_rise_edge;
  longint irq_fall_edge;

  // Sanitized random write for the soak: keeps the engine enabled, HOLD off
  // and the frame period short, as the test intends.
  function automatic void random_write(ref bus_req_t req);
    req.byteenable = 4'(rnd32());
    case (req.address)
      A_CTRL: begin
        req.data[0] = 1'b1;
        req.data[1] = 1'b0;
      end
      A_FRAME_PERIOD: begin
        req.data = rnd_range(PERIOD_RAND_LO, PERIOD_RAND_HI);
        req.byteenable = (rnd32() & 1) ? 4'hF : 4'h1;
      end
      default: ;
    endcase
  endfunction

  // Bus inputs for the next edge
  function automatic void drive_bus();
    bus_req_t req;
    bit have;
    dif.avs_read_i = 1'b0;
    dif.avs_write_i = 1'b0;
    dif.avs_address_i = 6'(rnd32());
    dif.avs_writedata_i = rnd32();
    dif.avs_byteenable_i = 4'(rnd32());
    have = 1'b0;
    if (bus_q.size() > 0) begin
      if (bus_q[0].at_edge == 0 || bus_q[0].at_edge == cycle + 1) begin
        req  = bus_q.pop_front();
        have = 1'b1;
      end else if (bus_q[0].at_edge <= cycle) begin
        tb_error($sformatf("bus request for edge_no %0d missed", bus_q[0].at_edge));
        void'(bus_q.pop_front());
      end
    end else if (rand_bus_en && cycle + 1 >= release_edge + RESET_SETTLE_EDGES && dif.rst_ni &&
                 int'(rnd32() % 100) < rand_bus_pct) begin
      req.is_write = rnd32() & 1;
      req.address = 6'(rnd32());
      req.data = rnd32();
      req.byteenable = 4'hF;
      req.id = 0;
      if (req.is_write) random_write(req);
      have = 1'b1;
      if (req.is_write) rand_writes++;
      else rand_reads++;
    end
    if (have) begin
      dif.avs_address_i = req.address;
      dif.avs_writedata_i = req.data;
      dif.avs_byteenable_i = req.byteenable;
      if (req.is_write) begin
        dif.avs_write_i = 1'b1;
        if (req.id != 0) bus_done_id = req.id;
      end else begin
        read_pending_t pend;
        dif.avs_read_i = 1'b1;
        pend.edge_no = cycle + 1;
        pend.id = req.id;
        read_pend_q.push_back(pend);
      end
    end
  endfunction

  // Read data of a read sampled at edge e is on the bus after edge e
  function automatic void collect_reads();
    while (read_pend_q.size() > 0 && read_pend_q[0].edge_no <= cycle) begin
      read_pending_t pend;
      pend = read_pend_q.pop_front();
      if (pend.edge_no == cycle) begin
        if (!dif.avs_readdatavalid_o) tb_error("avs_readdatavalid_o low one cycle after a read");
        if (pend.id != 0) begin
          bus_done_data = dif.avs_readdata_o;
          bus_done_id   = pend.id;
        end
      end
    end
  endfunction

  function automatic void watch_irq();
    if (dif.irq_o && !irq_prev) irq_rise_edge = cycle;
    if (!dif.irq_o && irq_prev) irq_fall_edge = cycle;
    irq_prev = dif.irq_o;
  endfunction

  // Reset asserted: the host abandons what it had queued
  function automatic void flush();
    dif.avs_read_i  = 1'b0;
    dif.avs_write_i = 1'b0;
    bus_q.delete();
    read_pend_q.delete();
  endfunction

  // ------------------------------------------- host tasks (test process) --
  // The test process runs 5 ns after a rising edge and polls with delays only
  task automatic csr_write_at(logic [CSR_AW-1:0] address, logic [31:0] data, logic [3:0] byteenable,
                              longint at_edge);
    bus_req_t req;
    int id;
    bus_next_id++;
    id = bus_next_id;
    req.is_write = 1'b1;
    req.address = address;
    req.data = data;
    req.byteenable = byteenable;
    req.at_edge = at_edge;
    req.id = id;
    bus_q.push_back(req);
    // Returns 5 ns after the edge that sampled the write
    do #(CLK_PERIOD); while (bus_done_id != id);
  endtask

  task automatic csr_write(logic [CSR_AW-1:0] address, logic [31:0] data,
                           logic [3:0] byteenable = 4'hF);
    csr_write_at(address, data, byteenable, 0);
  endtask

  task automatic csr_read_at(logic [CSR_AW-1:0] address, output logic [31:0] data,
                             input longint at_edge);
    bus_req_t req;
    int id;
    bus_next_id++;
    id = bus_next_id;
    req.is_write = 1'b0;
    req.address = address;
    req.data = '0;
    req.byteenable = 4'hF;
    req.at_edge = at_edge;
    req.id = id;
    bus_q.push_back(req);
    // Returns 5 ns after the edge that follows the read edge
    do #(CLK_PERIOD); while (bus_done_id != id);
    data = bus_done_data;
  endtask

  task automatic csr_read(logic [CSR_AW-1:0] address, output logic [31:0] data);
    csr_read_at(address, data, 0);
  endtask

  task automatic expect_read(logic [CSR_AW-1:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    csr_read(address, data);
    if (data !== expected)
      tb_error($sformatf(
               "%s: read 0x%02h gives 0x%08h, expected 0x%08h", what, address, data, expected));
  endtask

  // ------------------------------------------- Avalon-MM protocol checks --
  // (no 'or', 'within' or goto repetition: see the tool notes)
  `OXB_ASSERT_NEXT(a_rdv_after_read, dif.avs_read_i, dif.avs_readdatavalid_o, dif.clk_i,
                   dif.checks_on)
  `OXB_ASSERT_IMPL(a_rdv_only_after_read, dif.avs_readdatavalid_o, $past(dif.avs_read_i),
                   dif.clk_i, dif.checks_on)
  `OXB_ASSERT_IMPL(a_rdata_zero_idle, !dif.avs_readdatavalid_o, dif.avs_readdata_o == 0, dif.clk_i,
                   dif.checks_on)
  `OXB_ASSERT(a_no_waitrequest, !dif.avs_waitrequest_o, dif.clk_i, dif.checks_on)
  `OXB_ASSERT(a_bus_one_command, !(dif.avs_read_i && dif.avs_write_i), dif.clk_i, dif.checks_on)

  initial begin
    irq_prev = 1'b0;
    irq_rise_edge = -1;
    irq_fall_edge = -1;
    dif.avs_read_i = 1'b0;
    dif.avs_write_i = 1'b0;
    dif.avs_address_i = '0;
    dif.avs_writedata_i = '0;
    dif.avs_byteenable_i = '0;
  end

endmodule
