// oxbow_ijtag_dly_tdr: TDR of one channel's SAR-ADC delay monitor. Update:
// monitor enable; capture: pending, finish (synchronized in tck_i) and the
// thermometer code, taken only while the synchronized finish is high.
module oxbow_ijtag_dly_tdr
  import oxbow_ijtag_pkg::*;
#(
    parameter int unsigned TDC_TAPS = 8
) (
    input  logic                tck_i,
    input  logic                rst_ni,        // trst_ni and rst_ni, synchronized in tck_i
    input  logic                scan_reset_i,  // Test-Logic-Reset
    input  logic                sel_i,         // TDR in the active path, network selected
    input  logic                capture_en_i,
    input  logic                shift_en_i,
    input  logic                update_en_i,
    input  logic                si_i,
    output logic                so_o,
    input  logic                dm_finish_i,   // asynchronous
    input  logic [TDC_TAPS-1:0] dm_code_i,     // stable while finish is high
    input  logic                pending_i,     // enable crossing busy or held
    output logic                en_d_o,        // enable after this edge (crossing data)
    output logic                upd_o          // enable loaded or reset at this edge
);

  `include "oxbow_assert.svh"

  logic     finish_sync;
  dly_cap_t capture;
  dly_upd_t update_d;
  dly_upd_t unused_update;
  dly_upd_t unused_shift_upd;
  logic     upd;

  oxbow_sync_cell u_finish_sync (
      .clk_i (tck_i),
      .rst_ni(rst_ni),
      .d_i   (dm_finish_i),
      .q_o   (finish_sync)
  );

  // The code pins are sampled only while the synchronized finish is high: the
  // instrument has held them stable since the finish rose two edges before.
  assign capture = '{
          code: finish_sync ? CODE_W'(dm_code_i) : '0,
          finish: finish_sync,
          pending: pending_i
      };

  oxbow_ijtag_tdr #(
      .UPD_W  (DLY_UPD_W),
      .CAP_W  (DLY_CAP_W),
      .UPD_RST('0)
  ) u_tdr (
      .tck_i         (tck_i),
      .rst_ni        (rst_ni),
      .scan_reset_i  (scan_reset_i),
      .sel_i         (sel_i),
      .capture_en_i  (capture_en_i),
      .shift_en_i    (shift_en_i),
      .update_en_i   (update_en_i),
      .update_block_i(1'b0),
      .si_i          (si_i),
      .so_o          (so_o),
      .capture_i     (capture),
      .shift_upd_o   (unused_shift_upd),
      .update_o      (unused_update),
      .update_d_o    (update_d),
      .upd_o         (upd)
  );

  assign en_d_o = update_d.en;
  // X3 sends at every edge of a scan reset as well as at every Update-DR
  assign upd_o  = upd | scan_reset_i;

  `OXB_ASSERT_IMPL(a_code_zero_no_finish, !finish_sync, capture.code == '0, tck_i, rst_ni)
  `OXB_ASSERT_IMPL(a_code_upper_zero, 1'b1, (capture.code >> TDC_TAPS) == '0, tck_i, rst_ni)

endmodule
