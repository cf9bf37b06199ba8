// Delay-readout test: every code, the statuses and the timeout clamp
// (section 6). Included in tb_tests.

// All 2^TDC_TAPS codes up to 14 taps, one per channel and frame; at 15
// taps (32,768 codes) a sample of 2,048 drawn from the seed, plus zero,
// all ones and every thermometer code. Then the specials: never finishing, finish high
// at the enable, finish just within and just after a short DM_TIMEOUT, the
// earliest finish with all taps set, and DM_TIMEOUT above its clamp.
localparam int FULL_CODE_LIMIT = 1 << 14;
localparam int CODE_SAMPLE = 2048;

task automatic test_delay_codes();
  bit code_listed[int];
  bit code_seen[int];
  int codes_total;
  int codes_expected;
  int special_frame;
  int timeout_first;
  int timeout_last;
  int short_timeout;
  int thermo_part;
  int early_next_finish;
  int chk_frame[7];
  int chk_ch[7];
  int chk_status[7];
  string chk_what[7];
  bit ok;
  short_timeout = (200 < int'(DM_TIMEOUT_MAX) / 2) ? 200 : int'(DM_TIMEOUT_MAX) / 2;
  thermo_part = (1 << (TDC_TAPS - 2)) - 1;  // 0x3F at 8 taps: OK, not overrange
  early_next_finish = (500 < int'(DM_TIMEOUT_MAX - SYNC_LAT)) ? 500 :
      int'(DM_TIMEOUT_MAX - SYNC_LAT);
  // The budget follows from the code list, set below before time moves on
  init_bench(FAR_EDGE);
  // The list of codes, in frame and channel order
  if ((1 << TDC_TAPS) <= FULL_CODE_LIMIT) begin
    // 37 is odd, so i x 37 runs through every code once
    for (int code_idx = 0; code_idx < (1 << TDC_TAPS); code_idx++)
    u_plant.dly_codes.push_back((code_idx * 37) & int'(TDC_FULL));
  end else begin
    for (int code_idx = 0; code_idx < CODE_SAMPLE; code_idx++)
    u_plant.dly_codes.push_back(int'(rnd32()) & int'(TDC_FULL));
    for (int taps = 0; taps <= TDC_TAPS; taps++) u_plant.dly_codes.push_back((1 << taps) - 1);
    $display("FIGURE code sample: %0d random codes of %0d (seed %0d), zero, all ones, thermometers",
             CODE_SAMPLE, 1 << TDC_TAPS, seed);
  end
  foreach (u_plant.dly_codes[code_idx]) code_listed[u_plant.dly_codes[code_idx]] = 1'b1;
  codes_expected = code_listed.num();
  u_plant.dly_code_frames = (u_plant.dly_codes.size() + int'(NUM_CH) - 1) / int'(NUM_CH);
  special_frame = u_plant.dly_code_frames + 1;
  // Five specials: the default layout with five channels or more, else one
  // frame each on channel 0 (the two timeout cases in consecutive frames);
  // the two clamp cases (5, 6) follow the timeout frames, set below
  if (NUM_CH >= 5) begin
    chk_frame = '{
        special_frame,
        special_frame,
        special_frame + 1,
        special_frame + 1,
        special_frame + 1,
        0,
        0
    };
    chk_ch = '{0, 1, 2, 3, 4, 0, 0};
  end else begin
    chk_frame = '{
        special_frame,
        special_frame + 1,
        special_frame + 4,
        special_frame + 2,
        special_frame + 3,
        0,
        0
    };
    chk_ch = '{0, 0, 0, 0, 0, 0, 0};
  end
  chk_status = '{
      DLY_INCOMPLETE,
      DLY_EARLY_FINISH,
      DLY_OK,
      DLY_INCOMPLETE,
      DLY_OVERRANGE,
      DLY_OK,
      DLY_INCOMPLETE
  };
  chk_what = '{
      "never-finishing channel not INCOMPLETE",
      "early-finish channel not EARLY_FINISH",
      "finish just within DM_TIMEOUT not captured",
      "finish just after DM_TIMEOUT not INCOMPLETE",
      "earliest finish with all taps not OVERRANGE",
      "finish at DM_TIMEOUT_MAX under a larger DM_TIMEOUT not captured",
      "finish after DM_TIMEOUT_MAX under a larger DM_TIMEOUT not INCOMPLETE"
  };
  timeout_first = chk_frame[2] < chk_frame[3] ? chk_frame[2] : chk_frame[3];
  timeout_last = chk_frame[2] > chk_frame[3] ? chk_frame[2] : chk_frame[3];
  // DM_TIMEOUT written above DM_TIMEOUT_MAX acts from frame timeout_last + 1:
  // the limit is DM_TIMEOUT_MAX all the same (section 6), checked on channel 0
  // just at it and one cycle after it
  chk_frame[5] = timeout_last + 1;
  chk_frame[6] = timeout_last + 2;
  chk_ch[5] = 0;
  chk_ch[6] = 0;
  u_plant.dly_specials.push_back('{chk_frame[0], chk_ch[0], DM_NEVER, 0, 8'h0F & TDC_FULL});
  u_plant.dly_specials.push_back('{chk_frame[1], chk_ch[1], DM_EARLY, 0, 8'h07 & TDC_FULL});
  u_plant.dly_specials.push_back('{chk_frame[1] + 1, chk_ch[1], DM_NORMAL, early_next_finish,
                                 8'h07 & TDC_FULL});
  // Pin high at slot cycle F is seen at F + 2: F = T - 2 just meets T
  u_plant.dly_specials.push_back('{chk_frame[2], chk_ch[2], DM_NORMAL, short_timeout - SYNC_LAT,
                                 thermo_part});
  u_plant.dly_specials.push_back('{chk_frame[3], chk_ch[3], DM_NORMAL, short_timeout - SYNC_LAT + 1,
                                 thermo_part});
  u_plant.dly_specials.push_back('{chk_frame[4], chk_ch[4], DM_NORMAL, 1, TDC_FULL});
  u_plant.dly_specials.push_back('{chk_frame[5], chk_ch[5], DM_NORMAL,
                                 int'(DM_TIMEOUT_MAX) - SYNC_LAT, thermo_part});
  u_plant.dly_specials.push_back('{chk_frame[6], chk_ch[6], DM_NORMAL,
                                 int'(DM_TIMEOUT_MAX) - SYNC_LAT + 1, thermo_part});
  u_seq.cycle_budget = longint'(timeout_last + 4) * FRAME_EST + 30_000;
  u_plant.plan_mode  = PLAN_DELAY_CODES;
  plan_all(1);
  apply_reset(5);
  // Each write is sampled after the frame-start edge of the frame in
  // progress, so it acts in the next frame (9.2). The edge is the tracker's:
  // t = 3, or later where the previous frame's last slot still runs (4.3;
  // t = 4,069 at the max configuration, whose syncs come FRAME_CYC apart).
  wait_frame(timeout_first - 1);
  wait_edge(u_trk.trk_start_edge + 100);
  u_bus.csr_write(A_DM_TIMEOUT, short_timeout);  // acts in the first timeout frame
  if (u_trk.trk_frame_num != timeout_first - 1)
    tb_error("DM_TIMEOUT write not sampled in the frame before the first timeout frame");
  wait_frame(timeout_last);
  wait_edge(u_trk.trk_start_edge + 100);
  u_bus.csr_write(A_DM_TIMEOUT, CFG.timeout_mask);  // above the limit: clamped from the next frame
  if (u_trk.trk_frame_num != timeout_last)
    tb_error("DM_TIMEOUT write not sampled in the last timeout frame");
  wait_frame(timeout_last + 3);
  wait_edge(u_trk.trk_ref + FRAME_BUSY);
  u_plant.plan_mode = PLAN_NONE;
  u_sink.drain(2000);
  ok = 1'b1;
  codes_total = 0;
  foreach (u_sb.rec_q[idx]) begin
    record_t rec;
    int code;
    rec = u_sb.rec_q[idx].rec;
    if (rec.kind != KIND_DELAY) continue;
    if (rec.frame >= 1 && rec.frame <= u_plant.dly_code_frames) begin
      code = u_plant.dly_code_at(int'(rec.frame), int'(rec.channel));
      code_seen[code] = 1'b1;
      if ({rec.status, rec.taps} != decode_delay_code(code, TDC_TAPS)) ok = 1'b0;
    end
    for (int special = 0; special < 7; special++) begin
      if (rec.frame == chk_frame[special] && rec.channel == chk_ch[special] &&
          rec.status != chk_status[special]) begin
        ok = 1'b0;
        tb_error(chk_what[special]);
      end
    end
  end
  codes_total = code_seen.num();
  $display("FIGURE distinct codes decoded %0d of %0d", codes_total, codes_expected);
  $display("FIGURE delay statuses OK %0d OVERRANGE %0d BUBBLE %0d INCOMPLETE %0d EARLY_FINISH %0d",
           u_sb.dly_status_count[0], u_sb.dly_status_count[1], u_sb.dly_status_count[2],
           u_sb.dly_status_count[3], u_sb.dly_status_count[4]);
  finish_test(
      ok && codes_total == codes_expected && u_sb.dly_checked == u_sb.dly_status_count[0] +
              u_sb.dly_status_count[1] + u_sb.dly_status_count[2] + u_sb.dly_status_count[3] +
              u_sb.dly_status_count[4]);
endtask
