// Result-path tests: a throttled sink with drops and drop flags, and a push
// into a full FIFO at the edge of an acceptance (section 8). Included in
// tb_tests.

// Throttled frames beyond the third while the throttle has not yet dropped
// a record and stored one after it
localparam int THR_EXTRA_FRAMES_MAX = 4;

task automatic test_results_throttled();
  logic [31:0] drop_cnt;
  logic [31:0] status;
  int expected_drops;
  int pushed;
  int fill_frames;
  int shift;
  int thr_drops0;
  int thr_first_frame;
  longint thr_first_t;
  int thr_pushes0;
  int never_frame;
  int thr_last_frame;
  // Frames with the sink stalled: enough to fill the FIFO and drop
  fill_frames = (int'(FIFO_DEPTH) + 2 * int'(NUM_CH) - 1) / (2 * int'(NUM_CH)) + 1;
  shift = fill_frames - 2;
  init_bench(longint'(12 + shift + THR_EXTRA_FRAMES_MAX) * FRAME_EST + 60_000);
  u_plant.plan_mode = PLAN_UNIFORM;
  plan_all(1);
  apply_reset(5);
  wait_frame(1);
  u_sink.sink_mode = SINK_NEVER;  // the FIFO fills, the next pushes drop
  wait_frame(1 + fill_frames);
  u_sink.sink_mode = SINK_ALWAYS;
  // Drain for 3,000 cycles, or less where that would run past the frame
  // waited for next
  wait_cycles((3000 < 2 * FRAME_BUSY) ? 3000 : frame_scaled(3000));
  u_sink.sink_mode = SINK_RANDOM;
  u_sink.sink_pct  = 3;
  wait_frame(5 + shift);
  // About 2.4 windows of sink_on beats per FRAME_BUSY: the accepts fall short
  // of the pushes by about a third of the FIFO a frame (8 beats at the
  // defaults; frames spaced by less than FRAME_BUSY, FRAME_CYC at the max
  // configuration, see fewer windows and fall shorter)
  u_sink.sink_mode = SINK_THROTTLED;
  u_sink.sink_on   = (6 * int'(NUM_CH) - int'(FIFO_DEPTH)) * 5 / 36;
  u_sink.sink_off  = frame_scaled(9000);
  // Fewer pushes than one beat per window: one beat per longer window, the
  // same shortfall of FIFO_DEPTH / 3 records a frame
  if (u_sink.sink_on < 1) begin
    u_sink.sink_on = 1;
    u_sink.sink_off = (6 * int'(NUM_CH) > int'(FIFO_DEPTH)) ?
        int'(FRAME_BUSY) * 3 / (6 * int'(NUM_CH) - int'(FIFO_DEPTH)) - 1 : int'(FRAME_BUSY) * 4;
  end
  // The throttled phase needs a gap of its own: a drop, then a record stored
  // after it (flagged), before the stalled phase drops again. A shortfall of
  // about a third of the FIFO a frame fills it late in the third throttled
  // frame or after it (at the max and min configurations the first drop came
  // in the third throttled frame with no window after it), so the phase
  // runs on from its first drop (the model's DROP_CNT) for one whole window,
  // which accepts sink_on beats from the full FIFO, then to the next push,
  // and ends at the next frame start, not before frame 8 + shift
  thr_last_frame = 8 + shift + THR_EXTRA_FRAMES_MAX;
  thr_drops0 = oxm_ref_drop_cnt();
  thr_first_frame = 0;
  thr_first_t = 0;
  while (oxm_ref_drop_cnt() == thr_drops0 &&
         !(u_trk.trk_frame_num >= thr_last_frame && cycle - u_trk.trk_ref >= T_FRAME_START))
    wait_cycles(1);
  if (oxm_ref_drop_cnt() == thr_drops0) begin
    tb_error("the throttled sink dropped no record");
  end else begin
    thr_first_frame = u_trk.trk_frame_num;
    thr_first_t = cycle - u_trk.trk_ref;
    wait_cycles(u_sink.sink_on + u_sink.sink_off);
    thr_pushes0 = u_sb.pushes_scheduled;
    while (u_sb.pushes_scheduled == thr_pushes0) wait_cycles(1);
    if (u_trk.trk_frame_num >= thr_last_frame)
      tb_error("the throttled phase ran past its last frame");
  end
  never_frame = u_trk.trk_frame_num + 1;
  if (never_frame < 8 + shift) never_frame = 8 + shift;
  wait_frame(never_frame);
  $display("FIGURE throttled frames %0d to %0d, first throttled drop in frame %0d at t = %0d",
           5 + shift, never_frame - 1, thr_first_frame, thr_first_t);
  u_sink.sink_mode = SINK_NEVER;
  // The FIFO is full again when three beats are accepted 22 edges before the
  // next frame's last slot pushes its offset record (t = FRAME_BUSY - 50 of
  // that frame, which lies in the frame after it where frames are spaced by
  // FRAME_CYC): the record is stored, flagged, ending the stalled phase's gap
  wait_frame(never_frame + 1);
  wait_edge(slot_edge(int'(NUM_CH) - 1, int'(C_PUSH_OFS)) - 22);
  u_sink.sink_mode = SINK_THROTTLED;
  u_sink.sink_on = 3;
  u_sink.sink_off = frame_scaled(200);
  u_sink.sink_phase = -1;  // the window opens at the next edge
  wait_frame(never_frame + 2);
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  u_plant.plan_mode = PLAN_NONE;
  u_sink.drain(5000);
  // Every push not accepted after the drain was dropped
  pushed = u_sb.records_accepted + u_sb.exp_push_q.size() + u_sb.drops_seen;
  expected_drops = u_sb.drops_seen + u_sb.exp_push_q.size();
  u_bus.csr_read(A_DROP_CNT, drop_cnt);
  u_bus.csr_read(A_STATUS, status);
  $display("FIGURE pushes %0d, accepted %0d, drops %0d, flagged records %0d, DROP_CNT %0d", pushed,
           u_sb.records_accepted, expected_drops, u_sb.flagged_seen, drop_cnt);
  if (drop_cnt != 32'(expected_drops))
    tb_error($sformatf("DROP_CNT %0d, records missing from the stream %0d", drop_cnt, expected_drops
             ));
  if (!status[ST_DROP]) tb_error("STATUS.DROP not set after drops");
  u_bus.csr_write(A_DROP_CNT, 32'h0);
  u_bus.expect_read(A_DROP_CNT, 32'h0, "DROP_CNT cleared by any write");
  finish_test(expected_drops > 0 && u_sb.flagged_seen == u_sb.gaps_seen && u_sb.gaps_seen >= 3);
endtask

// A push at the edge at which the sink accepts the head of a full FIFO is
// dropped: the acceptance makes no room (8.2). Frame 1 fills the FIFO with
// its two records per slot; in frame 2 the sink accepts once, at slot 0's
// offset push, so that record is dropped and its delay record, stored one
// edge later, carries the drop flag; the rest of frame 2 is dropped.
task automatic test_fifo_pop_drop();
  logic [31:0] drop_cnt;
  record_t rec;
  int ofs_f2_ch0;
  int dly_f2_ch0_flagged;
  int first_f3_flagged;
  int expected_drops;
  bit seen_f3;
  bit ok;
  init_bench(4 * FRAME_EST + 30_000);
  u_plant.plan_mode = PLAN_UNIFORM;
  plan_all(1);
  u_sink.sink_mode = SINK_NEVER;
  apply_reset(5);
  if (2 * NUM_CH != FIFO_DEPTH) tb_error("the test needs FIFO_DEPTH = 2 x NUM_CH");
  wait_frame(2);
  wait_edge(slot_edge(0, C_PUSH_OFS) - 1);
  u_sink.sink_mode = SINK_ALWAYS;  // ready for the push edge only
  wait_cycles(1);
  u_sink.sink_mode = SINK_NEVER;
  wait_frame(3);
  u_sink.drain(3000);
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  u_plant.plan_mode = PLAN_NONE;
  u_sink.drain(2000);
  ofs_f2_ch0 = 0;
  dly_f2_ch0_flagged = 0;
  first_f3_flagged = 0;
  seen_f3 = 1'b0;
  foreach (u_sb.rec_q[idx]) begin
    rec = u_sb.rec_q[idx].rec;
    if (rec.frame == 2 && rec.channel == 0 && rec.kind == KIND_OFFSET) ofs_f2_ch0++;
    if (rec.frame == 2 && rec.channel == 0 && rec.kind == KIND_DELAY && rec.drop)
      dly_f2_ch0_flagged++;
    if (rec.frame == 3 && !seen_f3) begin
      seen_f3 = 1'b1;
      first_f3_flagged = int'(rec.drop);
    end
  end
  // One offset record at the pop edge, then every push of frame 2 after
  // slot 0's delay record
  expected_drops = 1 + 2 * (NUM_CH - 1);
  u_bus.csr_read(A_DROP_CNT, drop_cnt);
  ok = (ofs_f2_ch0 == 0) && (dly_f2_ch0_flagged == 1) && (first_f3_flagged == 1) &&
      (drop_cnt == 32'(expected_drops)) && (u_sb.drops_seen == expected_drops);
  $display(
      "FIGURE frame 2 ch 0: offset records %0d (expected 0), flagged delay records %0d (expected 1); first frame-3 record flagged %0d; DROP_CNT %0d, drops seen %0d, expected %0d",
      ofs_f2_ch0, dly_f2_ch0_flagged, first_f3_flagged, drop_cnt, u_sb.drops_seen, expected_drops);
  finish_test(ok);
endtask
