// oxbow_ijtag_tap_chk: oxbow_ijtag_tap against the IEEE 1149.1 controller of
// the specification (section 5) from the unit's ports: a reference state
// machine (table of 5.1) and instruction register (5.2) give the client-port
// enables and the select; covers record every state with each TMS value and
// every kind of instruction loaded at Update-IR.
module oxbow_ijtag_tap_chk
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned IR_W = 4
) (
    input logic tck_i,
    input logic rst_ni,
    input logic tms_i,
    input logic tdi_i,
    input logic tdo_o,
    input logic tdo_en_o,
    input logic net_so_i,
    input logic select_o,
    input logic capture_en_o,
    input logic shift_en_o,
    input logic update_en_o,
    input logic scan_reset_o
);

  `include "oxbow_assert.svh"

  localparam logic [IR_W-1:0] SPEC_IR_IDCODE = IR_W'(1);
  localparam logic [IR_W-1:0] SPEC_IR_IJTAG = IR_W'(2);
  localparam logic [IR_W-1:0] SPEC_IR_BYPASS = '1;
  localparam logic [IR_W-1:0] SPEC_IR_CAPTURE = IR_W'(1);

  // ---------------------------------------------------------------------------
  // Reference controller: state after each edge, from TMS (table of 5.1)
  // ---------------------------------------------------------------------------
  tap_state_e            state_q;
  tap_state_e            state_next;
  logic       [IR_W-1:0] ir_shift_q;
  logic       [IR_W-1:0] ir_q;

  always_comb begin
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: state_next = tms_i ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_next = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   state_next = tms_i ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_next = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_next = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_next = tms_i ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_next = tms_i ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_next = tms_i ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_next = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   state_next = tms_i ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_next = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_next = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_next = tms_i ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_next = tms_i ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_next = tms_i ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_next = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              state_next = TAP_TEST_LOGIC_RESET;
    endcase
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= TAP_TEST_LOGIC_RESET;
      ir_shift_q <= '0;
      ir_q       <= SPEC_IR_IDCODE;
    end else begin
      state_q <= state_next;
      if (state_q == TAP_CAPTURE_IR) begin
        ir_shift_q <= SPEC_IR_CAPTURE;
      end else if (state_q == TAP_SHIFT_IR) begin
        ir_shift_q <= {tdi_i, ir_shift_q[IR_W-1:1]};
      end
      if (state_q == TAP_UPDATE_IR) begin
        ir_q <= ir_shift_q;
      end else if (state_q == TAP_TEST_LOGIC_RESET) begin
        ir_q <= SPEC_IR_IDCODE;
      end
    end
  end

  logic [3:0] enables;
  logic [3:0] enables_ref;
  logic       at_update_ir;
  assign enables = {capture_en_o, shift_en_o, update_en_o, scan_reset_o};
  assign enables_ref = {
    state_q == TAP_CAPTURE_DR,
    state_q == TAP_SHIFT_DR,
    state_q == TAP_UPDATE_DR,
    state_q == TAP_TEST_LOGIC_RESET
  };
  assign at_update_ir = (state_q == TAP_UPDATE_IR);

  logic unused_ports;
  assign unused_ports = ^{tdo_o, tdo_en_o, net_so_i};

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions and covers (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  `OXB_ASSERT(a_enables_ref, enables == enables_ref, tck_i, rst_ni)
  `OXB_ASSERT(a_select_ref, select_o == (ir_q == SPEC_IR_IJTAG), tck_i, rst_ni)

  // Every state with each TMS value (test plan: tap_fsm). Not under
  // SYNTHESIS: a covergroup is simulation-only.
`ifndef SYNTHESIS
  // The covergroup's own members (option, the sample counter) are unused
  /* verilator lint_off UNUSEDSIGNAL */
  covergroup cg_tap @(posedge tck_i iff rst_ni);
    cp_state: coverpoint state_q {bins st[] = {[0 : 15]};}
    cp_tms: coverpoint tms_i {bins low = {1'b0}; bins high = {1'b1};}
    x_state_tms: cross cp_state, cp_tms;
  endgroup

  cg_tap u_cg_tap = new();
  /* verilator lint_on UNUSEDSIGNAL */
`endif

  `OXB_COVER(c_ir_idcode, at_update_ir && (ir_shift_q == SPEC_IR_IDCODE), tck_i, rst_ni)
  `OXB_COVER(c_ir_ijtag_access, at_update_ir && (ir_shift_q == SPEC_IR_IJTAG), tck_i, rst_ni)
  `OXB_COVER(c_ir_bypass, at_update_ir && (ir_shift_q == SPEC_IR_BYPASS), tck_i, rst_ni)
  `OXB_COVER(
      c_ir_unassigned,
      at_update_ir && (ir_shift_q != SPEC_IR_IDCODE) && (ir_shift_q != SPEC_IR_IJTAG) && (ir_shift_q != SPEC_IR_BYPASS),
      tck_i, rst_ni)

endmodule
