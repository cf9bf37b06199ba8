// tb_frame_tracker: an independent reading of section 4 (frame accept,
// early sync, free-run deadline, STOPPED, frame start deferred behind the
// previous frame's last slot, shadow transfer of the registers that shape
// timing) giving the reference edge of every frame and the expected strobe,
// switch and monitor-enable waveforms. Frames are spaced by FRAME_SPACING or
// more; where SYNC_OFS exceeds FRAME_CYC, a frame's slots can all follow the
// next frame's reference edge, and at SYNC_OFS = FRAME_CYC + 1 .. + 5 the
// last edges of its last slot can follow the reference edge after that one,
// so three frames are tracked: the current one, the previous one (the tail)
// and the one before it while it still has slot edges.
module tb_frame_tracker
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"

  // Slot cycles from a slot's records pushed (C_SLOT_DONE) to its end
  localparam int SLOT_TAIL = int'(SLOT_CYC) - (int'(C_PUSH_DLY) + 1);

  bit trk_valid;  // a frame (real or virtual) is in progress
  bit trk_virtual;
  bit trk_stopped;
  longint trk_ref;  // reference edge t = 0
  int trk_period;  // P of the current frame
  bit trk_free_run;
  int trk_frame_num;
  longint trk_start_edge;  // frame-start edge of the current frame (4.3)
  // The previous frame while its last slot and busy window run on
  bit tail_valid;
  longint tail_ref;
  int tail_frame_num;
  // The frame before the tail while it has slot edges left
  bit old_valid;
  longint old_ref;
  int old_frame_num;
  int trk_deferred_starts;  // frames whose frame start came after t = 3
  int trk_tail_syncs;  // syncs accepted at FRAME_SPACING <= t < FRAME_BUSY
  int trk_last_early;  // syncs at t = FRAME_SPACING - 1 (the latest early one)
  bit trk_sync_prev;
  int trk_early_syncs;
  int trk_missing;
  int trk_deadline_syncs;
  int trk_frames;
  int stopped_syncs;
  bit rst_seen_low;
  // Mirror of the registers the tracker needs (shadow and active banks)
  bit mir_enable;
  bit mir_hold;
  logic [31:0] mir_period_sh;
  logic [31:0] mir_period_act;
  logic [31:0] mir_chen_sh;
  logic [31:0] mir_chen_act;
  logic [31:0] mir_tmo_sh;
  logic [31:0] mir_tmo_act;
  logic [1:0] mir_filter_sh;
  logic [1:0] mir_filter_act;
  int transfers_deferred;
  int transfer_edge_writes;
  // Expected outputs for the last edge
  bit exp_strobe;
  logic [NUM_CH-1:0] exp_sw;
  logic [NUM_CH-1:0] exp_dm_en;
  bit exp_in_slot;
  int exp_frame_num;
  int exp_slot;
  int exp_cyc;

  // CH_EN: offset bit k at k, delay bit k at 16 + k (9.3)
  function automatic bit ofs_enabled(int ch);
    return mir_chen_act[ch];
  endfunction

  function automatic bit dly_enabled(int ch);
    return mir_chen_act[16+ch];
  endfunction

  function automatic int clamp_period(logic [31:0] period);
    int value;
    value = int'(period & MASK_FRAME_PERIOD);
    return (value < int'(FRAME_SPACING)) ? int'(FRAME_SPACING) : value;
  endfunction

  function automatic void shadow_transfer();
    mir_period_act = mir_period_sh;
    mir_chen_act = mir_chen_sh;
    mir_tmo_act = mir_tmo_sh;
    mir_filter_act = mir_filter_sh;
  endfunction

  function automatic void mirror_reset();
    mir_enable = 1'b1;
    mir_hold = 1'b0;
    mir_period_sh = FRAME_PERIOD_RST;
    mir_chen_sh = exp_ch_en_rst(CFG);
    mir_tmo_sh = DM_TIMEOUT_MAX;
    mir_filter_sh = 2'd0;
    shadow_transfer();
  endfunction

  function automatic void mirror_write(logic [CSR_AW-1:0] address, logic [31:0] data,
                                       logic [3:0] byteenable);
    logic [31:0] lanes;
    lanes = lane_mask(byteenable);
    case (address)
      A_CTRL: begin
        if (byteenable[0]) begin
          mir_enable = data[0];
          mir_hold = data[1];
          mir_filter_sh = data[5:4];
        end
      end
      A_FRAME_PERIOD:
      mir_period_sh = ((mir_period_sh & ~lanes) | (data & lanes)) & MASK_FRAME_PERIOD;
      A_CH_EN: mir_chen_sh = ((mir_chen_sh & ~lanes) | (data & lanes)) & mask_ch_en(CFG);
      A_DM_TIMEOUT: mir_tmo_sh = ((mir_tmo_sh & ~lanes) | (data & lanes)) & CFG.timeout_mask;
      default: ;
    endcase
  endfunction

  // The frame that starts at edge_no (t = 0) keeps the current one as the tail
  // while that one is busy; its frame start waits for the tail's last slot
  // to push its records (4.3): t = max(3, FRAME_BUSY - SLOT_TAIL - t_r).
  function automatic void start_frame(longint edge_no, bit free_run, bit at_deadline);
    longint t_r;
    longint start_t;
    start_t = T_FRAME_START;
    // The tail becomes the old frame while its slots run on
    old_valid = tail_valid && (edge_no - tail_ref < longint'(FRAME_BUSY));
    old_ref = tail_ref;
    old_frame_num = tail_frame_num;
    tail_valid = 1'b0;
    if (trk_valid && !trk_virtual) begin
      t_r = edge_no - trk_ref;
      if (t_r <= longint'(FRAME_BUSY) + SYNC_LAT - 1) begin
        tail_valid = 1'b1;
        tail_ref = trk_ref;
        tail_frame_num = trk_frame_num;
      end
      if (longint'(FRAME_BUSY) - SLOT_TAIL - t_r > start_t)
        start_t = longint'(FRAME_BUSY) - SLOT_TAIL - t_r;
      if (!free_run && t_r < longint'(FRAME_BUSY)) trk_tail_syncs++;
    end
    if (start_t > T_FRAME_START) trk_deferred_starts++;
    trk_start_edge = edge_no + start_t;
    trk_valid = 1'b1;
    trk_virtual = 1'b0;
    trk_ref = edge_no;
    trk_free_run = free_run;
    trk_frame_num = (trk_frame_num + 1) & 16'hFFFF;
    trk_frames++;
    u_sb.frame_free_run[frame_key(epoch, trk_frame_num)] = free_run;
    if (free_run) trk_missing++;
    if (at_deadline) trk_deadline_syncs++;
    u_cov.sample_sync(free_run ? 2 : (at_deadline ? 3 : 1));
  endfunction

  function automatic void start_virtual(longint ref_edge);
    trk_valid = 1'b1;
    trk_virtual = 1'b1;
    trk_ref = ref_edge;
    trk_free_run = 1'b0;
    trk_start_edge = ref_edge + T_FRAME_START;
    tail_valid = 1'b0;
    old_valid = 1'b0;
  endfunction

  // One rising edge, with the pins as sampled at it
  function automatic void track_edge();
    longint frame_t;
    longint slot_frame_t;
    bit sync_rise;
    int slot_k;
    int slot_c;
    exp_strobe = 1'b0;
    exp_sw = '0;
    exp_dm_en = '0;
    exp_in_slot = 1'b0;
    if (!dif.rst_ni) begin
      trk_valid = 1'b0;
      tail_valid = 1'b0;
      old_valid = 1'b0;
      trk_stopped = 1'b0;
      trk_frame_num = 0;
      trk_sync_prev = 1'b0;
      mirror_reset();
      rst_seen_low = 1'b1;
      return;
    end
    if (rst_seen_low) begin
      rst_seen_low = 1'b0;
      release_edge = cycle;
      // Internal reset leaves after the second edge; the third is t = 3.
      start_virtual(cycle - 1);
    end
    sync_rise = dif.sync_i && !trk_sync_prev;
    trk_sync_prev = dif.sync_i;
    // The previous frame's busy window ends at its t = FRAME_BUSY + 2
    if (tail_valid && cycle - tail_ref >= longint'(FRAME_BUSY) + SYNC_LAT) tail_valid = 1'b0;
    if (old_valid && cycle - old_ref >= longint'(FRAME_BUSY)) old_valid = 1'b0;
    frame_t = cycle - trk_ref;
    if (trk_stopped) begin
      if (sync_rise) stopped_syncs++;
      if (mir_enable) begin
        trk_stopped = 1'b0;
        start_virtual(cycle - T_FRAME_START);
      end
      if (!mir_hold) shadow_transfer();
      else transfers_deferred++;
      if (!trk_stopped) begin
        trk_period = clamp_period(mir_period_act);
        u_sync.plan_syncs();
      end
    end else if (trk_valid) begin
      if (sync_rise) begin
        if (!trk_virtual && frame_t < FRAME_SPACING) begin
          // Sampled at t < FRAME_SPACING: ignored and flagged
          trk_early_syncs++;
          if (frame_t == longint'(FRAME_SPACING) - 1) trk_last_early++;
          u_cov.sample_sync((frame_t == longint'(FRAME_SPACING) - 1) ? 5 : 0);
        end else if (mir_enable) begin
          if (!trk_virtual && frame_t < FRAME_BUSY) u_cov.sample_sync(4);
          start_frame(cycle, 1'b0, !trk_virtual && frame_t == trk_period);
        end
      end else if (mir_enable && frame_t == trk_period && trk_period > 0) begin
        start_frame(cycle, 1'b1, 1'b0);
      end
      frame_t = cycle - trk_ref;
      if (cycle == trk_start_edge && !trk_virtual) begin
        // Frame-start edge: shadow transfer (t = 3, or deferred)
        if (!mir_hold) shadow_transfer();
        else transfers_deferred++;
        trk_period = clamp_period(mir_period_act);
        u_cov.sample_filter(int'(mir_filter_act));
        u_sync.plan_syncs();
      end else if (frame_t == T_FRAME_START && trk_virtual) begin
        trk_period = clamp_period(mir_period_act);
        u_sync.plan_syncs();
      end
      if (!mir_enable && !tail_valid && (trk_virtual || frame_t >= FRAME_BUSY + SYNC_LAT)) begin
        trk_stopped = 1'b1;
        trk_valid   = 1'b0;
      end
    end
    // Expected slot outputs of this edge: the old frame's last slot, the
    // tail's slots, else the current frame's slots (they never overlap)
    slot_frame_t = -1;
    if (old_valid && cycle - old_ref >= SYNC_OFS && cycle - old_ref < SYNC_OFS + FRAME_CYC) begin
      slot_frame_t  = cycle - old_ref;
      exp_frame_num = old_frame_num;
    end else if (tail_valid && cycle - tail_ref >= SYNC_OFS &&
                 cycle - tail_ref < SYNC_OFS + FRAME_CYC) begin
      slot_frame_t  = cycle - tail_ref;
      exp_frame_num = tail_frame_num;
    end else if (trk_valid && !trk_virtual && frame_t >= SYNC_OFS && frame_t < SYNC_OFS + FRAME_CYC) begin
      slot_frame_t  = frame_t;
      exp_frame_num = trk_frame_num;
    end
    if (slot_frame_t >= 0) begin
      slot_k = int'((slot_frame_t - SYNC_OFS) / SLOT_CYC);
      slot_c = int'((slot_frame_t - SYNC_OFS) % SLOT_CYC);
      exp_in_slot = 1'b1;
      exp_slot = slot_k;
      exp_cyc = slot_c;
      exp_strobe = (slot_c == C_CONNECT);
      if (slot_c < C_DISCONNECT && ofs_enabled(slot_k)) exp_sw[slot_k] = 1'b1;
      if (slot_c < C_DISCONNECT && dly_enabled(slot_k)) exp_dm_en[slot_k] = 1'b1;
      // Plant first: its drift acts before the scoreboard reads the offset
      u_plant.slot_edge(slot_k, slot_c, exp_frame_num);
      u_sb.slot_edge(slot_k, slot_c, exp_frame_num);
    end
    // Register writes sampled at this edge land after this edge's transfer
    if (dif.avs_write_i && cycle >= release_edge + 2) begin
      if (trk_valid && !trk_virtual && cycle == trk_start_edge) transfer_edge_writes++;
      mirror_write(dif.avs_address_i, dif.avs_writedata_i, dif.avs_byteenable_i);
    end
  endfunction

  // Edge at slot cycle c of slot k in the frame in progress
  function automatic longint slot_edge(int ch, int slot_c);
    return trk_ref + SYNC_OFS + longint'(ch) * SLOT_CYC + slot_c;
  endfunction

  initial begin
    rst_seen_low = 1'b0;
    tail_valid   = 1'b0;
    old_valid    = 1'b0;
    mirror_reset();
  end

endmodule
