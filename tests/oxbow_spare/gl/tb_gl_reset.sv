// tb_gl_reset: gate-level reset check of the synthesized oxbow_spare netlist in
// Icarus. Every flop and input starts at X; at the reset assertion every
// primary is connected and powered and every spare off and disconnected, the
// outputs stay known after release, a REPLACE command runs to its done edge at
// the edges of the specification's replace table, and a second reset, off any
// edge with the spare serving, returns every control to its reset state at once.
`timescale 1ns / 10ps
module tb_gl_reset #(
    // The configuration the netlist was synthesized for (specification section 2)
    parameter int NUM_CH    = 16,
    parameter int NUM_SPARE = 2
);

  // Icarus cannot read oxbow_spare_pkg: the register map, reset values and
  // cycle table are typed in from the specification (sections 2, 7.5 and 13.3)
  localparam int AW = 6;
  localparam logic [AW-1:0] A_ID = 6'h00;
  localparam logic [AW-1:0] A_PARAM = 6'h01;
  localparam logic [AW-1:0] A_CMD = 6'h09;
  localparam logic [AW-1:0] A_EVENTS = 6'h0B;
  localparam logic [AW-1:0] A_IRQ_EN = 6'h0C;
  localparam logic [AW-1:0] A_STATUS = 6'h0D;
  localparam logic [AW-1:0] A_MAP0 = 6'h10;
  localparam logic [AW-1:0] A_CH_STATE0 = 6'h12;
  localparam logic [AW-1:0] A_DONE_CNT = 6'h14;
  localparam logic [AW-1:0] A_UNMAPPED = 6'h2A;
  localparam logic [31:0] ID_VALUE = 32'h4F53_0101;  // "OS", version 1.1
  localparam int QUEUE_DEPTH = 32;  // smallest power of two >= NUM_CH + NUM_SPARE
  localparam int DONE_LAT_C = 5;
  localparam logic [31:0] PARAM_VALUE = {
    8'(DONE_LAT_C), 8'(QUEUE_DEPTH), 8'(NUM_SPARE), 8'(NUM_CH)
  };
  localparam int WARMUP = 64;  // reset values of the timing registers
  localparam int SETTLE = 32;
  localparam int DEADTIME = 4;
  localparam int HANDOVER_OFS = 128;
  localparam logic [31:0] CMD_REPLACE = 32'd1;
  localparam int CMD_IDX_LSB = 8;
  localparam int EV_DONE_BIT = 0;
  localparam int CH_STATE_SPARED = 4;
  localparam int MAP_SERVED_BIT = 3;

  // Bench timing and stimulus
  localparam time CLK_HALF = 10ns;  // 50 MHz
  localparam time RESET_ASSERT_AT = 5ns;  // inside the first low phase, off any edge
  localparam time ASYNC_SETTLE = 1ns;  // zero-delay cells: outputs settle at once
  localparam int RESET_EDGES = 5;
  localparam int RELEASE_IDLE_EDGES = 10;
  localparam int SYNC_PERIOD = 400;
  localparam int SYNC_HIGH_EDGES = 2;  // the specification's minimum sync pulse
  localparam int JOB_CH = 3;
  localparam int JOB_SPARE = 0;  // the lowest free spare
  localparam int JOB_TIMEOUT_EDGES = 2000;
  localparam int TAIL_EDGES = 3 * SYNC_PERIOD;
  localparam int ERROR_PRINT_MAX = 20;

  logic                             clk_i;
  logic                             rst_ni;
  logic                             sync_i;
  logic [   NUM_CH-1:0]             spare_req_i;
  logic [NUM_SPARE-1:0]             spare_fault_i;
  logic [       AW-1:0]             avs_address_i;
  logic                             avs_read_i;
  logic                             avs_write_i;
  logic [         31:0]             avs_writedata_i;
  logic [          3:0]             avs_byteenable_i;
  logic [         31:0]             avs_readdata_o;
  logic                             avs_readdatavalid_o;
  logic                             avs_waitrequest_o;
  logic                             irq_o;
  logic [   NUM_CH-1:0]             pri_in_iso_o;
  logic [   NUM_CH-1:0]             pri_out_iso_o;
  logic [   NUM_CH-1:0]             pri_pwr_dn_o;
  logic [NUM_SPARE-1:0]             sp_pwr_en_o;
  logic [NUM_SPARE-1:0]             sp_in_en_o;
  logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_o;
  logic [NUM_SPARE-1:0]             sp_out_en_o;
  logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_o;

  oxbow_spare u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sync_i             (sync_i),
      .spare_req_i        (spare_req_i),
      .spare_fault_i      (spare_fault_i),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata_o),
      .avs_readdatavalid_o(avs_readdatavalid_o),
      .avs_waitrequest_o  (avs_waitrequest_o),
      .irq_o              (irq_o),
      .pri_in_iso_o       (pri_in_iso_o),
      .pri_out_iso_o      (pri_out_iso_o),
      .pri_pwr_dn_o       (pri_pwr_dn_o),
      .sp_pwr_en_o        (sp_pwr_en_o),
      .sp_in_en_o         (sp_in_en_o),
      .sp_in_sel_o        (sp_in_sel_o),
      .sp_out_en_o        (sp_out_en_o),
      .sp_out_sel_o       (sp_out_sel_o)
  );

  // Every control output in one vector; the reset state of section 3 is all
  // zeros (primaries not isolated, not powered down; spares off, selects zero),
  // and the bus outputs are 0 as well
  localparam int CONTROL_W = 3 * NUM_CH + 3 * NUM_SPARE + 2 * NUM_SPARE * NUM_CH + 3;
  localparam int RESET_ZERO_W = CONTROL_W + 32;
  wire [CONTROL_W-1:0] control_outputs = {
    pri_in_iso_o,
    pri_out_iso_o,
    pri_pwr_dn_o,
    sp_pwr_en_o,
    sp_in_en_o,
    sp_in_sel_o,
    sp_out_en_o,
    sp_out_sel_o,
    irq_o,
    avs_readdatavalid_o,
    avs_waitrequest_o
  };
  wire [RESET_ZERO_W-1:0] reset_zero_outputs = {control_outputs, avs_readdata_o};

  int errors = 0;
  longint edge_count = 0;
  bit checking_known = 1'b0;  // from the first reset assertion on
  bit in_reset = 1'b0;
  bit sync_run = 1'b0;
  longint sync_edges[$];  // sample edges of the syncs driven
  // Edges of the job's control changes, as the specification's table names them
  longint e_pwr = -1, e_in = -1, e_break = -1, e_make = -1, e_iso_in = -1, e_pwr_dn = -1;

  initial begin
    clk_i = 1'b0;
    forever #CLK_HALF clk_i = ~clk_i;
  end

  task automatic fail(input string what);
    errors++;
    if (errors <= ERROR_PRINT_MAX) $display("ERROR %0t edge %0d: %s", $time, edge_count, what);
  endtask

  task automatic check_reset_values(input string when);
    if (reset_zero_outputs !== '0)
      fail($sformatf("%s: outputs not at their reset values: %b", when, reset_zero_outputs));
  endtask

  // Outputs are flop-driven: sample them between edges, at the falling edge,
  // where edge_count names the rising edge at which they last changed
  always @(posedge clk_i) edge_count++;

  always @(negedge clk_i) begin
    if (checking_known) begin
      if ($isunknown(control_outputs)) fail($sformatf("control output X/Z: %b", control_outputs));
      if (avs_readdatavalid_o === 1'b1 && $isunknown(avs_readdata_o))
        fail("avs_readdata_o X/Z while valid");
      if (avs_readdatavalid_o === 1'b0 && avs_readdata_o !== '0)
        fail("avs_readdata_o not 0 while not valid");
      if (avs_waitrequest_o !== 1'b0) fail("avs_waitrequest_o not 0");
      if (in_reset) check_reset_values("during reset");
    end
  end

  // Sync pulses, driven synchronously: the rising edge after the set is the sample edge
  initial begin
    sync_i = 1'bx;
    #RESET_ASSERT_AT;
    sync_i = 1'b0;
    forever begin
      @(negedge clk_i);
      if (sync_run && (sync_edges.size() == 0 || edge_count + 1 >= sync_edges[$] + SYNC_PERIOD))
      begin
        sync_i = 1'b1;
        sync_edges.push_back(edge_count + 1);
        repeat (SYNC_HIGH_EDGES) @(negedge clk_i);
        sync_i = 1'b0;
      end
    end
  end

  // The job's control edges
  always @(negedge clk_i) begin
    if (!in_reset && checking_known) begin
      if (e_pwr < 0 && sp_pwr_en_o[JOB_SPARE] === 1'b1) e_pwr = edge_count;
      if (e_in < 0 && sp_in_en_o[JOB_SPARE] === 1'b1) e_in = edge_count;
      if (e_break < 0 && pri_out_iso_o[JOB_CH] === 1'b1) e_break = edge_count;
      if (e_make < 0 && sp_out_en_o[JOB_SPARE] === 1'b1) e_make = edge_count;
      if (e_iso_in < 0 && pri_in_iso_o[JOB_CH] === 1'b1) e_iso_in = edge_count;
      if (e_pwr_dn < 0 && pri_pwr_dn_o[JOB_CH] === 1'b1) e_pwr_dn = edge_count;
      // Electrical rule 1: never two drivers on output node JOB_CH
      if (pri_out_iso_o[JOB_CH] === 1'b0 && sp_out_en_o[JOB_SPARE] === 1'b1)
        fail("output node driven by the primary and the spare");
    end
  end

  task automatic wait_edges(input int count);
    repeat (count) @(negedge clk_i);
  endtask

  // One bus access, held for one edge (the block never raises waitrequest)
  task automatic bus_write(input logic [AW-1:0] address, input logic [31:0] data,
                           output longint write_edge);
    avs_address_i = address;
    avs_writedata_i = data;
    avs_byteenable_i = 4'hF;
    avs_write_i = 1'b1;
    write_edge = edge_count + 1;
    @(negedge clk_i);
    avs_write_i = 1'b0;
    avs_writedata_i = '0;
  endtask

  task automatic bus_read_expect(input logic [AW-1:0] address, input logic [31:0] expected,
                                 input string name);
    avs_address_i = address;
    avs_read_i = 1'b1;
    // Accepted at the next rising edge; valid from that edge for one cycle
    @(negedge clk_i);
    avs_read_i = 1'b0;
    if (avs_readdatavalid_o !== 1'b1)
      fail($sformatf("%s: no readdatavalid one edge after the read", name));
    else if (avs_readdata_o !== expected)
      fail($sformatf("%s reads 0x%08h, expected 0x%08h", name, avs_readdata_o, expected));
    @(negedge clk_i);
    if (avs_readdatavalid_o !== 1'b0)
      fail($sformatf("%s: readdatavalid longer than one cycle", name));
  endtask

  task automatic expect_edge(input string what, input longint got, input longint expected);
    if (got != expected) fail($sformatf("%s at edge %0d, expected %0d", what, got, expected));
  endtask

  initial begin
    longint cmd_edge;
    longint dispatch_edge;
    longint switchover_edge;
    logic [31:0] map_value;
    logic [31:0] state_value;
    // Time 0: every input and every flop of the netlist is X
    {rst_ni, spare_req_i, spare_fault_i, avs_address_i, avs_read_i, avs_write_i} = 'x;
    {avs_writedata_i, avs_byteenable_i} = 'x;
    #RESET_ASSERT_AT;
    rst_ni = 1'b0;
    in_reset = 1'b1;
    spare_req_i = '0;
    spare_fault_i = '0;
    avs_address_i = '0;
    avs_read_i = 1'b0;
    avs_write_i = 1'b0;
    avs_writedata_i = '0;
    avs_byteenable_i = '0;
    #ASYNC_SETTLE;
    check_reset_values("at reset assertion, before any clock edge");
    checking_known = 1'b1;
    repeat (RESET_EDGES) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 1'b0;
    wait_edges(RELEASE_IDLE_EDGES);

    // Identification, parameters, an unmapped address; nothing has happened yet
    bus_read_expect(A_ID, ID_VALUE, "ID");
    bus_read_expect(A_PARAM, PARAM_VALUE, "PARAM");
    bus_read_expect(A_UNMAPPED, 32'h0, "unmapped address");
    bus_read_expect(A_EVENTS, 32'h0, "EVENTS after reset");
    bus_read_expect(A_MAP0, 32'h0, "MAP0 after reset");
    bus_write(A_IRQ_EN, 32'h1 << EV_DONE_BIT, cmd_edge);

    // Syncs from here on; a REPLACE of JOB_CH after the first accepted one
    sync_run = 1'b1;
    while (sync_edges.size() == 0 || edge_count < sync_edges[0] + SYNC_PERIOD / 2) @(negedge clk_i);
    bus_write(A_CMD, CMD_REPLACE | (32'(JOB_CH) << CMD_IDX_LSB), cmd_edge);
    while (e_pwr_dn < 0 && edge_count < cmd_edge + JOB_TIMEOUT_EDGES) @(negedge clk_i);
    wait_edges(DONE_LAT_C + 2);

    // Replace table (7.5): written at w, enqueued at r = w + 1, dispatched at
    // d = r + 1; X is the first R + H with X - 1 >= d + W + S + 1
    dispatch_edge   = cmd_edge + 2;
    switchover_edge = -1;
    foreach (sync_edges[k]) begin
      if (switchover_edge < 0 && sync_edges[k] + HANDOVER_OFS - 1 >= dispatch_edge + WARMUP + SETTLE + 1)
        switchover_edge = sync_edges[k] + HANDOVER_OFS;
    end
    expect_edge("sp_pwr_en_o rise", e_pwr, dispatch_edge + 1);
    expect_edge("sp_in_en_o rise", e_in, dispatch_edge + WARMUP + 1);
    expect_edge("pri_out_iso_o rise (break)", e_break, switchover_edge);
    expect_edge("sp_out_en_o rise (make)", e_make, switchover_edge + DEADTIME);
    expect_edge("pri_in_iso_o rise", e_iso_in, switchover_edge + DEADTIME + 1);
    expect_edge("pri_pwr_dn_o rise", e_pwr_dn, switchover_edge + DEADTIME + 2);
    if (sp_in_sel_o[JOB_SPARE] !== NUM_CH'(1) << JOB_CH || sp_out_sel_o[JOB_SPARE] !== NUM_CH'(1) << JOB_CH)
      fail($sformatf(
           "spare %0d selects in %b out %b, expected channel %0d",
           JOB_SPARE,
           sp_in_sel_o[JOB_SPARE],
           sp_out_sel_o[JOB_SPARE],
           JOB_CH
           ));
    if (irq_o !== 1'b1) fail("irq_o not raised by DONE with IRQ_EN.DONE set");
    map_value   = 32'(1 << MAP_SERVED_BIT | JOB_SPARE) << (4 * JOB_CH);
    state_value = 32'(CH_STATE_SPARED) << (4 * JOB_CH);
    bus_read_expect(A_MAP0, map_value, "MAP0 after the replace");
    bus_read_expect(A_CH_STATE0, state_value, "CH_STATE0 after the replace");
    bus_read_expect(A_DONE_CNT, 32'h1, "DONE_CNT after the replace");
    bus_read_expect(A_STATUS, 32'h0, "STATUS after the replace");

    // Second reset, off any edge, with the spare serving: every control back
    // to its reset state at the assertion, the map and the events cleared
    #(CLK_HALF / 2);
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    #ASYNC_SETTLE;
    check_reset_values("at the second reset assertion");
    repeat (RESET_EDGES) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 1'b0;
    wait_edges(RELEASE_IDLE_EDGES);
    if (control_outputs !== '0)
      fail($sformatf("controls after the second reset: %b", control_outputs));
    bus_read_expect(A_ID, ID_VALUE, "ID after the second reset");
    bus_read_expect(A_MAP0, 32'h0, "MAP0 after the second reset");
    bus_read_expect(A_DONE_CNT, 32'h0, "DONE_CNT after the second reset");
    // Syncs keep coming and no job is queued: the controls stay at rest
    wait_edges(TAIL_EDGES);
    if (control_outputs !== '0) fail($sformatf("controls with no job: %b", control_outputs));

    $display("SUMMARY %0d edges, %0d syncs, break at %0d, make at %0d, %0d errors", edge_count,
             sync_edges.size(), e_break, e_make, errors);
    if (errors == 0) $display("TEST PASSED: gl_reset");
    else $display("TEST FAILED: gl_reset (%0d errors)", errors);
    $finish;
  end

endmodule
