// oxbow_csr: Avalon-MM slave, shadow and active configuration banks, sticky
// status with interrupt, live values and trim preload.
module oxbow_csr
  import oxbow_monitor_pkg::*;
#(
    parameter  int unsigned NUM_CH      = 16,
    parameter  int unsigned DAC_BITS    = 10,
    parameter  int unsigned SETTLE_CYC  = 16,
    parameter  int unsigned SM_SETTINGS = 4,
    parameter  int unsigned TDC_TAPS    = 8,
    parameter  int unsigned SYNC_OFS    = 256,
    parameter  int unsigned FIFO_DEPTH  = 32,
    localparam int unsigned TRIM_W      = DAC_BITS + 1  // {sign, magnitude}
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    // Avalon-MM slave
    input  logic         [    CSR_AW-1:0]             avs_address_i,
    input  logic                                      avs_read_i,
    input  logic                                      avs_write_i,
    input  logic         [          31:0]             avs_writedata_i,
    input  logic         [           3:0]             avs_byteenable_i,
    output logic         [          31:0]             avs_readdata_o,
    output logic                                      avs_readdatavalid_o,
    output logic                                      avs_waitrequest_o,
    // engine state and events
    input  timebase_t                                 tb_i,
    input  frame_state_t                              frame_i,
    input  logic                                      sync_early_i,
    input  logic                                      sync_missing_i,
    input  logic                                      drop_event_i,
    input  logic                                      error_event_i,
    input  logic                                      spare_event_i,
    input  logic         [DROP_CNT_W-1:0]             drop_cnt_i,
    input  logic         [    NUM_CH-1:0]             spare_req_i,
    input  logic         [    NUM_CH-1:0][TRIM_W-1:0] trim_i,
    // configuration and controls
    output cfg_t                                      cfg_o,
    output logic                                      enable_o,
    output logic                                      drop_cnt_clr_o,
    output logic         [    NUM_CH-1:0]             spare_clr_o,
    output logic         [    NUM_CH-1:0][TRIM_W-1:0] preload_o,
    output logic         [    NUM_CH-1:0]             preload_en_o,
    output logic                                      irq_o
);

  `include "oxbow_assert.svh"

  // ---------------------------------------------------------------------------
  // Bus geometry and field positions of the register map
  // ---------------------------------------------------------------------------
  localparam int unsigned DATA_W = 32;
  localparam int unsigned LANE_W = 8;
  localparam int unsigned NUM_LANES = DATA_W / LANE_W;
  localparam int unsigned HALF_W = DATA_W / 2;  // CH_EN and PARAM halves

  localparam int unsigned CTRL_ENABLE_BIT = 0;
  localparam int unsigned CTRL_HOLD_BIT = 1;
  localparam int unsigned CTRL_FILTER_LSB = 4;
  localparam int unsigned FILTER_W = 2;

  localparam int unsigned LIVE_RUNNING_BIT = 0;
  localparam int unsigned LIVE_FREE_RUN_BIT = 1;
  localparam int unsigned LIVE_STOPPED_BIT = 2;

  localparam int unsigned SM_NIBBLE_W = 4;  // one table entry per nibble
  localparam int unsigned TRIM_PENDING_BIT = DATA_W - 1;

  localparam int unsigned PARAM_FIELD_W = 8;  // PARAM0 and PARAM1 byte fields
  localparam int unsigned FRAME_CYC_W = 24;  // PARAM3 field

  // Values this configuration reports and resets to (specification section 9.3)
  localparam int unsigned SLOT_CYC = slot_cyc(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned FRAME_CYC = frame_cyc(NUM_CH, DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  localparam int unsigned DM_TIMEOUT_MAX = dm_timeout_max(DAC_BITS, SETTLE_CYC, SM_SETTINGS);
  // Register fields are as wide as the configuration: mask bits from NUM_CH
  // up and code bits from DAC_BITS up are not stored and read zero
  localparam logic [NUM_CH_MAX-1:0] CH_ALL = NUM_CH_MAX'((1 << NUM_CH) - 1);
  localparam logic [BETA_W-1:0] CODE_MASK = BETA_W'((1 << DAC_BITS) - 1);

  // ---------------------------------------------------------------------------
  // Register images: a field set's position in its 32-bit word, and back
  // ---------------------------------------------------------------------------
  // Entries from SM_SETTINGS up are not stored and read zero
  function automatic logic [DATA_W-1:0] sm_table_image(
      logic [SM_SETTINGS_MAX-1:0][SM_W-1:0] table_in);
    logic [DATA_W-1:0] image;
    image = '0;
    for (int setting = 0; setting < SM_SETTINGS_MAX; setting++) begin
      image[SM_NIBBLE_W*setting+:SM_W] = table_in[setting];
    end
    return image;
  endfunction

  function automatic logic [SM_SETTINGS_MAX-1:0][SM_W-1:0] sm_table_field(logic [DATA_W-1:0] image);
    logic [SM_SETTINGS_MAX-1:0][SM_W-1:0] table_out;
    table_out = '0;
    for (int setting = 0; setting < SM_SETTINGS; setting++) begin
      table_out[setting] = image[SM_NIBBLE_W*setting+:SM_W];
    end
    return table_out;
  endfunction

  // Byte lanes of a write: each lane replaces only its own eight bits
  function automatic logic [DATA_W-1:0] lane_mask(logic [NUM_LANES-1:0] byteenable);
    logic [DATA_W-1:0] mask;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      mask[LANE_W*lane+:LANE_W] = {LANE_W{byteenable[lane]}};
    end
    return mask;
  endfunction

  localparam cfg_t CFG_RST = '{
      filter: FILT_1,
      frame_period: FRAME_PERIOD_RST,
      ofs_mask: CH_ALL,
      dly_mask: CH_ALL,
      recal_mask: '0,
      trim_limit: BETA_W'(trim_limit_rst(DAC_BITS)),
      dm_timeout: TIMEOUT_W'(DM_TIMEOUT_MAX),
      floor_code: BETA_W'(floor_code_rst(DAC_BITS)),
      sm_table: sm_table_field(DATA_W'(SM_TABLE_RST))
  };

  localparam logic [DATA_W-1:0] ID_WORD = {ID_BLOCK, ID_MAJOR, ID_MINOR};
  localparam logic [DATA_W-1:0] PARAM0_WORD = {
    PARAM_FIELD_W'(SM_SETTINGS),
    PARAM_FIELD_W'(SETTLE_CYC),
    PARAM_FIELD_W'(DAC_BITS),
    PARAM_FIELD_W'(NUM_CH)
  };
  localparam logic [DATA_W-1:0] PARAM1_WORD = {
    HALF_W'(SYNC_OFS), PARAM_FIELD_W'(FIFO_DEPTH), PARAM_FIELD_W'(TDC_TAPS)
  };
  localparam logic [DATA_W-1:0] PARAM2_WORD = DATA_W'(HALF_W'(SLOT_CYC));
  localparam logic [DATA_W-1:0] PARAM3_WORD = DATA_W'(FRAME_CYC_W'(FRAME_CYC));

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  // shadow bank: written and read back by the bus; active bank: used by the engine
  cfg_t shadow_d;
  cfg_t shadow_q;
  cfg_t active_d;
  cfg_t active_q;
  logic enable_d;
  logic enable_q;
  logic hold_d;
  logic hold_q;
  logic [ST_W-1:0] status_d;
  logic [ST_W-1:0] status_q;
  logic [ST_W-1:0] irq_en_d;
  logic [ST_W-1:0] irq_en_q;
  logic irq_d;
  logic irq_q;
  logic [NUM_CH-1:0][TRIM_W-1:0] preload_d;
  logic [NUM_CH-1:0][TRIM_W-1:0] preload_q;
  logic [NUM_CH-1:0] pending_d;
  logic [NUM_CH-1:0] pending_q;
  logic [DATA_W-1:0] rdata_d;
  logic [DATA_W-1:0] rdata_q;
  logic rvalid_d;
  logic rvalid_q;

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic [DATA_W-1:0] wmask;
  logic trim_hit;
  logic [CSR_AW-1:0] trim_offset;
  logic [CH_W-1:0] trim_idx;
  logic [TRIM_W-1:0] trim_read;
  logic trim_pending_read;
  logic trim_lanes;
  logic [NUM_CH-1:0] trim_wr;
  logic transfer;
  logic [ST_W-1:0] events;
  logic [ST_W-1:0] status_clr;

  assign wmask = lane_mask(avs_byteenable_i);
  assign trim_offset = avs_address_i - A_TRIM0;
  assign trim_idx = trim_offset[CH_W-1:0];
  assign trim_hit = (avs_address_i >= A_TRIM0) && (trim_offset < CSR_AW'(NUM_CH));
  // TRIM_W bits live in lanes 0 and 1; a write to the upper lanes only
  // touches the read-only pending bit and is ignored
  assign trim_lanes = avs_byteenable_i[0] || avs_byteenable_i[1];

  // AND-OR select of the addressed trim: no index beyond NUM_CH - 1
  always_comb begin
    trim_read = '0;
    trim_pending_read = 1'b0;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      trim_wr[ch] = avs_write_i && trim_hit && trim_lanes && (trim_idx == CH_W'(ch));
      if (trim_idx == CH_W'(ch)) begin
        trim_read = trim_i[ch];
        trim_pending_read = pending_q[ch];
      end
    end
  end

  // Shadow transfer at the coming edge: tb_i and frame_i are registered and
  // describe that edge; HOLD defers every transfer, preloads included
  assign transfer = !hold_q && (tb_i.frame_start || frame_i.stopped);

  // ---------------------------------------------------------------------------
  // Bus writes to the shadow bank and the act-at-once registers
  // ---------------------------------------------------------------------------
  // Merge the enabled lanes of the write into a register's current image
  function automatic logic [DATA_W-1:0] merge(logic [DATA_W-1:0] current, logic [DATA_W-1:0] mask,
                                              logic [DATA_W-1:0] data);
    return (current & ~mask) | (data & mask);
  endfunction

  always_comb begin
    logic [DATA_W-1:0] ctrl_img;
    logic [DATA_W-1:0] ch_en_img;
    shadow_d = shadow_q;
    enable_d = enable_q;
    hold_d = hold_q;
    irq_en_d = irq_en_q;
    ctrl_img = '0;
    ch_en_img = '0;
    if (avs_write_i) begin
      unique case (avs_address_i)
        A_CTRL: begin
          ctrl_img[CTRL_ENABLE_BIT] = enable_q;
          ctrl_img[CTRL_HOLD_BIT] = hold_q;
          ctrl_img[CTRL_FILTER_LSB+:FILTER_W] = shadow_q.filter;
          ctrl_img = merge(ctrl_img, wmask, avs_writedata_i);
          enable_d = ctrl_img[CTRL_ENABLE_BIT];
          hold_d = ctrl_img[CTRL_HOLD_BIT];
          shadow_d.filter = filter_e'(ctrl_img[CTRL_FILTER_LSB+:FILTER_W]);
        end
        A_FRAME_PERIOD: begin
          shadow_d.frame_period =
              PERIOD_W'(merge(DATA_W'(shadow_q.frame_period), wmask, avs_writedata_i));
        end
        A_CH_EN: begin
          ch_en_img = merge({HALF_W'(shadow_q.dly_mask), HALF_W'(shadow_q.ofs_mask)}, wmask,
                            avs_writedata_i);
          shadow_d.ofs_mask = ch_en_img[0+:NUM_CH_MAX] & CH_ALL;
          shadow_d.dly_mask = ch_en_img[HALF_W+:NUM_CH_MAX] & CH_ALL;
        end
        A_RECAL_EN: begin
          shadow_d.recal_mask =
              NUM_CH_MAX'(merge(DATA_W'(shadow_q.recal_mask), wmask, avs_writedata_i)) & CH_ALL;
        end
        A_TRIM_LIMIT: begin
          shadow_d.trim_limit =
              BETA_W'(merge(DATA_W'(shadow_q.trim_limit), wmask, avs_writedata_i)) & CODE_MASK;
        end
        A_DM_TIMEOUT: begin
          shadow_d.dm_timeout =
              TIMEOUT_W'(merge(DATA_W'(shadow_q.dm_timeout), wmask, avs_writedata_i));
        end
        A_FLOOR_CODE: begin
          shadow_d.floor_code =
              BETA_W'(merge(DATA_W'(shadow_q.floor_code), wmask, avs_writedata_i)) & CODE_MASK;
        end
        A_SM_TABLE: begin
          shadow_d.sm_table =
              sm_table_field(merge(sm_table_image(shadow_q.sm_table), wmask, avs_writedata_i));
        end
        A_IRQ_EN: begin
          irq_en_d = ST_W'(merge(DATA_W'(irq_en_q), wmask, avs_writedata_i));
        end
        default: ;
      endcase
    end
  end

  // The active bank copies the whole shadow bank, including a write landing
  // in the shadow at this edge only at the next transfer
  assign active_d = transfer ? shadow_q : active_q;

  // ---------------------------------------------------------------------------
  // Sticky status and interrupt
  // ---------------------------------------------------------------------------
  always_comb begin
    events = '0;
    events[ST_SYNC_EARLY] = sync_early_i;
    events[ST_SYNC_MISSING] = sync_missing_i;
    events[ST_DROP] = drop_event_i;
    events[ST_ERROR] = error_event_i;
    events[ST_SPARE] = spare_event_i;
  end

  assign status_clr = (avs_write_i && (avs_address_i == A_STATUS)) ?
      ST_W'(avs_writedata_i & wmask) : '0;
  // An event beats a clear of the same bit at the same edge
  assign status_d = (status_q & ~status_clr) | events;
  assign irq_d = |(status_q & irq_en_q);

  // ---------------------------------------------------------------------------
  // Trim preload: the value registers take the write at once; pending asks
  // the next transfer to load the value into the trim bank. A write at the
  // transfer edge itself lands in the value register while the transfer
  // loads the value held before it; pending stays set for the next transfer.
  // ---------------------------------------------------------------------------
  always_comb begin
    preload_d = preload_q;
    pending_d = transfer ? '0 : pending_q;
    for (int ch = 0; ch < NUM_CH; ch++) begin
      if (trim_wr[ch]) begin
        preload_d[ch] = TRIM_W'(merge(DATA_W'(preload_q[ch]), wmask, avs_writedata_i));
        pending_d[ch] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data: registered, from values as held just before the read edge
  // ---------------------------------------------------------------------------
  always_comb begin
    rdata_d = '0;
    if (avs_read_i) begin
      unique case (avs_address_i)
        A_ID: rdata_d = ID_WORD;
        A_PARAM0: rdata_d = PARAM0_WORD;
        A_PARAM1: rdata_d = PARAM1_WORD;
        A_PARAM2: rdata_d = PARAM2_WORD;
        A_PARAM3: rdata_d = PARAM3_WORD;
        A_CTRL: begin
          rdata_d[CTRL_ENABLE_BIT] = enable_q;
          rdata_d[CTRL_HOLD_BIT] = hold_q;
          rdata_d[CTRL_FILTER_LSB+:FILTER_W] = shadow_q.filter;
        end
        A_FRAME_PERIOD: rdata_d = DATA_W'(shadow_q.frame_period);
        A_CH_EN: rdata_d = {HALF_W'(shadow_q.dly_mask), HALF_W'(shadow_q.ofs_mask)};
        A_RECAL_EN: rdata_d = DATA_W'(shadow_q.recal_mask);
        A_TRIM_LIMIT: rdata_d = DATA_W'(shadow_q.trim_limit);
        A_DM_TIMEOUT: rdata_d = DATA_W'(shadow_q.dm_timeout);
        A_FLOOR_CODE: rdata_d = DATA_W'(shadow_q.floor_code);
        A_SM_TABLE: rdata_d = sm_table_image(shadow_q.sm_table);
        A_STATUS: rdata_d = DATA_W'(status_q);
        A_IRQ_EN: rdata_d = DATA_W'(irq_en_q);
        A_LIVE: begin
          rdata_d[LIVE_RUNNING_BIT]  = frame_i.busy;
          rdata_d[LIVE_FREE_RUN_BIT] = frame_i.free_run;
          rdata_d[LIVE_STOPPED_BIT]  = frame_i.stopped;
        end
        A_FRAME_NUM: rdata_d = DATA_W'(frame_i.frame_num);
        A_DROP_CNT: rdata_d = DATA_W'(drop_cnt_i);
        A_SPARE: rdata_d = DATA_W'(spare_req_i);
        default: begin
          if (trim_hit) begin
            rdata_d = DATA_W'(trim_read);
            rdata_d[TRIM_PENDING_BIT] = trim_pending_read;
          end
        end
      endcase
    end
  end

  assign rvalid_d = avs_read_i;

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_q <= CFG_RST;
      active_q <= CFG_RST;
      enable_q <= 1'b1;
      hold_q <= 1'b0;
      status_q <= '0;
      irq_en_q <= '0;
      irq_q <= 1'b0;
      preload_q <= '0;
      pending_q <= '0;
      rdata_q <= '0;
      rvalid_q <= 1'b0;
    end else begin
      shadow_q <= shadow_d;
      active_q <= active_d;
      enable_q <= enable_d;
      hold_q <= hold_d;
      status_q <= status_d;
      irq_en_q <= irq_en_d;
      irq_q <= irq_d;
      preload_q <= preload_d;
      pending_q <= pending_d;
      rdata_q <= rdata_d;
      rvalid_q <= rvalid_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign avs_readdata_o = rdata_q;
  assign avs_readdatavalid_o = rvalid_q;
  assign avs_waitrequest_o = 1'b0;
  assign cfg_o = active_q;
  assign enable_o = enable_q;
  assign irq_o = irq_q;
  assign preload_o = preload_q;
  assign preload_en_o = pending_q & {NUM_CH{transfer}};
  // Clears act at the write edge in the units that hold the counters, so
  // they come straight from the bus; DROP_CNT clears on any write
  assign drop_cnt_clr_o = avs_write_i && (avs_address_i == A_DROP_CNT);
  assign spare_clr_o = (avs_write_i && (avs_address_i == A_SPARE)) ?
      NUM_CH'(avs_writedata_i & wmask) : '0;

  // Only the frame-start strobe of the timebase times a transfer
  logic unused_tb;
  assign unused_tb = ^{tb_i};

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  `OXB_ASSERT(a_no_read_and_write, !(avs_read_i && avs_write_i), clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_bus_strobes_known, {avs_read_i, avs_write_i}, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_bus_address_known, avs_read_i || avs_write_i, !$isunknown(avs_address_i),
                   clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_rdvalid_after_read, avs_read_i, avs_readdatavalid_o, clk_i, rst_ni)
  `OXB_ASSERT_NEXT(a_no_rdvalid_without_read, !avs_read_i, !avs_readdatavalid_o, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_rdata_zero_when_idle, !avs_readdatavalid_o, avs_readdata_o == '0, clk_i,
                   rst_ni)
  `OXB_ASSERT(a_waitrequest_low, !avs_waitrequest_o, clk_i, rst_ni)
  // HOLD defers every transfer: the active bank the engine uses does not move
  `OXB_ASSERT_NEXT(a_hold_keeps_active_bank, hold_q, $stable(cfg_o), clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_readdata_known, {avs_readdata_o, avs_readdatavalid_o, avs_waitrequest_o},
                    clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_cfg_known, cfg_o, clk_i, rst_ni)
  // Fields above the configuration stay zero in both banks
  `OXB_ASSERT(a_cfg_masks_in_range,
              ((cfg_o.ofs_mask | cfg_o.dly_mask | cfg_o.recal_mask) & ~CH_ALL) == '0, clk_i, rst_ni)
  `OXB_ASSERT(a_cfg_codes_in_range, ((cfg_o.trim_limit | cfg_o.floor_code) & ~CODE_MASK) == '0,
              clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_controls_known, {enable_o, irq_o, preload_o, preload_en_o}, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_clears_known, {drop_cnt_clr_o, spare_clr_o}, clk_i, rst_ni)

  `OXB_COVER(c_hold_defers_transfer, hold_q && (tb_i.frame_start || frame_i.stopped), clk_i, rst_ni)
  `OXB_COVER(c_write_at_transfer, transfer && avs_write_i, clk_i, rst_ni)
  `OXB_COVER(c_preload_at_transfer, transfer && (trim_wr & pending_q) != '0, clk_i, rst_ni)
  `OXB_COVER(c_status_event_and_clear, (events & status_clr) != '0, clk_i, rst_ni)

endmodule
