// Timing tests: the jitter-free schedule over 20,000 slots with random bus
// traffic, sink backpressure and early and missing syncs, and a reset in a
// search and in the report phase. Included in tb_tests.

task automatic test_timing_soak();
  longint slots_target;
  slots_target = 20_000;
  // A shortened run (+slots=N: coverage, other configurations) keeps every
  // check of the full one
  void'($value$plusargs("slots=%d", slots_target));
  init_bench(longint'(slots_target / NUM_CH + 10) * (FRAME_EST + 4000));
  u_plant.plan_mode = PLAN_UNIFORM;
  u_sync.sync_mode  = SYNC_SOAK;
  u_sink.sink_mode  = SINK_RANDOM;
  u_sink.sink_pct   = 60;
  plan_all(1);
  apply_reset(5);
  u_bus.rand_bus_en  = 1'b1;
  u_bus.rand_bus_pct = 5;
  while (u_strobe.strobes_checked < slots_target) begin
    wait_cycles(50_000);
    u_sink.sink_pct = rnd_range(20, 100);
    u_bus.rand_bus_pct = rnd_range(1, 20);
  end
  u_bus.rand_bus_en = 1'b0;
  wait_cycles(4);
  u_sink.drain(3000);
  $display(
      "FIGURE slots %0d strobes checked, largest variation %0d cycles; bus %0d reads %0d writes",
      u_strobe.strobes_checked, u_strobe.max_variation, u_bus.rand_reads, u_bus.rand_writes);
  finish_test(
      u_strobe.strobes_checked >= slots_target && u_strobe.max_variation == 0 &&
              u_trk.trk_missing > 0 && u_trk.trk_early_syncs > 0 && u_trk.trk_deadline_syncs > 0);
endtask

task automatic test_reset_mid_search();
  int first_frame  [3];
  int first_channel[3];
  int search_slot;
  int report_slot;
  int search_step;
  bit ok;
  search_slot = (NUM_CH > 5) ? 5 : int'(NUM_CH) - 1;
  report_slot = (NUM_CH > 9) ? 9 : int'(NUM_CH) - 1;
  search_step = (STEPS / 2 > 37) ? 37 : int'(STEPS) / 2;
  init_bench(10 * (FRAME_EST + 3000) + 60_000);
  u_plant.plan_mode = PLAN_UNIFORM;
  plan_all(1);
  apply_reset(5);
  u_bus.csr_write(A_RECAL_EN, 32'h0000_FFFF);  // trims move, and must reset
  wait_frame(2);
  // Reset in the middle of a slot's search
  wait_edge(slot_edge(search_slot, C_FIRST_STEP + search_step * STEP_CYC + 5));
  apply_reset(7);
  u_bus.expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM after reset");
  wait_frame(2);
  // Reset in a slot's report phase, after the result and before the push
  wait_edge(slot_edge(report_slot, C_PUSH_OFS - 1));
  apply_reset(3);
  wait_frame(2);
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  u_plant.plan_mode = PLAN_NONE;
  u_sink.drain(2000);
  for (int ep = 0; ep < 3; ep++) first_frame[ep] = -1;
  foreach (u_sb.rec_q[idx]) begin
    int ep;
    ep = u_sb.rec_q[idx].epoch;
    if (ep >= 0 && ep < 3 && first_frame[ep] < 0) begin
      first_frame[ep]   = int'(u_sb.rec_q[idx].rec.frame);
      first_channel[ep] = int'(u_sb.rec_q[idx].rec.channel);
    end
  end
  ok = 1'b1;
  for (int ep = 0; ep < 3; ep++) begin
    $display("FIGURE after reset %0d: first record frame %0d channel %0d", ep + 1, first_frame[ep],
             first_channel[ep]);
    if (first_frame[ep] != 1 || first_channel[ep] != 0) ok = 1'b0;
  end
  $display("FIGURE reset-safe checks %0d, resets in search %0d, in report %0d",
           u_strobe.safe_checks, u_cov.reset_in_search, u_cov.reset_in_report);
  finish_test(
      ok && u_cov.reset_in_search == 1 && u_cov.reset_in_report == 1 && u_strobe.safe_checks > 8);
endtask

// ---------------------------------------------------------- sync_spacing --
// Frames spaced by FRAME_SPACING (section 4.3): syncs FRAME_SPACING or more
// apart each start a frame, the free-run period clamps at FRAME_SPACING, a
// sync at t = FRAME_SPACING - 1 is early. Expected edges, frame numbers, flags and banks
// come from 4.2, 4.3, 4.4 and 9.2 directly (not from the tracker); every
// port is compared with the C model at every edge as in every test.

localparam int SS_SLOT_TAIL = int'(SLOT_CYC) - (int'(C_PUSH_DLY) + 1);  // SLOT_CYC - C_SLOT_DONE
localparam int SS_PERIOD_A = int'(FRAME_BUSY) + 2000;  // 23,760 at the defaults
localparam int SS_FRAMES = 5;  // syncs of Case A; free-running frames of Case B

bit ss_log_on;
logic [31:0] ss_dummy;
longint ss_strobes[$];
int ss_errors;

always @(negedge dif.clk_i) begin
  if (ss_log_on && dif.rst_ni && dif.slot_strobe_o === 1'b1) ss_strobes.push_back(cycle);
end

function automatic void ss_error(string msg);
  ss_errors++;
  tb_error(msg);
endfunction

// Frame-start edge (4.3) of a frame whose reference edge is at t_r of the
// previous frame
function automatic longint ss_start_t(longint t_r);
  longint start_t;
  start_t = longint'(FRAME_BUSY) - SS_SLOT_TAIL - t_r;
  return (start_t > longint'(T_FRAME_START)) ? start_t : longint'(T_FRAME_START);
endfunction

// Spacings: the defect's figures at the defaults, with the last deferred and
// the first undeferred frame start (t_r = FRAME_BUSY - 30, - 29); elsewhere
// FRAME_SPACING, FRAME_SPACING + 1 and the same landmarks of the
// configuration, those in [FRAME_SPACING, FRAME_BUSY)
function automatic void ss_spacings(ref int spacing[$]);
  int cand[$];
  spacing.delete();
  if (NUM_CH == 16 && SLOT_CYC == 1344 && SYNC_OFS == 256) begin
    cand = '{21_504, 21_505, 21_522, 21_704, 21_730, 21_731, 21_748, 21_759};
  end else begin
    cand = '{
        int'(FRAME_SPACING),
        int'(FRAME_SPACING) + 1,
        int'(FRAME_BUSY) - 30,
        int'(FRAME_BUSY) - 29,
        int'(FRAME_BUSY) - 1
    };
  end
  foreach (cand[idx]) begin
    bit seen;
    seen = 1'b0;
    foreach (spacing[jdx]) if (spacing[jdx] == cand[idx]) seen = 1'b1;
    if (!seen && cand[idx] >= int'(FRAME_SPACING) && cand[idx] < int'(FRAME_BUSY))
      spacing.push_back(cand[idx]);
  end
endfunction

// Strobes logged from first_edge to last_edge against every slot connect of
// the frames with these reference edges (4.2): none missing, none extra
function automatic void ss_check_strobes(longint refs[$], longint first_edge, longint last_edge,
                                         string what);
  longint expected[$];
  longint edge_no;
  int shown;
  int exp_idx;
  foreach (refs[idx]) begin
    for (int k = 0; k < NUM_CH; k++) begin
      edge_no = refs[idx] + SYNC_OFS + longint'(k) * SLOT_CYC;
      if (edge_no >= first_edge && edge_no <= last_edge) expected.push_back(edge_no);
    end
  end
  expected.sort();
  shown   = 0;
  exp_idx = 0;
  foreach (ss_strobes[idx]) begin
    if (ss_strobes[idx] < first_edge || ss_strobes[idx] > last_edge) continue;
    while (exp_idx < expected.size() && expected[exp_idx] < ss_strobes[idx]) begin
      if (shown++ < 4)
        ss_error($sformatf("%s: slot strobe missing at edge %0d", what, expected[exp_idx]));
      exp_idx++;
    end
    if (exp_idx < expected.size() && expected[exp_idx] == ss_strobes[idx]) begin
      exp_idx++;
    end else if (shown++ < 4) begin
      ss_error($sformatf("%s: slot strobe at edge %0d off the schedule", what, ss_strobes[idx]));
    end
  end
  while (exp_idx < expected.size()) begin
    if (shown++ < 4)
      ss_error($sformatf("%s: slot strobe missing at edge %0d", what, expected[exp_idx]));
    exp_idx++;
  end
endfunction

// Records of this reset epoch: each one assigned to the frame whose slot of
// its channel pushed it (push edge c = C_PUSH_OFS or C_PUSH_DLY, accepted two
// edges later with the sink always ready), then its frame number (4.4),
// free-running flag (4.3) and presence under that frame's CH_EN (8.1, 9.2)
function automatic void ss_check_records(int ep, longint refs[$], bit free_run[$],
                                         logic [31:0] ch_en[$], longint last_edge, string what);
  int count[int];
  int shown;
  int frame_idx;
  int key;
  longint push_edge;
  record_t rec;
  shown = 0;
  foreach (u_sb.rec_q[idx]) begin
    if (u_sb.rec_q[idx].epoch != ep) continue;
    rec = u_sb.rec_q[idx].rec;
    frame_idx = -1;
    foreach (refs[fdx]) begin
      push_edge = refs[fdx] + SYNC_OFS + longint'(rec.channel) * SLOT_CYC +
          ((rec.kind == KIND_DELAY) ? C_PUSH_DLY : C_PUSH_OFS);
      if (u_sb.rec_q[idx].edge_no == push_edge + 2) frame_idx = fdx;
    end
    if (frame_idx < 0) begin
      if (u_sb.rec_q[idx].edge_no <= last_edge && shown++ < 6)
        ss_error($sformatf(
                 "%s: record frame %0d ch %0d kind %0d accepted at edge %0d, no push of the schedule",
                 what,
                 rec.frame,
                 rec.channel,
                 rec.kind,
                 u_sb.rec_q[idx].edge_no
                 ));
      continue;
    end
    key = frame_idx * 64 + int'(rec.channel) * 2 + int'(rec.kind);
    count[key] = count.exists(key) ? count[key] + 1 : 1;
    if (int'(rec.frame) != frame_idx + 1 && shown++ < 6)
      ss_error($sformatf(
               "%s: record of frame %0d (ch %0d kind %0d) carries frame number %0d",
               what,
               frame_idx + 1,
               rec.channel,
               rec.kind,
               rec.frame
               ));
    if (rec.free_run != free_run[frame_idx] && shown++ < 6)
      ss_error($sformatf(
               "%s: record of frame %0d (ch %0d kind %0d) free_run %0d, expected %0d",
               what,
               frame_idx + 1,
               rec.channel,
               rec.kind,
               rec.free_run,
               free_run[frame_idx]
               ));
  end
  foreach (refs[fdx]) begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      for (int kind = 0; kind < 2; kind++) begin
        bit on;
        int seen;
        on = ch_en[fdx][kind*16+ch];
        key = fdx * 64 + ch * 2 + kind;
        seen = count.exists(key) ? count[key] : 0;
        push_edge = refs[fdx] + SYNC_OFS + longint'(ch) * SLOT_CYC + C_PUSH_DLY + 2;
        if (push_edge > last_edge) continue;
        if (seen != int'(on) && shown++ < 6)
          ss_error($sformatf(
                   "%s: frame %0d ch %0d kind %0d: %0d records, CH_EN 0x%08h gives %0d",
                   what,
                   fdx + 1,
                   ch,
                   kind,
                   seen,
                   ch_en[fdx],
                   on
                   ));
      end
    end
  end
endfunction

task automatic ss_expect_status(bit early, bit missing, string what);
  logic [31:0] data;
  u_bus.csr_read(A_STATUS, data);
  if (data[ST_SYNC_EARLY] !== early || data[ST_SYNC_MISSING] !== missing)
    ss_error($sformatf(
             "%s: STATUS SYNC_EARLY %0d SYNC_MISSING %0d, expected %0d %0d",
             what,
             data[ST_SYNC_EARLY],
             data[ST_SYNC_MISSING],
             early,
             missing
             ));
endtask

// A fresh epoch with the sync generator idle; returns the first sync edge
task automatic ss_restart(output longint s0);
  u_sync.sync_q.delete();
  apply_reset(5);
  ss_strobes.delete();
  s0 = cycle + 40 + rnd_range(0, 7);
endtask

// Case A: syncs at s0 + iP, i = 0..4, FRAME_PERIOD = FRAME_BUSY + 2000; then
// the deadline frame. CH_EN written around the frame-start edges.
task automatic ss_case_a(int spacing);
  longint s0;
  longint refs[$];
  bit free_run[$];
  logic [31:0] ch_en[$];
  logic [31:0] all_on;
  logic [31:0] w1;
  logic [31:0] w2;
  logic [31:0] data;
  longint start_t;
  longint last_edge;
  string what;
  what = $sformatf("Case A P=%0d", spacing);
  all_on = mask_ch_en(CFG);
  w1 = all_on & ~(32'd1 << (NUM_CH - 1));  // last channel's offset off
  w2 = all_on & ~(32'd1 << 16);  // channel 0's delay off
  start_t = ss_start_t(spacing);
  ss_restart(s0);
  u_bus.csr_write(A_FRAME_PERIOD, SS_PERIOD_A);
  for (int i = 0; i < SS_FRAMES; i++) begin
    refs.push_back(s0 + longint'(i) * spacing);
    free_run.push_back(1'b0);
    u_sync.sync_schedule(refs[i], rnd_range(2, 7));
  end
  refs.push_back(refs[SS_FRAMES-1] + SS_PERIOD_A);  // no sync: free-running
  free_run.push_back(1'b1);
  // Banks (9.2): frame 1 reset, a write at t = 2 of frame 2 acts in frame 2
  // (not in frame 1's last slot), one at frame 3's frame-start edge acts in
  // frame 4, one the edge before frame 5's frame start acts in frame 5
  ch_en = '{all_on, w1, w1, w2, all_on, all_on};
  for (int i = 1; i < SS_FRAMES; i++) begin
    if (i == 1) u_bus.csr_write_at(A_CH_EN, w1, 4'hF, refs[1] + SYNC_LAT);
    if (i == 2) u_bus.csr_write_at(A_CH_EN, w2, 4'hF, refs[2] + start_t);
    if (i == 4) u_bus.csr_write_at(A_CH_EN, all_on, 4'hF, refs[4] + start_t - 1);
    // RUNNING stays high across the end of the previous busy window
    u_bus.csr_read_at(A_LIVE, data, refs[i-1] + FRAME_BUSY + SYNC_LAT + 1);
    if (data[1:0] !== 2'b01)
      ss_error($sformatf(
               "%s: LIVE 0x%0h after frame %0d's busy window (frame %0d running), expected RUNNING only",
               what,
               data,
               i,
               i + 1
               ));
  end
  wait_edge(refs[SS_FRAMES-1] + FRAME_SPACING);
  ss_expect_status(1'b0, 1'b0, {what, " after the last sync"});
  wait_edge(refs[SS_FRAMES] + T_FRAME_START + 2);
  ss_expect_status(1'b0, 1'b1, {what, " after the deadline frame's t = 3"});
  last_edge = refs[SS_FRAMES] + FRAME_BUSY + 40;
  wait_edge(last_edge);
  ss_check_strobes(refs, s0, last_edge, what);
  ss_check_records(epoch, refs, free_run, ch_en, last_edge, what);
endtask

// Case B: FRAME_PERIOD = P (clamped to FRAME_SPACING) before one sync at s0,
// then no sync: free-running frames every max(P, FRAME_SPACING) cycles
task automatic ss_case_b(int period_written);
  longint s0;
  longint refs[$];
  bit free_run[$];
  logic [31:0] ch_en[$];
  longint period;
  longint last_edge;
  string what;
  what = $sformatf("Case B FRAME_PERIOD=%0d", period_written);
  period = (period_written < int'(FRAME_SPACING)) ? longint'(FRAME_SPACING) :
      longint'(period_written);
  ss_restart(s0);
  u_bus.csr_write(A_FRAME_PERIOD, period_written);
  u_sync.sync_schedule(s0, rnd_range(2, 7));
  for (int i = 0; i <= SS_FRAMES; i++) begin
    refs.push_back(s0 + longint'(i) * period);
    free_run.push_back(i != 0);
    ch_en.push_back(mask_ch_en(CFG));
  end
  wait_edge(refs[1] - 4);
  ss_expect_status(1'b0, 1'b0, {what, " before the first deadline"});
  wait_edge(refs[1] + T_FRAME_START + 2);
  ss_expect_status(1'b0, 1'b1, {what, " after the first free-running frame's t = 3"});
  // Frames 1 to 5 in full; frame 6 up to that edge
  last_edge = refs[SS_FRAMES-1] + FRAME_BUSY + 40;
  wait_edge(last_edge);
  ss_check_strobes(refs, s0, last_edge, what);
  ss_check_records(epoch, refs, free_run, ch_en, last_edge, what);
  ss_expect_status(1'b0, 1'b1, {what, " at the end"});
endtask

// A sync at t = FRAME_SPACING - 1 is early: flagged, ignored, the deadline
// frame follows
task automatic ss_case_early();
  longint s0;
  longint refs[$];
  bit free_run[$];
  logic [31:0] ch_en[$];
  longint last_edge;
  string what;
  what = "sync at t = FRAME_SPACING - 1";
  ss_restart(s0);
  u_bus.csr_write(A_FRAME_PERIOD, SS_PERIOD_A);
  u_sync.sync_schedule(s0, rnd_range(2, 7));
  u_sync.sync_schedule(s0 + FRAME_SPACING - 1, rnd_range(2, 7));
  refs = '{s0, s0 + SS_PERIOD_A};
  free_run = '{1'b0, 1'b1};
  ch_en = '{mask_ch_en(CFG), mask_ch_en(CFG)};
  // SYNC_EARLY is set at t_s + 2; a read sampled there still sees it clear
  wait_edge(s0 + FRAME_SPACING - 1 + SYNC_LAT - 1);
  u_bus.csr_read_at(A_STATUS, ss_dummy, s0 + FRAME_SPACING - 1 + SYNC_LAT);
  if (ss_dummy[ST_SYNC_EARLY] !== 1'b0) ss_error({what, ": SYNC_EARLY before its event edge"});
  ss_expect_status(1'b1, 1'b0, {what, " after it"});
  last_edge = refs[1] + FRAME_BUSY + 40;
  wait_edge(last_edge);
  ss_check_strobes(refs, s0, last_edge, what);
  ss_check_records(epoch, refs, free_run, ch_en, last_edge, what);
endtask


task automatic test_sync_spacing();
  int spacing  [$];
  int periods_b[$];
  ss_spacings(spacing);
  periods_b = spacing;
  // clamped up to FRAME_SPACING
  periods_b.push_back((int'(FRAME_SPACING) > 100) ? int'(FRAME_SPACING) - 100 : 0);
  init_bench(
      longint'(spacing.size() + periods_b.size() + 1) * (6 * SS_PERIOD_A + 10_000) + 100_000);
  u_plant.plan_mode = PLAN_UNIFORM;
  u_sync.sync_mode  = SYNC_MANUAL;
  plan_all(1);
  ss_errors = 0;
  ss_log_on = 1'b1;
  foreach (spacing[idx]) ss_case_a(spacing[idx]);
  foreach (periods_b[idx]) ss_case_b(periods_b[idx]);
  ss_case_early();
  ss_log_on = 1'b0;
  u_plant.plan_mode = PLAN_NONE;
  u_sink.drain(3000);
  $display("FIGURE sync_spacing: %0d spacings (Case A), %0d periods (Case B), %0d errors",
           spacing.size(), periods_b.size(), ss_errors);
  finish_test(ss_errors == 0 && u_trk.trk_last_early == 1);
endtask
