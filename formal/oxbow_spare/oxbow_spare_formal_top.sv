// oxbow_spare_formal_top: proof harness over the whole oxbow_spare with free
// inputs (sync, requests, faults, Avalon-MM) and reset in the first step
// only. The properties are the immediate assertions of the checkers bound by
// tests/oxbow_spare/checkers/oxbow_spare_binds.sv; the helper invariants
// here (f_*) make them k-inductive; the covers show the handovers reachable.
module oxbow_spare_formal_top
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 4,
    parameter int unsigned NUM_SPARE = 2
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 sync_i,
    input logic [   NUM_CH-1:0] spare_req_i,
    input logic [NUM_SPARE-1:0] spare_fault_i,
    input logic [   CSR_AW-1:0] avs_address_i,
    input logic                 avs_read_i,
    input logic                 avs_write_i,
    input logic [   DATA_W-1:0] avs_writedata_i,
    input logic [     BE_W-1:0] avs_byteenable_i
);

  localparam int unsigned DEPTH = queue_depth(NUM_CH, NUM_SPARE);
  localparam int unsigned AW = queue_aw(NUM_CH, NUM_SPARE);
  localparam int unsigned CNT_W = AW + 1;
  localparam int unsigned RUN_W = TIME_W + 2;  // the top checker's run counters
  localparam int unsigned SRUN_W = TIME_W + 1;  // the sequencer checker's run counter

  logic [   DATA_W-1:0]             avs_readdata;
  logic                             avs_readdatavalid;
  logic                             avs_waitrequest;
  logic                             irq;
  logic [   NUM_CH-1:0]             pri_in_iso;
  logic [   NUM_CH-1:0]             pri_out_iso;
  logic [   NUM_CH-1:0]             pri_pwr_dn;
  logic [NUM_SPARE-1:0]             sp_pwr_en;
  logic [NUM_SPARE-1:0]             sp_in_en;
  logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel;
  logic [NUM_SPARE-1:0]             sp_out_en;
  logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel;

  oxbow_spare #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sync_i             (sync_i),
      .spare_req_i        (spare_req_i),
      .spare_fault_i      (spare_fault_i),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata),
      .avs_readdatavalid_o(avs_readdatavalid),
      .avs_waitrequest_o  (avs_waitrequest),
      .irq_o              (irq),
      .pri_in_iso_o       (pri_in_iso),
      .pri_out_iso_o      (pri_out_iso),
      .pri_pwr_dn_o       (pri_pwr_dn),
      .sp_pwr_en_o        (sp_pwr_en),
      .sp_in_en_o         (sp_in_en),
      .sp_in_sel_o        (sp_in_sel),
      .sp_out_en_o        (sp_out_en),
      .sp_out_sel_o       (sp_out_sel)
  );

  // Outputs no property here reads (the checkers read the controls)
  logic unused_outputs;
  assign unused_outputs = ^{avs_readdata, avs_readdatavalid, avs_waitrequest, irq};

  // ---------------------------------------------------------------------------
  // Environment: only what the specification asks of it
  // ---------------------------------------------------------------------------
  // Reset in the first step only
  logic init_q = 1'b1;
  // sync_i as sampled at the last two edges (section 3: high for >= 2 cycles)
  logic sync_p1_q = 1'b0;
  logic sync_p2_q = 1'b0;

  always_ff @(posedge clk_i) begin
    init_q    <= 1'b0;
    sync_p1_q <= sync_i;
    sync_p2_q <= sync_p1_q;
  end

  // The host keeps SYNC_TIMEOUT above HANDOVER_OFS (section 2), as the
  // shadow bank holds them
  timing_t shadow_clamped;
  assign shadow_clamped = clamp_timing(u_dut.u_csr.shadow_q);

  always_comb begin
    assume (rst_ni == !init_q);
    if (sync_p1_q && !sync_p2_q) begin
      assume (sync_i);
    end
    // A read and a write together is a protocol error (section 13.1)
    assume (!(avs_read_i && avs_write_i));
    assume (shadow_clamped.sync_timeout > shadow_clamped.handover_ofs);
  end

  // ---------------------------------------------------------------------------
  // Names of the state the invariants relate
  // ---------------------------------------------------------------------------
  logic rst_n;
  seq_t seq;
  spare_state_t [NUM_SPARE-1:0] pool;
  timing_t active;
  assign rst_n = u_dut.rst_n;
  assign seq = u_dut.seq;
  assign pool = u_dut.pool_state;
  assign active = u_dut.u_csr.active_q;

  logic busy;
  logic new_is_spare;
  logic old_is_spare;
  assign busy = (seq.state != SEQ_IDLE);
  assign new_is_spare = busy && ((seq.kind == JOB_REPLACE) || (seq.kind == JOB_MOVE));
  assign old_is_spare = busy && ((seq.kind == JOB_RESTORE) || (seq.kind == JOB_MOVE));

  // Sequencer: counter and copies
  logic [TIME_W-1:0] cnt;
  assign cnt = u_dut.u_sequencer.step_cnt_q;

  // The checkers' state
  seq_state_e              sc_prev;
  logic       [SRUN_W-1:0] sc_run;
  logic       [TIME_W-1:0] cp_warmup;
  logic       [TIME_W-1:0] cp_settle;
  logic       [TIME_W-1:0] cp_dead;
  seq_state_e              tc_p1;
  seq_state_e              tc_p2;
  assign sc_prev   = u_dut.u_sequencer.u_sequencer_chk.prev_state_q;
  assign sc_run    = u_dut.u_sequencer.u_sequencer_chk.run_q;
  assign cp_warmup = u_dut.u_sequencer.u_sequencer_chk.warmup_q;
  assign cp_settle = u_dut.u_sequencer.u_sequencer_chk.settle_q;
  assign cp_dead   = u_dut.u_sequencer.u_sequencer_chk.dead_q;
  assign tc_p1     = u_dut.u_spare_chk.state_p1_q;
  assign tc_p2     = u_dut.u_spare_chk.state_p2_q;

  // Legal step sequences (section 7.1): a step follows itself, its
  // predecessor, or (IDLE) DONE and the aborting steps
  function automatic logic step_follows(seq_state_e from, seq_state_e to);
    unique case (to)
      SEQ_IDLE:
      return (from == SEQ_IDLE) || (from == SEQ_DONE) || (from == SEQ_WARMUP) ||
          (from == SEQ_SETTLE) || (from == SEQ_WAIT);
      SEQ_WARMUP: return (from == SEQ_IDLE) || (from == SEQ_WARMUP);
      SEQ_SETTLE: return (from == SEQ_WARMUP) || (from == SEQ_SETTLE);
      SEQ_WAIT: return (from == SEQ_SETTLE) || (from == SEQ_WAIT);
      SEQ_DEAD: return (from == SEQ_WAIT) || (from == SEQ_DEAD);
      SEQ_OUT: return (from == SEQ_DEAD);
      SEQ_ISO_IN: return (from == SEQ_OUT);
      SEQ_PWR_DN: return (from == SEQ_ISO_IN);
      SEQ_DONE: return (from == SEQ_PWR_DN);
      default: return 1'b0;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Helper invariants (proof tasks): the state of the units against the
  // checkers' history, so that the properties are k-inductive
  // ---------------------------------------------------------------------------
`ifndef OXS_FORMAL_COVER
  // Sums of counters are taken two bits wider than any counter, so none wraps
  localparam int unsigned SUM_W = RUN_W + 2;
  localparam logic [SUM_W-1:0] ONE = SUM_W'(1);

  // The sync point's reference models (sync point checker, top checker)
  logic [RUN_W-1:0] sr_since;
  logic [TIME_W-1:0] sr_ofs;
  logic [TIME_W-1:0] sr_tmo;
  logic sr_first;
  logic sr_phaseless;
  logic sr_missing;
  assign sr_since = u_dut.u_sync_point.u_sync_point_chk.u_ref.since_q;
  assign sr_ofs = u_dut.u_sync_point.u_sync_point_chk.u_ref.ofs_q;
  assign sr_tmo = u_dut.u_sync_point.u_sync_point_chk.u_ref.timeout_q;
  assign sr_first = u_dut.u_sync_point.u_sync_point_chk.u_ref.first_q;
  assign sr_phaseless = u_dut.u_sync_point.u_sync_point_chk.u_ref.phaseless_q;
  assign sr_missing = u_dut.u_sync_point.u_sync_point_chk.u_ref.missing_q;
  logic [RUN_W-1:0] sr_prev_since;
  logic [TIME_W-1:0] sr_prev_ofs;
  logic sr_prev_phaseless;
  logic sr_prev_missing;
  assign sr_prev_since = u_dut.u_sync_point.u_sync_point_chk.u_ref.prev_since_q;
  assign sr_prev_ofs = u_dut.u_sync_point.u_sync_point_chk.u_ref.prev_ofs_q;
  assign sr_prev_phaseless = u_dut.u_sync_point.u_sync_point_chk.u_ref.prev_phaseless_q;
  assign sr_prev_missing = u_dut.u_sync_point.u_sync_point_chk.u_ref.prev_missing_q;


  // Channel served by some spare (from the pool's per-spare map)
  logic [NUM_CH-1:0] served;
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      served[ch] = 1'b0;
      for (int sp = 0; sp < NUM_SPARE; sp++) begin
        if (pool[sp].serving && (pool[sp].ch == CH_W'(ch))) begin
          served[ch] = 1'b1;
        end
      end
    end
  end

  // Queue: queued bits and the FIFO window
  logic [NUM_CH-1:0] q_replace;
  logic [NUM_CH-1:0] q_restore;
  logic [NUM_SPARE-1:0] q_retire;
  logic [NUM_CH-1:0] q_waiting;
  logic [CNT_W-1:0] q_count;
  logic [AW-1:0] q_rd;
  logic [AW-1:0] q_wr;
  logic [CNT_W-1:0] q_bits;
  assign q_replace = u_dut.u_request_queue.replace_queued_q;
  assign q_restore = u_dut.u_request_queue.restore_queued_q;
  assign q_retire = u_dut.u_request_queue.retire_queued_q;
  assign q_waiting = u_dut.u_request_queue.waiting_q;
  assign q_count = u_dut.u_request_queue.count_q;
  assign q_rd = u_dut.u_request_queue.rd_ptr_q;
  assign q_wr = u_dut.u_request_queue.wr_ptr_q;

  always_comb begin
    q_bits = '0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      q_bits = q_bits + CNT_W'(q_replace[ch]) + CNT_W'(q_restore[ch]);
    end
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      q_bits = q_bits + CNT_W'(q_retire[sp]);
    end
  end

  cmd_t [DEPTH-1:0] q_entry;  // entry i of the window, from the head
  logic [DEPTH-1:0] q_entry_ok;  // its queued bit is set
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      q_entry[i] = cmd_t'(u_dut.u_request_queue.u_fifo_ram.mem_q[AW'(q_rd+AW'(i))]);
      q_entry_ok[i] = 1'b0;
      for (int ch = 0; ch < NUM_CH; ch++) begin
        if (q_entry[i].idx == IDX_W'(ch)) begin
          q_entry_ok[i] = q_entry_ok[i] || ((q_entry[i].op == CMD_REPLACE) && q_replace[ch]) ||
              ((q_entry[i].op == CMD_RESTORE) && q_restore[ch]);
        end
      end
      for (int sp = 0; sp < NUM_SPARE; sp++) begin
        if (q_entry[i].idx == IDX_W'(sp)) begin
          q_entry_ok[i] = q_entry_ok[i] || ((q_entry[i].op == CMD_RETIRE) && q_retire[sp]);
        end
      end
    end
  end

  // The job's new and old source: power and input runs of the top checker
  logic [RUN_W-1:0] new_pwr_run;
  logic [RUN_W-1:0] new_in_run;
  always_comb begin
    new_pwr_run = u_dut.u_spare_chk.pri_pwr_run_q[0];
    new_in_run  = u_dut.u_spare_chk.pri_in_run_q[0];
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (seq.ch == CH_W'(ch)) begin
        new_pwr_run = u_dut.u_spare_chk.pri_pwr_run_q[ch];
        new_in_run  = u_dut.u_spare_chk.pri_in_run_q[ch];
      end
    end
    if (new_is_spare) begin
      for (int sp = 0; sp < NUM_SPARE; sp++) begin
        if (seq.new_sp == SP_W'(sp)) begin
          new_pwr_run = u_dut.u_spare_chk.sp_pwr_run_q[sp];
          new_in_run  = u_dut.u_spare_chk.sp_in_run_q[sp];
        end
      end
    end
  end

  logic [SUM_W-1:0] cnt_w;
  logic [SUM_W-1:0] run_w;
  logic [SUM_W-1:0] pwr_w;
  logic [SUM_W-1:0] in_w;
  logic [SUM_W-1:0] since_w;
  logic [SUM_W-1:0] ofs_w;
  logic [SUM_W-1:0] tmo_w;
  logic [SUM_W-1:0] ws_w;
  logic [SUM_W-1:0] warmup_w;
  logic [SUM_W-1:0] settle_w;
  logic [SUM_W-1:0] dead_w;
  assign cnt_w = SUM_W'(cnt);
  assign run_w = SUM_W'(sc_run);
  assign pwr_w = SUM_W'(new_pwr_run);
  assign in_w = SUM_W'(new_in_run);
  assign since_w = SUM_W'(sr_since);
  assign ofs_w = SUM_W'(sr_ofs);
  assign tmo_w = SUM_W'(sr_tmo);
  assign warmup_w = SUM_W'(cp_warmup);
  assign settle_w = SUM_W'(cp_settle);
  assign dead_w = SUM_W'(cp_dead);
  assign ws_w = warmup_w + settle_w;

  // The current reference, or the one it replaced at the last edge (lag 1)
  // or the one before (lag 2), is at X - lag, X = R + H: real or free-running
  logic [SUM_W-1:0] prev_since_w;
  logic [SUM_W-1:0] prev_ofs_w;
  logic real_at_lag1;
  logic real_at_lag2;
  logic free_at_lag1;
  logic free_at_lag2;
  assign prev_since_w = SUM_W'(sr_prev_since);
  assign prev_ofs_w = SUM_W'(sr_prev_ofs);
  assign real_at_lag1 = ((since_w + ONE == ofs_w) && !sr_phaseless && !sr_missing) ||
      ((prev_since_w + ONE == prev_ofs_w) && (since_w <= SUM_W'(2)) && !sr_prev_phaseless &&
       !sr_prev_missing);
  assign real_at_lag2 = ((since_w == ofs_w) && !sr_phaseless && !sr_missing) ||
      ((prev_since_w == prev_ofs_w) && (since_w <= SUM_W'(3)) && !sr_prev_phaseless &&
       !sr_prev_missing);
  assign free_at_lag1 = ((since_w + ONE == ofs_w) && sr_missing) ||
      ((prev_since_w + ONE == prev_ofs_w) && (since_w <= SUM_W'(2)) && sr_prev_missing);
  assign free_at_lag2 = ((since_w == ofs_w) && sr_missing) ||
      ((prev_since_w == prev_ofs_w) && (since_w <= SUM_W'(3)) && sr_prev_missing);

  always_comb begin
    // Reset synchronizer: released stays released
    f_rst_release : assert (!u_dut.u_rst_sync.release_q || u_dut.u_rst_sync.release_meta_q);
    if (rst_n) begin
      // Sync point against its reference: synchronizer, kind, counters
      f_sp_hist :
      assert ({
        u_dut.u_sync_point.sync_prev_q,
        u_dut.u_sync_point.u_sync.sync_q,
        u_dut.u_sync_point.u_sync.meta_q
      } == u_dut.u_sync_point.u_sync_point_chk.u_ref.sync_hist_q);
      f_sp_first : assert (u_dut.u_sync_point.first_q == sr_first);
      f_sp_phaseless : assert (u_dut.u_sync_point.phaseless_q == sr_phaseless);
      f_sp_kind : assert (!(sr_phaseless && sr_missing));
      if (sr_first) begin
        f_sp_at_reset :
        assert ((sr_since == '0) && sr_phaseless && (u_dut.u_sync_point.ofs_cnt_q == '0) &&
                (u_dut.u_sync_point.timeout_cnt_q == '0) &&
                !u_dut.u_sync_point.u_sync_point_chk.u_ref.sync_strobe_q &&
                !u_dut.u_sync_point.u_sync_point_chk.u_ref.free_strobe_q &&
                !u_dut.u_sync_point.u_sync_point_chk.u_ref.missing_ev_q &&
                !u_dut.u_sync_point.u_sync_point_chk.u_ref.early_ev_q &&
                (u_dut.u_sync_point.u_sync_point_chk.u_ref.sync_hist_q == '0));
      end else begin
        f_sp_since : assert ((since_w >= SUM_W'(2)) && (since_w <= tmo_w + ONE));
        f_sp_ofs_cnt :
        assert (SUM_W'(u_dut.u_sync_point.ofs_cnt_q) ==
                ((since_w >= ofs_w + SUM_W'(2)) ? '0 : ofs_w + SUM_W'(2) - since_w));
        f_sp_tmo_cnt :
        assert (SUM_W'(u_dut.u_sync_point.timeout_cnt_q) == tmo_w + SUM_W'(2) - since_w);
        f_sp_ref_minima :
        assert ((sr_ofs >= HANDOVER_OFS_MIN) && (sr_tmo >= SYNC_TIMEOUT_MIN) && (sr_tmo > sr_ofs));
      end
      if (u_dut.u_sync_point.u_sync_point_chk.u_ref.sync_strobe_q) begin
        f_sp_sync_strobe : assert ((since_w + SUM_W'(2) == ofs_w) && !sr_phaseless && !sr_missing);
      end
      if (u_dut.u_sync_point.u_sync_point_chk.u_ref.free_strobe_q) begin
        f_sp_free_strobe : assert ((since_w + SUM_W'(2) == ofs_w) && sr_missing);
      end
      // The two reference models see the same inputs
      f_ref_same :
      assert ({
        u_dut.u_spare_chk.u_ref.sync_hist_q,
        u_dut.u_spare_chk.u_ref.first_q,
        u_dut.u_spare_chk.u_ref.since_q,
        u_dut.u_spare_chk.u_ref.ofs_q,
        u_dut.u_spare_chk.u_ref.timeout_q,
        u_dut.u_spare_chk.u_ref.phaseless_q,
        u_dut.u_spare_chk.u_ref.missing_q,
        u_dut.u_spare_chk.u_ref.new_ref_q,
        u_dut.u_spare_chk.u_ref.first_edge_q,
        u_dut.u_spare_chk.u_ref.sync_strobe_q,
        u_dut.u_spare_chk.u_ref.free_strobe_q,
        u_dut.u_spare_chk.u_ref.missing_ev_q,
        u_dut.u_spare_chk.u_ref.early_ev_q,
        u_dut.u_spare_chk.u_ref.prev_since_q,
        u_dut.u_spare_chk.u_ref.prev_ofs_q,
        u_dut.u_spare_chk.u_ref.prev_phaseless_q,
        u_dut.u_spare_chk.u_ref.prev_missing_q
      } == {
        u_dut.u_sync_point.u_sync_point_chk.u_ref.sync_hist_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.first_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.since_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.ofs_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.timeout_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.phaseless_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.missing_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.new_ref_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.first_edge_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.sync_strobe_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.free_strobe_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.missing_ev_q,
        u_dut.u_sync_point.u_sync_point_chk.u_ref.early_ev_q,
        sr_prev_since,
        sr_prev_ofs,
        sr_prev_phaseless,
        sr_prev_missing
      });

      // Active bank: clamped, and T above H as the host keeps them
      f_active_minima :
      assert ((active.warmup >= WARMUP_MIN) && (active.settle >= SETTLE_MIN) &&
              (active.deadtime >= DEADTIME_MIN) && (active.handover_ofs >= HANDOVER_OFS_MIN) &&
              (active.sync_timeout >= SYNC_TIMEOUT_MIN) &&
              (active.sync_timeout > active.handover_ofs));

      // Sequencer: legal job, step sequence, copies, step counter
      f_seq_legal :
      assert ((seq.state <= SEQ_DONE) && (busy || (seq == SEQ_RST)) &&
              (!busy || ((seq.kind != JOB_NONE) && (int'(seq.ch) < int'(NUM_CH)) &&
                         (int'(seq.new_sp) < int'(NUM_SPARE)) &&
                         (int'(seq.old_sp) < int'(NUM_SPARE)))) &&
              ((seq.kind != JOB_MOVE) || (seq.new_sp != seq.old_sp)) &&
              ((seq.kind != JOB_REPLACE) || (seq.old_sp == '0)) &&
              ((seq.kind != JOB_RESTORE) || (seq.new_sp == '0)));
      f_seq_steps :
      assert (step_follows(
          sc_prev, seq.state
      ) && step_follows(
          tc_p2, tc_p1
      ) && (tc_p1 == sc_prev) && (u_dut.u_switch_drive.u_switch_drive_chk.state_p1_q == sc_prev) &&
          (u_dut.u_switch_drive.u_switch_drive_chk.state_p2_q == tc_p2));
      f_seq_copies :
      assert ((u_dut.u_sequencer.settle_q == cp_settle) && (u_dut.u_sequencer.dead_q == cp_dead));
      if (!sr_first) begin
        f_chk_copies :
        assert ((u_dut.u_spare_chk.warmup_q == cp_warmup) &&
                (u_dut.u_spare_chk.settle_q == cp_settle) && (u_dut.u_spare_chk.dead_q == cp_dead));
      end
      if (seq.state == SEQ_WARMUP) begin
        f_cnt_warmup :
        assert ((cnt != '0) && ((sc_prev == SEQ_WARMUP) ? (cnt_w + run_w == warmup_w) :
                                    (cnt == cp_warmup)));
      end
      if (seq.state == SEQ_SETTLE) begin
        f_cnt_settle :
        assert ((cnt != '0) && ((sc_prev == SEQ_SETTLE) ? (cnt_w + run_w == settle_w) :
                                    (cnt == cp_settle)));
      end
      if (seq.state == SEQ_DEAD) begin
        f_cnt_dead :
        assert ((cnt != '0) && ((sc_prev == SEQ_DEAD) ? (cnt_w + run_w == dead_w) :
                                    (cnt == cp_dead)));
      end
      if ((sc_prev == SEQ_OUT) || (sc_prev == SEQ_ISO_IN) || (sc_prev == SEQ_PWR_DN) ||
          (sc_prev == SEQ_DONE)) begin
        f_run_one_cycle : assert (sc_run == SRUN_W'(1));
      end

      // The job against the pool and map
      if (new_is_spare) begin
        f_job_new_free : assert (!pool[seq.new_sp].serving);
      end
      if (busy && (seq.kind == JOB_REPLACE)) begin
        f_job_replace_unserved : assert (!served[seq.ch]);
      end
      if (old_is_spare) begin
        f_job_old_serves : assert (pool[seq.old_sp].serving && (pool[seq.old_sp].ch == seq.ch));
      end

      // Queue: count, window and the per-channel bits
      f_q_count :
      assert ((q_count == q_bits) && (q_wr == AW'(q_rd + AW'(q_count))) &&
              (int'(q_count) <= int'(NUM_CH + NUM_SPARE)));
      f_q_one_pending :
      assert (((q_replace & q_restore) | (q_replace & q_waiting) | (q_restore & q_waiting)) == '0);

      // Strobe history of the top checker
      f_hist_taken :
      assert ((u_dut.u_spare_chk.strobe_taken_p1_q ==
               (u_dut.u_spare_chk.sync_strobe_p1_q || u_dut.u_spare_chk.forced_p1_q)) &&
              (u_dut.u_spare_chk.strobe_taken_p2_q ==
               (u_dut.u_spare_chk.sync_strobe_p2_q || u_dut.u_spare_chk.forced_p2_q)) &&
              (!u_dut.u_spare_chk.forced_p1_q || u_dut.u_spare_chk.force_p1_q) &&
              (!u_dut.u_spare_chk.forced_p2_q || u_dut.u_spare_chk.force_p2_q));
      if (u_dut.u_spare_chk.sync_strobe_p1_q) begin
        f_hist_sync_p1 : assert (real_at_lag1);
      end
      if (u_dut.u_spare_chk.sync_strobe_p2_q) begin
        f_hist_sync_p2 : assert (real_at_lag2);
      end
      if (u_dut.u_spare_chk.forced_p1_q) begin
        f_hist_forced_p1 : assert (free_at_lag1);
      end
      if (u_dut.u_spare_chk.forced_p2_q) begin
        f_hist_forced_p2 : assert (free_at_lag2);
      end
      if ((seq.state == SEQ_DEAD) && (sc_prev == SEQ_WAIT)) begin
        f_hist_dead_entry : assert (u_dut.u_spare_chk.strobe_taken_p1_q);
      end
      if ((tc_p1 == SEQ_DEAD) && (tc_p2 == SEQ_WAIT)) begin
        f_hist_break : assert (u_dut.u_spare_chk.strobe_taken_p2_q);
      end

      // Readiness runs of the job's new source (top checker)
      if (busy) begin
        if ((seq.state == SEQ_WARMUP) && (sc_prev == SEQ_WARMUP)) begin
          f_run_warmup : assert ((pwr_w + cnt_w + ONE == warmup_w) && (new_in_run == '0));
        end
        if (seq.state == SEQ_SETTLE) begin
          f_run_settle_pwr : assert (pwr_w + cnt_w + ONE == ws_w);
          f_run_settle_in :
          assert ((sc_prev == SEQ_SETTLE) ? (in_w + cnt_w + ONE == settle_w) : (new_in_run == '0));
        end
        if (seq.state == SEQ_WAIT) begin
          f_run_wait : assert ((pwr_w + ONE >= ws_w) && (in_w + ONE >= settle_w));
        end
        if ((seq.state == SEQ_DEAD) || (seq.state == SEQ_OUT) || (seq.state == SEQ_ISO_IN)) begin
          f_run_switch : assert ((pwr_w >= ws_w) && (in_w >= settle_w));
        end
      end
    end
  end

  // Per channel: queued bits against the map and the job; the undriven run
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch_inv
    logic job_ch;
    logic [SUM_W-1:0] undriven_exp;
    assign job_ch = busy && (seq.ch == CH_W'(ch));
    always_comb begin
      undriven_exp = '0;
      if (job_ch && (seq.state == SEQ_DEAD) && (sc_prev == SEQ_DEAD)) begin
        undriven_exp = dead_w - cnt_w - ONE;
      end else if (job_ch && (seq.state == SEQ_OUT)) begin
        undriven_exp = dead_w - ONE;
      end else if (job_ch && (seq.state == SEQ_ISO_IN)) begin
        undriven_exp = dead_w;
      end
    end
    always_comb begin
      if (rst_n) begin
        if (q_replace[ch] || q_waiting[ch]) begin
          f_q_replace_state : assert (!served[ch] && !job_ch);
        end
        if (q_restore[ch]) begin
          f_q_restore_state : assert (served[ch] && !(job_ch && (seq.kind != JOB_MOVE)));
        end
        f_undriven_run : assert (SUM_W'(u_dut.u_spare_chk.undriven_run_q[ch]) == undriven_exp);
      end
    end
  end

  // Per spare: the map held per spare, one spare per channel
  for (genvar sp = 0; sp < NUM_SPARE; sp++) begin : g_sp_inv
    always_comb begin
      if (rst_n) begin
        f_pool_ch :
        assert (pool[sp].serving ? (int'(pool[sp].ch) < int'(NUM_CH)) : (pool[sp].ch == '0));
      end
    end
    for (genvar other = sp + 1; other < NUM_SPARE; other++) begin : g_pair
      always_comb begin
        if (rst_n) begin
          f_pool_one_per_ch :
          assert (!(pool[sp].serving && pool[other].serving && (pool[sp].ch == pool[other].ch)));
        end
      end
    end
  end

  // Per FIFO entry: the window holds each queued request once
  for (genvar i = 0; i < DEPTH; i++) begin : g_q_inv
    always_comb begin
      if (rst_n && (CNT_W'(i) < q_count)) begin
        f_q_entry_ok : assert (q_entry_ok[i]);
      end
    end
    for (genvar j = i + 1; j < DEPTH; j++) begin : g_pair
      always_comb begin
        if (rst_n && (CNT_W'(j) < q_count)) begin
          f_q_entry_once : assert (q_entry[i] != q_entry[j]);
        end
      end
    end
  end
`endif

  // ---------------------------------------------------------------------------
  // Reachability
  // ---------------------------------------------------------------------------
`ifdef OXS_FORMAL_COVER
  // A spare has been faulty since the start
  logic seen_fault_q = 1'b0;
  logic any_faulty;

  always_comb begin
    any_faulty = 1'b0;
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      any_faulty = any_faulty || pool[sp].faulty;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n && any_faulty) begin
      seen_fault_q <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n) begin
      // A complete replace, a restore, a spare-to-spare move after a fault
      c_replace_done : cover ((seq.state == SEQ_DONE) && (seq.kind == JOB_REPLACE));
      c_restore_done : cover ((seq.state == SEQ_DONE) && (seq.kind == JOB_RESTORE));
      c_move_done : cover ((seq.state == SEQ_DONE) && (seq.kind == JOB_MOVE) && seen_fault_q);
      // A forced handover: the break of a job that left WAIT on a free strobe
      c_forced_break :
      cover ((tc_p1 == SEQ_DEAD) && (tc_p2 == SEQ_WAIT) && u_dut.u_spare_chk.forced_p2_q &&
             !u_dut.u_spare_chk.sync_strobe_p2_q);
    end
  end
`endif

endmodule
