// tb_top: top-level testbench of oxbow_monitor against the C model (DPI-C).
// Inputs change on the falling clock edge; at each rising edge the cycle
// reference steps with the sampled inputs and every output is compared.
// Independent checks (frame tracker, strobe monitor, record order, delay
// decode, ideal search) come from the specification, not from the model.
module tb_top;
  import oxbow_monitor_pkg::*;
  import oxbow_tb_pkg::*;

  `include "oxbow_assert.svh"

  // ---------------------------------------------------------------------------
  // Constants of the bench
  // ---------------------------------------------------------------------------
  localparam time CLK_HALF = 10ns;  // 50 MHz
  localparam time CLK_PERIOD = 20ns;
  localparam int MISMATCH_PRINT_MAX = 20;
  localparam int ERROR_PRINT_MAX = 40;
  localparam int RESET_SETTLE_EDGES = 4;  // bus idle after release (two-flop sync + margin)
  localparam int FIRST_SYNC_GAP = 20;  // virtual frame t = 3 to the first sync
  localparam int NOMINAL_SYNC_MARGIN = 8;  // nominal period beyond FRAME_BUSY
  localparam int FAR_EDGE = 1 << 30;
  localparam int NO_FINISH = -1;
  localparam real RANGE_LO_UV = 210.0;  // search range of the test plan
  localparam real RANGE_HI_UV = 70_000.0;
  localparam int NUM_PORTS = 14;

  typedef enum int {
    SYNC_MANUAL,
    SYNC_NOMINAL,
    SYNC_SOAK
  } sync_mode_e;

  typedef enum int {
    SINK_ALWAYS,
    SINK_RANDOM,
    SINK_THROTTLED,
    SINK_NEVER
  } sink_mode_e;

  typedef enum int {
    PLAN_NONE,
    PLAN_UNIFORM,
    PLAN_DELAY_CODES
  } plan_mode_e;

  typedef struct {
    longint edge_no;
    int     width;
  } sync_event_t;

  typedef struct {
    bit                is_write;
    logic [CSR_AW-1:0] address;
    logic [31:0]       data;
    logic [3:0]        byteenable;
    longint            at_edge;
    int                id;
  } bus_req_t;

  typedef struct {
    longint edge_no;
    int     id;
  } read_pending_t;

  typedef struct {
    record_t rec;
    longint  edge_no;
    int      epoch;
  } accepted_t;

  // ---------------------------------------------------------------------------
  // Clock and DUT
  // ---------------------------------------------------------------------------
  logic clk_i = 1'b0;  // no edge at time 0, whatever the random initial state
  initial begin
    // Low first, so the reset falls at time 0 before the first rising edge.
    clk_i = 1'b0;
    forever #CLK_HALF clk_i = ~clk_i;
  end

  logic                              rst_ni = 1'b1;  // falls at time 0: the reset is an event
  logic                              sync_i;
  logic [  CSR_AW-1:0]               avs_address_i;
  logic                              avs_read_i;
  logic                              avs_write_i;
  logic [        31:0]               avs_writedata_i;
  logic [         3:0]               avs_byteenable_i;
  logic [        31:0]               avs_readdata_o;
  logic                              avs_readdatavalid_o;
  logic                              avs_waitrequest_o;
  logic [   REC_W-1:0]               aso_data_o;
  logic                              aso_valid_o;
  logic                              aso_ready_i;
  logic [  NUM_CH-1:0]               sw_o;
  logic [DAC_BITS-1:0]               dac_beta_o;
  logic                              dac_sign_o;
  logic [         2:0]               sm_o;
  logic                              comp_i;
  logic [  NUM_CH-1:0]               dm_en_o;
  logic [  NUM_CH-1:0]               dm_finish_i;
  logic [  NUM_CH-1:0][TDC_TAPS-1:0] dm_code_i;
  logic [  NUM_CH-1:0][  TRIM_W-1:0] trim_o;
  logic [  NUM_CH-1:0]               spare_req_o;
  logic                              slot_strobe_o;
  logic                              irq_o;

  oxbow_monitor u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .sync_i             (sync_i),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata_o),
      .avs_readdatavalid_o(avs_readdatavalid_o),
      .avs_waitrequest_o  (avs_waitrequest_o),
      .aso_data_o         (aso_data_o),
      .aso_valid_o        (aso_valid_o),
      .aso_ready_i        (aso_ready_i),
      .sw_o               (sw_o),
      .dac_beta_o         (dac_beta_o),
      .dac_sign_o         (dac_sign_o),
      .sm_o               (sm_o),
      .comp_i             (comp_i),
      .dm_en_o            (dm_en_o),
      .dm_finish_i        (dm_finish_i),
      .dm_code_i          (dm_code_i),
      .trim_o             (trim_o),
      .spare_req_o        (spare_req_o),
      .slot_strobe_o      (slot_strobe_o),
      .irq_o              (irq_o)
  );

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  string test_name;
  int seed;
  longint cycle;  // number of the last rising edge
  longint cycle_budget;
  bit compare_on;
  bit rst_req;  // asks the falling-edge driver for reset
  int epoch;  // reset epoch, advances at every reset assertion
  longint release_edge;  // first edge that sampled rst_ni high
  bit rst_seen_low;

  // Results of the comparison and of the bench's own checks
  int mismatches;
  int port_mismatches[NUM_PORTS];
  string port_names[NUM_PORTS];
  int check_errors;
  longint strobes_checked;
  longint sw_rises_checked;
  int max_variation;
  int records_accepted;
  int gaps_seen;
  int drops_seen;
  int flagged_seen;
  int safe_checks;
  logic irq_prev;
  longint irq_rise_edge;
  longint irq_fall_edge;

  // Random source of the bench: xorshift64 seeded from +seed
  longint unsigned rng_state;

  function automatic int unsigned rnd32();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[63:32];
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd32() % 32'(hi - lo + 1));
  endfunction

  function automatic real rnd_real(real lo, real hi);
    return lo + (hi - lo) * (real'(rnd32()) / 4294967296.0);
  endfunction

  function automatic void tb_error(string msg);
    check_errors++;
    if (check_errors <= ERROR_PRINT_MAX) $display("CHECK ERROR cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Cover points of the test plan (read from the coverage data file; the
  // printed counters below are the bench's own tally)
  // ---------------------------------------------------------------------------
  int cov_kind;
  int cov_status;
  bit cov_found;
  int cov_setting;
  int cov_sign;
  int cov_flagged;
  int cov_filter;
  int cov_sync_kind;
  int cov_fifo_full;
  int cov_reset_search;
  int cov_reset_report;
  int cov_ignored_stopped;
  int cov_spare_rise;
  int cov_spare_clear;

  covergroup cg_rec;
    cp_kind: coverpoint cov_kind {bins offset = {0}; bins delay = {1};}
    cp_status: coverpoint cov_status {bins code[] = {[0 : 4]};}
    x_kind_status: cross cp_kind, cp_status;
    cp_found_setting: coverpoint cov_setting iff (cov_found) {bins setting[] = {[0 : 3]};}
    cp_found_sign: coverpoint cov_sign iff (cov_found) {bins sign[] = {0, 1};}
    x_found: cross cp_found_setting, cp_found_sign;
    cp_flagged: coverpoint cov_flagged {bins flagged = {1};}
  endgroup

  covergroup cg_filter;
    cp_filter: coverpoint cov_filter {bins filt[] = {[0 : 3]};}
  endgroup

  covergroup cg_sync;
    cp_sync: coverpoint cov_sync_kind {
      bins early = {0}; bins accepted = {1}; bins missing = {2}; bins at_deadline = {3};
    }
  endgroup

  cg_rec cg_rec_inst = new;
  cg_filter cg_filter_inst = new;
  cg_sync cg_sync_inst = new;

  // Events of the test plan that only the bench's counters see: each counter
  // increase is sampled once, so the coverage data file records them too
  typedef enum int {
    EV_FIFO_FULL,
    EV_RESET_IN_SEARCH,
    EV_RESET_IN_REPORT,
    EV_HOLD_DEFERRED,
    EV_TRANSFER_EDGE_WRITE,
    EV_SPARE_RISE,
    EV_SPARE_CLEAR,
    EV_SYNC_WHILE_STOPPED
  } bench_event_e;

  bench_event_e cov_event;

  covergroup cg_bench;
    cp_event: coverpoint cov_event {
      bins fifo_full = {EV_FIFO_FULL};
      bins reset_in_search = {EV_RESET_IN_SEARCH};
      bins reset_in_report = {EV_RESET_IN_REPORT};
      bins hold_deferred = {EV_HOLD_DEFERRED};
      bins transfer_edge_write = {EV_TRANSFER_EDGE_WRITE};
      bins spare_rise = {EV_SPARE_RISE};
      bins spare_clear = {EV_SPARE_CLEAR};
      bins sync_while_stopped = {EV_SYNC_WHILE_STOPPED};
    }
  endgroup

  cg_bench cg_bench_inst = new;

  // ---------------------------------------------------------------------------
  // Frame tracker: an independent reading of section 4 (frame accept, early,
  // free-run deadline, STOPPED, shadow transfer of the registers that shape
  // timing) giving the expected strobe, switch and monitor-enable waveforms.
  // ---------------------------------------------------------------------------
  bit trk_valid;  // a frame (real or virtual) is in progress
  bit trk_virtual;
  bit trk_stopped;
  longint trk_ref;  // reference edge t = 0
  int trk_period;  // P of the current frame
  bit trk_free_run;
  int trk_frame_num;
  bit trk_sync_prev;
  int trk_early_syncs;
  int trk_missing;
  int trk_deadline_syncs;
  int trk_frames;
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
  int exp_slot;
  int exp_cyc;
  // Delay readout bookkeeping of the slot in progress
  int dly_first_high;
  logic [TDC_TAPS-1:0] dly_code_cap;
  // Expected results keyed by record identity
  logic [6:0] exp_dly[longint];
  real exp_ofs_uv[longint];
  int exp_ofs_fault[longint];
  bit frame_free_run[longint];
  longint exp_push_q[$];

  // Sync generator
  sync_mode_e sync_mode;
  int sync_period;
  sync_event_t sync_q[$];
  int sync_high_left;
  longint last_sync_edge;

  // Plant per-channel settings the bench keeps for its own checks
  int plant_fault[NUM_CH];
  plan_mode_e plan_mode;
  logic [NUM_CH-1:0][TRIM_W-1:0] trim_prev;

  function automatic longint rec_key(int ep, int frame, int ch, int kind);
    return (longint'(ep) << 21) | (longint'(frame & 16'hFFFF) << 5) | (longint'(ch) << 1) |
        longint'(kind);
  endfunction

  function automatic longint frame_key(int ep, int frame);
    return (longint'(ep) << 16) | longint'(frame & 16'hFFFF);
  endfunction

  function automatic int clamp_period(logic [31:0] period);
    int value;
    value = int'(period & MASK_FRAME_PERIOD);
    return (value < int'(FRAME_BUSY)) ? int'(FRAME_BUSY) : value;
  endfunction

  function automatic void sync_schedule(longint edge_no, int width);
    int idx;
    sync_event_t ev;
    ev.edge_no = edge_no;
    ev.width = width;
    idx = 0;
    while (idx < sync_q.size() && sync_q[idx].edge_no < edge_no) idx++;
    sync_q.insert(idx, ev);
  endfunction

  // Reactive sync plan, run at t = 3 of every frame (virtual ones included)
  function automatic void plan_syncs();
    int pick;
    longint base;
    base = trk_ref;
    if (trk_virtual) begin
      if (sync_mode != SYNC_MANUAL) sync_schedule(base + T_FRAME_START + FIRST_SYNC_GAP, 2);
      return;
    end
    case (sync_mode)
      SYNC_NOMINAL: sync_schedule(base + sync_period, rnd_range(2, 4));
      SYNC_SOAK: begin
        pick = rnd_range(0, 99);
        if (pick < 62) begin
          sync_schedule(base + FRAME_BUSY + rnd_range(0, 300), rnd_range(2, 4));
        end else if (pick < 70) begin
          sync_schedule(base + rnd_range(10, FRAME_BUSY - 400), rnd_range(2, 4));
          sync_schedule(base + FRAME_BUSY + rnd_range(0, 300), rnd_range(2, 4));
        end else if (pick < 76) begin
          sync_schedule(base + FRAME_BUSY - 1, 2);
          sync_schedule(base + FRAME_BUSY + 3 + rnd_range(0, 50), 2);
        end else if (pick < 84) begin
          // missing: the deadline starts a free-running frame
        end else if (pick < 92) begin
          sync_schedule(base + trk_period, rnd_range(2, 4));
        end else begin
          sync_schedule(base + trk_period + 1, 2);
        end
      end
      default: ;
    endcase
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
    mir_period_sh = EXP_FRAME_PERIOD_RST;
    mir_chen_sh = EXP_CH_EN_RST;
    mir_tmo_sh = EXP_DM_TIMEOUT_RST;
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
      A_CH_EN: mir_chen_sh = (mir_chen_sh & ~lanes) | (data & lanes);
      A_DM_TIMEOUT: mir_tmo_sh = ((mir_tmo_sh & ~lanes) | (data & lanes)) & 32'h7FF;
      default: ;
    endcase
  endfunction

  function automatic void start_frame(longint edge_no, bit free_run, bit at_deadline);
    trk_valid = 1'b1;
    trk_virtual = 1'b0;
    trk_ref = edge_no;
    trk_free_run = free_run;
    trk_frame_num = (trk_frame_num + 1) & 16'hFFFF;
    trk_frames++;
    frame_free_run[frame_key(epoch, trk_frame_num)] = free_run;
    if (free_run) trk_missing++;
    if (at_deadline) trk_deadline_syncs++;
    cov_sync_kind = free_run ? 2 : (at_deadline ? 3 : 1);
    cg_sync_inst.sample();
  endfunction

  function automatic void start_virtual(longint ref_edge);
    trk_valid = 1'b1;
    trk_virtual = 1'b1;
    trk_ref = ref_edge;
    trk_free_run = 1'b0;
  endfunction

  function automatic void track_edge();
    longint frame_t;
    bit sync_rise;
    int slot_k;
    int slot_c;
    exp_strobe = 1'b0;
    exp_sw = '0;
    exp_dm_en = '0;
    exp_in_slot = 1'b0;
    if (!rst_ni) begin
      trk_valid = 1'b0;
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
    sync_rise = sync_i && !trk_sync_prev;
    trk_sync_prev = sync_i;
    frame_t = cycle - trk_ref;
    if (trk_stopped) begin
      if (sync_rise) cov_ignored_stopped++;
      if (mir_enable) begin
        trk_stopped = 1'b0;
        start_virtual(cycle - T_FRAME_START);
      end
      if (!mir_hold) shadow_transfer();
      else transfers_deferred++;
      if (!trk_stopped) begin
        trk_period = clamp_period(mir_period_act);
        plan_syncs();
      end
    end else if (trk_valid) begin
      if (sync_rise) begin
        if (!trk_virtual && frame_t < FRAME_BUSY) begin
          trk_early_syncs++;
          cov_sync_kind = 0;
          cg_sync_inst.sample();
        end else if (mir_enable) begin
          start_frame(cycle, 1'b0, !trk_virtual && frame_t == trk_period);
        end
      end else if (mir_enable && frame_t == trk_period && trk_period > 0) begin
        start_frame(cycle, 1'b1, 1'b0);
      end
      frame_t = cycle - trk_ref;
      if (frame_t == T_FRAME_START && !trk_virtual) begin
        if (!mir_hold) shadow_transfer();
        else transfers_deferred++;
        trk_period = clamp_period(mir_period_act);
        cov_filter = int'(mir_filter_act);
        cg_filter_inst.sample();
        plan_syncs();
      end else if (frame_t == T_FRAME_START && trk_virtual) begin
        trk_period = clamp_period(mir_period_act);
        plan_syncs();
      end
      if (!mir_enable && (trk_virtual || frame_t >= FRAME_BUSY + SYNC_LAT)) begin
        trk_stopped = 1'b1;
        trk_valid   = 1'b0;
      end
    end
    // Expected slot outputs of this edge
    if (trk_valid && !trk_virtual) begin
      frame_t = cycle - trk_ref;
      if (frame_t >= SYNC_OFS && frame_t < SYNC_OFS + FRAME_CYC) begin
        slot_k = int'((frame_t - SYNC_OFS) / SLOT_CYC);
        slot_c = int'((frame_t - SYNC_OFS) % SLOT_CYC);
        exp_in_slot = 1'b1;
        exp_slot = slot_k;
        exp_cyc = slot_c;
        exp_strobe = (slot_c == C_CONNECT);
        if (slot_c < C_DISCONNECT && mir_chen_act[slot_k]) exp_sw[slot_k] = 1'b1;
        if (slot_c < C_DISCONNECT && mir_chen_act[NUM_CH+slot_k]) exp_dm_en[slot_k] = 1'b1;
        slot_bookkeeping(slot_k, slot_c);
      end
    end
    // Register writes sampled at this edge land after this edge's transfer
    if (avs_write_i && cycle >= release_edge + 2) begin
      if (trk_valid && !trk_virtual && cycle - trk_ref == T_FRAME_START) transfer_edge_writes++;
      mirror_write(avs_address_i, avs_writedata_i, avs_byteenable_i);
    end
  endfunction

  // Per-slot bookkeeping: plant drift, expected offsets, delay results, pushes
  function automatic void slot_bookkeeping(int slot_k, int slot_c);
    int timeout;
    logic [6:0] decoded;
    if (slot_c == C_CONNECT) begin
      if (slot_k == 0) oxm_plant_frame();
      if (mir_chen_act[slot_k]) begin
        exp_ofs_uv[rec_key(epoch, trk_frame_num, slot_k, KIND_OFFSET)] =
            oxm_plant_get_offset(slot_k);
        exp_ofs_fault[rec_key(epoch, trk_frame_num, slot_k, KIND_OFFSET)] = plant_fault[slot_k];
      end
      dly_first_high = NO_FINISH;
      dly_code_cap   = '0;
    end
    if (mir_chen_act[NUM_CH+slot_k]) begin
      if (dly_first_high == NO_FINISH && slot_c <= C_DISCONNECT && dm_finish_i[slot_k])
        dly_first_high = slot_c;
      if (dly_first_high != NO_FINISH && slot_c == dly_first_high + SYNC_LAT + DM_CAPTURE_DLY)
        dly_code_cap = dm_code_i[slot_k];
      if (slot_c == C_PUSH_DLY) begin
        timeout = int'(mir_tmo_act);
        if (timeout > DM_TIMEOUT_MAX) timeout = DM_TIMEOUT_MAX;
        if (dly_first_high == 0) decoded = {DLY_EARLY_FINISH, 4'd0};
        else if (dly_first_high != NO_FINISH && dly_first_high + SYNC_LAT <= timeout)
          decoded = decode_delay_code(dly_code_cap);
        else decoded = {DLY_INCOMPLETE, 4'd0};
        exp_dly[rec_key(epoch, trk_frame_num, slot_k, KIND_DELAY)] = decoded;
      end
    end
    if (slot_c == C_PUSH_OFS && mir_chen_act[slot_k])
      exp_push_q.push_back(rec_key(epoch, trk_frame_num, slot_k, KIND_OFFSET));
    if (slot_c == C_PUSH_DLY && mir_chen_act[NUM_CH+slot_k])
      exp_push_q.push_back(rec_key(epoch, trk_frame_num, slot_k, KIND_DELAY));
    if (slot_c == C_PUSH_DLY + 1) plan_channel(slot_k, trk_frame_num + 1);
  endfunction

  // ---------------------------------------------------------------------------
  // Plant plan: what each channel presents in its next slot
  // ---------------------------------------------------------------------------
  function automatic void plan_channel(int ch, int next_frame);
    real offset;
    int  code;
    case (plan_mode)
      PLAN_UNIFORM: begin
        offset = rnd_real(RANGE_LO_UV, RANGE_HI_UV);
        if (rnd32() & 1) offset = -offset;
        oxm_plant_set_offset(ch, offset);
        oxm_plant_set_delay(ch, DM_NORMAL, rnd_range(1, 1200), rnd_range(0, 255));
      end
      PLAN_DELAY_CODES: begin
        if (next_frame >= 1 && next_frame <= 16) begin
          // Each channel a different code per frame; all 256 over 16 frames
          code = (((next_frame - 1) * NUM_CH + ch) * 37) & 8'hFF;
          oxm_plant_set_delay(ch, DM_NORMAL, rnd_range(1, 1200), code);
        end else begin
          oxm_plant_set_delay(ch, DM_NORMAL, rnd_range(1, 1200), rnd_range(0, 255));
        end
        delay_special(ch, next_frame);
      end
      default: ;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Avalon-MM driver, Avalon-ST sink, comparator and monitor adapters
  // ---------------------------------------------------------------------------
  bus_req_t bus_q[$];
  read_pending_t read_pend_q[$];
  int bus_next_id;
  int bus_done_id;
  logic [31:0] bus_done_data;
  bit rand_bus_en;
  int rand_bus_pct;
  int rand_reads;
  int rand_writes;

  sink_mode_e sink_mode;
  int sink_pct;
  int sink_on;
  int sink_off;
  int sink_phase;

  logic [NUM_CH+DAC_BITS+4-1:0] instr_prev;
  int comp_unsettled;
  int dm_cyc[NUM_CH];

  accepted_t rec_q[$];
  bit ideal_check_on;
  int ideal_checked;
  int ideal_errors;
  int found_count[SM_SETTINGS][2];
  int ofs_status_count[8];
  int dly_status_count[8];
  int dly_checked;
  int pending_gap;

  // Sanitized random write for the soak: keeps the engine enabled, HOLD off
  // and the frame period short, as the test intends.
  function automatic void random_write(ref bus_req_t req);
    req.byteenable = 4'(rnd32());
    case (req.address)
      A_CTRL: begin
        req.data[0] = 1'b1;
        req.data[1] = 1'b0;
      end
      A_FRAME_PERIOD: begin
        req.data = rnd_range(int'(FRAME_BUSY) - 1000, 25_000);
        req.byteenable = (rnd32() & 1) ? 4'hF : 4'h1;
      end
      default: ;
    endcase
  endfunction

  function automatic void drive_bus();
    bus_req_t req;
    bit have;
    avs_read_i = 1'b0;
    avs_write_i = 1'b0;
    avs_address_i = 6'(rnd32());
    avs_writedata_i = rnd32();
    avs_byteenable_i = 4'(rnd32());
    have = 1'b0;
    if (bus_q.size() > 0) begin
      if (bus_q[0].at_edge == 0 || bus_q[0].at_edge == cycle + 1) begin
        req  = bus_q.pop_front();
        have = 1'b1;
      end else if (bus_q[0].at_edge <= cycle) begin
        tb_error($sformatf("bus request for edge_no %0d missed", bus_q[0].at_edge));
        void'(bus_q.pop_front());
      end
    end else if (rand_bus_en && cycle + 1 >= release_edge + RESET_SETTLE_EDGES && rst_ni &&
                 int'(rnd32() % 100) < rand_bus_pct) begin
      req.is_write = rnd32() & 1;
      req.address = 6'(rnd32());
      req.data = rnd32();
      req.byteenable = 4'hF;
      req.id = 0;
      if (req.is_write) random_write(req);
      have = 1'b1;
      if (req.is_write) rand_writes++;
      else rand_reads++;
    end
    if (have) begin
      avs_address_i = req.address;
      avs_writedata_i = req.data;
      avs_byteenable_i = req.byteenable;
      if (req.is_write) begin
        avs_write_i = 1'b1;
        if (req.id != 0) bus_done_id = req.id;
      end else begin
        read_pending_t pend;
        avs_read_i = 1'b1;
        pend.edge_no = cycle + 1;
        pend.id = req.id;
        read_pend_q.push_back(pend);
      end
    end
  endfunction

  // Read data of a read sampled at edge e is on the bus after edge e
  function automatic void collect_reads();
    while (read_pend_q.size() > 0 && read_pend_q[0].edge_no <= cycle) begin
      read_pending_t pend;
      pend = read_pend_q.pop_front();
      if (pend.edge_no == cycle) begin
        if (!avs_readdatavalid_o) tb_error("avs_readdatavalid_o low one cycle after a read");
        if (pend.id != 0) begin
          bus_done_data = avs_readdata_o;
          bus_done_id   = pend.id;
        end
      end
    end
  endfunction

  function automatic logic sink_ready();
    case (sink_mode)
      SINK_ALWAYS: return 1'b1;
      SINK_NEVER: return 1'b0;
      SINK_RANDOM: return int'(rnd32() % 100) < sink_pct;
      SINK_THROTTLED: begin
        sink_phase++;
        if (sink_phase >= sink_on + sink_off) sink_phase = 0;
        return sink_phase < sink_on;
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic void drive_plant();
    logic [NUM_CH+DAC_BITS+4-1:0] instr;
    logic [NUM_CH-1:0] finish;
    int ch;
    instr = {sw_o, dac_beta_o, dac_sign_o, sm_o};
    if (instr != instr_prev) comp_unsettled = COMP_UNSETTLED_EDGES;
    instr_prev = instr;
    if (comp_unsettled > 0) begin
      comp_i = oxm_plant_random_bit() != 0;
      comp_unsettled--;
    end else begin
      comp_i = oxm_plant_comp(int'(sw_o), int'(dac_beta_o), int'(dac_sign_o), int'(sm_o)) != 0;
    end
    for (ch = 0; ch < NUM_CH; ch++) begin
      if (dm_en_o[ch]) dm_cyc[ch]++;
      else dm_cyc[ch] = 0;
      finish[ch] = oxm_plant_dm_finish(ch, int'(dm_en_o[ch]), dm_cyc[ch]) != 0;
      dm_code_i[ch] = TDC_TAPS'(oxm_plant_dm_code(ch, int'(finish[ch])));
    end
    dm_finish_i = finish;
  endfunction

  function automatic void drive_sync();
    if (sync_high_left > 0) begin
      sync_i = 1'b1;
      sync_high_left--;
      return;
    end
    sync_i = 1'b0;
    while (sync_q.size() > 0 && sync_q[0].edge_no <= cycle) begin
      tb_error($sformatf("sync pulse for edge_no %0d missed", sync_q[0].edge_no));
      void'(sync_q.pop_front());
    end
    if (sync_q.size() > 0 && sync_q[0].edge_no == cycle + 1) begin
      sync_event_t ev;
      ev = sync_q.pop_front();
      sync_i = 1'b1;
      sync_high_left = ev.width - 1;
      last_sync_edge = ev.edge_no;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Comparison with the cycle reference
  // ---------------------------------------------------------------------------
  function automatic void check_port(int port, logic [63:0] dut_value, logic [63:0] model_value,
                                     int index);
    if (dut_value !== model_value) begin
      mismatches++;
      port_mismatches[port]++;
      if (mismatches <= MISMATCH_PRINT_MAX) begin
        if (index >= 0)
          $display(
              "MISMATCH cycle %0d t=%0d %s[%0d]: DUT 0x%0h model 0x%0h",
              cycle,
              oxm_ref_frame_t(),
              port_names[port],
              index,
              dut_value,
              model_value
          );
        else
          $display(
              "MISMATCH cycle %0d t=%0d %s: DUT 0x%0h model 0x%0h",
              cycle,
              oxm_ref_frame_t(),
              port_names[port],
              dut_value,
              model_value
          );
      end
    end
  endfunction

  function automatic void compare_outputs();
    int ch;
    int model_valid;
    check_port(0, 64'(sw_o), 64'(oxm_ref_sw()), -1);
    check_port(1, 64'(dm_en_o), 64'(oxm_ref_dm_en()), -1);
    check_port(2, 64'(dac_beta_o), 64'(oxm_ref_beta()), -1);
    check_port(3, 64'(dac_sign_o), 64'(oxm_ref_sign()), -1);
    check_port(4, 64'(sm_o), 64'(oxm_ref_sm()), -1);
    check_port(5, 64'(slot_strobe_o), 64'(oxm_ref_slot_strobe()), -1);
    model_valid = oxm_ref_aso_valid();
    check_port(6, 64'(aso_valid_o), 64'(model_valid), -1);
    if (aso_valid_o && model_valid != 0) check_port(7, aso_data_o, 64'(oxm_ref_aso_data()), -1);
    check_port(8, 64'(avs_readdatavalid_o), 64'(oxm_ref_readdatavalid()), -1);
    check_port(9, 64'(avs_readdata_o), 64'(oxm_ref_readdata()), -1);
    for (ch = 0; ch < NUM_CH; ch++) check_port(10, 64'(trim_o[ch]), 64'(oxm_ref_trim(ch)), ch);
    check_port(11, 64'(spare_req_o), 64'(oxm_ref_spare()), -1);
    check_port(12, 64'(irq_o), 64'(oxm_ref_irq()), -1);
    check_port(13, 64'(avs_waitrequest_o), 64'd0, -1);
  endfunction

  // Strobe monitor: expected waveforms from the frame tracker, not the model
  function automatic int strobe_distance();
    longint rel;
    int distance;
    if (!trk_valid || trk_virtual) return FAR_EDGE;
    rel = cycle - trk_ref - SYNC_OFS;
    if (rel < 0) return int'(-rel);
    distance = int'(rel % SLOT_CYC);
    return (distance < int'(SLOT_CYC) - distance) ? distance : int'(SLOT_CYC) - distance;
  endfunction

  logic [NUM_CH-1:0] sw_prev;

  function automatic void monitor_timing();
    int distance;
    if (slot_strobe_o !== exp_strobe) begin
      if (slot_strobe_o) begin
        distance = strobe_distance();
        if (distance > max_variation) max_variation = distance;
        tb_error($sformatf("slot strobe off schedule by %0d cycles", distance));
      end else begin
        tb_error($sformatf("slot strobe missing (slot %0d)", exp_slot));
        if (max_variation < 1) max_variation = 1;
      end
    end else if (exp_strobe) begin
      strobes_checked++;
    end
    if (sw_o !== exp_sw) begin
      tb_error($sformatf(
               "sw_o 0x%0h, schedule gives 0x%0h (slot %0d c=%0d)", sw_o, exp_sw, exp_slot, exp_cyc
               ));
    end else if ((sw_o & ~sw_prev) != 0) begin
      sw_rises_checked++;
    end
    if (dm_en_o !== exp_dm_en)
      tb_error($sformatf(
               "dm_en_o 0x%0h, schedule gives 0x%0h (slot %0d c=%0d)",
               dm_en_o,
               exp_dm_en,
               exp_slot,
               exp_cyc
               ));
    sw_prev = sw_o;
  endfunction

  // Reset safety: every listed output is zero while reset is asserted
  function automatic void check_safe();
    safe_checks++;
    if (sw_o != 0 || dm_en_o != 0 || dac_beta_o != 0 || dac_sign_o != 0 || sm_o != 0 ||
        aso_valid_o != 0 || aso_data_o != 0 || avs_readdatavalid_o != 0 || avs_readdata_o != 0 ||
        trim_o != 0 || spare_req_o != 0 || slot_strobe_o != 0 || irq_o != 0)
      tb_error("an output is not safe (zero) during reset");
  endfunction

  // ---------------------------------------------------------------------------
  // Record collector: every beat accepted by the sink
  // ---------------------------------------------------------------------------
  function automatic void accept_record(record_t rec);
    accepted_t acc;
    longint key;
    longint head;
    int gap;
    int ideal;
    int exp_status;
    logic [6:0] dly_exp;
    acc.rec = rec;
    acc.edge_no = cycle + 1;
    acc.epoch = epoch;
    rec_q.push_back(acc);
    records_accepted++;
    key = rec_key(epoch, int'(rec.frame), int'(rec.channel), int'(rec.kind));
    // Format of 8.1
    if (rec.rsvd_hi != 0 || rec.rsvd_lo != 0 || rec.beta[11:DAC_BITS] != 0)
      tb_error($sformatf("record reserved bits set: 0x%016h", rec));
    if (rec.kind == KIND_DELAY && (rec.setting != 0 || rec.sign != 0 || rec.beta != 0))
      tb_error($sformatf("delay record with offset fields: 0x%016h", rec));
    if (rec.kind == KIND_OFFSET && rec.taps != 0)
      tb_error($sformatf("offset record with taps: 0x%016h", rec));
    if (!frame_free_run.exists(frame_key(epoch, int'(rec.frame)))) begin
      tb_error($sformatf("record of frame %0d that the schedule never started", rec.frame));
    end else if (frame_free_run[frame_key(epoch, int'(rec.frame))] != rec.free_run) begin
      tb_error($sformatf(
               "record free_run %0d, frame %0d free-running %0d",
               rec.free_run,
               rec.frame,
               frame_free_run[frame_key(
                   epoch, int'(rec.frame)
               )]
               ));
    end
    // Order and drops: accepted records are the stored pushes in order
    gap = 0;
    while (exp_push_q.size() > 0 && exp_push_q[0] != key) begin
      head = exp_push_q.pop_front();
      gap++;
    end
    if (exp_push_q.size() == 0) begin
      tb_error($sformatf(
               "record not in the push schedule: frame %0d ch %0d kind %0d",
               rec.frame,
               rec.channel,
               rec.kind
               ));
    end else begin
      void'(exp_push_q.pop_front());
      if (gap > 0) begin
        gaps_seen++;
        drops_seen += gap;
      end
      if (rec.drop != (gap > 0))
        tb_error($sformatf(
                 "drop flag %0d after %0d dropped records (frame %0d ch %0d kind %0d)",
                 rec.drop,
                 gap,
                 rec.frame,
                 rec.channel,
                 rec.kind
                 ));
    end
    if (rec.drop) flagged_seen++;
    // Delay result of the bench's own decode of the pins it drove
    if (rec.kind == KIND_DELAY) begin
      dly_status_count[rec.status]++;
      if (exp_dly.exists(key)) begin
        dly_exp = exp_dly[key];
        dly_checked++;
        if ({rec.status, rec.taps} != dly_exp)
          tb_error($sformatf(
                   "delay ch %0d frame %0d: status %s taps %0d, pins give %s taps %0d",
                   rec.channel,
                   rec.frame,
                   dly_status_name(
                       int'(rec.status)
                   ),
                   rec.taps,
                   dly_status_name(
                       int'(dly_exp[6:4])
                   ),
                   dly_exp[3:0]
                   ));
        exp_dly.delete(key);
      end
    end else begin
      ofs_status_count[rec.status]++;
      if (rec.status inside {OFS_OK, OFS_BELOW_FLOOR} && rec.beta != 0)
        found_count[rec.setting][rec.sign]++;
      if (ideal_check_on && exp_ofs_uv.exists(key)) begin
        ideal = oxm_ideal_search(exp_ofs_uv[key], exp_ofs_fault[key], int'(EXP_FLOOR_CODE_RST),
                                 int'(EXP_SM_TABLE_RST));
        ideal_checked++;
        exp_status = ideal >> 16;
        if (int'(rec.status) != exp_status || int'(rec.setting) != ((ideal >> 12) & 3) ||
            int'(rec.sign) != ((ideal >> 11) & 1) || int'(rec.beta) != (ideal & 12'h3FF)) begin
          ideal_errors++;
          tb_error($sformatf(
                   "offset %0.3f uV ch %0d: record %s beta %0d S %0d set %0d, ideal %s beta %0d S %0d set %0d",
                   exp_ofs_uv[key],
                   rec.channel,
                   ofs_status_name(
                       int'(rec.status)
                   ),
                   rec.beta,
                   rec.sign,
                   rec.setting,
                   ofs_status_name(
                       exp_status
                   ),
                   ideal & 12'h3FF,
                   (ideal >> 11) & 1,
                   (ideal >> 12) & 3
                   ));
        end
      end
      noise_check(rec, key);
    end
    cov_kind = int'(rec.kind);
    cov_status = int'(rec.status);
    cov_found = (rec.kind == KIND_OFFSET) && (rec.status inside {OFS_OK, OFS_BELOW_FLOOR}) &&
        (rec.beta != 0);
    cov_setting = int'(rec.setting);
    cov_sign = int'(rec.sign);
    cov_flagged = int'(rec.drop);
    cg_rec_inst.sample();
  endfunction

  // ---------------------------------------------------------------------------
  // Bench events into the coverage data file
  // ---------------------------------------------------------------------------
  int seen_fifo_full;
  int seen_reset_search;
  int seen_reset_report;
  int seen_deferred;
  int seen_edge_writes;
  int seen_spare_rise;
  int seen_spare_clear;
  int seen_stopped_syncs;

  function automatic void bench_event(bit happened, bench_event_e event_id);
    if (!happened) return;
    cov_event = event_id;
    cg_bench_inst.sample();
  endfunction

  // The negative edge at time 0 (a random initial clock level) comes before
  // the reset; its counts are only the starting point
  function automatic void sample_bench_events();
    if (cycle > 0) begin
      bench_event(cov_fifo_full != seen_fifo_full, EV_FIFO_FULL);
      bench_event(cov_reset_search != seen_reset_search, EV_RESET_IN_SEARCH);
      bench_event(cov_reset_report != seen_reset_report, EV_RESET_IN_REPORT);
      bench_event(transfers_deferred != seen_deferred, EV_HOLD_DEFERRED);
      bench_event(transfer_edge_writes != seen_edge_writes, EV_TRANSFER_EDGE_WRITE);
      bench_event(cov_spare_rise != seen_spare_rise, EV_SPARE_RISE);
      bench_event(cov_spare_clear != seen_spare_clear, EV_SPARE_CLEAR);
      bench_event(cov_ignored_stopped != seen_stopped_syncs, EV_SYNC_WHILE_STOPPED);
    end
    seen_fifo_full = cov_fifo_full;
    seen_reset_search = cov_reset_search;
    seen_reset_report = cov_reset_report;
    seen_deferred = transfers_deferred;
    seen_edge_writes = transfer_edge_writes;
    seen_spare_rise = cov_spare_rise;
    seen_spare_clear = cov_spare_clear;
    seen_stopped_syncs = cov_ignored_stopped;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-edge processes
  // ---------------------------------------------------------------------------
  always @(posedge clk_i) begin
    longint code_lo;
    longint code_hi;
    int ch;
    cycle++;
    code_lo = 0;
    code_hi = 0;
    for (ch = 0; ch < 8; ch++) begin
      code_lo |= longint'(dm_code_i[ch]) << (8 * ch);
      code_hi |= longint'(dm_code_i[ch+8]) << (8 * ch);
    end
    oxm_ref_edge(int'(rst_ni), int'(sync_i), int'(avs_address_i), int'(avs_read_i),
                 int'(avs_write_i), avs_writedata_i, int'(avs_byteenable_i), int'(aso_ready_i),
                 int'(comp_i), int'(dm_finish_i), code_lo, code_hi);
    track_edge();
    if (oxm_ref_fifo_count() >= int'(FIFO_DEPTH)) cov_fifo_full++;
    sample_bench_events();
    if (cycle >= cycle_budget) begin
      $display("WATCHDOG: test %s exceeded its budget of %0d cycles", test_name, cycle_budget);
      finish_test(1'b0);
    end
  end

  always @(negedge clk_i) begin
    logic ready;
    if (compare_on) compare_outputs();
    if (cycle > 0) compare_on = 1'b1;
    if (!rst_ni) begin
      if (cycle > 0) check_safe();
    end else begin
      monitor_timing();
    end
    if (irq_o && !irq_prev) irq_rise_edge = cycle;
    if (!irq_o && irq_prev) irq_fall_edge = cycle;
    irq_prev = irq_o;
    collect_reads();
    recal_monitor();
    // New inputs for the next edge
    ready = sink_ready();
    if (aso_valid_o && ready && rst_ni && !rst_req) accept_record(record_t'(aso_data_o));
    aso_ready_i = ready;
    drive_plant();
    drive_bus();
    drive_sync();
    if (rst_req && rst_ni) begin
      epoch++;
      exp_push_q.delete();
      if (trk_valid && !trk_virtual && exp_in_slot && exp_cyc >= C_FIRST_STEP &&
          exp_cyc < C_DISCONNECT)
        cov_reset_search++;
      if (trk_valid && !trk_virtual && exp_in_slot && exp_cyc >= C_DISCONNECT) cov_reset_report++;
    end
    rst_ni = !rst_req;
    if (!rst_ni) begin
      avs_read_i  = 1'b0;
      avs_write_i = 1'b0;
      bus_q.delete();
      read_pend_q.delete();
    end
    sample_bench_events();
  end

  // Outputs go safe at once when reset asserts
  always @(negedge rst_ni) begin
    #1ns;
    if (cycle > 0) check_safe();
  end

  // ---------------------------------------------------------------------------
  // Protocol assertions (no 'or', 'within' or goto repetition: see tool notes)
  // ---------------------------------------------------------------------------
  logic tb_rst_ok;
  assign tb_rst_ok = rst_ni && (cycle >= release_edge + RESET_SETTLE_EDGES) && !rst_seen_low;

  `OXB_ASSERT_NEXT(a_rdv_after_read, avs_read_i, avs_readdatavalid_o, clk_i, tb_rst_ok)
  `OXB_ASSERT_IMPL(a_rdv_only_after_read, avs_readdatavalid_o, $past(avs_read_i), clk_i, tb_rst_ok)
  `OXB_ASSERT_IMPL(a_rdata_zero_idle, !avs_readdatavalid_o, avs_readdata_o == 0, clk_i, tb_rst_ok)
  `OXB_ASSERT(a_no_waitrequest, !avs_waitrequest_o, clk_i, tb_rst_ok)
  `OXB_ASSERT(a_bus_one_command, !(avs_read_i && avs_write_i), clk_i, tb_rst_ok)
  `OXB_ASSERT_NEXT(a_st_valid_held, aso_valid_o && !aso_ready_i, aso_valid_o, clk_i, tb_rst_ok)
  `OXB_ASSERT_NEXT(a_st_data_held, aso_valid_o && !aso_ready_i, $stable(aso_data_o), clk_i,
                   tb_rst_ok)
  `OXB_ASSERT_ONEHOT0(a_sw_onehot0, sw_o, clk_i, rst_ni)
  `OXB_ASSERT_ONEHOT0(a_dm_en_onehot0, dm_en_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_outputs_known, {avs_readdata_o, avs_readdatavalid_o, avs_waitrequest_o,
                                      aso_data_o, aso_valid_o, sw_o, dac_beta_o, dac_sign_o, sm_o,
                                      dm_en_o, trim_o, spare_req_o, slot_strobe_o, irq_o}, clk_i,
                    tb_rst_ok)

  // ---------------------------------------------------------------------------
  // Test helpers (the test process runs 5 ns after a rising edge)
  // ---------------------------------------------------------------------------
  task automatic wait_cycles(longint count);
    #(count * CLK_PERIOD);
  endtask

  // Resume 5 ns after rising edge 'edge'
  task automatic wait_edge(longint edge_no);
    if (edge_no > cycle) #((edge_no - cycle) * CLK_PERIOD);
  endtask

  task automatic apply_reset(int edges);
    rst_req = 1'b1;
    wait_cycles(edges);
    rst_req = 1'b0;
    wait_cycles(RESET_SETTLE_EDGES + 1);
  endtask

  task automatic csr_write_at(logic [CSR_AW-1:0] address, logic [31:0] data, logic [3:0] byteenable,
                              longint at_edge);
    bus_req_t req;
    int id;
    bus_next_id++;
    id = bus_next_id;
    req.is_write = 1'b1;
    req.address = address;
    req.data = data;
    req.byteenable = byteenable;
    req.at_edge = at_edge;
    req.id = id;
    bus_q.push_back(req);
    // Poll with delays only (no event waits): returns 5 ns after the edge
    // that sampled the write
    do wait_cycles(1); while (bus_done_id != id);
  endtask

  task automatic csr_write(logic [CSR_AW-1:0] address, logic [31:0] data,
                           logic [3:0] byteenable = 4'hF);
    csr_write_at(address, data, byteenable, 0);
  endtask

  task automatic csr_read_at(logic [CSR_AW-1:0] address, output logic [31:0] data,
                             input longint at_edge);
    bus_req_t req;
    int id;
    bus_next_id++;
    id = bus_next_id;
    req.is_write = 1'b0;
    req.address = address;
    req.data = '0;
    req.byteenable = 4'hF;
    req.at_edge = at_edge;
    req.id = id;
    bus_q.push_back(req);
    // Returns 5 ns after the edge that follows the read edge
    do wait_cycles(1); while (bus_done_id != id);
    data = bus_done_data;
  endtask

  task automatic csr_read(logic [CSR_AW-1:0] address, output logic [31:0] data);
    csr_read_at(address, data, 0);
  endtask

  task automatic expect_read(logic [CSR_AW-1:0] address, logic [31:0] expected, string what);
    logic [31:0] data;
    csr_read(address, data);
    if (data !== expected)
      tb_error($sformatf(
               "%s: read 0x%02h gives 0x%08h, expected 0x%08h", what, address, data, expected));
  endtask

  // Wait until the tracker has started frame 'number' (epoch-local) and is at t >= 3
  task automatic wait_frame(int number);
    while (!(trk_valid && !trk_virtual && trk_frame_num == number &&
             cycle - trk_ref >= T_FRAME_START)) begin
      wait_cycles(1);
    end
  endtask

  function automatic longint slot_edge(int ch, int slot_c);
    return trk_ref + SYNC_OFS + longint'(ch) * SLOT_CYC + slot_c;
  endfunction

  task automatic drain(int max_cycles);
    int waited;
    sink_mode = SINK_ALWAYS;
    waited = 0;
    while ((aso_valid_o || oxm_ref_fifo_count() != 0) && waited < max_cycles) begin
      wait_cycles(1);
      waited++;
    end
  endtask

  task automatic init_bench(longint budget);
    cycle_budget = budget;
    sync_mode = SYNC_NOMINAL;
    sync_period = FRAME_BUSY + NOMINAL_SYNC_MARGIN;
    sink_mode = SINK_ALWAYS;
    sink_pct = 100;
    plan_mode = PLAN_NONE;
    oxm_plant_reset(seed);
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ longint'(seed);
    void'(rnd32());
    for (int ch = 0; ch < NUM_CH; ch++) begin
      plant_fault[ch] = FAULT_NONE;
      oxm_plant_set_delay(ch, DM_NORMAL, rnd_range(1, 1200), rnd_range(0, 255));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Report and verdict
  // ---------------------------------------------------------------------------
  function automatic void report_common();
    $display(
        "SUMMARY %s seed %0d: %0d cycles, %0d frames (%0d free-running, %0d early syncs, %0d at deadline)",
        test_name, seed, cycle, trk_frames, trk_missing, trk_early_syncs, trk_deadline_syncs);
    $display("SUMMARY model mismatches %0d, bench check errors %0d", mismatches, check_errors);
    for (int port = 0; port < NUM_PORTS; port++)
    if (port_mismatches[port] != 0)
      $display("SUMMARY   %s: %0d mismatching cycles", port_names[port], port_mismatches[port]);
    $display("SUMMARY strobes checked %0d, switch closes checked %0d, largest variation %0d cycles",
             strobes_checked, sw_rises_checked, max_variation);
    $display("SUMMARY records %0d, drops %0d in %0d gaps, flagged records %0d", records_accepted,
             drops_seen, gaps_seen, flagged_seen);
    $display(
        "SUMMARY offset statuses OK %0d BELOW_FLOOR %0d NO_SOLUTION %0d STUCK_HIGH %0d STUCK_LOW %0d",
        ofs_status_count[0], ofs_status_count[1], ofs_status_count[2], ofs_status_count[3],
        ofs_status_count[4]);
    $display(
        "SUMMARY delay statuses OK %0d OVERRANGE %0d BUBBLE %0d INCOMPLETE %0d EARLY_FINISH %0d (%0d decoded by the bench)",
        dly_status_count[0], dly_status_count[1], dly_status_count[2], dly_status_count[3],
        dly_status_count[4], dly_checked);
    $display(
        "COVER fifo_full_edges %0d reset_in_search %0d reset_in_report %0d deferred_transfers %0d transfer_edge_writes %0d spare_rise %0d spare_clear %0d stopped_syncs %0d",
        cov_fifo_full, cov_reset_search, cov_reset_report, transfers_deferred,
        transfer_edge_writes, cov_spare_rise, cov_spare_clear, cov_ignored_stopped);
  endfunction

  function automatic void finish_test(bit criteria_ok);
    report_common();
    if (criteria_ok && mismatches == 0 && check_errors == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED: %s (criteria %0d, mismatches %0d, check errors %0d)", test_name,
               criteria_ok, mismatches, check_errors);
      $fatal(1, "test %s failed", test_name);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Noise statistics (search_noise)
  // ---------------------------------------------------------------------------
  bit noise_on;
  int noise_total;
  int noise_within;

  function automatic void noise_check(record_t rec, longint key);
    int ideal;
    int beta_exact;
    int sign_exact;
    int set_exact;
    if (!noise_on || !exp_ofs_uv.exists(key)) return;
    ideal = oxm_ideal_search(exp_ofs_uv[key], exp_ofs_fault[key], int'(EXP_FLOOR_CODE_RST),
                             int'(EXP_SM_TABLE_RST));
    beta_exact = ideal & 12'h3FF;
    sign_exact = (ideal >> 11) & 1;
    set_exact = (ideal >> 12) & 3;
    noise_total++;
    if (within_one_code(
            int'(rec.beta), int'(rec.sign), int'(rec.setting), beta_exact, sign_exact, set_exact
        )) begin
      noise_within++;
    end else begin
      $display(
          "NOISE MISS ch %0d offset %0.3f uV: beta %0d S %0d setting %0d %s, ideal beta %0d S %0d setting %0d %s",
          rec.channel, exp_ofs_uv[key], rec.beta, rec.sign, rec.setting, ofs_status_name(
          int'(rec.status)), beta_exact, sign_exact, set_exact, ofs_status_name(ideal >> 16));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Delay test specials (delay_codes)
  // ---------------------------------------------------------------------------
  localparam int SPECIAL_FRAME = 17;
  localparam int TIMEOUT_FRAME = 18;
  localparam int SHORT_TIMEOUT = 200;

  function automatic void delay_special(int ch, int next_frame);
    if (next_frame == SPECIAL_FRAME && ch == 0) oxm_plant_set_delay(ch, DM_NEVER, 0, 8'h0F);
    if (next_frame == SPECIAL_FRAME && ch == 1) oxm_plant_set_delay(ch, DM_EARLY, 0, 8'h07);
    if (next_frame == SPECIAL_FRAME + 1 && ch == 1) oxm_plant_set_delay(ch, DM_NORMAL, 500, 8'h07);
    // Pin high at slot cycle F is seen at F + 2: F = T - 2 just meets T
    if (next_frame == TIMEOUT_FRAME && ch == 2)
      oxm_plant_set_delay(ch, DM_NORMAL, SHORT_TIMEOUT - SYNC_LAT, 8'h3F);
    if (next_frame == TIMEOUT_FRAME && ch == 3)
      oxm_plant_set_delay(ch, DM_NORMAL, SHORT_TIMEOUT - SYNC_LAT + 1, 8'h3F);
    if (next_frame == TIMEOUT_FRAME && ch == 4) oxm_plant_set_delay(ch, DM_NORMAL, 1, 8'hFF);
  endfunction

  // ---------------------------------------------------------------------------
  // Recalibration monitor (recal_drift): per-edge checks of the watched channels
  // ---------------------------------------------------------------------------
  bit recal_on;
  int recal_ch[2] = '{2, 9};
  int recal_spare_frame[2];
  int recal_pred_spare_frame[2];
  int recal_updates_checked;
  logic [NUM_CH-1:0] spare_prev;

  // Trim of 7 predicted from the plant offset by 5.4 (noise-free codes)
  function automatic logic [TRIM_W-1:0] predict_trim(real offset_uv, output bit updates);
    real seen;
    int  code;
    bit  sign;
    seen = offset_uv / LSB_UV;
    updates = 1'b1;
    if (seen > 0.0) begin
      code = int'($ceil(seen)) - 1;
      sign = 1'b0;
    end else begin
      code = int'($floor(-seen));
      sign = 1'b1;
    end
    if (code >= (1 << DAC_BITS) - 1) return {sign, DAC_BITS'((1 << DAC_BITS) - 1)};
    if (code <= 0) updates = 1'b0;
    return {sign, DAC_BITS'(code)};
  endfunction

  function automatic void recal_monitor();
    logic [NUM_CH-1:0] rises;
    int idx;
    rises = spare_req_o & ~spare_prev;
    if (rises != 0) cov_spare_rise++;
    if ((spare_prev & ~spare_req_o) != 0 && rst_ni) cov_spare_clear++;
    spare_prev = spare_req_o;
    if (!recal_on) return;
    for (idx = 0; idx < 2; idx++) begin
      if (rises[recal_ch[idx]]) begin
        if (!(exp_in_slot && exp_slot == recal_ch[idx] && exp_cyc == C_PUSH_OFS))
          tb_error($sformatf("spare_req_o[%0d] rose outside its trim update edge_no", recal_ch[idx]
                   ));
        if (recal_spare_frame[idx] == 0) recal_spare_frame[idx] = trk_frame_num;
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_search_exact();
    int frames;
    bit all_hit;
    frames = 130;
    init_bench(longint'(frames + 3) * (FRAME_BUSY + NOMINAL_SYNC_MARGIN) + 30_000);
    plan_mode = PLAN_UNIFORM;
    ideal_check_on = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) plan_channel(ch, 1);
    apply_reset(5);
    wait_frame(frames + 1);
    plan_mode = PLAN_NONE;
    drain(2000);
    all_hit = 1'b1;
    for (int set = 0; set < SM_SETTINGS; set++)
      for (int sgn = 0; sgn < 2; sgn++) begin
        $display("FIGURE found in setting %0d sign %0d: %0d", set, sgn, found_count[set][sgn]);
        if (found_count[set][sgn] == 0) all_hit = 1'b0;
      end
    $display("FIGURE searches checked against the ideal search: %0d (errors %0d)", ideal_checked,
             ideal_errors);
    finish_test(all_hit && ideal_checked >= 2000 && ideal_errors == 0);
  endtask

  task automatic test_search_noise();
    int  frames;
    real fraction;
    int  min_searches;
    frames = 626;
    min_searches = 10_000;
    // A shortened run (coverage) checks every search it makes instead
    if ($value$plusargs("frames=%d", frames)) min_searches = frames * NUM_CH;
    init_bench(longint'(frames + 3) * (FRAME_BUSY + NOMINAL_SYNC_MARGIN) + 30_000);
    plan_mode = PLAN_UNIFORM;
    noise_on  = 1'b1;
    oxm_plant_set_noise(0.5);
    for (int ch = 0; ch < NUM_CH; ch++) plan_channel(ch, 1);
    apply_reset(5);
    csr_write(A_CTRL, 32'h0000_0021);  // ENABLE, FILTER = 2 (5 samples) from frame 1
    wait_frame(frames + 1);
    plan_mode = PLAN_NONE;
    drain(2000);
    fraction = (noise_total > 0) ? real'(noise_within) / real'(noise_total) : 0.0;
    $display("FIGURE noisy searches %0d, within one code %0d, fraction %0.4f (limit 0.99)",
             noise_total, noise_within, fraction);
    finish_test(noise_total >= min_searches && fraction >= 0.99);
  endtask

  task automatic test_timing_soak();
    longint slots_target;
    slots_target = 20_000;
    // A shortened run (coverage) keeps every check of the full one
    void'($value$plusargs("slots=%d", slots_target));
    init_bench(longint'(slots_target / NUM_CH + 10) * 26_000);
    plan_mode = PLAN_UNIFORM;
    sync_mode = SYNC_SOAK;
    sink_mode = SINK_RANDOM;
    sink_pct  = 60;
    for (int ch = 0; ch < NUM_CH; ch++) plan_channel(ch, 1);
    apply_reset(5);
    rand_bus_en  = 1'b1;
    rand_bus_pct = 5;
    while (strobes_checked < slots_target) begin
      wait_cycles(50_000);
      sink_pct = rnd_range(20, 100);
      rand_bus_pct = rnd_range(1, 20);
    end
    rand_bus_en = 1'b0;
    wait_cycles(4);
    drain(3000);
    $display(
        "FIGURE slots %0d strobes checked, largest variation %0d cycles; bus %0d reads %0d writes",
        strobes_checked, max_variation, rand_reads, rand_writes);
    finish_test(
        strobes_checked >= slots_target && max_variation == 0 && trk_missing > 0 &&
                trk_early_syncs > 0 && trk_deadline_syncs > 0);
  endtask

  // Offset channel masks observed per frame
  logic [NUM_CH-1:0] frame_ofs_seen[int];

  function automatic void tally_frames();
    foreach (rec_q[idx]) begin
      if (rec_q[idx].rec.kind == KIND_OFFSET) begin
        if (!frame_ofs_seen.exists(int'(rec_q[idx].rec.frame)))
          frame_ofs_seen[int'(rec_q[idx].rec.frame)] = '0;
        frame_ofs_seen[int'(rec_q[idx].rec.frame)][rec_q[idx].rec.channel] = 1'b1;
      end
    end
  endfunction

  task automatic test_shadow();
    logic [31:0] data;
    logic [NUM_CH-1:0] expected[int];
    longint sync_edge;
    bit ok;
    init_bench(16 * 25_000 + 60_000);
    apply_reset(5);
    // Frame 1: a write in the frame changes only the shadow bank
    wait_frame(1);
    wait_edge(trk_ref + 5000);
    csr_write(A_CH_EN, 32'hFFFF_FBFF);  // channel 10 offset off
    expect_read(A_CH_EN, 32'hFFFF_FBFF, "CH_EN reads the shadow");
    // Frame 2: HOLD defers the transfer of a new write
    wait_frame(2);
    wait_edge(trk_ref + 5000);
    csr_write(A_CTRL, 32'h0000_0003);  // ENABLE, HOLD
    csr_write(A_CH_EN, 32'hFFFF_F7FF);  // channel 11 off, 10 back on
    wait_frame(4);
    wait_edge(trk_ref + 5000);
    csr_write(A_CTRL, 32'h0000_0001);  // HOLD off: acts at frame 5
    // Frame 6: a write at the transfer edge t = 3 acts one frame later
    wait_frame(5);
    wait_edge(trk_ref + FRAME_BUSY - 100);
    if (sync_q.size() == 0) tb_error("no sync scheduled for frame 6");
    sync_edge = sync_q[0].edge_no;
    csr_write_at(A_CH_EN, 32'hFFFF_EFFF, 4'hF, sync_edge + T_FRAME_START);  // channel 12 off
    // Frame 8: a write at t = 2 acts in the frame starting now
    wait_frame(7);
    wait_edge(trk_ref + FRAME_BUSY - 100);
    sync_edge = sync_q[0].edge_no;
    csr_write_at(A_CH_EN, 32'hFFFF_DFFF, 4'hF, sync_edge + SYNC_LAT);  // channel 13 off
    // Frame 9: ENABLE = 0 ends in STOPPED, where writes reach the active bank at once
    wait_frame(9);
    wait_edge(trk_ref + 5000);
    csr_write(A_CTRL, 32'h0000_0000);
    wait_edge(trk_ref + FRAME_BUSY + 100);
    expect_read(A_LIVE, 32'h0000_0004, "LIVE reads STOPPED");
    csr_write(A_CH_EN, 32'hFFFF_BFFF);  // channel 14 off
    wait_cycles(50);
    csr_write(A_CTRL, 32'h0000_0001);
    wait_frame(10);
    expect_read(A_FRAME_NUM, 32'd10, "FRAME_NUM continues after STOPPED");
    wait_frame(11);
    wait_edge(trk_ref + FRAME_BUSY);
    drain(2000);
    expected[1]  = 16'hFFFF;
    expected[2]  = 16'hFBFF;
    expected[3]  = 16'hFBFF;
    expected[4]  = 16'hFBFF;
    expected[5]  = 16'hF7FF;
    expected[6]  = 16'hF7FF;
    expected[7]  = 16'hEFFF;
    expected[8]  = 16'hDFFF;
    expected[9]  = 16'hDFFF;
    expected[10] = 16'hBFFF;
    expected[11] = 16'hBFFF;
    tally_frames();
    ok = 1'b1;
    foreach (expected[frame]) begin
      if (!frame_ofs_seen.exists(frame)) frame_ofs_seen[frame] = '0;
      $display("FIGURE frame %0d offset channels 0x%04h expected 0x%04h", frame,
               frame_ofs_seen[frame], expected[frame]);
      if (frame_ofs_seen[frame] != expected[frame]) ok = 1'b0;
    end
    $display("FIGURE deferred transfers %0d, writes at the transfer edge_no %0d",
             transfers_deferred, transfer_edge_writes);
    finish_test(ok && transfers_deferred >= 2 && transfer_edge_writes >= 1);
  endtask

  task automatic test_results_throttled();
    logic [31:0] drop_cnt;
    logic [31:0] status;
    int expected_drops;
    int pushed;
    init_bench(12 * 22_000 + 60_000);
    plan_mode = PLAN_UNIFORM;
    for (int ch = 0; ch < NUM_CH; ch++) plan_channel(ch, 1);
    apply_reset(5);
    wait_frame(1);
    sink_mode = SINK_NEVER;  // one frame fills the FIFO, the next drops
    wait_frame(3);
    sink_mode = SINK_ALWAYS;
    wait_cycles(3000);
    sink_mode = SINK_RANDOM;
    sink_pct  = 3;
    wait_frame(5);
    sink_mode = SINK_THROTTLED;
    sink_on   = 8;
    sink_off  = 9000;
    wait_frame(8);
    sink_mode = SINK_NEVER;
    wait_frame(9);
    wait_edge(trk_ref + FRAME_BUSY - 50);
    sink_mode = SINK_THROTTLED;
    sink_on   = 3;
    sink_off  = 200;
    wait_frame(10);
    wait_edge(trk_ref + FRAME_BUSY);
    plan_mode = PLAN_NONE;
    drain(5000);
    // Every push not accepted after the drain was dropped
    pushed = records_accepted + exp_push_q.size() + drops_seen;
    expected_drops = drops_seen + exp_push_q.size();
    csr_read(A_DROP_CNT, drop_cnt);
    csr_read(A_STATUS, status);
    $display("FIGURE pushes %0d, accepted %0d, drops %0d, flagged records %0d, DROP_CNT %0d",
             pushed, records_accepted, expected_drops, flagged_seen, drop_cnt);
    if (drop_cnt != 32'(expected_drops))
      tb_error($sformatf(
               "DROP_CNT %0d, records missing from the stream %0d", drop_cnt, expected_drops));
    if (!status[ST_DROP]) tb_error("STATUS.DROP not set after drops");
    csr_write(A_DROP_CNT, 32'h0);
    expect_read(A_DROP_CNT, 32'h0, "DROP_CNT cleared by any write");
    finish_test(expected_drops > 0 && flagged_seen == gaps_seen && gaps_seen >= 3);
  endtask

  task automatic test_csr();
    logic [31:0] data;
    longint edge_no;
    longint clear_edge;
    init_bench(12 * 25_000 + 100_000);
    sync_mode = SYNC_MANUAL;
    apply_reset(5);
    // Reset values of every register
    expect_read(A_ID, EXP_ID, "ID");
    expect_read(A_PARAM0, EXP_PARAM0, "PARAM0");
    expect_read(A_PARAM1, EXP_PARAM1, "PARAM1");
    expect_read(A_PARAM2, EXP_PARAM2, "PARAM2");
    expect_read(A_CTRL, EXP_CTRL_RST, "CTRL reset");
    expect_read(A_FRAME_PERIOD, EXP_FRAME_PERIOD_RST, "FRAME_PERIOD reset");
    expect_read(A_CH_EN, EXP_CH_EN_RST, "CH_EN reset");
    expect_read(A_RECAL_EN, EXP_RECAL_EN_RST, "RECAL_EN reset");
    expect_read(A_TRIM_LIMIT, EXP_TRIM_LIMIT_RST, "TRIM_LIMIT reset");
    expect_read(A_DM_TIMEOUT, EXP_DM_TIMEOUT_RST, "DM_TIMEOUT reset");
    expect_read(A_FLOOR_CODE, EXP_FLOOR_CODE_RST, "FLOOR_CODE reset");
    expect_read(A_SM_TABLE, EXP_SM_TABLE_RST, "SM_TABLE reset");
    expect_read(A_STATUS, 32'h0, "STATUS reset");
    expect_read(A_IRQ_EN, 32'h0, "IRQ_EN reset");
    expect_read(A_LIVE, 32'h0, "LIVE reset (waiting)");
    expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM reset");
    expect_read(A_DROP_CNT, 32'h0, "DROP_CNT reset");
    expect_read(A_SPARE, 32'h0, "SPARE reset");
    for (int ch = 0; ch < NUM_CH; ch++) expect_read(A_TRIM0 + CSR_AW'(ch), 32'h0, "TRIM reset");
    // Unmapped addresses read zero, before and after writes to them
    for (int addr = 0; addr < 64; addr++) begin
      if ((addr > A_SPARE && addr < A_TRIM0) || addr >= A_TRIM0 + NUM_CH) begin
        expect_read(CSR_AW'(addr), 32'h0, "unmapped");
        csr_write(CSR_AW'(addr), 32'hFFFF_FFFF);
        expect_read(CSR_AW'(addr), 32'h0, "unmapped after write");
      end
    end
    // Read-only registers ignore writes
    csr_write(A_ID, 32'h0);
    csr_write(A_PARAM0, 32'h0);
    csr_write(A_PARAM1, 32'h0);
    csr_write(A_PARAM2, 32'h0);
    csr_write(A_LIVE, 32'hFFFF_FFFF);
    csr_write(A_FRAME_NUM, 32'hFFFF_FFFF);
    expect_read(A_ID, EXP_ID, "ID after write");
    expect_read(A_PARAM0, EXP_PARAM0, "PARAM0 after write");
    expect_read(A_PARAM1, EXP_PARAM1, "PARAM1 after write");
    expect_read(A_PARAM2, EXP_PARAM2, "PARAM2 after write");
    expect_read(A_LIVE, 32'h0, "LIVE after write");
    expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM after write");
    // Field masks: all ones written, only existing bits read back
    csr_write(A_RECAL_EN, 32'hFFFF_FFFF);
    expect_read(A_RECAL_EN, MASK_RECAL_EN, "RECAL_EN bits");
    csr_write(A_TRIM_LIMIT, 32'hFFFF_FFFF);
    expect_read(A_TRIM_LIMIT, MASK_TRIM_LIMIT, "TRIM_LIMIT bits");
    csr_write(A_FLOOR_CODE, 32'hFFFF_FFFF);
    expect_read(A_FLOOR_CODE, MASK_FLOOR_CODE, "FLOOR_CODE bits");
    csr_write(A_SM_TABLE, 32'hFFFF_FFFF);
    expect_read(A_SM_TABLE, MASK_SM_TABLE, "SM_TABLE bits (4m+3 reads 0)");
    csr_write(A_IRQ_EN, 32'hFFFF_FFFF);
    expect_read(A_IRQ_EN, MASK_IRQ_EN, "IRQ_EN bits");
    csr_write(A_IRQ_EN, 32'h0);
    // Byteenable: each lane written only when enabled
    csr_write(A_CH_EN, 32'h1234_5678, 4'b0101);
    expect_read(A_CH_EN, 32'hFF34_FF78, "CH_EN lanes 0 and 2");
    csr_write(A_CH_EN, 32'hA5A5_A5A5, 4'b1000);
    expect_read(A_CH_EN, 32'hA534_FF78, "CH_EN lane 3");
    csr_write(A_CH_EN, 32'hFFFF_FFFF, 4'b0000);
    expect_read(A_CH_EN, 32'hA534_FF78, "CH_EN no lanes");
    csr_write(A_FRAME_PERIOD, 32'h00AB_CDEF, 4'b0010);
    expect_read(A_FRAME_PERIOD, (EXP_FRAME_PERIOD_RST & 32'hFFFF_00FF) | 32'h0000_CD00,
                "FRAME_PERIOD lane 1");
    csr_write(A_TRIM_LIMIT, 32'h0000_0155, 4'b0001);
    expect_read(A_TRIM_LIMIT, 32'h0000_0355, "TRIM_LIMIT lane 0");
    // Restore the measurement registers for the frames that follow
    csr_write(A_CH_EN, 32'hFFFF_FFFF);
    csr_write(A_FRAME_PERIOD, EXP_FRAME_PERIOD_RST);
    csr_write(A_TRIM_LIMIT, 32'd1);
    csr_write(A_RECAL_EN, 32'h0000_0001);
    csr_write(A_FLOOR_CODE, EXP_FLOOR_CODE_RST);
    csr_write(A_SM_TABLE, EXP_SM_TABLE_RST);
    // Trim preload: pending until the next transfer
    csr_write(A_TRIM0 + 3, 32'h0000_05A5);
    expect_read(A_TRIM0 + 3, 32'h8000_0000, "TRIM[3] pending, trim_o still 0");
    csr_write(A_TRIM0 + 4, 32'h0000_07FF, 4'b0001);
    expect_read(A_TRIM0 + 4, 32'h8000_0000, "TRIM[4] pending after a lane-0 write");
    csr_write(A_CTRL, 32'h0000_0011);  // FILTER = 1 from the next transfer
    expect_read(A_CTRL, 32'h0000_0011, "CTRL FILTER");
    // Interrupt and W1C with SYNC_EARLY: first sync at a known edge
    csr_write(A_IRQ_EN, 32'h1 << ST_SYNC_EARLY);
    oxm_plant_set_offset(0, 1000.0);  // ch 0: beta 99 >= TRIM_LIMIT 1 raises a spare request
    oxm_plant_set_fault(5, FAULT_STUCK_HIGH);
    plant_fault[5] = FAULT_STUCK_HIGH;
    edge_no = cycle + 20;
    sync_schedule(edge_no, 2);
    wait_edge(edge_no + T_FRAME_START);
    expect_read(A_TRIM0 + 3, 32'h0000_05A5, "TRIM[3] loaded at frame start");
    expect_read(A_TRIM0 + 4, 32'h0000_00FF, "TRIM[4] lane-0 preload loaded");
    expect_read(A_FRAME_NUM, 32'd1, "FRAME_NUM frame 1");
    expect_read(A_LIVE, 32'h0000_0001, "LIVE RUNNING");
    // An early sync: STATUS bit 0 at t_s + 2 (a read there sees the old
    // value), irq_o one edge later
    edge_no = trk_ref + 2000;
    sync_schedule(edge_no, 3);
    csr_read_at(A_STATUS, data, edge_no + SYNC_LAT);
    if (data[ST_SYNC_EARLY]) tb_error("STATUS read at the event edge_no already shows SYNC_EARLY");
    csr_read(A_STATUS, data);
    if (!data[ST_SYNC_EARLY]) tb_error("SYNC_EARLY not set after an early sync");
    if (irq_rise_edge != edge_no + SYNC_LAT + 1)
      tb_error($sformatf(
               "irq_o rose at edge_no %0d, expected %0d", irq_rise_edge, edge_no + SYNC_LAT + 1));
    csr_write(A_STATUS, 32'h0000_0001, 4'b0000);
    csr_read(A_STATUS, data);
    if (!data[ST_SYNC_EARLY]) tb_error("W1C with no lanes cleared SYNC_EARLY");
    csr_write(A_STATUS, 32'h0000_0001);
    clear_edge = cycle;
    wait_cycles(2);
    if (irq_fall_edge != clear_edge + 1)
      tb_error($sformatf("irq_o fell at edge_no %0d, expected %0d", irq_fall_edge, clear_edge + 1));
    csr_read(A_STATUS, data);
    if (data[ST_SYNC_EARLY]) tb_error("SYNC_EARLY not cleared by W1C");
    csr_write(A_IRQ_EN, 32'h0000_001F);
    // ERROR (stuck channel 5) and SPARE (channel 0) within frame 1
    wait_edge(slot_edge(5, C_PUSH_OFS) + 2);
    csr_read(A_STATUS, data);
    if (!data[ST_ERROR]) tb_error("STATUS.ERROR not set after a stuck-high record");
    csr_read(A_SPARE, data);
    if (data != 32'h1) tb_error($sformatf("SPARE reads 0x%0h, expected channel 0", data));
    if (!data[0] || !spare_req_o[0]) tb_error("spare_req_o[0] not raised");
    csr_write(A_SPARE, 32'h0000_0001);
    if (spare_req_o[0]) tb_error("spare_req_o[0] not cleared at the W1C edge_no");
    csr_write(A_STATUS, 32'h0000_001F);
    // SYNC_MISSING: no sync, the deadline P = 25000 starts a free-running frame
    wait_frame(2);
    csr_read(A_STATUS, data);
    if (!data[ST_SYNC_MISSING]) tb_error("SYNC_MISSING not set by a free-running frame");
    csr_read(A_LIVE, data);
    if (data != 32'h3) tb_error($sformatf("LIVE 0x%0h, expected RUNNING and FREE_RUN", data));
    // DROP with a stalled sink; DROP_CNT cleared by any write
    sink_mode = SINK_NEVER;
    wait_frame(3);
    sync_schedule(trk_ref + trk_period - 10, 2);  // frame 4 from a sync: FREE_RUN clears
    wait_frame(4);
    csr_read(A_DROP_CNT, data);
    if (data == 0) tb_error("DROP_CNT zero after a stalled frame");
    csr_read(A_STATUS, data);
    if (!data[ST_DROP]) tb_error("STATUS.DROP not set");
    csr_read(A_LIVE, data);
    if (data != 32'h1) tb_error($sformatf("LIVE 0x%0h, expected RUNNING only", data));
    csr_write(A_DROP_CNT, 32'h0000_0000, 4'b0001);
    expect_read(A_DROP_CNT, 32'h0, "DROP_CNT cleared by a write of zero (WC)");
    sink_mode = SINK_ALWAYS;
    csr_write(A_STATUS, 32'h0000_001F);
    csr_write(A_IRQ_EN, 32'h0);
    wait_cycles(2);
    if (irq_o) tb_error("irq_o high with IRQ_EN clear");
    // STOPPED: clearing ENABLE ends at the busy window
    csr_write(A_CTRL, 32'h0000_0000);
    wait_edge(trk_ref + FRAME_BUSY + SYNC_LAT + 10);
    expect_read(A_LIVE, 32'h0000_0004, "LIVE STOPPED");
    csr_write(A_CTRL, 32'h0000_0001);
    // frame_sched samples the new ENABLE at the edge after the write edge,
    // where STOPPED falls; a read sampled there still sees it set.
    expect_read(A_LIVE, 32'h0000_0004, "LIVE at the edge that leaves STOPPED");
    expect_read(A_LIVE, 32'h0000_0000, "LIVE waiting after STOPPED");
    wait_cycles(10);
    drain(3000);
    finish_test(1'b1);
  endtask

  typedef struct {
    real offset_uv;
    int  fault;
    int  status;
    int  beta;
    int  sign;
    int  setting;
  } corner_t;

  task automatic test_corner_search();
    corner_t corners[NUM_CH];
    record_t rec;
    int seen[NUM_CH];
    bit ok;
    // Expected values worked out from 5.1, 5.3 and 5.4 (setting m sees 1/2^m)
    corners[0]  = '{100.0, FAULT_NONE, OFS_BELOW_FLOOR, 9, 0, 0};
    corners[1]  = '{5.0, FAULT_NONE, OFS_BELOW_FLOOR, 0, 0, 0};
    corners[2]  = '{-5.0, FAULT_NONE, OFS_BELOW_FLOOR, 0, 0, 0};
    corners[3]  = '{10_235.0, FAULT_NONE, OFS_OK, 511, 0, 1};
    corners[4]  = '{-10_235.0, FAULT_NONE, OFS_OK, 511, 1, 1};
    corners[5]  = '{82_000.0, FAULT_NONE, OFS_STUCK_HIGH, 0, 1, 3};
    corners[6]  = '{-82_000.0, FAULT_NONE, OFS_STUCK_LOW, 1023, 1, 3};
    corners[7]  = '{81_850.0, FAULT_NONE, OFS_STUCK_HIGH, 0, 1, 3};
    corners[8]  = '{81_840.0, FAULT_NONE, OFS_OK, 1022, 0, 3};
    corners[9]  = '{90_000.0, FAULT_CHOPPER, OFS_NO_SOLUTION, 1023, 1, 3};
    corners[10] = '{1000.0, FAULT_STUCK_HIGH, OFS_STUCK_HIGH, 0, 1, 3};
    corners[11] = '{1000.0, FAULT_STUCK_LOW, OFS_STUCK_LOW, 1023, 1, 3};
    corners[12] = '{-100.0, FAULT_NONE, OFS_BELOW_FLOOR, 10, 1, 0};
    corners[13] = '{200.0, FAULT_NONE, OFS_BELOW_FLOOR, 19, 0, 0};
    corners[14] = '{201.0, FAULT_NONE, OFS_OK, 20, 0, 0};
    corners[15] = '{10_230.0, FAULT_NONE, OFS_OK, 1022, 0, 0};
    init_bench(4 * 22_000 + 30_000);
    ideal_check_on = 1'b1;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      oxm_plant_set_offset(ch, corners[ch].offset_uv);
      oxm_plant_set_fault(ch, corners[ch].fault);
      plant_fault[ch] = corners[ch].fault;
      seen[ch] = 0;
    end
    apply_reset(5);
    wait_frame(2);
    wait_edge(trk_ref + FRAME_BUSY);
    drain(2000);
    ok = 1'b1;
    foreach (rec_q[idx]) begin
      rec = rec_q[idx].rec;
      if (rec.kind != KIND_OFFSET) continue;
      seen[rec.channel]++;
      if (int'(rec.status) != corners[rec.channel].status || int'(rec.beta) != corners[rec.channel].beta ||
          int'(rec.sign) != corners[rec.channel].sign ||
          int'(rec.setting) != corners[rec.channel].setting) begin
        ok = 1'b0;
        tb_error($sformatf(
                 "corner ch %0d %0.1f uV: %s beta %0d S %0d set %0d, spec gives %s beta %0d S %0d set %0d",
                 rec.channel,
                 corners[rec.channel].offset_uv,
                 ofs_status_name(
                     int'(rec.status)
                 ),
                 rec.beta,
                 rec.sign,
                 rec.setting,
                 ofs_status_name(
                     corners[rec.channel].status
                 ),
                 corners[rec.channel].beta,
                 corners[rec.channel].sign,
                 corners[rec.channel].setting
                 ));
      end
    end
    for (int ch = 0; ch < NUM_CH; ch++) begin
      $display("FIGURE corner ch %0d %0.1f uV fault %0d: %0d records, expected %s", ch,
               corners[ch].offset_uv, corners[ch].fault, seen[ch], ofs_status_name(
               corners[ch].status));
      if (seen[ch] != 2) ok = 1'b0;
    end
    finish_test(ok && strobes_checked == 2 * NUM_CH && max_variation == 0);
  endtask

  task automatic test_reset_mid_search();
    logic [31:0] data;
    int first_frame[3];
    int first_channel[3];
    bit ok;
    init_bench(10 * 25_000 + 60_000);
    plan_mode = PLAN_UNIFORM;
    for (int ch = 0; ch < NUM_CH; ch++) plan_channel(ch, 1);
    apply_reset(5);
    csr_write(A_RECAL_EN, 32'h0000_FFFF);  // trims move, and must reset
    wait_frame(2);
    // Reset in the middle of slot 5's search
    wait_edge(slot_edge(5, C_FIRST_STEP + 37 * STEP_CYC + 5));
    apply_reset(7);
    expect_read(A_FRAME_NUM, 32'h0, "FRAME_NUM after reset");
    wait_frame(2);
    // Reset in slot 9's report phase, after the result and before the push
    wait_edge(slot_edge(9, C_PUSH_OFS - 1));
    apply_reset(3);
    wait_frame(2);
    wait_edge(trk_ref + FRAME_BUSY);
    plan_mode = PLAN_NONE;
    drain(2000);
    for (int ep = 0; ep < 3; ep++) first_frame[ep] = -1;
    foreach (rec_q[idx]) begin
      int ep;
      ep = rec_q[idx].epoch;
      if (ep >= 0 && ep < 3 && first_frame[ep] < 0) begin
        first_frame[ep]   = int'(rec_q[idx].rec.frame);
        first_channel[ep] = int'(rec_q[idx].rec.channel);
      end
    end
    ok = 1'b1;
    for (int ep = 0; ep < 3; ep++) begin
      $display("FIGURE after reset %0d: first record frame %0d channel %0d", ep + 1,
               first_frame[ep], first_channel[ep]);
      if (first_frame[ep] != 1 || first_channel[ep] != 0) ok = 1'b0;
    end
    $display("FIGURE reset-safe checks %0d, resets in search %0d, in report %0d", safe_checks,
             cov_reset_search, cov_reset_report);
    finish_test(ok && cov_reset_search == 1 && cov_reset_report == 1 && safe_checks > 8);
  endtask

  task automatic test_delay_codes();
    bit code_seen[256];
    int codes_total;
    bit ok;
    init_bench(21 * 22_000 + 30_000);
    plan_mode = PLAN_DELAY_CODES;
    for (int ch = 0; ch < NUM_CH; ch++) plan_channel(ch, 1);
    apply_reset(5);
    wait_frame(SPECIAL_FRAME);
    wait_edge(trk_ref + 100);
    csr_write(A_DM_TIMEOUT, SHORT_TIMEOUT);  // acts in frame 18
    wait_frame(TIMEOUT_FRAME);
    wait_edge(trk_ref + 100);
    csr_write(A_DM_TIMEOUT, 32'd2047);  // above the limit: clamped to DM_TIMEOUT_MAX
    wait_frame(TIMEOUT_FRAME + 2);
    wait_edge(trk_ref + FRAME_BUSY);
    plan_mode = PLAN_NONE;
    drain(2000);
    ok = 1'b1;
    codes_total = 0;
    foreach (rec_q[idx]) begin
      record_t rec;
      int code;
      rec = rec_q[idx].rec;
      if (rec.kind != KIND_DELAY) continue;
      if (rec.frame >= 1 && rec.frame <= 16) begin
        code = (((int'(rec.frame) - 1) * NUM_CH + int'(rec.channel)) * 37) & 8'hFF;
        code_seen[code] = 1'b1;
        if ({rec.status, rec.taps} != decode_delay_code(8'(code))) ok = 1'b0;
      end
      if (rec.frame == SPECIAL_FRAME && rec.channel == 0 && rec.status != DLY_INCOMPLETE) begin
        ok = 1'b0;
        tb_error("never-finishing channel not INCOMPLETE");
      end
      if (rec.frame == SPECIAL_FRAME && rec.channel == 1 && rec.status != DLY_EARLY_FINISH) begin
        ok = 1'b0;
        tb_error("early-finish channel not EARLY_FINISH");
      end
      if (rec.frame == TIMEOUT_FRAME && rec.channel == 2 && rec.status != DLY_OK) begin
        ok = 1'b0;
        tb_error("finish just within DM_TIMEOUT not captured");
      end
      if (rec.frame == TIMEOUT_FRAME && rec.channel == 3 && rec.status != DLY_INCOMPLETE) begin
        ok = 1'b0;
        tb_error("finish just after DM_TIMEOUT not INCOMPLETE");
      end
      if (rec.frame == TIMEOUT_FRAME && rec.channel == 4 && rec.status != DLY_OVERRANGE) begin
        ok = 1'b0;
        tb_error("earliest finish with all taps not OVERRANGE");
      end
    end
    foreach (code_seen[code]) if (code_seen[code]) codes_total++;
    $display("FIGURE distinct codes decoded %0d of 256", codes_total);
    $display(
        "FIGURE delay statuses OK %0d OVERRANGE %0d BUBBLE %0d INCOMPLETE %0d EARLY_FINISH %0d",
        dly_status_count[0], dly_status_count[1], dly_status_count[2], dly_status_count[3],
        dly_status_count[4]);
    finish_test(
        ok && codes_total == 256 && dly_checked == dly_status_count[0] +
                dly_status_count[1] + dly_status_count[2] + dly_status_count[3] +
                dly_status_count[4]);
  endtask

  task automatic test_recal_drift();
    logic [31:0] data;
    bit updates;
    bit ok;
    logic [TRIM_W-1:0] predicted[2];
    logic [TRIM_W-1:0] held[2];
    int frames;
    frames = 30;
    init_bench(longint'(frames + 3) * 22_000 + 30_000);
    recal_on = 1'b1;
    oxm_plant_set_offset(recal_ch[0], 9600.0);
    oxm_plant_set_drift(recal_ch[0], 23.0);
    oxm_plant_set_offset(recal_ch[1], -9500.0);
    oxm_plant_set_drift(recal_ch[1], -23.0);
    apply_reset(5);
    csr_write(A_RECAL_EN, (32'h1 << recal_ch[0]) | (32'h1 << recal_ch[1]));
    csr_write(A_IRQ_EN, 32'h1 << ST_SPARE);
    held[0] = '0;
    held[1] = '0;
    ok = 1'b1;
    for (int frame = 1; frame <= frames; frame++) begin
      wait_frame(frame);
      for (int idx = 0; idx < 2; idx++) begin
        wait_edge(slot_edge(recal_ch[idx], C_CONNECT));
        predicted[idx] = predict_trim(oxm_plant_get_offset(recal_ch[idx]), updates);
        if (!updates) predicted[idx] = held[idx];
        if (recal_pred_spare_frame[idx] == 0 && predicted[idx][DAC_BITS-1:0] >= EXP_TRIM_LIMIT_RST)
          recal_pred_spare_frame[idx] = frame;
        wait_edge(slot_edge(recal_ch[idx], C_PUSH_OFS) - 1);
        if (trim_o[recal_ch[idx]] !== held[idx]) begin
          ok = 1'b0;
          tb_error($sformatf(
                   "trim_o[%0d] 0x%0h before its update, expected 0x%0h",
                   recal_ch[idx],
                   trim_o[recal_ch[idx]],
                   held[idx]
                   ));
        end
        wait_cycles(1);
        recal_updates_checked++;
        if (trim_o[recal_ch[idx]] !== predicted[idx]) begin
          ok = 1'b0;
          tb_error($sformatf(
                   "frame %0d trim_o[%0d] 0x%0h, predicted 0x%0h (offset %0.1f uV)",
                   frame,
                   recal_ch[idx],
                   trim_o[recal_ch[idx]],
                   predicted[idx],
                   oxm_plant_get_offset(
                       recal_ch[idx]
                   )
                   ));
        end
        held[idx] = predicted[idx];
      end
      // Clear the requests once seen, so a later rise is observed again
      if (recal_pred_spare_frame[0] != 0 && frame == recal_pred_spare_frame[0] + 2) begin
        csr_read(A_STATUS, data);
        if (!data[ST_SPARE] || !irq_o) tb_error("STATUS.SPARE or irq_o not set after a spare rise");
        csr_write(A_SPARE, 32'hFFFF);
        if (spare_req_o != 0) tb_error("spare_req_o not cleared by the W1C write");
        csr_write(A_STATUS, 32'h1 << ST_SPARE);
      end
    end
    for (int idx = 0; idx < 2; idx++) begin
      $display("FIGURE channel %0d: spare_req_o rose in frame %0d, predicted frame %0d",
               recal_ch[idx], recal_spare_frame[idx], recal_pred_spare_frame[idx]);
      if (recal_spare_frame[idx] != recal_pred_spare_frame[idx] || recal_pred_spare_frame[idx] == 0)
        ok = 1'b0;
    end
    $display("FIGURE trim updates checked %0d", recal_updates_checked);
    drain(2000);
    finish_test(ok);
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
    init_bench(4 * 22_000 + 30_000);
    plan_mode = PLAN_UNIFORM;
    for (int ch = 0; ch < NUM_CH; ch++) plan_channel(ch, 1);
    sink_mode = SINK_NEVER;
    apply_reset(5);
    if (2 * NUM_CH != FIFO_DEPTH) tb_error("the test needs FIFO_DEPTH = 2 x NUM_CH");
    wait_frame(2);
    wait_edge(slot_edge(0, C_PUSH_OFS) - 1);
    sink_mode = SINK_ALWAYS;  // ready for the push edge only
    wait_cycles(1);
    sink_mode = SINK_NEVER;
    wait_frame(3);
    drain(3000);
    wait_edge(trk_ref + FRAME_BUSY);
    plan_mode = PLAN_NONE;
    drain(2000);
    ofs_f2_ch0 = 0;
    dly_f2_ch0_flagged = 0;
    first_f3_flagged = 0;
    seen_f3 = 1'b0;
    foreach (rec_q[idx]) begin
      rec = rec_q[idx].rec;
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
    csr_read(A_DROP_CNT, drop_cnt);
    ok = (ofs_f2_ch0 == 0) && (dly_f2_ch0_flagged == 1) && (first_f3_flagged == 1) &&
        (drop_cnt == 32'(expected_drops)) && (drops_seen == expected_drops);
    $display(
        "FIGURE frame 2 ch 0: offset records %0d (expected 0), flagged delay records %0d (expected 1); first frame-3 record flagged %0d; DROP_CNT %0d, drops seen %0d, expected %0d",
        ofs_f2_ch0, dly_f2_ch0_flagged, first_f3_flagged, drop_cnt, drops_seen, expected_drops);
    finish_test(ok);
  endtask

  // Every decision filter setting, the reserved code included, with comparator
  // noise so that 1, 3 and 5 samples decide differently; the cycle reference
  // checks the drive of every step. FILTER written in frame f acts in f + 1.
  task automatic test_filter_settings();
    int frame_filter[5];
    bit ok;
    init_bench(5 * 22_000 + 30_000);
    plan_mode = PLAN_UNIFORM;
    oxm_plant_set_noise(1.0);
    for (int ch = 0; ch < NUM_CH; ch++) plan_channel(ch, 1);
    apply_reset(5);
    for (int frame = 1; frame <= 4; frame++) begin
      wait_frame(frame);
      frame_filter[frame] = int'(mir_filter_act);
      if (frame < 4) begin
        wait_edge(trk_ref + 5000);
        csr_write(A_CTRL, 32'h0000_0001 | (32'(frame) << 4));
        expect_read(A_CTRL, 32'h0000_0001 | (32'(frame) << 4), "CTRL FILTER in the shadow");
      end
    end
    wait_edge(trk_ref + FRAME_BUSY);
    plan_mode = PLAN_NONE;
    drain(2000);
    ok = records_accepted == 4 * 2 * NUM_CH;
    for (int frame = 1; frame <= 4; frame++) begin
      $display("FIGURE frame %0d: active FILTER %0d, expected %0d", frame, frame_filter[frame],
               frame - 1);
      if (frame_filter[frame] != frame - 1) ok = 1'b0;
    end
    $display("FIGURE records %0d, expected %0d", records_accepted, 4 * 2 * NUM_CH);
    finish_test(ok);
  endtask

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------
  initial begin
    rst_req = 1'b1;
    rst_ni = 1'b0;
    cycle = 0;
    epoch = 0;
    release_edge = FAR_EDGE;
    rst_seen_low = 1'b0;
    compare_on = 1'b0;
    cycle_budget = FAR_EDGE;
    sync_i = 1'b0;
    sync_high_left = 0;
    comp_unsettled = COMP_UNSETTLED_EDGES;
    instr_prev = '0;
    sw_prev = '0;
    spare_prev = '0;
    irq_prev = 1'b0;
    irq_rise_edge = -1;
    irq_fall_edge = -1;
    aso_ready_i = 1'b1;
    avs_read_i = 1'b0;
    avs_write_i = 1'b0;
    avs_address_i = '0;
    avs_writedata_i = '0;
    avs_byteenable_i = '0;
    comp_i = 1'b0;
    dm_finish_i = '0;
    dm_code_i = '0;
    port_names[0] = "sw_o";
    port_names[1] = "dm_en_o";
    port_names[2] = "dac_beta_o";
    port_names[3] = "dac_sign_o";
    port_names[4] = "sm_o";
    port_names[5] = "slot_strobe_o";
    port_names[6] = "aso_valid_o";
    port_names[7] = "aso_data_o";
    port_names[8] = "avs_readdatavalid_o";
    port_names[9] = "avs_readdata_o";
    port_names[10] = "trim_o";
    port_names[11] = "spare_req_o";
    port_names[12] = "irq_o";
    port_names[13] = "avs_waitrequest_o";
    mirror_reset();
    if (!$value$plusargs("test=%s", test_name)) test_name = "search_exact";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    $display("tb_top: test %s seed %0d", test_name, seed);
    #15ns;  // 5 ns after the first rising edge (10 ns)
    case (test_name)
      "search_exact": test_search_exact();
      "search_noise": test_search_noise();
      "timing_soak": test_timing_soak();
      "shadow": test_shadow();
      "results_throttled": test_results_throttled();
      "csr": test_csr();
      "corner_search": test_corner_search();
      "reset_mid_search": test_reset_mid_search();
      "delay_codes": test_delay_codes();
      "recal_drift": test_recal_drift();
      "fifo_pop_drop": test_fifo_pop_drop();
      "filter_settings": test_filter_settings();
      default: begin
        $display("TEST FAILED: unknown test %s", test_name);
        $fatal(1, "unknown test");
      end
    endcase
  end

endmodule
