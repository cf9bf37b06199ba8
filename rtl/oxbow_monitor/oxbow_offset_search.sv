// oxbow_offset_search: SAR sequencer of the shared offset-voltage instrument
// over settings x signs x bits, decision filter and outcome classification.
module oxbow_offset_search
  import oxbow_monitor_pkg::*;
#(
    parameter int unsigned DAC_BITS    = 10,
    parameter int unsigned SETTLE_CYC  = 16,
    parameter int unsigned SM_SETTINGS = 4
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  timebase_t                  tb_i,
    input  cfg_t                       cfg_i,
    input  logic                       comp_i,      // asynchronous detector output
    output logic        [DAC_BITS-1:0] dac_beta_o,
    output logic                       dac_sign_o,
    output logic        [         2:0] sm_o,        // {SM3, SM2, SM1}
    output ofs_result_t                result_o
);

  `include "oxbow_assert.svh"

  // ---------------------------------------------------------------------------
  // Constants
  // ---------------------------------------------------------------------------
  // Comparator: the decision logic takes synchronized samples at the last
  // cycles of a step (the pin was sampled two edges earlier). The last sample
  // is taken at the step's last edge so the decision is ready for the next step.
  localparam int unsigned SAMPLE_LAST = SETTLE_CYC - 1;

  // Decision filter: samples per step and the majority that decides a 1
  localparam int unsigned SAMPLES_1 = 1;
  localparam int unsigned SAMPLES_3 = 3;
  localparam int unsigned SAMPLES_5 = 5;
  localparam int unsigned SAMPLE_CNT_W = $clog2(SAMPLES_5 + 1);
  localparam logic [SAMPLE_CNT_W-1:0] MAJORITY_1 = SAMPLE_CNT_W'((SAMPLES_1 + 1) / 2);
  localparam logic [SAMPLE_CNT_W-1:0] MAJORITY_3 = SAMPLE_CNT_W'((SAMPLES_3 + 1) / 2);
  localparam logic [SAMPLE_CNT_W-1:0] MAJORITY_5 = SAMPLE_CNT_W'((SAMPLES_5 + 1) / 2);
  // First step cycle of the sampling window; the window ends at SAMPLE_LAST
  localparam logic [STEP_CYC_W-1:0] WINDOW_1 = STEP_CYC_W'(SAMPLE_LAST - (SAMPLES_1 - 1));
  localparam logic [STEP_CYC_W-1:0] WINDOW_3 = STEP_CYC_W'(SAMPLE_LAST - (SAMPLES_3 - 1));
  localparam logic [STEP_CYC_W-1:0] WINDOW_5 = STEP_CYC_W'(SAMPLE_LAST - (SAMPLES_5 - 1));

  localparam logic [DAC_BITS-1:0] CODE_ZERO = '0;
  localparam logic [DAC_BITS-1:0] CODE_FULL = '1;
  localparam logic [BETA_W-1:0] BETA_ZERO = '0;
  localparam logic [DAC_BITS-1:0] TRIAL_UNIT = DAC_BITS'(1);
  localparam logic [SET_W-1:0] SETTING_FIRST = '0;
  localparam logic [SET_W-1:0] SETTING_LAST = SET_W'(SM_SETTINGS - 1);
  localparam logic SIGN_POS = 1'b0;
  localparam logic SIGN_NEG = 1'b1;
  localparam logic [2:0] SM_OPEN = 3'b000;

  // ---------------------------------------------------------------------------
  // Comparator synchronizer: the decision logic sees the pin two edges late
  // ---------------------------------------------------------------------------
  logic comp_sync;

  oxbow_sync_cell u_comp_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (comp_i),
      .q_o   (comp_sync)
  );

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic        [    DAC_BITS-1:0] beta_d;  // DAC drive: trial code or found code
  logic        [    DAC_BITS-1:0] beta_q;
  logic                           sign_d;  // S of the step under trial (or of the found search)
  logic                           sign_q;
  logic        [             2:0] sm_d;  // SM pattern of the step's setting
  logic        [             2:0] sm_q;
  logic                           active_d;  // slot's channel has its offset measurement enabled
  logic                           active_q;
  logic                           pending_d;  // a trial is driven and its decision is due
  logic                           pending_q;
  logic        [    DAC_BITS-1:0] trial_bit_d;  // one-hot bit under trial
  logic        [    DAC_BITS-1:0] trial_bit_q;
  logic        [       SET_W-1:0] trial_set_d;  // setting of the step under trial
  logic        [       SET_W-1:0] trial_set_q;
  logic        [SAMPLE_CNT_W-1:0] ones_d;  // comparator ones in the step's window
  logic        [SAMPLE_CNT_W-1:0] ones_q;
  logic                           found_d;  // a search of the slot found a solution
  logic                           found_q;
  logic                           any_one_d;  // some decision of the slot was 1
  logic                           any_one_q;
  logic                           any_zero_d;  // some decision of the slot was 0
  logic                           any_zero_q;
  logic                           all_zero_d;  // every finished search ended at code 0
  logic                           all_zero_q;
  logic        [    DAC_BITS-1:0] end_code_d;  // result of the latest finished search
  logic        [    DAC_BITS-1:0] end_code_q;
  logic                           end_sign_d;
  logic                           end_sign_q;
  logic        [       SET_W-1:0] end_set_d;
  logic        [       SET_W-1:0] end_set_q;
  logic                           classify_q;  // the edge after the disconnect: outcome is final
  ofs_result_t                    result_d;
  ofs_result_t                    result_q;

  // ---------------------------------------------------------------------------
  // Step decode: the timebase counts the setting, sign and bit of each step;
  // the bit under trial is decoded to one-hot
  // ---------------------------------------------------------------------------
  logic                           in_search;
  logic        [       SET_W-1:0] step_set;
  logic                           step_sign;
  logic        [    DAC_BITS-1:0] step_bit;

  assign in_search = tb_i.in_slot && (tb_i.phase == PH_SEARCH);
  assign step_set  = tb_i.step_set;
  assign step_sign = tb_i.step_sign;
  assign step_bit  = TRIAL_UNIT << tb_i.step_bit;

  // ---------------------------------------------------------------------------
  // Decision filter: count the synchronized ones over the window, majority
  // ---------------------------------------------------------------------------
  logic [  STEP_CYC_W-1:0] window_first;
  logic [SAMPLE_CNT_W-1:0] majority;
  logic                    in_window;
  logic                    decision;

  always_comb begin
    unique case (cfg_i.filter)
      FILT_1: begin
        window_first = WINDOW_1;
        majority     = MAJORITY_1;
      end
      FILT_3: begin
        window_first = WINDOW_3;
        majority     = MAJORITY_3;
      end
      default: begin  // FILT_5, and the reserved code acts as 5 samples
        window_first = WINDOW_5;
        majority     = MAJORITY_5;
      end
    endcase
  end

  assign in_window = pending_q && in_search && (tb_i.step_cyc >= window_first);
  assign decision  = (ones_q >= majority);

  // ---------------------------------------------------------------------------
  // Decision of the step under trial, applied at the next step start or at
  // the disconnect: keep the trial bit while the detector has not inverted
  // ---------------------------------------------------------------------------
  logic                apply;
  logic                keep;
  logic [DAC_BITS-1:0] decided_code;
  logic                search_end;
  logic                search_found;
  logic                found_now;

  assign apply        = pending_q && (tb_i.step_start || tb_i.disconnect);
  assign keep         = (decision != sign_q);
  assign decided_code = keep ? beta_q : (beta_q & ~trial_bit_q);
  assign search_end   = apply && trial_bit_q[0];
  assign search_found = (decided_code != CODE_ZERO) && (decided_code != CODE_FULL);
  assign found_now    = search_end && search_found;

  always_comb begin
    beta_d      = beta_q;
    sign_d      = sign_q;
    sm_d        = sm_q;
    active_d    = active_q;
    pending_d   = pending_q;
    trial_bit_d = trial_bit_q;
    trial_set_d = trial_set_q;
    ones_d      = ones_q;
    found_d     = found_q;
    any_one_d   = any_one_q;
    any_zero_d  = any_zero_q;
    all_zero_d  = all_zero_q;
    end_code_d  = end_code_q;
    end_sign_d  = end_sign_q;
    end_set_d   = end_set_q;

    if (in_window) begin
      ones_d = ones_q + SAMPLE_CNT_W'(comp_sync);
    end

    if (apply) begin
      pending_d  = 1'b0;
      ones_d     = '0;
      any_one_d  = any_one_q || decision;
      any_zero_d = any_zero_q || !decision;
    end

    if (search_end) begin
      end_code_d = decided_code;
      end_sign_d = sign_q;
      end_set_d  = trial_set_q;
      found_d    = search_found;
      if (decided_code != CODE_ZERO) begin
        all_zero_d = 1'b0;
      end
    end

    if (tb_i.step_start && active_q && !found_q) begin
      if (found_now) begin
        // The found code, its sign and SM pattern hold to the disconnect
        beta_d = decided_code;
      end else begin
        // A new search starts from code 0; otherwise build on the decided bits
        beta_d      = (search_end || !pending_q) ? step_bit : (decided_code | step_bit);
        sign_d      = step_sign;
        sm_d        = cfg_i.sm_table[step_set];
        trial_bit_d = step_bit;
        trial_set_d = step_set;
        pending_d   = 1'b1;
      end
    end

    // The instrument drive is open outside the search phase
    if (!in_search) begin
      beta_d = CODE_ZERO;
      sign_d = SIGN_POS;
      sm_d   = SM_OPEN;
    end

    if (tb_i.connect) begin
      active_d    = cfg_i.ofs_mask[tb_i.slot_idx];
      pending_d   = 1'b0;
      trial_bit_d = '0;
      trial_set_d = SETTING_FIRST;
      ones_d      = '0;
      found_d     = 1'b0;
      any_one_d   = 1'b0;
      any_zero_d  = 1'b0;
      all_zero_d  = 1'b1;
      end_code_d  = CODE_ZERO;
      end_sign_d  = SIGN_POS;
      end_set_d   = SETTING_FIRST;
    end
  end

  // ---------------------------------------------------------------------------
  // Outcome classification, first matching rank wins; registered one edge
  // after the disconnect and held until the next slot's outcome
  // ---------------------------------------------------------------------------
  always_comb begin
    result_d = result_q;
    if (classify_q && active_q) begin
      if (found_q && (end_set_q == SETTING_FIRST) && (BETA_W'(end_code_q) < cfg_i.floor_code)) begin
        result_d = '{
            status: OFS_BELOW_FLOOR,
            beta: BETA_W'(end_code_q),
            sign: end_sign_q,
            setting: end_set_q
        };
      end else if (found_q) begin
        result_d = '{
            status: OFS_OK,
            beta: BETA_W'(end_code_q),
            sign: end_sign_q,
            setting: end_set_q
        };
      end else if (all_zero_q) begin
        result_d = '{
            status: OFS_BELOW_FLOOR,
            beta: BETA_ZERO,
            sign: SIGN_POS,
            setting: SETTING_FIRST
        };
      end else if (!any_zero_q) begin
        result_d = '{
            status: OFS_STUCK_HIGH,
            beta: BETA_W'(end_code_q),
            sign: SIGN_NEG,
            setting: SETTING_LAST
        };
      end else if (!any_one_q) begin
        result_d = '{
            status: OFS_STUCK_LOW,
            beta: BETA_W'(end_code_q),
            sign: SIGN_NEG,
            setting: SETTING_LAST
        };
      end else begin
        result_d = '{
            status: OFS_NO_SOLUTION,
            beta: BETA_W'(end_code_q),
            sign: SIGN_NEG,
            setting: SETTING_LAST
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beta_q      <= CODE_ZERO;
      sign_q      <= SIGN_POS;
      sm_q        <= SM_OPEN;
      active_q    <= 1'b0;
      pending_q   <= 1'b0;
      trial_bit_q <= '0;
      trial_set_q <= SETTING_FIRST;
      ones_q      <= '0;
      found_q     <= 1'b0;
      any_one_q   <= 1'b0;
      any_zero_q  <= 1'b0;
      all_zero_q  <= 1'b1;
      end_code_q  <= CODE_ZERO;
      end_sign_q  <= SIGN_POS;
      end_set_q   <= SETTING_FIRST;
      classify_q  <= 1'b0;
      result_q    <= '{status: OFS_OK, beta: BETA_ZERO, sign: SIGN_POS, setting: SETTING_FIRST};
    end else begin
      beta_q      <= beta_d;
      sign_q      <= sign_d;
      sm_q        <= sm_d;
      active_q    <= active_d;
      pending_q   <= pending_d;
      trial_bit_q <= trial_bit_d;
      trial_set_q <= trial_set_d;
      ones_q      <= ones_d;
      found_q     <= found_d;
      any_one_q   <= any_one_d;
      any_zero_q  <= any_zero_d;
      all_zero_q  <= all_zero_d;
      end_code_q  <= end_code_d;
      end_sign_q  <= end_sign_d;
      end_set_q   <= end_set_d;
      classify_q  <= tb_i.disconnect;
      result_q    <= result_d;
    end
  end

  assign dac_beta_o = beta_q;
  assign dac_sign_o = sign_q;
  assign sm_o       = sm_q;
  assign result_o   = result_q;

  // Timebase and configuration fields that the search does not use
  logic unused_inputs;
  assign unused_inputs = ^{
          tb_i.frame_start,
          tb_i.slot_cyc,
          tb_i.step_idx,
          tb_i.push_ofs,
          tb_i.push_dly,
          tb_i.trim_upd,
          cfg_i.frame_period,
          cfg_i.dly_mask,
          cfg_i.recal_mask,
          cfg_i.trim_limit,
          cfg_i.dm_timeout
      };

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The drive held now was set at the previous edge: it is open unless that
  // edge lay in the search phase.
  `OXB_ASSERT_IMPL(
      a_drive_open_outside_search, !($past(tb_i.in_slot) && ($past(tb_i.phase) == PH_SEARCH)),
      (dac_beta_o == CODE_ZERO) && (dac_sign_o == SIGN_POS) && (sm_o == SM_OPEN), clk_i, rst_ni)
  // A trial sets its own bit; the bits below it are still undecided and clear
  `OXB_ASSERT_ONEHOT0(a_trial_bit_onehot, trial_bit_q, clk_i, rst_ni)
  `OXB_ASSERT_IMPL(a_trial_bit_set, pending_q, (dac_beta_o & trial_bit_q) == trial_bit_q, clk_i,
                   rst_ni)
  `OXB_ASSERT_IMPL(a_trial_no_lower_bits, pending_q,
                   (dac_beta_o & (trial_bit_q - DAC_BITS'(1))) == CODE_ZERO, clk_i, rst_ni)
  `OXB_ASSERT(a_ones_in_range, ones_q <= SAMPLE_CNT_W'(SAMPLES_5), clk_i, rst_ni)
  `OXB_ASSERT(
      a_result_status_legal,
      result_o.status inside {OFS_OK, OFS_BELOW_FLOOR, OFS_NO_SOLUTION, OFS_STUCK_HIGH, OFS_STUCK_LOW},
      clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_beta_known, dac_beta_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_sign_known, dac_sign_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_sm_known, sm_o, clk_i, rst_ni)
  `OXB_ASSERT_KNOWN(a_result_known, result_o, clk_i, rst_ni)

  `OXB_COVER(c_ok, classify_q && active_q && (result_d.status == OFS_OK), clk_i, rst_ni)
  `OXB_COVER(c_below_floor, classify_q && active_q && (result_d.status == OFS_BELOW_FLOOR), clk_i,
             rst_ni)
  `OXB_COVER(c_no_solution, classify_q && active_q && (result_d.status == OFS_NO_SOLUTION), clk_i,
             rst_ni)
  `OXB_COVER(c_stuck_high, classify_q && active_q && (result_d.status == OFS_STUCK_HIGH), clk_i,
             rst_ni)
  `OXB_COVER(c_stuck_low, classify_q && active_q && (result_d.status == OFS_STUCK_LOW), clk_i,
             rst_ni)
  `OXB_COVER(c_found_negative, found_now && sign_q, clk_i, rst_ni)
  `OXB_COVER(c_found_last_setting, found_now && (trial_set_q == SETTING_LAST), clk_i, rst_ni)

endmodule
