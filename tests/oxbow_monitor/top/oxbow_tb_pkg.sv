// oxbow_tb_pkg: DPI-C imports of the C model (plant and cycle reference),
// register values typed from the specification's register map, and the
// specification's decode and tolerance rules used by the top-level checks.
package oxbow_tb_pkg;
  import oxbow_monitor_pkg::*;

  // ---------------------------------------------------------------- plant ----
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

  // ------------------------------------------------------ cycle reference ----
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
    input longint      dm_code_lo,
    input longint      dm_code_hi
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

  // Detector input LSB of setting 0, in microvolts (plant convention)
  localparam real LSB_UV = 10.0;

  // ------------------------------------------------------------------------
  // Register values typed from the specification's register map (reset
  // column and the ID/PARAM encodings), kept apart from oxbow_monitor_pkg so that a
  // wrong package constant cannot hide a wrong register.
  // ------------------------------------------------------------------------
  localparam logic [31:0] EXP_ID = 32'h4F58_0100;
  localparam logic [31:0] EXP_PARAM0 = 32'h0410_0A10;  // SM 4, SETTLE 16, DAC 10, CH 16
  localparam logic [31:0] EXP_PARAM1 = 32'h0100_2008;  // SYNC_OFS 256, FIFO 32, TAPS 8
  localparam logic [31:0] EXP_PARAM2 = 32'h5400_0540;  // FRAME_CYC 21504, SLOT_CYC 1344
  localparam logic [31:0] EXP_CTRL_RST = 32'h0000_0001;
  localparam logic [31:0] EXP_FRAME_PERIOD_RST = 32'd25000;
  localparam logic [31:0] EXP_CH_EN_RST = 32'hFFFF_FFFF;
  localparam logic [31:0] EXP_RECAL_EN_RST = 32'h0000_0000;
  localparam logic [31:0] EXP_TRIM_LIMIT_RST = 32'd1000;
  localparam logic [31:0] EXP_DM_TIMEOUT_RST = 32'd1310;
  localparam logic [31:0] EXP_FLOOR_CODE_RST = 32'd20;
  localparam logic [31:0] EXP_SM_TABLE_RST = 32'h0000_3210;
  // Writable masks (bits that exist) of each register
  localparam logic [31:0] MASK_CTRL = 32'h0000_0033;
  localparam logic [31:0] MASK_FRAME_PERIOD = 32'h00FF_FFFF;
  localparam logic [31:0] MASK_CH_EN = 32'hFFFF_FFFF;
  localparam logic [31:0] MASK_RECAL_EN = 32'h0000_FFFF;
  localparam logic [31:0] MASK_TRIM_LIMIT = 32'h0000_03FF;
  localparam logic [31:0] MASK_FLOOR_CODE = 32'h0000_03FF;
  localparam logic [31:0] MASK_SM_TABLE = 32'h0000_7777;
  localparam logic [31:0] MASK_STATUS = 32'h0000_001F;
  localparam logic [31:0] MASK_IRQ_EN = 32'h0000_001F;
  localparam logic [31:0] MASK_TRIM_VALUE = 32'h0000_07FF;
  localparam int unsigned TRIM_PENDING_BIT = 31;

  // Bit lanes of a 32-bit write selected by a byteenable
  function automatic logic [31:0] lane_mask(logic [3:0] byteenable);
    return {{8{byteenable[3]}}, {8{byteenable[2]}}, {8{byteenable[1]}}, {8{byteenable[0]}}};
  endfunction

  // Delay decode of the specification's table: {status, taps}
  function automatic logic [6:0] decode_delay_code(logic [TDC_TAPS-1:0] code);
    logic [TDC_TAPS-1:0] thermo;
    int ones;
    ones = $countones(code);
    if (code == {TDC_TAPS{1'b1}}) return {DLY_OVERRANGE, TAPS_W'(TDC_TAPS)};
    thermo = TDC_TAPS'((1 << ones) - 1);
    if (code == thermo) return {DLY_OK, TAPS_W'(ones)};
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

endpackage
