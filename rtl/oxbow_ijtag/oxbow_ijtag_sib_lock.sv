// oxbow_ijtag_sib_lock: lockable segment insertion bit. While lock_i is high
// it reads closed at once, captures 0 and never updates to open.
module oxbow_ijtag_sib_lock (
    input  logic tck_i,
    input  logic rst_ni,        // trst_ni, synchronized release
    input  logic scan_reset_i,  // Test-Logic-Reset, synchronous
    input  logic sel_i,         // SIB in the active path, network selected
    input  logic capture_en_i,
    input  logic shift_en_i,
    input  logic update_en_i,
    input  logic lock_i,        // from key_lock, registered in tck_i
    input  logic si_i,
    output logic so_o,
    output logic seg_si_o,      // to the hosted segment
    input  logic seg_so_i,      // from the hosted segment
    output logic open_o         // hosted segment in the path
);

  `include "oxbow_assert.svh"

  logic shift_d;
  logic shift_q;
  logic update_d;
  logic update_q;
  logic seg_open;

  // Gating the update bit with the lock closes an open SIB in the same cycle
  // the lock rises, not one edge later.
  assign seg_open = update_q & ~lock_i;

  always_comb begin
    shift_d  = shift_q;
    update_d = update_q;
    if (scan_reset_i) begin
      update_d = 1'b0;
    end else begin
      if (sel_i && capture_en_i) begin
        shift_d = seg_open;
      end else if (sel_i && shift_en_i) begin
        shift_d = si_i;
      end else if (sel_i && update_en_i) begin
        update_d = shift_q;
      end
      // A lock closes the SIB at every edge and wins over an Update-DR
      if (lock_i) begin
        update_d = 1'b0;
      end
    end
  end

  always_ff @(posedge tck_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_q  <= 1'b0;
      update_q <= 1'b0;
    end else begin
      shift_q  <= shift_d;
      update_q <= update_d;
    end
  end

  assign open_o   = seg_open;
  assign seg_si_o = shift_q;
  assign so_o     = seg_open ? seg_so_i : shift_q;

  `OXB_ASSERT_IMPL(a_closed_while_locked, lock_i, !open_o, tck_i, rst_ni)
  `OXB_ASSERT_NEXT(a_no_open_while_locked, lock_i, !update_q, tck_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_open_known, open_o, tck_i, rst_ni)

endmodule
