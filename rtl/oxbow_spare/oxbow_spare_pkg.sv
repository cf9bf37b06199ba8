// oxbow_spare_pkg: limits, derived constants, types and register map of the
// oxbow_spare spare-AFE isolation and bypass controller. NUM_CH and NUM_SPARE
// are parameters of the top oxbow_spare; every type here is sized to their
// legal maxima so that differently configured instances share the package.
package oxbow_spare_pkg;

  // Constants of the package are shared by all units; each unit reads a subset.
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Legal parameter ranges (checked in oxbow_spare at elaboration)
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_CH_MIN = 1;
  localparam int unsigned NUM_CH_MAX = 16;
  localparam int unsigned NUM_SPARE_MIN = 1;
  localparam int unsigned NUM_SPARE_MAX = 4;

  // ---------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------
  localparam int unsigned CH_W = 4;  // channel index, 0..NUM_CH_MAX-1
  localparam int unsigned SP_W = 2;  // spare index, 0..NUM_SPARE_MAX-1
  localparam int unsigned IDX_W = 4;  // command index field: a channel or a spare
  localparam int unsigned TIME_W = 20;  // timing registers: up to 20.97 ms at 50 MHz
  localparam int unsigned DATA_W = 32;  // Avalon-MM data
  localparam int unsigned BE_W = DATA_W / 8;  // byte lanes
  localparam int unsigned CSR_AW = 6;  // Avalon-MM word address
  localparam int unsigned DONE_CNT_W = 16;

  // ---------------------------------------------------------------------------
  // Timing constants (edges of clk_i)
  // ---------------------------------------------------------------------------
  // A sync sampled at edge t = 0 by the synchronizer's first flop is acted on
  // at t = SYNC_LAT.
  localparam int unsigned SYNC_LAT = 2;
  // The handover strobe flop is high between edges t = H - STROBE_LEAD and
  // t = H - STROBE_LEAD + 1; the sequencer state and the switch_drive flop
  // each add one edge, so the switchover lands at t = H.
  localparam int unsigned STROBE_LEAD = 2;
  // Request-to-done bound: done - request <= WARMUP + SETTLE + P + DEADTIME
  // + DONE_LAT_C, P the sync period; the shortest is DONE_LAT_MIN_C instead
  // of P + DONE_LAT_C.
  localparam int unsigned DONE_LAT_C = 5;
  localparam int unsigned DONE_LAT_MIN_C = 6;
  // Edges from the switchover edge X to the done edge: X + DEADTIME + DONE_OFS_C
  localparam int unsigned DONE_OFS_C = 3;

  // Smallest active values; a smaller shadow value acts as the minimum.
  localparam logic [TIME_W-1:0] WARMUP_MIN = TIME_W'(1);
  localparam logic [TIME_W-1:0] SETTLE_MIN = TIME_W'(1);
  localparam logic [TIME_W-1:0] DEADTIME_MIN = TIME_W'(1);
  localparam logic [TIME_W-1:0] HANDOVER_OFS_MIN = TIME_W'(8);
  localparam logic [TIME_W-1:0] SYNC_TIMEOUT_MIN = TIME_W'(16);

  // Reset values of the shadowed timing registers
  localparam logic [TIME_W-1:0] WARMUP_RST = TIME_W'(64);
  localparam logic [TIME_W-1:0] SETTLE_RST = TIME_W'(32);
  localparam logic [TIME_W-1:0] DEADTIME_RST = TIME_W'(4);
  localparam logic [TIME_W-1:0] HANDOVER_OFS_RST = TIME_W'(128);
  // Longer than one oxbow_monitor free-run frame period (25,000 cycles)
  localparam logic [TIME_W-1:0] SYNC_TIMEOUT_RST = TIME_W'(30_000);

  // ---------------------------------------------------------------------------
  // Identification
  // ---------------------------------------------------------------------------
  localparam logic [15:0] ID_BLOCK = 16'h4F53;  // "OS"
  localparam logic [7:0] ID_MAJOR = 8'd1;
  localparam logic [7:0] ID_MINOR = 8'd1;
  localparam logic [DATA_W-1:0] ID_WORD = {ID_BLOCK, ID_MAJOR, ID_MINOR};  // 0x4F53_0101

  // ---------------------------------------------------------------------------
  // Derived constants
  // ---------------------------------------------------------------------------
  // Request FIFO depth: one entry per channel (REPLACE or RESTORE) and one per
  // spare (RETIRE) can be queued at once, so this depth never overflows.
  function automatic int unsigned queue_depth(int unsigned num_ch, int unsigned num_spare);
    int unsigned depth;
    depth = 2;
    for (int step = 0; step < 6; step++) begin
      if (depth < num_ch + num_spare) begin
        depth = depth * 2;
      end
    end
    return depth;
  endfunction

  function automatic int unsigned queue_aw(int unsigned num_ch, int unsigned num_spare);
    return $clog2(queue_depth(num_ch, num_spare));
  endfunction

  localparam int unsigned QUEUE_DEPTH_MAX = queue_depth(NUM_CH_MAX, NUM_SPARE_MAX);  // 32

  // ---------------------------------------------------------------------------
  // Enums
  // ---------------------------------------------------------------------------
  // Sequencer steps, in order; a job walks them from WARMUP to DONE.
  typedef enum logic [3:0] {
    SEQ_IDLE   = 4'd0,  // no job
    SEQ_WARMUP = 4'd1,  // new source powered, WARMUP cycles
    SEQ_SETTLE = 4'd2,  // new source input on, SETTLE cycles
    SEQ_WAIT   = 4'd3,  // settled, waiting for the handover strobe
    SEQ_DEAD   = 4'd4,  // old source output off, DEADTIME cycles
    SEQ_OUT    = 4'd5,  // new source output on, one cycle
    SEQ_ISO_IN = 4'd6,  // old source input off, one cycle
    SEQ_PWR_DN = 4'd7,  // old source powered down, one cycle
    SEQ_DONE   = 4'd8   // map update at the edge that leaves this step
  } seq_state_e;

  typedef enum logic [1:0] {
    JOB_NONE    = 2'd0,
    JOB_REPLACE = 2'd1,  // primary -> spare
    JOB_RESTORE = 2'd2,  // spare -> primary
    JOB_MOVE    = 2'd3   // unhealthy serving spare -> another spare
  } job_kind_e;

  typedef enum logic [1:0] {
    CMD_NONE    = 2'd0,
    CMD_REPLACE = 2'd1,
    CMD_RESTORE = 2'd2,
    CMD_RETIRE  = 2'd3
  } cmd_op_e;

  typedef enum logic [2:0] {
    RES_NONE       = 3'd0,  // no command since reset
    RES_ACCEPTED   = 3'd1,
    RES_ERR_INDEX  = 3'd2,  // channel >= NUM_CH or spare >= NUM_SPARE
    RES_ERR_BUSY   = 3'd3,  // the channel is in the running sequence
    RES_ERR_QUEUED = 3'd4,  // already queued or waiting for a spare
    RES_ERR_STATE  = 3'd5   // not legal in the channel's or spare's state
  } cmd_result_e;

  typedef enum logic [3:0] {
    CH_NORMAL         = 4'd0,  // on its primary, nothing pending
    CH_QUEUED         = 4'd1,  // a REPLACE is queued
    CH_NO_SPARE       = 4'd2,  // waiting for a free spare
    CH_REPLACING      = 4'd3,
    CH_SPARED         = 4'd4,  // served by a healthy spare
    CH_SPARED_FAULTY  = 4'd5,  // served by a faulty or retired spare
    CH_RESTORE_QUEUED = 4'd6,
    CH_RESTORING      = 4'd7,
    CH_MOVING         = 4'd8
  } ch_state_e;

  // ---------------------------------------------------------------------------
  // Structs
  // ---------------------------------------------------------------------------
  typedef struct packed {
    logic [TIME_W-1:0] warmup;
    logic [TIME_W-1:0] settle;
    logic [TIME_W-1:0] deadtime;
    logic [TIME_W-1:0] handover_ofs;
    logic [TIME_W-1:0] sync_timeout;
  } timing_t;

  localparam timing_t TIMING_RST = '{
      warmup: WARMUP_RST,
      settle: SETTLE_RST,
      deadtime: DEADTIME_RST,
      handover_ofs: HANDOVER_OFS_RST,
      sync_timeout: SYNC_TIMEOUT_RST
  };

  typedef struct packed {
    cmd_op_e          op;
    logic [IDX_W-1:0] idx;  // channel (REPLACE, RESTORE) or spare (RETIRE)
  } cmd_t;

  typedef struct packed {
    cmd_result_e      result;
    cmd_op_e          op;
    logic [IDX_W-1:0] idx;
  } cmd_status_t;

  // One channel's entry of the channel-to-spare map
  typedef struct packed {
    logic            served;     // an output of a spare drives the channel
    logic            unhealthy;  // that spare is faulty or retired
    logic [SP_W-1:0] spare;      // valid when served
  } map_entry_t;

  // One spare's pool state
  typedef struct packed {
    logic            serving;  // drives channel ch
    logic            faulty;   // sticky fault
    logic            retired;  // taken out of the pool by RETIRE
    logic            in_seq;   // new or old spare of the running job
    logic [CH_W-1:0] ch;       // valid when serving
  } spare_state_t;

  // Sequencer state and job, registered in the sequencer
  typedef struct packed {
    seq_state_e      state;
    job_kind_e       kind;
    logic [CH_W-1:0] ch;
    logic [SP_W-1:0] new_sp;  // REPLACE, MOVE
    logic [SP_W-1:0] old_sp;  // RESTORE, MOVE
  } seq_t;

  localparam seq_t SEQ_RST = '{
      state: SEQ_IDLE,
      kind: JOB_NONE,
      ch: '0,
      new_sp: '0,
      old_sp: '0
  };

  // ---------------------------------------------------------------------------
  // Register map (word addresses)
  // ---------------------------------------------------------------------------
  localparam logic [CSR_AW-1:0] A_ID = 6'h00;
  localparam logic [CSR_AW-1:0] A_PARAM = 6'h01;
  localparam logic [CSR_AW-1:0] A_CTRL = 6'h02;
  localparam logic [CSR_AW-1:0] A_AUTO_MASK = 6'h03;
  localparam logic [CSR_AW-1:0] A_WARMUP = 6'h04;
  localparam logic [CSR_AW-1:0] A_SETTLE = 6'h05;
  localparam logic [CSR_AW-1:0] A_DEADTIME = 6'h06;
  localparam logic [CSR_AW-1:0] A_HANDOVER_OFS = 6'h07;
  localparam logic [CSR_AW-1:0] A_SYNC_TIMEOUT = 6'h08;
  localparam logic [CSR_AW-1:0] A_CMD = 6'h09;
  localparam logic [CSR_AW-1:0] A_CMD_STATUS = 6'h0A;
  localparam logic [CSR_AW-1:0] A_EVENTS = 6'h0B;
  localparam logic [CSR_AW-1:0] A_IRQ_EN = 6'h0C;
  localparam logic [CSR_AW-1:0] A_STATUS = 6'h0D;
  localparam logic [CSR_AW-1:0] A_POOL = 6'h0E;
  localparam logic [CSR_AW-1:0] A_FAULT = 6'h0F;
  localparam logic [CSR_AW-1:0] A_MAP0 = 6'h10;  // channels 0..7
  localparam logic [CSR_AW-1:0] A_MAP1 = 6'h11;  // channels 8..15
  localparam logic [CSR_AW-1:0] A_CH_STATE0 = 6'h12;  // channels 0..7
  localparam logic [CSR_AW-1:0] A_CH_STATE1 = 6'h13;  // channels 8..15
  localparam logic [CSR_AW-1:0] A_DONE_CNT = 6'h14;

  // PARAM fields
  localparam int unsigned PARAM_NUM_CH_LSB = 0;
  localparam int unsigned PARAM_NUM_SPARE_LSB = 8;
  localparam int unsigned PARAM_QUEUE_DEPTH_LSB = 16;
  localparam int unsigned PARAM_DONE_LAT_LSB = 24;
  localparam int unsigned PARAM_FIELD_W = 8;

  // CTRL bits
  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_FORCE_BIT = 1;

  // CMD fields (write); CMD_STATUS fields (read)
  localparam int unsigned CMD_OP_LSB = 0;
  localparam int unsigned CMD_OP_W = 2;
  localparam int unsigned CMD_IDX_LSB = 8;
  localparam int unsigned CMDST_RESULT_LSB = 0;
  localparam int unsigned CMDST_RESULT_W = 3;
  localparam int unsigned CMDST_OP_LSB = 8;
  localparam int unsigned CMDST_IDX_LSB = 16;

  // EVENTS / IRQ_EN bit positions
  localparam int unsigned EV_DONE = 0;
  localparam int unsigned EV_NO_SPARE = 1;
  localparam int unsigned EV_SPARE_FAULT = 2;
  localparam int unsigned EV_SYNC_MISSING = 3;
  localparam int unsigned EV_SYNC_EARLY = 4;
  localparam int unsigned EV_CMD_ERR = 5;
  localparam int unsigned EV_FORCED = 6;
  localparam int unsigned EV_W = 7;

  // STATUS fields
  localparam int unsigned STAT_STATE_LSB = 0;  // seq_state_e, 4 bits
  localparam int unsigned STAT_KIND_LSB = 4;  // job_kind_e, 2 bits
  localparam int unsigned STAT_CH_LSB = 8;  // job channel, 4 bits
  localparam int unsigned STAT_NEW_SP_LSB = 12;
  localparam int unsigned STAT_OLD_SP_LSB = 14;
  localparam int unsigned STAT_SYNC_MISSING_BIT = 16;
  localparam int unsigned STAT_BUSY_BIT = 17;
  localparam int unsigned STAT_RETIRE_Q_LSB = 20;  // one bit per spare

  // POOL: one byte per spare, spare s at bits 8s+7..8s
  localparam int unsigned POOL_BYTE_W = 8;
  localparam int unsigned POOL_SERVING_BIT = 0;
  localparam int unsigned POOL_FAULTY_BIT = 1;
  localparam int unsigned POOL_RETIRED_BIT = 2;
  localparam int unsigned POOL_IN_SEQ_BIT = 3;
  localparam int unsigned POOL_CH_LSB = 4;

  // MAP and CH_STATE: one nibble per channel, eight channels per word
  localparam int unsigned NIBBLE_W = 4;
  localparam int unsigned CH_PER_WORD = DATA_W / NIBBLE_W;
  localparam int unsigned MAP_SPARE_LSB = 0;
  localparam int unsigned MAP_UNHEALTHY_BIT = 2;
  localparam int unsigned MAP_SERVED_BIT = 3;

  /* verilator lint_on UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Functions
  // ---------------------------------------------------------------------------
  // Active timing bank: a shadow value under its minimum acts as the minimum
  function automatic timing_t clamp_timing(timing_t raw);
    timing_t clamped;
    clamped = raw;
    if (raw.warmup < WARMUP_MIN) clamped.warmup = WARMUP_MIN;
    if (raw.settle < SETTLE_MIN) clamped.settle = SETTLE_MIN;
    if (raw.deadtime < DEADTIME_MIN) clamped.deadtime = DEADTIME_MIN;
    if (raw.handover_ofs < HANDOVER_OFS_MIN) clamped.handover_ofs = HANDOVER_OFS_MIN;
    if (raw.sync_timeout < SYNC_TIMEOUT_MIN) clamped.sync_timeout = SYNC_TIMEOUT_MIN;
    return clamped;
  endfunction

  // Register nibble of a map entry
  function automatic logic [NIBBLE_W-1:0] map_nibble(map_entry_t entry);
    logic [NIBBLE_W-1:0] nibble;
    nibble = '0;
    if (entry.served) begin
      nibble[MAP_SERVED_BIT] = 1'b1;
      nibble[MAP_UNHEALTHY_BIT] = entry.unhealthy;
      nibble[MAP_SPARE_LSB+:SP_W] = entry.spare;
    end
    return nibble;
  endfunction

endpackage
