// tb_sync_gen: drives sync_i from a queue of pulses. The plan for the
// next frame is made at the frame-start edge of every frame (t = 3, or
// later behind the previous frame's last slot; t = 3 of virtual ones), so
// the soak's early, late, missing and deadline syncs follow the frame in
// progress. Frames are spaced by FRAME_SPACING or more (4.3): the soak's
// syncs land from t = FRAME_SPACING, inside the previous frame's tail, to
// beyond FRAME_BUSY, and its early ones up to t = FRAME_SPACING - 1.
module tb_sync_gen
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"

  localparam int FIRST_SYNC_GAP = 20;  // virtual frame t = 3 to the first sync
  localparam int NOMINAL_SYNC_MARGIN = 8;  // nominal period beyond FRAME_BUSY
  // Free-run deadline P of the reset FRAME_PERIOD (clamped to FRAME_SPACING)
  localparam int P_RESET = (int'(FRAME_SPACING) > int'(FRAME_PERIOD_RST)) ? int'(FRAME_SPACING) :
      int'(FRAME_PERIOD_RST);
  // Latest random early sync of the soak (the directed ones reach
  // FRAME_SPACING - 1)
  localparam int EARLY_SYNC_LATEST = (int'(FRAME_SPACING) - 400 > 40) ?
      int'(FRAME_SPACING) - 400 : 40;
  // Accepted syncs of the soak: t = FRAME_SPACING .. FRAME_BUSY + 300
  localparam int ACCEPT_SPAN = int'(FRAME_BUSY) - int'(FRAME_SPACING) + 300;
  // Pulse widths of the soak (sync high 2 to 4 edges) and the gap after one
  localparam int PULSE_GAP = 8;
  localparam int MAX_SYNC_WIDTH = 7;

  sync_mode_e sync_mode;
  int sync_period;
  sync_event_t sync_q[$];
  int sync_high_left;
  longint last_sync_edge;

  function automatic void sync_schedule(longint edge_no, int width);
    int idx;
    sync_event_t ev;
    ev.edge_no = edge_no;
    ev.width = width;
    idx = 0;
    while (idx < sync_q.size() && sync_q[idx].edge_no < edge_no) idx++;
    sync_q.insert(idx, ev);
  endfunction

  // Nominal syncs come a little after the busy window, and never after the
  // deadline: where FRAME_BUSY reaches the reset period, at t = P, which a
  // sync wins (4.3)
  function automatic void set_nominal();
    sync_mode = SYNC_NOMINAL;
    sync_period = (int'(FRAME_BUSY) + NOMINAL_SYNC_MARGIN < P_RESET) ?
        int'(FRAME_BUSY) + NOMINAL_SYNC_MARGIN : P_RESET;
  endfunction

  // Reactive sync plan, run at the frame-start edge of every frame (t = 3 of
  // virtual ones)
  function automatic void plan_syncs();
    int pick;
    int early_lo;
    longint base;
    base = u_trk.trk_ref;
    if (u_trk.trk_virtual) begin
      if (sync_mode != SYNC_MANUAL) sync_schedule(base + T_FRAME_START + FIRST_SYNC_GAP, 2);
      return;
    end
    // Pulses the soak planned for the previous frame and not yet driven are
    // stale once a frame has started (a deadline came first): dropped, so no
    // two pulses overlap. Early syncs come after the plan is made (the
    // frame-start edge) and after any pulse still queued.
    if (sync_mode == SYNC_SOAK) sync_q.delete();
    early_lo = int'(cycle - base) + PULSE_GAP;
    if (sync_q.size() > 0 && sync_q[$].edge_no + MAX_SYNC_WIDTH + PULSE_GAP - base > early_lo)
      early_lo = int'(sync_q[$].edge_no + MAX_SYNC_WIDTH + PULSE_GAP - base);
    case (sync_mode)
      SYNC_NOMINAL: sync_schedule(base + sync_period, rnd_range(2, 4));
      SYNC_SOAK: begin
        pick = rnd_range(0, 99);
        if (pick < 30) begin
          // at or after FRAME_BUSY: the frame starts at t = 3
          sync_schedule(base + FRAME_BUSY + rnd_range(0, 300), rnd_range(2, 4));
        end else if (pick < 54) begin
          // inside the previous frame's tail, FRAME_SPACING <= t < FRAME_BUSY + 300
          sync_schedule(base + FRAME_SPACING + rnd_range(0, ACCEPT_SPAN), rnd_range(2, 4));
        end else if (pick < 58) begin
          // exactly at t = FRAME_SPACING: the earliest frame start (slot 0
          // right after the last slot where FRAME_SPACING = FRAME_CYC)
          sync_schedule(base + FRAME_SPACING, rnd_range(2, 4));
        end else if (pick < 66) begin
          if (early_lo < EARLY_SYNC_LATEST)
            sync_schedule(base + rnd_range(early_lo, EARLY_SYNC_LATEST), rnd_range(2, 4));
          sync_schedule(base + FRAME_SPACING + rnd_range(0, ACCEPT_SPAN), rnd_range(2, 4));
        end else if (pick < 74) begin
          // the latest early sync, then one accepted
          sync_schedule(base + FRAME_SPACING - 1, 2);
          sync_schedule(base + FRAME_SPACING + 3 + rnd_range(0, 50), 2);
        end else if (pick < 82) begin
          // missing: the deadline starts a free-running frame
        end else if (pick < 90) begin
          sync_schedule(base + u_trk.trk_period, rnd_range(2, 4));
        end else begin
          sync_schedule(base + u_trk.trk_period + 1, 2);
        end
      end
      default: ;
    endcase
  endfunction

  // Level of sync_i for the next edge (driven after the falling edge)
  function automatic void drive_sync();
    if (sync_high_left > 0) begin
      dif.sync_i = 1'b1;
      sync_high_left--;
      return;
    end
    dif.sync_i = 1'b0;
    while (sync_q.size() > 0 && sync_q[0].edge_no <= cycle) begin
      tb_error($sformatf("sync pulse for edge_no %0d missed", sync_q[0].edge_no));
      void'(sync_q.pop_front());
    end
    if (sync_q.size() > 0 && sync_q[0].edge_no == cycle + 1) begin
      sync_event_t ev;
      ev = sync_q.pop_front();
      dif.sync_i = 1'b1;
      sync_high_left = ev.width - 1;
      last_sync_edge = ev.edge_no;
    end
  endfunction

  initial begin
    dif.sync_i = 1'b0;
    sync_high_left = 0;
  end

endmodule
