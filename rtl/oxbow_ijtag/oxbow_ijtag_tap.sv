// oxbow_ijtag_tap: IEEE 1149.1 TAP controller with BYPASS, IDCODE and
// IJTAG_ACCESS; drives the network's IEEE 1687 client scan port. TDO and its
// enable change on the falling edge of tck_i.
module oxbow_ijtag_tap
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned IR_W = 4,
    parameter logic [IDCODE_W-1:0] IDCODE = IDCODE_DEFAULT
) (
    input  logic tck_i,
    input  logic rst_ni,        // trst_ni, synchronized release
    input  logic tms_i,
    input  logic tdi_i,
    output logic tdo_o,
    output logic tdo_en_o,
    // IEEE 1687 client scan port of the network (scan in is tdi_i)
    input  logic net_so_i,
    output logic select_o,      // IR holds IJTAG_ACCESS
    output logic capture_en_o,  // state is Capture-DR
    output logic shift_en_o,    // state is Shift-DR
    output logic update_en_o,   // state is Update-DR
    output logic scan_reset_o   // state is Test-Logic-Reset
);

  `include "oxbow_assert.svh"

  // IDCODE is the instruction after Test-Logic-Reset and trst
  localparam logic [IR_W-1:0] IR_RESET = IR_W'(IR_CODE_IDCODE);
  localparam logic [IR_W-1:0] IR_CAPTURE_W = IR_CAPTURE[IR_W-1:0];

  tap_state_e                state_d;
  tap_state_e                state_q;
  logic       [    IR_W-1:0] ir_shift_d;
  logic       [    IR_W-1:0] ir_shift_q;
  logic       [    IR_W-1:0] ir_d;
  logic       [    IR_W-1:0] ir_q;
  logic                      bypass_d;
  logic                      bypass_q;
  logic       [IDCODE_W-1:0] idcode_d;
  logic       [IDCODE_W-1:0] idcode_q;
  logic                      tdo_d;
  logic                      tdo_q;
  logic                      tdo_en_d;
  logic                      tdo_en_q;
  instr_e                    instr;
  logic                      dr_tdo;

  // Next state, as the IEEE 1149.1 state diagram
  always_comb begin
    unique case (state_q)
      TAP_TEST_LOGIC_RESET: state_d = tms_i ? TAP_TEST_LOGIC_RESET : TAP_RUN_TEST_IDLE;
      TAP_RUN_TEST_IDLE:    state_d = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_DR_SCAN:   state_d = tms_i ? TAP_SELECT_IR_SCAN : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR:       state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:         state_d = tms_i ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:         state_d = tms_i ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:         state_d = tms_i ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:         state_d = tms_i ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:        state_d = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      TAP_SELECT_IR_SCAN:   state_d = tms_i ? TAP_TEST_LOGIC_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR:       state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:         state_d = tms_i ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:         state_d = tms_i ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:         state_d = tms_i ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:         state_d = tms_i ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:        state_d = tms_i ? TAP_SELECT_DR_SCAN : TAP_RUN_TEST_IDLE;
      default:              state_d = TAP_TEST_LOGIC_RESET;
    endcase
  end

  // Instruction register: shift stage toward TDO, update stage read by the decode
  always_comb begin
    ir_shift_d = ir_shift_q;
    ir_d       = ir_q;
    unique case (state_q)
      TAP_CAPTURE_IR:       ir_shift_d = IR_CAPTURE_W;
      TAP_SHIFT_IR:         ir_shift_d = {tdi_i, ir_shift_q[IR_W-1:1]};
      TAP_UPDATE_IR:        ir_d = ir_shift_q;
      TAP_TEST_LOGIC_RESET: ir_d = IR_RESET;
      default:              ;
    endcase
  end

  assign instr = ir_decode(IR_W_MAX'(ir_q));

  // Data registers of the TAP itself; the network is the third one
  always_comb begin
    bypass_d = bypass_q;
    idcode_d = idcode_q;
    if (state_q == TAP_CAPTURE_DR) begin
      bypass_d = 1'b0;
      if (instr == INSTR_IDCODE) begin
        idcode_d = IDCODE;
      end
    end else if (state_q == TAP_SHIFT_DR) begin
      bypass_d = tdi_i;
      if (instr == INSTR_IDCODE) begin
        idcode_d = {tdi_i, idcode_q[IDCODE_W-1:1]};
      end
    end
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= TAP_TEST_LOGIC_RESET;
      ir_shift_q <= '0;
      ir_q       <= IR_RESET;
      bypass_q   <= 1'b0;
      idcode_q   <= '0;
    end else begin
      state_q    <= state_d;
      ir_shift_q <= ir_shift_d;
      ir_q       <= ir_d;
      bypass_q   <= bypass_d;
      idcode_q   <= idcode_d;
    end
  end

  // TDO: a one-level select of flop outputs and the network's scan out, so the
  // half-cycle path from the rising-edge scan flops stays short.
  always_comb begin
    unique case (instr)
      INSTR_IDCODE:       dr_tdo = idcode_q[0];
      INSTR_IJTAG_ACCESS: dr_tdo = net_so_i;
      default:            dr_tdo = bypass_q;
    endcase
  end

  always_comb begin
    tdo_d    = 1'b0;
    tdo_en_d = 1'b0;
    if (state_q == TAP_SHIFT_IR) begin
      tdo_d    = ir_shift_q[0];
      tdo_en_d = 1'b1;
    end else if (state_q == TAP_SHIFT_DR) begin
      tdo_d    = dr_tdo;
      tdo_en_d = 1'b1;
    end
  end

  // Falling-edge flops: IEEE 1149.1 changes TDO on the falling edge of TCK, so
  // a tester sampling at the rising edge sees a half period of hold.
  always_ff @(negedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_q    <= tdo_d;
      tdo_en_q <= tdo_en_d;
    end
  end

  assign tdo_o        = tdo_q;
  assign tdo_en_o     = tdo_en_q;

  // Client scan port: decodes of flop outputs, sampled at the next rising edge
  assign select_o     = (instr == INSTR_IJTAG_ACCESS);
  assign capture_en_o = (state_q == TAP_CAPTURE_DR);
  assign shift_en_o   = (state_q == TAP_SHIFT_DR);
  assign update_en_o  = (state_q == TAP_UPDATE_DR);
  assign scan_reset_o = (state_q == TAP_TEST_LOGIC_RESET);

  `OXB_ASSERT_KNOWN(a_state_known, state_q, tck_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_ir_known, ir_q, tck_i, rst_ni)
  // At a rising edge the enable shows what the falling edge before it saw:
  // the state has not changed since.
  `OXB_ASSERT_IMPL(a_tdo_en_in_shift, tdo_en_o,
                   (state_q == TAP_SHIFT_IR) || (state_q == TAP_SHIFT_DR), tck_i, rst_ni)
  `OXB_ASSERT_IMPL(a_tdo_low_disabled, !tdo_en_o, !tdo_o, tck_i, rst_ni)
  `OXB_ASSERT_ONEHOT0(a_one_enable, {capture_en_o, shift_en_o, update_en_o, scan_reset_o}, tck_i,
                      rst_ni)

endmodule
