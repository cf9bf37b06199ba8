// tb_gl_reset: gate-level reset check of the synthesized oxbow_monitor netlist
// in Icarus. Every flop starts at X; the outputs must reach their reset values
// at the reset assertion and stay known after release, through one sync frame
// start, two slots and a second reset in the middle of a search.
`timescale 1ns / 10ps
module tb_gl_reset #(
    // The configuration the netlist was synthesized for (specification
    // section 2; the defaults are the specification's)
    parameter int NUM_CH      = 16,
    parameter int DAC_BITS    = 10,
    parameter int SETTLE_CYC  = 16,
    parameter int SM_SETTINGS = 4,
    parameter int TDC_TAPS    = 8,
    parameter int SYNC_OFS    = 256
);

  // Icarus cannot read oxbow_monitor_pkg: the fixed constants are typed in
  // from the specification (sections 2, 8 and 9.3) and the derived ones are
  // computed here with the specification's formulas
  localparam int CONNECT_CYC = 32;
  localparam int REPORT_CYC = 32;
  localparam int PUSH_DLY_AFTER = 5;  // C_PUSH_DLY = C_DISCONNECT + 5
  localparam int STEPS = SM_SETTINGS * 2 * DAC_BITS;
  localparam int C_DISCONNECT = CONNECT_CYC + STEPS * SETTLE_CYC;
  localparam int SLOT_CYC = C_DISCONNECT + REPORT_CYC;
  localparam int C_PUSH_DLY = C_DISCONNECT + PUSH_DLY_AFTER;
  localparam int TRIM_W = DAC_BITS + 1;
  localparam int CSR_AW = 6;
  localparam int REC_W = 64;
  localparam logic [CSR_AW-1:0] A_ID = 6'h00;
  localparam logic [31:0] ID_VALUE = 32'h4F58_0101;
  localparam int KIND_OFFSET = 0;
  localparam int KIND_DELAY = 1;
  localparam logic [NUM_CH-1:0] SW_CHANNEL_1 = 1 << 1;  // sw_o in slot 1, channel 1 enabled

  // Bench timing
  localparam time CLK_HALF = 10ns;  // 50 MHz
  localparam time RESET_ASSERT_AT = 5ns;  // inside the first low phase, off any edge
  localparam time ASYNC_SETTLE = 1ns;  // zero-delay cells: outputs settle at once
  localparam int RESET_EDGES = 5;  // rising edges with rst_ni low
  localparam int RELEASE_IDLE_EDGES = 10;
  localparam int SYNC_HIGH_EDGES = 2;  // the specification's minimum sync pulse
  localparam int RECORD_MARGIN_EDGES = 16;  // from the delay push to its beat on the bus
  localparam int MID_SEARCH_C = (CONNECT_CYC + C_DISCONNECT) / 2;  // slot cycle of the second reset
  localparam int SECOND_RESET_EDGES = 3;
  localparam int TAIL_EDGES = 200;
  localparam int ERROR_PRINT_MAX = 20;

  logic                              clk_i;
  logic                              rst_ni;
  logic                              sync_i;
  logic [  CSR_AW-1:0]               avs_address_i;
  logic                              avs_read_i;
  logic                              avs_write_i;
  logic [        31:0]               avs_writedata_i;
  logic [         3:0]               avs_byteenable_i;
  logic [        31:0]               avs_readdata_o;
  logic                              avs_readdatavalid_o;
  logic                              avs_waitrequest_o;
  logic [   REC_W-1:0]               aso_data_o;
  logic                              aso_valid_o;
  logic                              aso_ready_i;
  logic [  NUM_CH-1:0]               sw_o;
  logic [DAC_BITS-1:0]               dac_beta_o;
  logic                              dac_sign_o;
  logic [         2:0]               sm_o;
  logic                              comp_i;
  logic [  NUM_CH-1:0]               dm_en_o;
  logic [  NUM_CH-1:0]               dm_finish_i;
  logic [  NUM_CH-1:0][TDC_TAPS-1:0] dm_code_i;
  logic [  NUM_CH-1:0][  TRIM_W-1:0] trim_o;
  logic [  NUM_CH-1:0]               spare_req_o;
  logic                              slot_strobe_o;
  logic                              irq_o;

  oxbow_monitor u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sync_i             (sync_i),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata_o),
      .avs_readdatavalid_o(avs_readdatavalid_o),
      .avs_waitrequest_o  (avs_waitrequest_o),
      .aso_data_o         (aso_data_o),
      .aso_valid_o        (aso_valid_o),
      .aso_ready_i        (aso_ready_i),
      .sw_o               (sw_o),
      .dac_beta_o         (dac_beta_o),
      .dac_sign_o         (dac_sign_o),
      .sm_o               (sm_o),
      .comp_i             (comp_i),
      .dm_en_o            (dm_en_o),
      .dm_finish_i        (dm_finish_i),
      .dm_code_i          (dm_code_i),
      .trim_o             (trim_o),
      .spare_req_o        (spare_req_o),
      .slot_strobe_o      (slot_strobe_o),
      .irq_o              (irq_o)
  );

  // Every control output in one vector, for the X/Z check, and with the data
  // outputs the vector that the reset section of the specification gives as 0
  localparam int CONTROL_W = 3 * NUM_CH + DAC_BITS + 1 + 3 + NUM_CH * TRIM_W + 5;
  localparam int RESET_ZERO_W = CONTROL_W + REC_W + 32;
  wire [CONTROL_W-1:0] control_outputs = {
    sw_o,
    dm_en_o,
    dac_beta_o,
    dac_sign_o,
    sm_o,
    trim_o,
    spare_req_o,
    slot_strobe_o,
    aso_valid_o,
    avs_readdatavalid_o,
    avs_waitrequest_o,
    irq_o
  };
  wire [RESET_ZERO_W-1:0] reset_zero_outputs = {control_outputs, aso_data_o, avs_readdata_o};

  int errors = 0;
  longint edge_count = 0;
  bit checking_known = 1'b0;  // from the first reset assertion on
  bit in_reset = 1'b0;
  longint sync_edge = -1;
  longint strobe_edges[$];
  logic [REC_W-1:0] records[$];
  bit id_read_seen = 1'b0;
  logic [NUM_CH-1:0] sw_before_second_reset;
  logic [15:0] comp_lfsr = 16'hACE1;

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
      fail($sformatf("%s: outputs not all 0: %b", when, reset_zero_outputs));
  endtask

  // Outputs are flop-driven: sample them between edges, at the falling edge.
  always @(posedge clk_i) edge_count++;

  always @(negedge clk_i) begin
    if (checking_known) begin
      if ($isunknown(control_outputs)) fail($sformatf("control output X/Z: %b", control_outputs));
      if (aso_valid_o === 1'b1 && $isunknown(aso_data_o)) fail("aso_data_o X/Z while valid");
      if (avs_readdatavalid_o === 1'b1 && $isunknown(avs_readdata_o))
        fail("avs_readdata_o X/Z while valid");
      if (in_reset) check_reset_values("during reset");
      if (!in_reset && avs_waitrequest_o !== 1'b0) fail("avs_waitrequest_o not 0");
    end
    // Slot k's connect edge closes channel k's switches and enables its delay
    // monitor (every channel is enabled at reset)
    if (!in_reset && slot_strobe_o === 1'b1) begin
      if (sw_o !== NUM_CH'(1) << strobe_edges.size())
        fail($sformatf("sw_o %b at slot %0d's connect", sw_o, strobe_edges.size()));
      if (dm_en_o !== NUM_CH'(1) << strobe_edges.size())
        fail($sformatf("dm_en_o %b at slot %0d's connect", dm_en_o, strobe_edges.size()));
      strobe_edges.push_back(edge_count);
    end
    // aso_ready_i is held high, so every valid beat is accepted at the next edge
    if (!in_reset && aso_valid_o === 1'b1) begin
      records.push_back(aso_data_o);
    end
    if (!in_reset && avs_readdatavalid_o === 1'b1) begin
      id_read_seen = 1'b1;
      if (avs_readdata_o !== ID_VALUE)
        fail($sformatf("ID reads 0x%08h, expected 0x%08h", avs_readdata_o, ID_VALUE));
    end
  end

  // Comparator activity so the search walks real codes: a 16-bit LFSR
  always @(negedge clk_i) begin
    if (!in_reset && checking_known) begin
      comp_lfsr <= {comp_lfsr[14:0], comp_lfsr[15] ^ comp_lfsr[13] ^ comp_lfsr[12] ^ comp_lfsr[10]};
      comp_i <= comp_lfsr[0];
    end
  end

  task automatic wait_edges(input int count);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic check_record(input int index, input int kind);
    logic [REC_W-1:0] rec;
    if (index >= records.size()) begin
      fail($sformatf("record %0d missing", index));
      return;
    end
    rec = records[index];
    if (rec[63:48] !== 16'd1)
      fail($sformatf("record %0d frame %0d, expected 1", index, rec[63:48]));
    if (rec[47:44] !== 4'd0)
      fail($sformatf("record %0d channel %0d, expected 0", index, rec[47:44]));
    if (rec[43] !== kind[0])
      fail($sformatf("record %0d kind %b, expected %0d", index, rec[43], kind));
  endtask

  initial begin
    // Slot 1's switches are checked: the bench needs two channels
    if (NUM_CH < 2) $fatal(1, "tb_gl_reset needs NUM_CH >= 2");
    // Time 0: every input and every flop of the netlist is X.
    {rst_ni, sync_i, avs_address_i, avs_read_i, avs_write_i, avs_writedata_i} = 'x;
    {avs_byteenable_i, aso_ready_i, comp_i, dm_finish_i, dm_code_i} = 'x;
    #RESET_ASSERT_AT;
    rst_ni = 1'b0;
    in_reset = 1'b1;
    sync_i = 1'b0;
    avs_address_i = '0;
    avs_read_i = 1'b0;
    avs_write_i = 1'b0;
    avs_writedata_i = '0;
    avs_byteenable_i = '0;
    aso_ready_i = 1'b1;
    comp_i = 1'b0;
    dm_finish_i = '0;
    dm_code_i = '0;
    #ASYNC_SETTLE;
    check_reset_values("at reset assertion, before any clock edge");
    checking_known = 1'b1;
    repeat (RESET_EDGES) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 1'b0;
    wait_edges(RELEASE_IDLE_EDGES);

    // One read of the ID register: latency one, value from the register map
    avs_address_i = A_ID;
    avs_read_i = 1'b1;
    @(negedge clk_i);
    avs_read_i = 1'b0;
    wait_edges(2);
    if (!id_read_seen) fail("no readdatavalid after the ID read");

    // A sync pulse, driven synchronously: the next rising edge samples it, t = 0
    sync_i = 1'b1;
    sync_edge = edge_count + 1;
    wait_edges(SYNC_HIGH_EDGES);
    sync_i = 1'b0;

    // Slot 0 runs to its records; slot 1 runs into its search
    while (edge_count < sync_edge + SYNC_OFS + C_PUSH_DLY + RECORD_MARGIN_EDGES) @(negedge clk_i);
    check_record(0, KIND_OFFSET);
    check_record(1, KIND_DELAY);
    if (records.size() != 2) fail($sformatf("%0d records in slot 0, expected 2", records.size()));
    while (edge_count < sync_edge + SYNC_OFS + SLOT_CYC + MID_SEARCH_C) @(negedge clk_i);

    // Second reset, off any edge, in the middle of slot 1's search
    sw_before_second_reset = sw_o;
    if (sw_before_second_reset !== SW_CHANNEL_1) fail($sformatf("sw_o %b in slot 1", sw_o));
    #(CLK_HALF / 2);
    rst_ni   = 1'b0;
    in_reset = 1'b1;
    #ASYNC_SETTLE;
    check_reset_values("at the second reset assertion");
    repeat (SECOND_RESET_EDGES) @(posedge clk_i);
    @(negedge clk_i);
    rst_ni   = 1'b1;
    in_reset = 1'b0;
    wait_edges(TAIL_EDGES);

    // Slot strobes: the first at edge SYNC_OFS, the next one slot later
    if (strobe_edges.size() != 2) begin
      fail($sformatf("%0d slot strobes, expected 2", strobe_edges.size()));
    end else begin
      if (strobe_edges[0] != sync_edge + SYNC_OFS)
        fail($sformatf(
             "slot 0 strobe at t = %0d, expected %0d", strobe_edges[0] - sync_edge, SYNC_OFS));
      if (strobe_edges[1] - strobe_edges[0] != SLOT_CYC)
        fail($sformatf(
             "strobes %0d edges apart, expected %0d", strobe_edges[1] - strobe_edges[0], SLOT_CYC));
    end

    $display("SUMMARY %0d edges, %0d slot strobes, %0d records, %0d errors", edge_count,
             strobe_edges.size(), records.size(), errors);
    if (errors == 0) $display("TEST PASSED: gl_reset");
    else $display("TEST FAILED: gl_reset (%0d errors)", errors);
    $finish;
  end

endmodule
