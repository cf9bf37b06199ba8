// oxbow_monitor_pkg: legal parameter maxima, fixed schedule constants, the
// functions that derive the schedule from the parameters, and the types
// shared by every unit of the oxbow-monitor health-monitor engine.
package oxbow_monitor_pkg;

  // ---------------------------------------------------------------------------
  // Legal maxima of the parameters of oxbow_monitor. Shared types are sized to
  // these, so units of one configuration connect with the same types.
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_CH_MAX = 16;
  localparam int unsigned DAC_BITS_MAX = 12;
  localparam int unsigned SETTLE_CYC_MAX = 64;
  localparam int unsigned SM_SETTINGS_MAX = 4;
  localparam int unsigned TDC_TAPS_MAX = 15;
  localparam int unsigned SYNC_OFS_MAX = 4095;
  localparam int unsigned FIFO_DEPTH_MAX = 64;

  // ---------------------------------------------------------------------------
  // Fixed schedule constants (cycles of clk_i)
  // ---------------------------------------------------------------------------
  localparam int unsigned CONNECT_CYC = 32;
  localparam int unsigned REPORT_CYC = 32;
  localparam int unsigned C_CONNECT = 0;
  localparam int unsigned C_FIRST_STEP = CONNECT_CYC;
  // Report events, slot cycles after the disconnect
  localparam int unsigned PUSH_OFS_AFTER = 4;  // offset record push, trim update
  localparam int unsigned PUSH_DLY_AFTER = 5;  // delay record push
  // First edge after the delay record push: the slot has reported, and the
  // next frame's start may land here at the earliest
  localparam int unsigned SLOT_DONE_AFTER = PUSH_DLY_AFTER + 1;

  // Synchronizer latency absorbed by frame_sched: it acts on a sync sampled
  // at t = 0 at edge t = SYNC_LAT; the frame-start edge (shadow transfer,
  // frame number) is t = T_FRAME_START, or later while the previous frame's
  // last slot has not pushed its records (its slot cycle C_SLOT_DONE).
  localparam int unsigned SYNC_LAT = 2;
  localparam int unsigned T_FRAME_START = SYNC_LAT + 1;

  // Delay readout: the capture lands one edge after the synchronized finish
  // edge; the early-finish check is at the edge the synchronizer first shows
  // the level sampled at the connect.
  localparam int unsigned DM_CAPTURE_DLY = 1;
  localparam int unsigned DM_FIRST_CHECK = SYNC_LAT;

  // ---------------------------------------------------------------------------
  // Derived constants: one formula each, evaluated by every unit from its
  // parameters
  // ---------------------------------------------------------------------------
  function automatic int unsigned steps(int unsigned dac_bits, int unsigned sm_settings);
    return sm_settings * 2 * dac_bits;
  endfunction

  function automatic int unsigned c_disconnect(int unsigned dac_bits, int unsigned settle_cyc,
                                               int unsigned sm_settings);
    return CONNECT_CYC + steps(dac_bits, sm_settings) * settle_cyc;
  endfunction

  function automatic int unsigned slot_cyc(int unsigned dac_bits, int unsigned settle_cyc,
                                           int unsigned sm_settings);
    return c_disconnect(dac_bits, settle_cyc, sm_settings) + REPORT_CYC;
  endfunction

  function automatic int unsigned c_push_ofs(int unsigned dac_bits, int unsigned settle_cyc,
                                             int unsigned sm_settings);
    return c_disconnect(dac_bits, settle_cyc, sm_settings) + PUSH_OFS_AFTER;
  endfunction

  function automatic int unsigned c_push_dly(int unsigned dac_bits, int unsigned settle_cyc,
                                             int unsigned sm_settings);
    return c_disconnect(dac_bits, settle_cyc, sm_settings) + PUSH_DLY_AFTER;
  endfunction

  function automatic int unsigned c_slot_done(int unsigned dac_bits, int unsigned settle_cyc,
                                              int unsigned sm_settings);
    return c_disconnect(dac_bits, settle_cyc, sm_settings) + SLOT_DONE_AFTER;
  endfunction

  function automatic int unsigned frame_cyc(int unsigned num_ch, int unsigned dac_bits,
                                            int unsigned settle_cyc, int unsigned sm_settings);
    return num_ch * slot_cyc(dac_bits, settle_cyc, sm_settings);
  endfunction

  // Shortest frame spacing: the slots' length, or, where the sync offset is
  // as long as the slots, one edge past the current frame's slot 0 connect,
  // since one frame reference is timed at a time
  function automatic int unsigned frame_spacing(int unsigned num_ch, int unsigned dac_bits,
                                                int unsigned settle_cyc, int unsigned sm_settings,
                                                int unsigned sync_ofs);
    int unsigned slots;
    slots = frame_cyc(num_ch, dac_bits, settle_cyc, sm_settings);
    return (sync_ofs >= slots) ? sync_ofs + 1 : slots;
  endfunction

  function automatic int unsigned frame_busy(int unsigned num_ch, int unsigned dac_bits,
                                             int unsigned settle_cyc, int unsigned sm_settings,
                                             int unsigned sync_ofs);
    return sync_ofs + frame_cyc(num_ch, dac_bits, settle_cyc, sm_settings);
  endfunction

  // Latest slot cycle at which a synchronized finish edge is accepted, so the
  // capture (one edge later) lands before the disconnect
  function automatic int unsigned dm_timeout_max(int unsigned dac_bits, int unsigned settle_cyc,
                                                 int unsigned sm_settings);
    return c_disconnect(dac_bits, settle_cyc, sm_settings) - DM_CAPTURE_DLY - 1;
  endfunction

  // Reset values that scale with the DAC: TRIM_LIMIT = floor(1000 x 2^DAC_BITS
  // / 1024), FLOOR_CODE = max(1, floor(20 x 2^DAC_BITS / 1024))
  function automatic int unsigned trim_limit_rst(int unsigned dac_bits);
    return (1000 << dac_bits) >> 10;
  endfunction

  function automatic int unsigned floor_code_rst(int unsigned dac_bits);
    // 200 uV in setting 0: 20 codes at 10 bits, scaled with the LSB like
    // TRIM_LIMIT, and at least one code
    return ((20 << dac_bits) >> 10) > 0 ? (20 << dac_bits) >> 10 : 1;
  endfunction

  // ---------------------------------------------------------------------------
  // Widths, sized to the legal maxima
  // ---------------------------------------------------------------------------
  localparam int unsigned CH_W = 4;  // slot index, record channel field
  localparam int unsigned SLOT_CYC_W = 13;  // slot cycle, SLOT_CYC up to 6,208
  localparam int unsigned STEP_IDX_W = 7;  // step index, up to 96 steps
  localparam int unsigned STEP_CYC_W = 6;  // step cycle, STEP_CYC up to 64
  localparam int unsigned SET_W = 2;  // SM setting index
  localparam int unsigned STEP_BIT_W = 4;  // bit under trial, up to 11
  localparam int unsigned SM_W = 3;  // {SM3, SM2, SM1}
  localparam int unsigned BETA_W = DAC_BITS_MAX;  // beta fields, upper bits zero
  localparam int unsigned PERIOD_W = 24;  // FRAME_PERIOD, FRAME_BUSY up to 103,423
  localparam int unsigned TIMEOUT_W = 13;  // DM_TIMEOUT, DM_TIMEOUT_MAX up to 6,174
  localparam int unsigned TAPS_W = 4;  // decoded taps 0..TDC_TAPS
  localparam int unsigned FRAME_NUM_W = 16;
  localparam int unsigned DROP_CNT_W = 16;
  localparam int unsigned CSR_AW = 6;  // Avalon-MM word address bits
  localparam int unsigned REC_W = 64;

  // ---------------------------------------------------------------------------
  // Reset values of the shadowed registers that do not scale
  // ---------------------------------------------------------------------------
  localparam logic [PERIOD_W-1:0] FRAME_PERIOD_RST = PERIOD_W'(25_000);  // 2 kHz servo
  localparam logic [15:0] SM_TABLE_RST = 16'h3210;  // setting i: SM1=i[0], SM2=i[1]

  localparam logic [15:0] ID_BLOCK = 16'h4F58;  // "OX"
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd1;

  // ---------------------------------------------------------------------------
  // Register map (word addresses)
  // ---------------------------------------------------------------------------
  localparam logic [CSR_AW-1:0] A_ID = 6'h00;
  localparam logic [CSR_AW-1:0] A_PARAM0 = 6'h01;
  localparam logic [CSR_AW-1:0] A_PARAM1 = 6'h02;
  localparam logic [CSR_AW-1:0] A_PARAM2 = 6'h03;
  localparam logic [CSR_AW-1:0] A_CTRL = 6'h04;
  localparam logic [CSR_AW-1:0] A_FRAME_PERIOD = 6'h05;
  localparam logic [CSR_AW-1:0] A_CH_EN = 6'h06;
  localparam logic [CSR_AW-1:0] A_RECAL_EN = 6'h07;
  localparam logic [CSR_AW-1:0] A_TRIM_LIMIT = 6'h08;
  localparam logic [CSR_AW-1:0] A_DM_TIMEOUT = 6'h09;
  localparam logic [CSR_AW-1:0] A_FLOOR_CODE = 6'h0A;
  localparam logic [CSR_AW-1:0] A_SM_TABLE = 6'h0B;
  localparam logic [CSR_AW-1:0] A_STATUS = 6'h0C;
  localparam logic [CSR_AW-1:0] A_IRQ_EN = 6'h0D;
  localparam logic [CSR_AW-1:0] A_LIVE = 6'h0E;
  localparam logic [CSR_AW-1:0] A_FRAME_NUM = 6'h0F;
  localparam logic [CSR_AW-1:0] A_DROP_CNT = 6'h10;
  localparam logic [CSR_AW-1:0] A_SPARE = 6'h11;
  localparam logic [CSR_AW-1:0] A_PARAM3 = 6'h12;
  localparam logic [CSR_AW-1:0] A_TRIM0 = 6'h20;  // TRIM[k] at A_TRIM0 + k

  // STATUS / IRQ_EN bit positions
  localparam int unsigned ST_SYNC_EARLY = 0;
  localparam int unsigned ST_SYNC_MISSING = 1;
  localparam int unsigned ST_DROP = 2;
  localparam int unsigned ST_ERROR = 3;
  localparam int unsigned ST_SPARE = 4;
  localparam int unsigned ST_W = 5;

  // ---------------------------------------------------------------------------
  // Enums
  // ---------------------------------------------------------------------------
  typedef enum logic {
    KIND_OFFSET = 1'b0,
    KIND_DELAY  = 1'b1
  } rec_kind_e;

  typedef enum logic [2:0] {
    OFS_OK          = 3'd0,  // found, at or above the floor code
    OFS_BELOW_FLOOR = 3'd1,  // found in setting 0 under the floor, or under one LSB
    OFS_NO_SOLUTION = 3'd2,  // error: nothing found, comparator changed
    OFS_STUCK_HIGH  = 3'd3,  // error: every decision of the slot was 1
    OFS_STUCK_LOW   = 3'd4   // error: every decision of the slot was 0
  } ofs_status_e;

  typedef enum logic [2:0] {
    DLY_OK           = 3'd0,  // valid thermometer code, 0..TDC_TAPS-1 taps
    DLY_OVERRANGE    = 3'd1,  // all taps set
    DLY_BUBBLE       = 3'd2,  // not a thermometer code (bad)
    DLY_INCOMPLETE   = 3'd3,  // no finish by the timeout
    DLY_EARLY_FINISH = 3'd4   // finish already high when the monitor was enabled
  } dly_status_e;

  typedef enum logic [1:0] {
    PH_IDLE    = 2'd0,  // outside the slots of a frame
    PH_CONNECT = 2'd1,  // c = 0 .. C_FIRST_STEP - 1
    PH_SEARCH  = 2'd2,  // c = C_FIRST_STEP .. C_DISCONNECT - 1
    PH_REPORT  = 2'd3   // c = C_DISCONNECT .. SLOT_CYC - 1
  } slot_phase_e;

  // Decision filter setting (CTRL.FILTER); the reserved code acts as 5 samples
  typedef enum logic [1:0] {
    FILT_1   = 2'd0,
    FILT_3   = 2'd1,
    FILT_5   = 2'd2,
    FILT_RSV = 2'd3
  } filter_e;

  // ---------------------------------------------------------------------------
  // Structs
  // ---------------------------------------------------------------------------

  // Timebase from frame_sched. Registered; the value held between edges n and
  // n+1 describes edge n+1, so a unit that registers on a strobe acts exactly
  // at the scheduled edge. The step fields are zero outside the search phase.
  typedef struct packed {
    logic                  frame_start;  // frame-start edge: t = T_FRAME_START, or C_SLOT_DONE of
                                         // the previous frame's last slot if that is later
    logic                  in_slot;      // edge lies in a slot (slot_idx, slot_cyc valid)
    slot_phase_e           phase;
    logic [CH_W-1:0]       slot_idx;     // slot k = channel k
    logic [SLOT_CYC_W-1:0] slot_cyc;     // c, 0 .. SLOT_CYC-1
    logic                  connect;      // c == C_CONNECT (slot strobe)
    logic                  step_start;   // c == C_FIRST_STEP + STEP_CYC*j
    logic [STEP_IDX_W-1:0] step_idx;     // j of the step the edge lies in
    logic [SET_W-1:0]      step_set;     // SM setting m of step j
    logic                  step_sign;    // S of step j (0 first, then 1)
    logic [STEP_BIT_W-1:0] step_bit;     // bit b under trial, DAC_BITS-1 .. 0
    logic [STEP_CYC_W-1:0] step_cyc;     // cycle of the step, 0 .. STEP_CYC-1
    logic                  disconnect;   // c == C_DISCONNECT
    logic                  push_ofs;     // c == C_PUSH_OFS
    logic                  push_dly;     // c == C_PUSH_DLY
    logic                  trim_upd;     // c == C_TRIM_UPD
  } timebase_t;

  // Active configuration bank (copied from the shadow bank at frame start).
  // Mask bits from NUM_CH up, beta-code bits from DAC_BITS up and SM table
  // entries from SM_SETTINGS up are zero.
  typedef struct packed {
    filter_e                              filter;
    logic [PERIOD_W-1:0]                  frame_period;
    logic [NUM_CH_MAX-1:0]                ofs_mask;
    logic [NUM_CH_MAX-1:0]                dly_mask;
    logic [NUM_CH_MAX-1:0]                recal_mask;
    logic [BETA_W-1:0]                    trim_limit;
    logic [TIMEOUT_W-1:0]                 dm_timeout;
    logic [BETA_W-1:0]                    floor_code;
    logic [SM_SETTINGS_MAX-1:0][SM_W-1:0] sm_table;      // {SM3, SM2, SM1} per setting
  } cfg_t;

  // Offset search outcome, valid from slot cycle C_DISCONNECT + 2 to the next
  // connect; beta bits from DAC_BITS up are zero
  typedef struct packed {
    ofs_status_e       status;
    logic [BETA_W-1:0] beta;
    logic              sign;
    logic [SET_W-1:0]  setting;
  } ofs_result_t;

  // Delay readout outcome, valid from slot cycle C_DISCONNECT + 2 to the next connect
  typedef struct packed {
    dly_status_e       status;
    logic [TAPS_W-1:0] taps;
  } dly_result_t;

  // Frame-level live state from frame_sched
  typedef struct packed {
    logic                   busy;       // a frame is in its busy window
    logic                   free_run;   // current frame was started by the deadline
    logic                   stopped;    // not enabled and no frame busy
    logic [FRAME_NUM_W-1:0] frame_num;  // number of the current frame
  } frame_state_t;

  // One Avalon-ST beat (64 bits), bit positions fixed by the specification
  typedef struct packed {
    logic [15:0] frame;     // [63:48]
    logic [3:0]  channel;   // [47:44]
    rec_kind_e   kind;      // [43]
    logic [2:0]  status;    // [42:40] ofs_status_e or dly_status_e by kind
    logic        drop;      // [39] one or more records dropped before this one
    logic        free_run;  // [38] frame started by the free-run deadline
    logic [1:0]  setting;   // [37:36]
    logic        sign;      // [35]
    logic [2:0]  rsvd_hi;   // [34:32] zero
    logic [11:0] beta;      // [31:20] DAC_BITS bits, upper bits zero
    logic [3:0]  taps;      // [19:16]
    logic [15:0] rsvd_lo;   // [15:0] zero
  } record_t;

  function automatic logic ofs_is_error(ofs_status_e status);
    return status inside {OFS_NO_SOLUTION, OFS_STUCK_HIGH, OFS_STUCK_LOW};
  endfunction

  function automatic logic dly_is_error(dly_status_e status);
    return status inside {DLY_BUBBLE, DLY_INCOMPLETE, DLY_EARLY_FINISH};
  endfunction

endpackage
