// oxbow_tb_pkg: the top bench's configuration (tb_top's parameters and the
// constants derived from them by the specification's formulas), DPI-C imports
// of the C model, register map and rules typed from the specification, and
// the bench services every component shares (edge count, random source, errors).
package oxbow_tb_pkg;

  // Types and enums of the design's package; its configuration constants are
  // never used here, so the bench follows tb_top's parameters alone.
  typedef oxbow_monitor_pkg::record_t record_t;
  typedef oxbow_monitor_pkg::rec_kind_e rec_kind_e;
  typedef oxbow_monitor_pkg::ofs_status_e ofs_status_e;
  typedef oxbow_monitor_pkg::dly_status_e dly_status_e;
  localparam rec_kind_e KIND_OFFSET = oxbow_monitor_pkg::KIND_OFFSET;
  localparam rec_kind_e KIND_DELAY = oxbow_monitor_pkg::KIND_DELAY;
  localparam ofs_status_e OFS_OK = oxbow_monitor_pkg::OFS_OK;
  localparam ofs_status_e OFS_BELOW_FLOOR = oxbow_monitor_pkg::OFS_BELOW_FLOOR;
  localparam ofs_status_e OFS_NO_SOLUTION = oxbow_monitor_pkg::OFS_NO_SOLUTION;
  localparam ofs_status_e OFS_STUCK_HIGH = oxbow_monitor_pkg::OFS_STUCK_HIGH;
  localparam ofs_status_e OFS_STUCK_LOW = oxbow_monitor_pkg::OFS_STUCK_LOW;
  localparam dly_status_e DLY_OK = oxbow_monitor_pkg::DLY_OK;
  localparam dly_status_e DLY_OVERRANGE = oxbow_monitor_pkg::DLY_OVERRANGE;
  localparam dly_status_e DLY_BUBBLE = oxbow_monitor_pkg::DLY_BUBBLE;
  localparam dly_status_e DLY_INCOMPLETE = oxbow_monitor_pkg::DLY_INCOMPLETE;
  localparam dly_status_e DLY_EARLY_FINISH = oxbow_monitor_pkg::DLY_EARLY_FINISH;

  // ---------------------------------------------------------- configuration --
  // Fixed constants of the specification (section 2 and 9.3)
  localparam int unsigned NUM_CH_MAX = 16;
  localparam int unsigned CONNECT_CYC = 32;
  localparam int unsigned REPORT_CYC = 32;
  localparam int unsigned SYNC_LAT = 2;
  localparam int unsigned T_FRAME_START = SYNC_LAT + 1;
  localparam int unsigned DM_CAPTURE_DLY = 1;  // code captured one edge after finish is seen
  localparam int unsigned CSR_AW = 6;
  localparam int unsigned TAPS_W = 4;
  localparam int unsigned FRAME_PERIOD_RST = 25_000;
  localparam int unsigned SM_TABLE_RST = 32'h3210;

  // tb_top's parameters and every figure derived from them (section 2)
  typedef struct packed {
    int unsigned num_ch;
    int unsigned dac_bits;
    int unsigned settle_cyc;
    int unsigned sm_settings;
    int unsigned tdc_taps;
    int unsigned sync_ofs;
    int unsigned fifo_depth;
    int unsigned step_cyc;
    int unsigned steps;
    int unsigned slot_cyc;
    int unsigned frame_cyc;
    int unsigned frame_spacing;
    int unsigned frame_busy;
    int unsigned c_disconnect;
    int unsigned c_push_ofs;
    int unsigned c_push_dly;
    int unsigned dm_timeout_max;
    int unsigned dac_full;
    int unsigned tdc_full;
    int unsigned trim_limit_rst;
    int unsigned floor_code_rst;
    int unsigned timeout_mask;
  } tb_cfg_t;

  function automatic tb_cfg_t tb_config(
      int unsigned num_ch, int unsigned dac_bits, int unsigned settle_cyc, int unsigned sm_settings,
      int unsigned tdc_taps, int unsigned sync_ofs, int unsigned fifo_depth);
    tb_cfg_t cfg;
    cfg.num_ch = num_ch;
    cfg.dac_bits = dac_bits;
    cfg.settle_cyc = settle_cyc;
    cfg.sm_settings = sm_settings;
    cfg.tdc_taps = tdc_taps;
    cfg.sync_ofs = sync_ofs;
    cfg.fifo_depth = fifo_depth;
    cfg.step_cyc = settle_cyc;
    cfg.steps = sm_settings * 2 * dac_bits;
    cfg.c_disconnect = CONNECT_CYC + cfg.steps * cfg.step_cyc;
    cfg.slot_cyc = cfg.c_disconnect + REPORT_CYC;
    cfg.frame_cyc = num_ch * cfg.slot_cyc;
    // Shortest frame spacing (4.3): the slots' length, longer only where the
    // sync offset is as long as they are (one edge past slot 0's connect)
    cfg.frame_spacing = (sync_ofs >= cfg.frame_cyc) ? sync_ofs + 1 : cfg.frame_cyc;
    cfg.frame_busy = sync_ofs + cfg.frame_cyc;
    cfg.c_push_ofs = cfg.c_disconnect + 4;
    cfg.c_push_dly = cfg.c_disconnect + 5;
    cfg.dm_timeout_max = cfg.c_disconnect - 2;
    cfg.dac_full = (1 << dac_bits) - 1;
    cfg.tdc_full = (1 << tdc_taps) - 1;
    // Reset values of 9.3: TRIM_LIMIT keeps its fraction of the full code
    cfg.trim_limit_rst = (1000 << dac_bits) / 1024;
    cfg.floor_code_rst = (20 * (cfg.dac_full + 1)) / 1024;  // 200 uV in setting-0 codes
    if (cfg.floor_code_rst < 1) cfg.floor_code_rst = 1;
    cfg.timeout_mask = 32'h1FFF;  // 13 bits hold DM_TIMEOUT_MAX of every configuration
    return cfg;
  endfunction

  localparam tb_cfg_t CFG_DEFAULT = tb_config(16, 10, 16, 4, 8, 256, 32);

  // Plant LSB in microvolts: the analog full scale of setting 0 stays
  // 10.24 mV whatever the DAC width (10 uV at 10 bits), as in the C plant
  function automatic real lsb_uv(tb_cfg_t cfg);
    return 10.0 * (2.0 ** (10.0 - real'(cfg.dac_bits)));
  endfunction

  // Largest offset found, in setting-0 codes: the full code of the last setting
  function automatic int full_max_lsb(tb_cfg_t cfg);
    return int'(cfg.dac_full) << (cfg.sm_settings - 1);
  endfunction

  // Offset range of the test plan, 0.21 to 70 mV at the defaults: from one
  // code above the floor to 70/81.84 of the largest offset found
  function automatic real range_lo_uv(tb_cfg_t cfg);
    return real'(cfg.floor_code_rst + 1) * lsb_uv(cfg);
  endfunction

  function automatic real range_hi_uv(tb_cfg_t cfg);
    return 70_000.0 * real'(full_max_lsb(cfg)) / 8184.0 * (lsb_uv(cfg) / 10.0);
  endfunction

  // ------------------------------------------------------------------ plant --
  import "DPI-C" function int oxm_model_configure(
    input int num_ch,
    input int dac_bits,
    input int settle_cyc,
    input int sm_settings,
    input int tdc_taps,
    input int sync_ofs,
    input int fifo_depth
  );
  import "DPI-C" function real oxm_plant_lsb_uv();
  import "DPI-C" function void oxm_plant_reset(input int seed);
  import "DPI-C" function void oxm_plant_set_offset(
    input int  ch,
    input real offset_uv
  );
  import "DPI-C" function real oxm_plant_get_offset(input int ch);
  import "DPI-C" function void oxm_plant_set_fault(
    input int ch,
    input int fault
  );
  import "DPI-C" function void oxm_plant_set_drift(
    input int  ch,
    input real uv_per_frame
  );
  import "DPI-C" function void oxm_plant_set_noise(input real sigma_lsb);
  import "DPI-C" function void oxm_plant_frame();
  import "DPI-C" function int oxm_plant_comp(
    input int sw,
    input int beta,
    input int sign,
    input int sm
  );
  import "DPI-C" function int oxm_plant_random_bit();
  import "DPI-C" function void oxm_plant_set_delay(
    input int ch,
    input int mode,
    input int finish_cyc,
    input int code
  );
  import "DPI-C" function int oxm_plant_dm_finish(
    input int ch,
    input int en,
    input int cyc
  );
  import "DPI-C" function int oxm_plant_dm_code(
    input int ch,
    input int finish
  );
  import "DPI-C" function int oxm_ideal_search(
    input real offset_uv,
    input int  fault,
    input int  floor_code,
    input int  sm_table
  );

  // -------------------------------------------------------- cycle reference --
  import "DPI-C" function void oxm_ref_edge(
    input int          rst_n,
    input int          sync,
    input int          avs_address,
    input int          avs_read,
    input int          avs_write,
    input int unsigned avs_writedata,
    input int          avs_byteenable,
    input int          aso_ready,
    input int          comp,
    input int          dm_finish,
    input int          dm_code       [NUM_CH_MAX]
  );
  import "DPI-C" function int oxm_ref_sw();
  import "DPI-C" function int oxm_ref_dm_en();
  import "DPI-C" function int oxm_ref_beta();
  import "DPI-C" function int oxm_ref_sign();
  import "DPI-C" function int oxm_ref_sm();
  import "DPI-C" function int oxm_ref_slot_strobe();
  import "DPI-C" function int oxm_ref_aso_valid();
  import "DPI-C" function longint oxm_ref_aso_data();
  import "DPI-C" function int oxm_ref_readdatavalid();
  import "DPI-C" function int unsigned oxm_ref_readdata();
  import "DPI-C" function int oxm_ref_trim(input int ch);
  import "DPI-C" function int oxm_ref_spare();
  import "DPI-C" function int oxm_ref_irq();
  import "DPI-C" function int oxm_ref_frame_num();
  import "DPI-C" function int oxm_ref_drop_cnt();
  import "DPI-C" function int oxm_ref_fifo_count();
  import "DPI-C" function int oxm_ref_frame_t();

  // Plant fault and delay modes of the model interface
  localparam int FAULT_NONE = 0;
  localparam int FAULT_STUCK_HIGH = 1;
  localparam int FAULT_STUCK_LOW = 2;
  localparam int FAULT_CHOPPER = 3;
  localparam int DM_NORMAL = 0;
  localparam int DM_NEVER = 1;
  localparam int DM_EARLY = 2;

  // The comparator is unsettled for this many edges after a change of its
  // inputs; the instrument contract gives nine cycles before the first sample.
  localparam int COMP_UNSETTLED_EDGES = 8;

  // Result of oxm_ideal_search: status<<20 | setting<<16 | sign<<15 | beta
  function automatic int ideal_status(int packed_result);
    return packed_result >> 20;
  endfunction
  function automatic int ideal_setting(int packed_result);
    return (packed_result >> 16) & 3;
  endfunction
  function automatic int ideal_sign(int packed_result);
    return (packed_result >> 15) & 1;
  endfunction
  function automatic int ideal_beta(int packed_result);
    return packed_result & 16'h0FFF;
  endfunction

  // ---------------------------------------------------------- register map --
  // Typed from the specification's register map (9.3), kept apart from
  // oxbow_monitor_pkg so that a wrong package constant cannot hide a wrong
  // register.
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
  localparam logic [CSR_AW-1:0] A_TRIM0 = 6'h20;

  localparam int unsigned ST_SYNC_EARLY = 0;
  localparam int unsigned ST_SYNC_MISSING = 1;
  localparam int unsigned ST_DROP = 2;
  localparam int unsigned ST_ERROR = 3;
  localparam int unsigned ST_SPARE = 4;

  localparam logic [31:0] EXP_ID = 32'h4F58_0101;
  localparam logic [31:0] EXP_CTRL_RST = 32'h0000_0001;
  localparam logic [31:0] EXP_RECAL_EN_RST = 32'h0000_0000;
  localparam logic [31:0] MASK_FRAME_PERIOD = 32'h00FF_FFFF;
  localparam logic [31:0] MASK_IRQ_EN = 32'h0000_001F;
  localparam int unsigned TRIM_PENDING_BIT = 31;

  // Register values that depend on the configuration (9.3)
  function automatic logic [31:0] exp_param0(tb_cfg_t cfg);
    return {8'(cfg.sm_settings), 8'(cfg.settle_cyc), 8'(cfg.dac_bits), 8'(cfg.num_ch)};
  endfunction
  function automatic logic [31:0] exp_param1(tb_cfg_t cfg);
    return {16'(cfg.sync_ofs), 8'(cfg.fifo_depth), 8'(cfg.tdc_taps)};
  endfunction
  function automatic logic [31:0] exp_param2(tb_cfg_t cfg);
    return 32'(16'(cfg.slot_cyc));
  endfunction
  function automatic logic [31:0] exp_param3(tb_cfg_t cfg);
    return 32'(24'(cfg.frame_cyc));
  endfunction
  function automatic logic [31:0] ch_mask(tb_cfg_t cfg);
    return (32'h1 << cfg.num_ch) - 1;
  endfunction
  function automatic logic [31:0] exp_ch_en_rst(tb_cfg_t cfg);
    return {ch_mask(cfg) [15:0], ch_mask(cfg) [15:0]};
  endfunction
  function automatic logic [31:0] mask_ch_en(tb_cfg_t cfg);
    return exp_ch_en_rst(cfg);
  endfunction
  // SM_TABLE holds the settings m < SM_SETTINGS; bit 4m+3 reads 0
  function automatic logic [31:0] mask_sm_table(tb_cfg_t cfg);
    return 32'h7777 & ((32'h1 << (4 * cfg.sm_settings)) - 1);
  endfunction
  function automatic logic [31:0] exp_sm_table_rst(tb_cfg_t cfg);
    return SM_TABLE_RST & mask_sm_table(cfg);
  endfunction
  function automatic logic [31:0] mask_trim_value(tb_cfg_t cfg);
    return (32'h1 << (cfg.dac_bits + 1)) - 1;
  endfunction

  // SM pattern {SM3, SM2, SM1} of setting m in an SM table
  function automatic logic [2:0] sm_pattern(logic [31:0] table_value, int setting);
    return 3'(table_value >> (4 * setting));
  endfunction

  // Bit lanes of a 32-bit write selected by a byteenable
  function automatic logic [31:0] lane_mask(logic [3:0] byteenable);
    return {{8{byteenable[3]}}, {8{byteenable[2]}}, {8{byteenable[1]}}, {8{byteenable[0]}}};
  endfunction

  // ----------------------------------------------------------------- rules --
  // Delay decode of the specification's table (6.3): {status, taps}
  function automatic logic [6:0] decode_delay_code(int unsigned code, int unsigned taps);
    int unsigned full;
    int ones;
    full = (1 << taps) - 1;
    code = code & full;
    ones = $countones(code);
    if (code == full) return {DLY_OVERRANGE, TAPS_W'(taps)};
    if (code == (1 << ones) - 1) return {DLY_OK, TAPS_W'(ones)};
    return {DLY_BUBBLE, TAPS_W'(ones)};
  endfunction

  // Signed value of an offset result in setting-0 codes: (-1)^S * beta * 2^m
  function automatic int result_value(int beta, int sign, int setting);
    int value;
    value = beta << setting;
    return sign ? -value : value;
  endfunction

  // Noise tolerance of the test plan: within one code of the coarser setting
  function automatic bit within_one_code(int beta_noisy, int sign_noisy, int set_noisy,
                                         int beta_exact, int sign_exact, int set_exact);
    int diff;
    int coarse;
    diff = result_value(beta_noisy, sign_noisy, set_noisy) -
        result_value(beta_exact, sign_exact, set_exact);
    if (diff < 0) diff = -diff;
    coarse = (set_noisy > set_exact) ? set_noisy : set_exact;
    return diff <= (1 << coarse);
  endfunction

  function automatic string ofs_status_name(int status);
    case (status)
      OFS_OK:          return "OK";
      OFS_BELOW_FLOOR: return "BELOW_FLOOR";
      OFS_NO_SOLUTION: return "NO_SOLUTION";
      OFS_STUCK_HIGH:  return "STUCK_HIGH";
      OFS_STUCK_LOW:   return "STUCK_LOW";
      default:         return "ILLEGAL";
    endcase
  endfunction

  function automatic string dly_status_name(int status);
    case (status)
      DLY_OK:           return "OK";
      DLY_OVERRANGE:    return "OVERRANGE";
      DLY_BUBBLE:       return "BUBBLE";
      DLY_INCOMPLETE:   return "INCOMPLETE";
      DLY_EARLY_FINISH: return "EARLY_FINISH";
      default:          return "ILLEGAL";
    endcase
  endfunction

  // ------------------------------------------------------ bench-wide types --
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
    PLAN_DELAY_CODES,
    PLAN_CORNERS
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

  // ------------------------------------------------------- bench services --
  // One edge count, one reset epoch and one random sequence for the whole
  // bench: the components draw from the generator in a fixed order (see
  // tb_sequencer), so a seed gives the same run every time.
  localparam int ERROR_PRINT_MAX = 40;
  localparam longint FAR_EDGE = 1 << 30;

  longint cycle;  // number of the last rising edge
  int epoch;  // reset epoch, advances at every reset assertion
  longint release_edge;  // first edge that sampled rst_ni high
  int check_errors;
  longint unsigned rng_state;  // xorshift64 seeded from +seed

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

  function automatic longint rec_key(int ep, int frame, int ch, int kind);
    return (longint'(ep) << 21) | (longint'(frame & 16'hFFFF) << 5) | (longint'(ch) << 1) |
        longint'(kind);
  endfunction

  function automatic longint frame_key(int ep, int frame);
    return (longint'(ep) << 16) | longint'(frame & 16'hFFFF);
  endfunction

endpackage
