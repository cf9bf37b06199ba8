// oxbow_trim_bank: per-channel recalibration trims and spare requests.
module oxbow_trim_bank
  import oxbow_monitor_pkg::*;
#(
    parameter  int unsigned NUM_CH   = 16,
    parameter  int unsigned DAC_BITS = 10,
    localparam int unsigned TRIM_W   = DAC_BITS + 1  // {sign, magnitude}
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  timebase_t                            tb_i,
    input  cfg_t                                 cfg_i,
    input  ofs_result_t                          ofs_result_i,
    input  logic        [NUM_CH-1:0][TRIM_W-1:0] preload_i,     // host trims
    input  logic        [NUM_CH-1:0]             preload_en_i,  // one-cycle load mask
    input  logic        [NUM_CH-1:0]             spare_clr_i,   // one-cycle clear mask
    output logic        [NUM_CH-1:0][TRIM_W-1:0] trim_o,        // {sign, magnitude}
    output logic        [NUM_CH-1:0]             spare_req_o,
    output logic                                 spare_event_o  // a request rose
);

  `include "oxbow_assert.svh"

  // A trim found in a coarser setting is beyond the setting-0 range of the
  // trim, so it saturates at the full code.
  localparam logic [DAC_BITS-1:0] MAG_FULL = {DAC_BITS{1'b1}};
  localparam logic [SET_W-1:0] SETTING_FINE = '0;

  logic                            result_usable;
  logic                            update_slot;
  logic [DAC_BITS-1:0]             trim_mag;
  logic [  TRIM_W-1:0]             trim_new;
  logic                            mag_at_limit;
  logic [  NUM_CH-1:0]             trim_upd_en;
  logic [  NUM_CH-1:0]             spare_set;
  logic [  NUM_CH-1:0]             spare_rise;

  logic [  NUM_CH-1:0][TRIM_W-1:0] trim_d;
  logic [  NUM_CH-1:0][TRIM_W-1:0] trim_q;
  logic [  NUM_CH-1:0]             spare_d;
  logic [  NUM_CH-1:0]             spare_q;

  // Error outcomes leave the trim as it was: only a found offset or one
  // under the floor is a calibration.
  assign result_usable = ofs_result_i.status inside {OFS_OK, OFS_BELOW_FLOOR};
  assign update_slot = tb_i.in_slot && tb_i.trim_upd && result_usable;
  assign trim_mag      = (ofs_result_i.setting == SETTING_FINE) ? ofs_result_i.beta[DAC_BITS-1:0] : MAG_FULL;
  assign trim_new = {ofs_result_i.sign, trim_mag};
  assign mag_at_limit = BETA_W'(trim_mag) >= cfg_i.trim_limit;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      trim_upd_en[ch] = update_slot && (tb_i.slot_idx == CH_W'(ch))
                      && cfg_i.ofs_mask[ch] && cfg_i.recal_mask[ch];
      spare_set[ch] = trim_upd_en[ch] && mag_at_limit;
    end
  end

  // A set and a clear at the same edge leave the request set. A preload
  // loads the trim only; it never takes part in the spare rule. Preloads
  // land at shadow transfers, which never meet a trim update edge; were they
  // to meet, the host's value wins.
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      trim_d[ch]  = trim_q[ch];
      spare_d[ch] = spare_q[ch];
      if (preload_en_i[ch]) begin
        trim_d[ch] = preload_i[ch];
      end else if (trim_upd_en[ch]) begin
        trim_d[ch] = trim_new;
      end
      if (spare_set[ch]) begin
        spare_d[ch] = 1'b1;
      end else if (spare_clr_i[ch]) begin
        spare_d[ch] = 1'b0;
      end
    end
  end

  // Announced one cycle ahead so the status register sets its sticky bit at
  // the same edge as the request.
  assign spare_rise    = spare_set & ~spare_q;
  assign spare_event_o = |spare_rise;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trim_q  <= '0;
      spare_q <= '0;
    end else begin
      trim_q  <= trim_d;
      spare_q <= spare_d;
    end
  end

  assign trim_o      = trim_q;
  assign spare_req_o = spare_q;

  // Fields of the shared timebase and configuration this unit does not use,
  // and the beta and mask bits above the configuration (zero)
  logic unused_inputs;
  assign unused_inputs = ^{
    ofs_result_i.beta,
    cfg_i.ofs_mask,
    cfg_i.recal_mask,
    tb_i.frame_start,
    tb_i.phase,
    tb_i.slot_cyc,
    tb_i.connect,
    tb_i.step_start,
    tb_i.step_idx,
    tb_i.step_set,
    tb_i.step_sign,
    tb_i.step_bit,
    tb_i.step_cyc,
    tb_i.disconnect,
    tb_i.push_ofs,
    tb_i.push_dly,
    cfg_i.filter,
    cfg_i.frame_period,
    cfg_i.dly_mask,
    cfg_i.dm_timeout,
    cfg_i.floor_code,
    cfg_i.sm_table
  };

  `OXB_ASSERT_KNOWN(a_trim_known, trim_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_spare_known, spare_req_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_event_known, spare_event_o, clk_i, rst_ni)
  `OXB_COVER(c_spare_rise, spare_event_o, clk_i, rst_ni)
  `OXB_COVER(c_spare_clear, (spare_q & spare_clr_i & ~spare_set) != '0, clk_i, rst_ni)

endmodule
