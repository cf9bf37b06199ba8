// Register tests: shadow transfers, the register map, CTRL with byte lane 0
// off, TRIM written while pending and the reset bank in the first
// free-running frames (section 9). Included in tb_tests.

// Offset channel masks observed per frame
logic [NUM_CH-1:0] frame_ofs_seen[int];

function automatic void tally_frames();
  foreach (u_sb.rec_q[idx]) begin
    if (u_sb.rec_q[idx].rec.kind == KIND_OFFSET) begin
      if (!frame_ofs_seen.exists(int'(u_sb.rec_q[idx].rec.frame)))
        frame_ofs_seen[int'(u_sb.rec_q[idx].rec.frame)] = '0;
      frame_ofs_seen[int'(u_sb.rec_q[idx].rec.frame)][u_sb.rec_q[idx].rec.channel] = 1'b1;
    end
  end
endfunction

// Shadow transfers of 9.2 (written for 16 channels: channels 10 to 14)
task automatic test_shadow();
  logic [31:0] data;
  logic [NUM_CH-1:0] expected[int];
  longint sync_edge;
  bit ok;
  init_bench(16 * 25_000 + 60_000);
  apply_reset(5);
  // Frame 1: a write in the frame changes only the shadow bank
  wait_frame(1);
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_CH_EN, 32'hFFFF_FBFF);  // channel 10 offset off
  u_bus.expect_read(A_CH_EN, 32'hFFFF_FBFF & mask_ch_en(CFG), "CH_EN reads the shadow");
  // Frame 2: HOLD defers the transfer of a new write
  wait_frame(2);
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_CTRL, 32'h0000_0003);  // ENABLE, HOLD
  u_bus.csr_write(A_CH_EN, 32'hFFFF_F7FF);  // channel 11 off, 10 back on
  wait_frame(4);
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_CTRL, 32'h0000_0001);  // HOLD off: acts at frame 5
  // Frame 6: a write at the transfer edge t = 3 acts one frame later
  wait_frame(5);
  wait_edge(u_trk.trk_ref + FRAME_BUSY - 100);
  if (u_sync.sync_q.size() == 0) tb_error("no sync scheduled for frame 6");
  sync_edge = u_sync.sync_q[0].edge_no;
  u_bus.csr_write_at(A_CH_EN, 32'hFFFF_EFFF, 4'hF, sync_edge + T_FRAME_START);  // channel 12 off
  // Frame 8: a write at t = 2 acts in the frame starting now
  wait_frame(7);
  wait_edge(u_trk.trk_ref + FRAME_BUSY - 100);
  sync_edge = u_sync.sync_q[0].edge_no;
  u_bus.csr_write_at(A_CH_EN, 32'hFFFF_DFFF, 4'hF, sync_edge + SYNC_LAT);  // channel 13 off
  // Frame 9: ENABLE = 0 ends in STOPPED, where writes reach the active bank at once
  wait_frame(9);
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_CTRL, 32'h0000_0000);
  wait_edge(u_trk.trk_ref + FRAME_BUSY + 100);
  u_bus.expect_read(A_LIVE, 32'h0000_0004, "LIVE reads STOPPED");
  u_bus.csr_write(A_CH_EN, 32'hFFFF_BFFF);  // channel 14 off
  wait_cycles(50);
  u_bus.csr_write(A_CTRL, 32'h0000_0001);
  wait_frame(10);
  u_bus.expect_read(A_FRAME_NUM, 32'd10, "FRAME_NUM continues after STOPPED");
  wait_frame(11);
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  u_sink.drain(2000);
  expected[1]  = NUM_CH'(16'hFFFF);
  expected[2]  = NUM_CH'(16'hFBFF);
  expected[3]  = NUM_CH'(16'hFBFF);
  expected[4]  = NUM_CH'(16'hFBFF);
  expected[5]  = NUM_CH'(16'hF7FF);
  expected[6]  = NUM_CH'(16'hF7FF);
  expected[7]  = NUM_CH'(16'hEFFF);
  expected[8]  = NUM_CH'(16'hDFFF);
  expected[9]  = NUM_CH'(16'hDFFF);
  expected[10] = NUM_CH'(16'hBFFF);
  expected[11] = NUM_CH'(16'hBFFF);
  tally_frames();
  ok = 1'b1;
  foreach (expected[frame]) begin
    if (!frame_ofs_seen.exists(frame)) frame_ofs_seen[frame] = '0;
    $display("FIGURE frame %0d offset channels 0x%04h expected 0x%04h", frame,
             frame_ofs_seen[frame], expected[frame]);
    if (frame_ofs_seen[frame] != expected[frame]) ok = 1'b0;
  end
  $display("FIGURE deferred transfers %0d, writes at the transfer edge_no %0d",
           u_trk.transfers_deferred, u_trk.transfer_edge_writes);
  finish_test(ok && u_trk.transfers_deferred >= 2 && u_trk.transfer_edge_writes >= 1);
endtask

// Register map of 9.3 (written for at least 6 channels: 0, 3, 4 and 5)
task automatic test_csr();
  logic [31:0] data;
  longint edge_no;
  longint clear_edge;
  logic [31:0] trim_mask;
  trim_mask = mask_trim_value(CFG);
  init_bench(12 * 25_000 + 100_000);
  u_sync.sync_mode = SYNC_MANUAL;
  apply_reset(5);
  // Reset values of every register
  u_bus.expect_read(A_ID, EXP_ID, "ID");
  u_bus.expect_read(A_PARAM0, exp_param0(CFG), "PARAM0");
  u_bus.expect_read(A_PARAM1, exp_param1(CFG), "PARAM1");
  u_bus.expect_read(A_PARAM2, exp_param2(CFG), "PARAM2");
  u_bus.expect_read(A_PARAM3, exp_param3(CFG), "PARAM3");
  u_bus.expect_read(A_CTRL, EXP_CTRL_RST, "CTRL reset");
  u_bus.expect_read(A_FRAME_PERIOD, FRAME_PERIOD_RST, "FRAME_PERIOD reset");
  u_bus.expect_read(A_CH_EN, exp_ch_en_rst(CFG), "CH_EN reset");
  u_bus.expect_read(A_RECAL_EN, EXP_RECAL_EN_RST, "RECAL_EN reset");
  u_bus.expect_read(A_TRIM_LIMIT, CFG.trim_limit_rst, "TRIM_LIMIT reset");
  u_bus.expect_read(A_DM_TIMEOUT, DM_TIMEOUT_MAX, "DM_TIMEOUT reset");
  u_bus.expect_read(A_FLOOR_CODE, CFG.floor_code_rst, "FLOOR_CODE reset");
  u_bus.expect_read(A_SM_TABLE, exp_sm_table_rst(CFG), "SM_TABLE reset");
  u_bus.expect_read(A_STATUS, 32'h0, "STATUS reset");
  u_bus.expect_read(A_IRQ_EN, 32'h0, "IRQ_EN reset");
  u_bus.expect_read(A_LIVE, 32'h0, "LIVE reset (waiting)");
  u_bus.expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM reset");
  u_bus.expect_read(A_DROP_CNT, 32'h0, "DROP_CNT reset");
  u_bus.expect_read(A_SPARE, 32'h0, "SPARE reset");
  for (int ch = 0; ch < NUM_CH; ch++) u_bus.expect_read(A_TRIM0 + CSR_AW'(ch), 32'h0, "TRIM reset");
  // Unmapped addresses read zero, before and after writes to them
  for (int addr = 0; addr < 64; addr++) begin
    if (addr == A_PARAM3) continue;
    if ((addr > A_SPARE && addr < A_TRIM0) || addr >= A_TRIM0 + NUM_CH) begin
      u_bus.expect_read(CSR_AW'(addr), 32'h0, "unmapped");
      u_bus.csr_write(CSR_AW'(addr), 32'hFFFF_FFFF);
      u_bus.expect_read(CSR_AW'(addr), 32'h0, "unmapped after write");
    end
  end
  // Read-only registers ignore writes
  u_bus.csr_write(A_ID, 32'h0);
  u_bus.csr_write(A_PARAM0, 32'h0);
  u_bus.csr_write(A_PARAM1, 32'h0);
  u_bus.csr_write(A_PARAM2, 32'h0);
  u_bus.csr_write(A_PARAM3, 32'h0);
  u_bus.csr_write(A_LIVE, 32'hFFFF_FFFF);
  u_bus.csr_write(A_FRAME_NUM, 32'hFFFF_FFFF);
  u_bus.expect_read(A_ID, EXP_ID, "ID after write");
  u_bus.expect_read(A_PARAM0, exp_param0(CFG), "PARAM0 after write");
  u_bus.expect_read(A_PARAM1, exp_param1(CFG), "PARAM1 after write");
  u_bus.expect_read(A_PARAM2, exp_param2(CFG), "PARAM2 after write");
  u_bus.expect_read(A_PARAM3, exp_param3(CFG), "PARAM3 after write");
  u_bus.expect_read(A_LIVE, 32'h0, "LIVE after write");
  u_bus.expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM after write");
  // Field masks: all ones written, only existing bits read back
  u_bus.csr_write(A_RECAL_EN, 32'hFFFF_FFFF);
  u_bus.expect_read(A_RECAL_EN, ch_mask(CFG), "RECAL_EN bits");
  u_bus.csr_write(A_TRIM_LIMIT, 32'hFFFF_FFFF);
  u_bus.expect_read(A_TRIM_LIMIT, DAC_FULL, "TRIM_LIMIT bits");
  u_bus.csr_write(A_FLOOR_CODE, 32'hFFFF_FFFF);
  u_bus.expect_read(A_FLOOR_CODE, DAC_FULL, "FLOOR_CODE bits");
  u_bus.csr_write(A_SM_TABLE, 32'hFFFF_FFFF);
  u_bus.expect_read(A_SM_TABLE, mask_sm_table(CFG), "SM_TABLE bits (4m+3 reads 0)");
  u_bus.csr_write(A_IRQ_EN, 32'hFFFF_FFFF);
  u_bus.expect_read(A_IRQ_EN, MASK_IRQ_EN, "IRQ_EN bits");
  u_bus.csr_write(A_IRQ_EN, 32'h0);
  // Byteenable: each lane written only when enabled
  u_bus.csr_write(A_CH_EN, 32'h1234_5678, 4'b0101);
  u_bus.expect_read(A_CH_EN, 32'hFF34_FF78 & mask_ch_en(CFG), "CH_EN lanes 0 and 2");
  u_bus.csr_write(A_CH_EN, 32'hA5A5_A5A5, 4'b1000);
  u_bus.expect_read(A_CH_EN, 32'hA534_FF78 & mask_ch_en(CFG), "CH_EN lane 3");
  u_bus.csr_write(A_CH_EN, 32'hFFFF_FFFF, 4'b0000);
  u_bus.expect_read(A_CH_EN, 32'hA534_FF78 & mask_ch_en(CFG), "CH_EN no lanes");
  u_bus.csr_write(A_FRAME_PERIOD, 32'h00AB_CDEF, 4'b0010);
  u_bus.expect_read(A_FRAME_PERIOD, (FRAME_PERIOD_RST & 32'hFFFF_00FF) | 32'h0000_CD00,
                    "FRAME_PERIOD lane 1");
  u_bus.csr_write(A_TRIM_LIMIT, 32'h0000_0155, 4'b0001);
  u_bus.expect_read(A_TRIM_LIMIT, ((DAC_FULL & ~32'hFF) | 32'h55) & DAC_FULL, "TRIM_LIMIT lane 0");
  // Restore the measurement registers for the frames that follow
  u_bus.csr_write(A_CH_EN, 32'hFFFF_FFFF);
  u_bus.csr_write(A_FRAME_PERIOD, FRAME_PERIOD_RST);
  u_bus.csr_write(A_TRIM_LIMIT, 32'd1);
  u_bus.csr_write(A_RECAL_EN, 32'h0000_0001);
  u_bus.csr_write(A_FLOOR_CODE, CFG.floor_code_rst);
  u_bus.csr_write(A_SM_TABLE, exp_sm_table_rst(CFG));
  // Trim preload: pending until the next transfer
  u_bus.csr_write(A_TRIM0 + 3, 32'h0000_05A5);
  u_bus.expect_read(A_TRIM0 + 3, 32'h8000_0000, "TRIM[3] pending, trim_o still 0");
  u_bus.csr_write(A_TRIM0 + 4, 32'h0000_07FF, 4'b0001);
  u_bus.expect_read(A_TRIM0 + 4, 32'h8000_0000, "TRIM[4] pending after a lane-0 write");
  u_bus.csr_write(A_CTRL, 32'h0000_0011);  // FILTER = 1 from the next transfer
  u_bus.expect_read(A_CTRL, 32'h0000_0011, "CTRL FILTER");
  // Interrupt and W1C with SYNC_EARLY: first sync at a known edge
  u_bus.csr_write(A_IRQ_EN, 32'h1 << ST_SYNC_EARLY);
  oxm_plant_set_offset(0, 1000.0);  // ch 0: beta 99 >= TRIM_LIMIT 1 raises a spare request
  u_plant.set_fault(5, FAULT_STUCK_HIGH);
  edge_no = cycle + 20;
  u_sync.sync_schedule(edge_no, 2);
  wait_edge(edge_no + T_FRAME_START);
  u_bus.expect_read(A_TRIM0 + 3, 32'h0000_05A5 & trim_mask, "TRIM[3] loaded at frame start");
  u_bus.expect_read(A_TRIM0 + 4, 32'h0000_00FF & trim_mask, "TRIM[4] lane-0 preload loaded");
  u_bus.expect_read(A_FRAME_NUM, 32'd1, "FRAME_NUM frame 1");
  u_bus.expect_read(A_LIVE, 32'h0000_0001, "LIVE RUNNING");
  // An early sync: STATUS bit 0 at t_s + 2 (a read there sees the old
  // value), irq_o one edge later
  edge_no = u_trk.trk_ref + 2000;
  u_sync.sync_schedule(edge_no, 3);
  u_bus.csr_read_at(A_STATUS, data, edge_no + SYNC_LAT);
  if (data[ST_SYNC_EARLY]) tb_error("STATUS read at the event edge_no already shows SYNC_EARLY");
  u_bus.csr_read(A_STATUS, data);
  if (!data[ST_SYNC_EARLY]) tb_error("SYNC_EARLY not set after an early sync");
  if (u_bus.irq_rise_edge != edge_no + SYNC_LAT + 1)
    tb_error($sformatf(
             "irq_o rose at edge_no %0d, expected %0d", u_bus.irq_rise_edge, edge_no + SYNC_LAT + 1
             ));
  u_bus.csr_write(A_STATUS, 32'h0000_0001, 4'b0000);
  u_bus.csr_read(A_STATUS, data);
  if (!data[ST_SYNC_EARLY]) tb_error("W1C with no lanes cleared SYNC_EARLY");
  u_bus.csr_write(A_STATUS, 32'h0000_0001);
  clear_edge = cycle;
  wait_cycles(2);
  if (u_bus.irq_fall_edge != clear_edge + 1)
    tb_error($sformatf(
             "irq_o fell at edge_no %0d, expected %0d", u_bus.irq_fall_edge, clear_edge + 1));
  u_bus.csr_read(A_STATUS, data);
  if (data[ST_SYNC_EARLY]) tb_error("SYNC_EARLY not cleared by W1C");
  u_bus.csr_write(A_IRQ_EN, 32'h0000_001F);
  // ERROR (stuck channel 5) and SPARE (channel 0) within frame 1
  wait_edge(slot_edge(5, C_PUSH_OFS) + 2);
  u_bus.csr_read(A_STATUS, data);
  if (!data[ST_ERROR]) tb_error("STATUS.ERROR not set after a stuck-high record");
  u_bus.csr_read(A_SPARE, data);
  if (data != 32'h1) tb_error($sformatf("SPARE reads 0x%0h, expected channel 0", data));
  if (!data[0] || !dif.spare_req_o[0]) tb_error("spare_req_o[0] not raised");
  u_bus.csr_write(A_SPARE, 32'h0000_0001);
  if (dif.spare_req_o[0]) tb_error("spare_req_o[0] not cleared at the W1C edge_no");
  u_bus.csr_write(A_STATUS, 32'h0000_001F);
  // SYNC_MISSING: no sync, the deadline P starts a free-running frame
  wait_frame(2);
  u_bus.csr_read(A_STATUS, data);
  if (!data[ST_SYNC_MISSING]) tb_error("SYNC_MISSING not set by a free-running frame");
  u_bus.csr_read(A_LIVE, data);
  if (data != 32'h3) tb_error($sformatf("LIVE 0x%0h, expected RUNNING and FREE_RUN", data));
  // DROP with a stalled sink; DROP_CNT cleared by any write
  u_sink.sink_mode = SINK_NEVER;
  wait_frame(3);
  u_sync.sync_schedule(u_trk.trk_ref + u_trk.trk_period - 10, 2);  // frame 4 from a sync
  wait_frame(4);
  u_bus.csr_read(A_DROP_CNT, data);
  if (data == 0) tb_error("DROP_CNT zero after a stalled frame");
  u_bus.csr_read(A_STATUS, data);
  if (!data[ST_DROP]) tb_error("STATUS.DROP not set");
  u_bus.csr_read(A_LIVE, data);
  if (data != 32'h1) tb_error($sformatf("LIVE 0x%0h, expected RUNNING only", data));
  u_bus.csr_write(A_DROP_CNT, 32'h0000_0000, 4'b0001);
  u_bus.expect_read(A_DROP_CNT, 32'h0, "DROP_CNT cleared by a write of zero (WC)");
  u_sink.sink_mode = SINK_ALWAYS;
  u_bus.csr_write(A_STATUS, 32'h0000_001F);
  u_bus.csr_write(A_IRQ_EN, 32'h0);
  wait_cycles(2);
  if (dif.irq_o) tb_error("irq_o high with IRQ_EN clear");
  // STOPPED: clearing ENABLE ends at the busy window
  u_bus.csr_write(A_CTRL, 32'h0000_0000);
  wait_edge(u_trk.trk_ref + FRAME_BUSY + SYNC_LAT + 10);
  u_bus.expect_read(A_LIVE, 32'h0000_0004, "LIVE STOPPED");
  u_bus.csr_write(A_CTRL, 32'h0000_0001);
  // frame_sched samples the new ENABLE at the edge after the write edge,
  // where STOPPED falls; a read sampled there still sees it set.
  u_bus.expect_read(A_LIVE, 32'h0000_0004, "LIVE at the edge that leaves STOPPED");
  u_bus.expect_read(A_LIVE, 32'h0000_0000, "LIVE waiting after STOPPED");
  wait_cycles(10);
  u_sink.drain(3000);
  finish_test(1'b1);
endtask

// CTRL written with byte lane 0 off (9.1, 9.3): ENABLE, HOLD and FILTER all
// lie in lane 0, so such a write changes nothing; a lane-0 write changes
// all three. Comparator noise makes the active FILTER visible in every
// decision, which the cycle reference checks at every edge.
task automatic test_ctrl_lane0_off();
  logic [31:0] data;
  int frame_filter[5];
  int expected_filter[5];
  logic [NUM_CH-1:0] expected_ofs[int];
  bit ok;
  init_bench(6 * FRAME_EST + 30_000);
  u_plant.plan_mode = PLAN_UNIFORM;
  oxm_plant_set_noise(1.0);
  plan_all(1);
  apply_reset(5);
  // Frame 1: lanes 1..3 only, data that would stop the engine, set HOLD
  // and FILTER = 3. A CH_EN write shows that the next transfer still
  // happens (HOLD unchanged).
  wait_frame(1);
  frame_filter[1] = int'(u_trk.mir_filter_act);
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_CTRL, 32'hFFFF_FF32, 4'b1110);
  u_bus.expect_read(A_CTRL, EXP_CTRL_RST, "CTRL after a write with lane 0 off");
  u_bus.csr_write(A_CH_EN, 32'hFFFF_FFFE);  // channel 0 offset off from frame 2
  u_bus.expect_read(A_LIVE, 32'h0000_0001, "LIVE RUNNING after the lane-0-off write");
  // Frame 2: lane 0 alone sets FILTER = 2 (bits of other lanes ignored)
  wait_frame(2);
  frame_filter[2] = int'(u_trk.mir_filter_act);
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_CTRL, 32'hFFFF_FF21, 4'b0001);
  u_bus.expect_read(A_CTRL, 32'h0000_0021, "CTRL after a lane-0 write");
  // Frame 3: no lanes, then lanes 1..3 with ENABLE = 0, HOLD = 1, FILTER = 1
  wait_frame(3);
  frame_filter[3] = int'(u_trk.mir_filter_act);
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_CTRL, 32'h0000_0000, 4'b0000);
  u_bus.csr_write(A_CTRL, 32'h0000_0012, 4'b1110);
  u_bus.expect_read(A_CTRL, 32'h0000_0021, "CTRL after writes without lane 0");
  wait_frame(4);
  frame_filter[4] = int'(u_trk.mir_filter_act);
  u_bus.expect_read(A_LIVE, 32'h0000_0001, "LIVE RUNNING in frame 4");
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  u_plant.plan_mode = PLAN_NONE;
  u_sink.drain(2000);
  expected_filter = '{0, 0, 0, 2, 2};
  expected_ofs[1] = '1;
  expected_ofs[2] = ~NUM_CH'(1);
  expected_ofs[3] = ~NUM_CH'(1);
  expected_ofs[4] = ~NUM_CH'(1);
  tally_frames();
  ok = u_trk.trk_frames == 4 && u_trk.trk_missing == 0 && u_trk.stopped_syncs == 0;
  for (int frame = 1; frame <= 4; frame++) begin
    if (!frame_ofs_seen.exists(frame)) frame_ofs_seen[frame] = '0;
    $display(
        "FIGURE frame %0d: active FILTER %0d (expected %0d), offset channels 0x%04h (expected 0x%04h)",
        frame, frame_filter[frame], expected_filter[frame], frame_ofs_seen[frame],
        expected_ofs[frame]);
    if (frame_filter[frame] != expected_filter[frame]) ok = 1'b0;
    if (frame_ofs_seen[frame] != expected_ofs[frame]) ok = 1'b0;
  end
  $display("FIGURE records %0d, expected %0d", u_sb.records_accepted, 8 * NUM_CH - 3);
  finish_test(ok && u_sb.records_accepted == 8 * NUM_CH - 3);
endtask

// TRIM[k] written while its preload is pending (9.2, 9.3, 7): a write
// sampled at the transfer edge lands in the preload value at that edge
// while the transfer loads the value held before it, and pending stays set
// for the next transfer; a write at t = 2 merges into the pending value
// and is loaded at t = 3; a write with lanes 2 and 3 only is no preload.
task automatic check_trim(int ch, logic [31:0] value, bit pending, string what);
  logic [31:0] data;
  if (32'(dif.trim_o[ch]) !== value)
    tb_error($sformatf("%s: trim_o[%0d] 0x%0h, expected 0x%0h", what, ch, dif.trim_o[ch], value));
  u_bus.csr_read(A_TRIM0 + CSR_AW'(ch), data);
  if (data !== (value | (32'(pending) << TRIM_PENDING_BIT)))
    tb_error($sformatf(
             "%s: TRIM[%0d] reads 0x%08h, expected 0x%08h",
             what,
             ch,
             data,
             value | (32'(pending) << TRIM_PENDING_BIT)
             ));
  $display("FIGURE %s: trim_o[%0d] 0x%0h pending %0d", what, ch, dif.trim_o[ch], data[31]);
endtask

// Sync edge of the next frame, read from the sync plan near the frame's end
task automatic next_sync_edge(output longint sync_edge);
  wait_edge(u_trk.trk_ref + FRAME_BUSY - 100);
  sync_edge = 0;
  if (u_sync.sync_q.size() == 0) tb_error("no sync planned for the next frame");
  else sync_edge = u_sync.sync_q[0].edge_no;
endtask

task automatic test_trim_pending_transfer();
  logic [31:0] mask;
  logic [31:0] value[8];
  longint sync_edge;
  int ch_a;
  int ch_b;
  int edge_writes;
  mask = mask_trim_value(CFG);
  ch_a = 1 % int'(NUM_CH);
  ch_b = 2 % int'(NUM_CH);
  value = '{
      32'h5A5 & mask,
      32'h2C3 & mask,
      32'h13C & mask,
      32'h6E1 & mask,
      32'h4B7 & mask,
      32'h758 & mask,
      32'h0F0 & mask,
      32'h3FF & mask
  };
  init_bench(9 * FRAME_EST + 30_000);
  u_plant.plan_mode = PLAN_UNIFORM;  // RECAL_EN stays 0: trims move by preload only
  plan_all(1);
  apply_reset(5);
  // Frame 1: value 0 pending; frame 2's transfer edge: value 1 written
  wait_frame(1);
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_TRIM0 + CSR_AW'(ch_a), value[0]);
  check_trim(ch_a, 0, 1'b1, "value 0 pending in frame 1");
  next_sync_edge(sync_edge);
  edge_writes = u_trk.transfer_edge_writes;
  u_bus.csr_write_at(A_TRIM0 + CSR_AW'(ch_a), value[1], 4'hF, sync_edge + T_FRAME_START);
  if (32'(dif.trim_o[ch_a]) !== value[0])
    tb_error("the transfer edge did not load the value held before it");
  check_trim(ch_a, value[0], 1'b1, "frame 2: value 0 loaded, value 1 pending");
  // Frame 3: value 1 loaded
  wait_frame(3);
  check_trim(ch_a, value[1], 1'b0, "frame 3: value 1 loaded");
  // Frame 3: value 2 pending, merged at frame 4's t = 2 with value 3 in lane 0
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_TRIM0 + CSR_AW'(ch_a), value[2]);
  next_sync_edge(sync_edge);
  u_bus.csr_write_at(A_TRIM0 + CSR_AW'(ch_a), value[3], 4'b0001, sync_edge + SYNC_LAT);
  wait_frame(4);
  check_trim(ch_a, ((value[2] & ~32'hFF) | (value[3] & 32'hFF)) & mask, 1'b0,
             "frame 4: t = 2 write merged and loaded");
  // Frame 4: value 4 pending on channel b; frame 5's transfer edge: lane 1 of value 5
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_TRIM0 + CSR_AW'(ch_b), value[4]);
  next_sync_edge(sync_edge);
  u_bus.csr_write_at(A_TRIM0 + CSR_AW'(ch_b), value[5], 4'b0010, sync_edge + T_FRAME_START);
  check_trim(ch_b, value[4], 1'b1, "frame 5: value 4 loaded, lane-1 write pending");
  wait_frame(6);
  check_trim(ch_b, ((value[4] & 32'hFF) | (value[5] & ~32'hFF)) & mask, 1'b0,
             "frame 6: lane 1 merged into value 4 and loaded");
  // Frame 6: value 6 pending; frame 7's transfer edge: lanes 2 and 3 only
  wait_edge(u_trk.trk_ref + MID_FRAME);
  u_bus.csr_write(A_TRIM0 + CSR_AW'(ch_a), value[6]);
  next_sync_edge(sync_edge);
  u_bus.csr_write_at(A_TRIM0 + CSR_AW'(ch_a), value[7], 4'b1100, sync_edge + T_FRAME_START);
  check_trim(ch_a, value[6], 1'b0, "frame 7: value 6 loaded, lanes 2-3 write no preload");
  wait_frame(8);
  check_trim(ch_a, value[6], 1'b0, "frame 8: trim holds");
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  u_plant.plan_mode = PLAN_NONE;
  u_sink.drain(2000);
  $display("FIGURE writes at the transfer edge %0d (expected 3)",
           u_trk.transfer_edge_writes - edge_writes);
  finish_test(u_trk.transfer_edge_writes - edge_writes == 3);
endtask

// The reset bank in the free-running frames after reset (9.3, 4.3): no
// sync, so frame 1 starts at t = P of the virtual frame and frame 2 at P
// after it. Frame 1 runs on the reset values alone: FILTER 1 sample (noise
// on, checked at every edge by the model), CH_EN all (2 records per
// channel), RECAL_EN none (trims stay 0), DM_TIMEOUT = DM_TIMEOUT_MAX (a
// finish seen at T is captured, one cycle later is INCOMPLETE), FLOOR_CODE
// (the status rule of 5.3 on each record), SM_TABLE (the SM pattern of
// every setting searched), FRAME_PERIOD (the reference edges). RECAL_EN is
// written in frame 1, so frame 2 shows the reset TRIM_LIMIT.
task automatic test_reset_bank_free_run();
  logic [31:0] data;
  record_t rec;
  longint first_strobe;
  longint expected_ref;
  int period;
  int ch_floor;
  int ch_ok;
  int ch_sm;
  int ch_in_time;
  int ch_late;
  int sm_checked;
  int frame1_records;
  int spare_expected;
  logic [TRIM_W-1:0] trim_expected[NUM_CH];
  bit ok;
  period = (FRAME_PERIOD_RST > FRAME_SPACING) ? int'(FRAME_PERIOD_RST) : int'(FRAME_SPACING);
  ch_floor = 0;
  ch_ok = 1 % int'(NUM_CH);
  ch_sm = 2 % int'(NUM_CH);
  ch_in_time = 3 % int'(NUM_CH);
  ch_late = 4 % int'(NUM_CH);
  init_bench(longint'(4) * (period + 1000) + 30_000);
  u_sync.sync_mode = SYNC_MANUAL;
  oxm_plant_set_noise(1.0);
  for (int ch = 0; ch < NUM_CH; ch++) begin
    oxm_plant_set_offset(ch, (ch % 2 ? -1.0 : 1.0) * real'(10 + 7 * ch) * lsb_uv(CFG));
  end
  // Just under and just over the floor (codes floor - 2 and floor + 1),
  // and an offset found only in the last setting
  oxm_plant_set_offset(ch_floor, (real'(CFG.floor_code_rst) - 1.0) * lsb_uv(CFG));
  oxm_plant_set_offset(ch_ok, (real'(CFG.floor_code_rst) + 2.0) * lsb_uv(CFG));
  oxm_plant_set_offset(ch_sm, 0.9 * real'(full_max_lsb(CFG)) * lsb_uv(CFG));
  // Finish seen exactly at T = DM_TIMEOUT_MAX, and one edge after it
  oxm_plant_set_delay(ch_in_time, DM_NORMAL, int'(DM_TIMEOUT_MAX - SYNC_LAT),
                      (1 << (TDC_TAPS / 2)) - 1);
  oxm_plant_set_delay(ch_late, DM_NORMAL, int'(DM_TIMEOUT_MAX - SYNC_LAT) + 1,
                      (1 << (TDC_TAPS / 2)) - 1);
  apply_reset(5);
  ok = 1'b1;
  // Frame 1 at t = P of the virtual frame, whose t = 3 is release + 2
  expected_ref = release_edge - 1 + period;
  wait_frame(1);
  if (u_trk.trk_ref != expected_ref || !u_trk.trk_free_run) begin
    ok = 1'b0;
    tb_error($sformatf(
             "frame 1 reference edge %0d free-running %0d, expected %0d",
             u_trk.trk_ref,
             u_trk.trk_free_run,
             expected_ref
             ));
  end
  u_bus.csr_read(A_STATUS, data);
  if (!data[ST_SYNC_MISSING]) tb_error("SYNC_MISSING not set by the first free-running frame");
  u_bus.expect_read(A_LIVE, 32'h0000_0003, "LIVE RUNNING and FREE_RUN in frame 1");
  u_bus.csr_write(A_RECAL_EN, ch_mask(CFG));  // acts in frame 2
  // Slot strobe of slot 0 at SYNC_OFS after the reference edge
  first_strobe = -1;
  while (cycle < expected_ref + SYNC_OFS + 2) begin
    if (dif.slot_strobe_o && first_strobe < 0) first_strobe = cycle;
    wait_cycles(1);
  end
  if (first_strobe != expected_ref + SYNC_OFS)
    tb_error($sformatf(
             "first slot strobe at edge %0d, expected %0d", first_strobe, expected_ref + SYNC_OFS));
  // The reset SM table drives every setting's pattern while it is searched:
  // the offset of ch_sm is found only in the last setting, in its S = 0 search
  sm_checked = 0;
  for (int step = 0; step < int'(STEPS) - int'(DAC_BITS); step++) begin
    wait_edge(slot_edge(ch_sm, C_FIRST_STEP + step * STEP_CYC));
    if (dif.sm_o !== sm_pattern(SM_TABLE_RST, step / (2 * int'(DAC_BITS))))
      tb_error($sformatf(
               "step %0d: sm_o %0d, reset SM_TABLE gives %0d",
               step,
               dif.sm_o,
               sm_pattern(
                   SM_TABLE_RST, step / (2 * int'(DAC_BITS))
               )
               ));
    sm_checked++;
  end
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  for (int ch = 0; ch < NUM_CH; ch++) begin
    if (dif.trim_o[ch] !== '0) tb_error($sformatf("trim_o[%0d] moved with RECAL_EN reset", ch));
  end
  if (dif.spare_req_o !== '0) tb_error("spare request in frame 1");
  // Frame 2: around the reset TRIM_LIMIT, and beyond setting 0 (full trim)
  oxm_plant_set_offset(ch_floor, (real'(CFG.trim_limit_rst) + 3.5) * lsb_uv(CFG));
  oxm_plant_set_offset(ch_ok, -(real'(CFG.trim_limit_rst) - 2.5) * lsb_uv(CFG));
  wait_frame(2);
  if (u_trk.trk_ref != expected_ref + period || !u_trk.trk_free_run)
    tb_error($sformatf(
             "frame 2 reference edge %0d, expected %0d", u_trk.trk_ref, expected_ref + period));
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  u_sink.drain(2000);
  // Records of both frames against the reset bank's rules
  frame1_records = 0;
  spare_expected = 0;
  for (int ch = 0; ch < NUM_CH; ch++) trim_expected[ch] = '0;
  foreach (u_sb.rec_q[idx]) begin
    rec = u_sb.rec_q[idx].rec;
    if (!rec.free_run) tb_error("record of a free-running frame without the free-run flag");
    if (rec.frame == 1) frame1_records++;
    if (rec.kind == KIND_OFFSET && rec.status inside {OFS_OK, OFS_BELOW_FLOOR} &&
        rec.beta != 0) begin
      if ((rec.setting == 0 && rec.beta < CFG.floor_code_rst) != (rec.status == OFS_BELOW_FLOOR))
        tb_error($sformatf(
                 "frame %0d ch %0d: status %s for beta %0d setting %0d, floor %0d",
                 rec.frame,
                 rec.channel,
                 ofs_status_name(
                     int'(rec.status)
                 ),
                 rec.beta,
                 rec.setting,
                 CFG.floor_code_rst
                 ));
      if (rec.frame == 2) begin
        trim_expected[rec.channel] = {
          rec.sign, (rec.setting == 0) ? DAC_BITS'(rec.beta) : DAC_BITS'(DAC_FULL)
        };
        if (trim_expected[rec.channel][DAC_BITS-1:0] >= CFG.trim_limit_rst)
          spare_expected |= 1 << rec.channel;
      end
    end
    if (rec.frame == 1 && rec.kind == KIND_OFFSET && rec.channel == ch_sm &&
        rec.setting != SM_SETTINGS - 1)
      tb_error($sformatf("ch %0d found in setting %0d, not the last", ch_sm, rec.setting));
    if (rec.frame == 1 && rec.kind == KIND_DELAY && rec.channel == ch_in_time &&
        rec.status == DLY_INCOMPLETE)
      tb_error("finish seen at the reset DM_TIMEOUT not captured");
    if (rec.frame == 1 && rec.kind == KIND_DELAY && rec.channel == ch_late &&
        rec.status != DLY_INCOMPLETE)
      tb_error("finish seen after the reset DM_TIMEOUT not INCOMPLETE");
  end
  for (int ch = 0; ch < NUM_CH; ch++) begin
    if (dif.trim_o[ch] !== trim_expected[ch])
      tb_error($sformatf(
               "frame 2 trim_o[%0d] 0x%0h, expected 0x%0h", ch, dif.trim_o[ch], trim_expected[ch]));
  end
  if (32'(dif.spare_req_o) !== 32'(spare_expected))
    tb_error($sformatf(
             "spare_req_o 0x%0h, reset TRIM_LIMIT %0d gives 0x%0h",
             dif.spare_req_o,
             CFG.trim_limit_rst,
             spare_expected
             ));
  $display("FIGURE frame 1 reference edge %0d (expected %0d), first strobe %0d; frame 2 at +%0d",
           expected_ref, release_edge - 1 + period, first_strobe, period);
  $display("FIGURE frame 1 records %0d (expected %0d), SM patterns checked %0d", frame1_records,
           2 * NUM_CH, sm_checked);
  $display("FIGURE frame 2 spare requests 0x%0h (TRIM_LIMIT %0d)", dif.spare_req_o,
           CFG.trim_limit_rst);
  finish_test(
      ok && frame1_records == 2 * NUM_CH && u_trk.trk_missing == 2 &&
              u_strobe.strobes_checked == 2 * NUM_CH && spare_expected != 0 &&
              spare_expected != ch_mask(
      CFG));
endtask
