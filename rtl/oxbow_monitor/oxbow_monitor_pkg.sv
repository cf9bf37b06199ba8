// oxbow_monitor_pkg: compile-time parameters, derived schedule constants, and the
// types shared by every unit of the oxbow-monitor health-monitor engine.
// The parameters are the block's configuration: edit them here, in one place.
package oxbow_monitor_pkg;

  // ---------------------------------------------------------------------------
  // Parameters (defaults of the specification; legal ranges are checked in
  // oxbow_monitor at elaboration)
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_CH = 16;  // channels, 1..16
  localparam int unsigned DAC_BITS = 10;  // offset DAC bits, 4..12
  localparam int unsigned SETTLE_CYC = 16;  // cycles per search step, 16..64
  localparam int unsigned SM_SETTINGS = 4;  // SM1/SM2 settings searched, 1..4
  localparam int unsigned TDC_TAPS = 8;  // delay-line taps, 2..15
  localparam int unsigned SYNC_OFS = 256;  // sync edge to slot 0 connect, 8..4095
  localparam int unsigned FIFO_DEPTH = 32;  // result FIFO records, power of 2, 4..64

  // ---------------------------------------------------------------------------
  // Derived schedule constants (cycles of clk_i)
  // ---------------------------------------------------------------------------
  localparam int unsigned STEP_CYC = SETTLE_CYC;
  localparam int unsigned STEPS = SM_SETTINGS * 2 * DAC_BITS;
  localparam int unsigned CONNECT_CYC = 32;
  localparam int unsigned REPORT_CYC = 32;
  localparam int unsigned SLOT_CYC = CONNECT_CYC + STEPS * STEP_CYC + REPORT_CYC;
  localparam int unsigned FRAME_CYC = NUM_CH * SLOT_CYC;
  localparam int unsigned FRAME_BUSY = SYNC_OFS + FRAME_CYC;

  // Slot-cycle positions of the fixed events (slot cycle c, see the spec)
  localparam int unsigned C_CONNECT = 0;
  localparam int unsigned C_FIRST_STEP = CONNECT_CYC;
  localparam int unsigned C_DISCONNECT = CONNECT_CYC + STEPS * STEP_CYC;  // 1312
  localparam int unsigned C_PUSH_OFS = C_DISCONNECT + 4;  // offset record push, trim update
  localparam int unsigned C_PUSH_DLY = C_DISCONNECT + 5;  // delay record push
  localparam int unsigned C_TRIM_UPD = C_PUSH_OFS;

  // Synchronizer latency absorbed by frame_sched: it acts on a sync sampled
  // at t = 0 at edge t = SYNC_LAT; the frame-start edge (shadow transfer,
  // frame number) is t = T_FRAME_START.
  localparam int unsigned SYNC_LAT = 2;
  localparam int unsigned T_FRAME_START = SYNC_LAT + 1;

  // Comparator: the decision logic takes synchronized samples at these step
  // cycles (the pin was sampled two edges earlier). The last sample is taken
  // at the step's last edge so the decision is ready for the next step.
  localparam int unsigned SAMPLE_LAST = STEP_CYC - 1;  // step cycle 15

  // Delay readout: latest slot cycle at which a synchronized finish edge is
  // accepted, so the capture (one edge later) lands before the disconnect.
  localparam int unsigned DM_CAPTURE_DLY = 1;
  localparam int unsigned DM_FIRST_CHECK = SYNC_LAT;  // early-finish check edge
  localparam int unsigned DM_TIMEOUT_MAX = C_DISCONNECT - DM_CAPTURE_DLY - 1;  // 1310

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned CH_W = 4;  // channel field of the record
  localparam int unsigned SLOT_CYC_W = $clog2(SLOT_CYC);
  localparam int unsigned STEP_IDX_W = $clog2(STEPS + 1);
  localparam int unsigned STEP_CYC_W = $clog2(STEP_CYC);
  localparam int unsigned SET_W = 2;  // SM setting index
  localparam int unsigned PERIOD_W = 24;  // FRAME_PERIOD register
  localparam int unsigned TIMEOUT_W = 11;  // DM_TIMEOUT register
  localparam int unsigned TAPS_W = 4;  // decoded taps 0..TDC_TAPS
  localparam int unsigned FRAME_NUM_W = 16;
  localparam int unsigned DROP_CNT_W = 16;
  localparam int unsigned TRIM_W = DAC_BITS + 1;  // {sign, magnitude}
  localparam int unsigned CSR_AW = 6;  // Avalon-MM word address bits
  localparam int unsigned REC_W = 64;

  // ---------------------------------------------------------------------------
  // Reset values of the shadowed registers
  // ---------------------------------------------------------------------------
  localparam logic [PERIOD_W-1:0] FRAME_PERIOD_RST = PERIOD_W'(25_000);  // 2 kHz servo
  localparam logic [DAC_BITS-1:0] TRIM_LIMIT_RST = DAC_BITS'(1000);
  localparam logic [TIMEOUT_W-1:0] DM_TIMEOUT_RST = TIMEOUT_W'(DM_TIMEOUT_MAX);
  localparam logic [DAC_BITS-1:0] FLOOR_CODE_RST = DAC_BITS'(20);  // 200 uV at 10 uV/LSB
  localparam logic [15:0] SM_TABLE_RST = 16'h3210;  // setting i: SM1=i[0], SM2=i[1]

  localparam logic [15:0] ID_BLOCK = 16'h4F58;  // "OX"
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd0;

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
    PH_CONNECT = 2'd1,  // c = 0 .. 31
    PH_SEARCH  = 2'd2,  // c = 32 .. 1311
    PH_REPORT  = 2'd3   // c = 1312 .. 1343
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
  // at the scheduled edge.
  typedef struct packed {
    logic                  frame_start;  // edge t = T_FRAME_START of a new frame
    logic                  in_slot;      // edge lies in a slot (slot_idx, slot_cyc valid)
    slot_phase_e           phase;
    logic [CH_W-1:0]       slot_idx;     // slot k = channel k
    logic [SLOT_CYC_W-1:0] slot_cyc;     // c, 0 .. SLOT_CYC-1
    logic                  connect;      // c == C_CONNECT (slot strobe)
    logic                  step_start;   // c == C_FIRST_STEP + STEP_CYC*j
    logic [STEP_IDX_W-1:0] step_idx;     // j of the step the edge lies in
    logic [STEP_CYC_W-1:0] step_cyc;     // cycle of the step, 0 .. STEP_CYC-1
    logic                  disconnect;   // c == C_DISCONNECT
    logic                  push_ofs;     // c == C_PUSH_OFS
    logic                  push_dly;     // c == C_PUSH_DLY
    logic                  trim_upd;     // c == C_TRIM_UPD
  } timebase_t;

  // Active configuration bank (copied from the shadow bank at frame start)
  typedef struct packed {
    filter_e                     filter;
    logic [PERIOD_W-1:0]         frame_period;
    logic [NUM_CH-1:0]           ofs_mask;
    logic [NUM_CH-1:0]           dly_mask;
    logic [NUM_CH-1:0]           recal_mask;
    logic [DAC_BITS-1:0]         trim_limit;
    logic [TIMEOUT_W-1:0]        dm_timeout;
    logic [DAC_BITS-1:0]         floor_code;
    logic [SM_SETTINGS-1:0][2:0] sm_table;      // {SM3, SM2, SM1} per setting
  } cfg_t;

  // Offset search outcome, valid from slot cycle C_DISCONNECT + 2 to the next connect
  typedef struct packed {
    ofs_status_e         status;
    logic [DAC_BITS-1:0] beta;
    logic                sign;
    logic [SET_W-1:0]    setting;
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
