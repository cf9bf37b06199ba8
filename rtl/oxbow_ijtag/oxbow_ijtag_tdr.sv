// oxbow_ijtag_tdr: generic test data register. Shift stage of UPD_W + CAP_W
// bits (bit 0 nearest TDO); Capture-DR loads {capture_i, update stage};
// Update-DR loads the low UPD_W bits into the update stage.
module oxbow_ijtag_tdr #(
    parameter int unsigned UPD_W = 1,
    parameter int unsigned CAP_W = 1,
    parameter logic [UPD_W-1:0] UPD_RST = '0
) (
    input  logic             tck_i,
    input  logic             rst_ni,          // trst_ni and rst_ni, synchronized release
    input  logic             scan_reset_i,    // Test-Logic-Reset: update stage to UPD_RST
    input  logic             sel_i,           // TDR in the active path, network selected
    input  logic             capture_en_i,
    input  logic             shift_en_i,
    input  logic             update_en_i,
    input  logic             update_block_i,  // Update-DR leaves the update stage as is
    input  logic             si_i,
    output logic             so_o,
    input  logic [CAP_W-1:0] capture_i,       // status field, sampled at Capture-DR
    output logic [UPD_W-1:0] shift_upd_o,     // update field of the shift stage
    output logic [UPD_W-1:0] update_o,        // update stage
    output logic [UPD_W-1:0] update_d_o,      // update stage after this edge
    output logic             upd_o            // Update-DR loads the update stage at this edge
);

  `include "oxbow_assert.svh"

  localparam int unsigned TDR_W = UPD_W + CAP_W;

  logic [TDR_W-1:0] shift_d;
  logic [TDR_W-1:0] shift_q;
  logic [UPD_W-1:0] update_d;
  logic [UPD_W-1:0] update_q;
  logic             load_update;

  assign load_update = sel_i && update_en_i && !update_block_i && !scan_reset_i;

  // Three-way select per shift bit (hold, capture, shift): the capture field
  // comes straight from its source registers.
  always_comb begin
    shift_d = shift_q;
    if (!scan_reset_i && sel_i && capture_en_i) begin
      shift_d = {capture_i, update_q};
    end else if (!scan_reset_i && sel_i && shift_en_i) begin
      shift_d = {si_i, shift_q[TDR_W-1:1]};
    end
  end

  always_comb begin
    update_d = update_q;
    if (scan_reset_i) begin
      update_d = UPD_RST;
    end else if (load_update) begin
      update_d = shift_q[UPD_W-1:0];
    end
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q  <= '0;
      update_q <= UPD_RST;
    end else begin
      shift_q  <= shift_d;
      update_q <= update_d;
    end
  end

  assign so_o        = shift_q[0];
  assign shift_upd_o = shift_q[UPD_W-1:0];
  assign update_o    = update_q;
  assign update_d_o  = update_d;
  assign upd_o       = load_update;

  `OXB_ASSERT_NEXT(a_update_only_at_upd, !upd_o && !scan_reset_i, $stable(update_q), tck_i, rst_ni)
  `OXB_ASSERT_ONEHOT0(a_one_enable, {capture_en_i, shift_en_i, update_en_i}, tck_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_update_known, update_q, tck_i, rst_ni)

endmodule
