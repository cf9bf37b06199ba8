// tb_scoreboard: steps the C model's cycle reference at every rising
// edge and compares every output port with it before the next one; checks
// each accepted record (format, frame, order and drops, delay decode of the
// pins driven, ideal search, noise tolerance) and the trims and spare
// requests of the recalibration test.
module tb_scoreboard
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"

  localparam int MISMATCH_PRINT_MAX = 20;
  localparam int NUM_PORTS = 14;
  localparam int NO_FINISH = -1;

  // Comparison with the cycle reference
  bit compare_on;
  int mismatches;
  int port_mismatches[NUM_PORTS];
  string port_names[NUM_PORTS];

  // Record bookkeeping
  accepted_t rec_q[$];
  logic [6:0] exp_dly[longint];
  real exp_ofs_uv[longint];
  int exp_ofs_fault[longint];
  bit frame_free_run[longint];
  longint exp_push_q[$];
  int dly_first_high;
  logic [TDC_TAPS-1:0] dly_code_cap;
  bit ideal_check_on;
  int ideal_checked;
  int ideal_errors;
  int found_count[SM_SETTINGS][2];
  int ofs_status_count[8];
  int dly_status_count[8];
  int dly_checked;
  int records_accepted;
  int pushes_scheduled;  // pushes of the schedule so far, stored or dropped
  int gaps_seen;
  int drops_seen;
  int flagged_seen;

  // Noise statistics (search_noise)
  bit noise_on;
  int noise_total;
  int noise_within;

  // Recalibration monitor (recal_drift)
  bit recal_on;
  int recal_ch[2] = '{2 % NUM_CH, 9 % NUM_CH};
  int recal_spare_frame[2];
  int recal_pred_spare_frame[2];
  int recal_updates_checked;
  logic [NUM_CH-1:0] spare_prev;
  int spare_rises;
  int spare_clears;

  // ------------------------------------------------------ cycle reference --
  // One rising edge of the model with the inputs the DUT sampled
  function automatic void model_edge();
    int code[NUM_CH_MAX];
    for (int ch = 0; ch < NUM_CH_MAX; ch++) code[ch] = (ch < NUM_CH) ? int'(dif.dm_code_i[ch]) : 0;
    oxm_ref_edge(int'(dif.rst_ni), int'(dif.sync_i), int'(dif.avs_address_i), int'(dif.avs_read_i),
                 int'(dif.avs_write_i), dif.avs_writedata_i, int'(dif.avs_byteenable_i),
                 int'(dif.aso_ready_i), int'(dif.comp_i), int'(dif.dm_finish_i), code);
  endfunction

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
    check_port(0, 64'(dif.sw_o), 64'(oxm_ref_sw()), -1);
    check_port(1, 64'(dif.dm_en_o), 64'(oxm_ref_dm_en()), -1);
    check_port(2, 64'(dif.dac_beta_o), 64'(oxm_ref_beta()), -1);
    check_port(3, 64'(dif.dac_sign_o), 64'(oxm_ref_sign()), -1);
    check_port(4, 64'(dif.sm_o), 64'(oxm_ref_sm()), -1);
    check_port(5, 64'(dif.slot_strobe_o), 64'(oxm_ref_slot_strobe()), -1);
    model_valid = oxm_ref_aso_valid();
    check_port(6, 64'(dif.aso_valid_o), 64'(model_valid), -1);
    if (dif.aso_valid_o && model_valid != 0)
      check_port(7, dif.aso_data_o, 64'(oxm_ref_aso_data()), -1);
    check_port(8, 64'(dif.avs_readdatavalid_o), 64'(oxm_ref_readdatavalid()), -1);
    check_port(9, 64'(dif.avs_readdata_o), 64'(oxm_ref_readdata()), -1);
    for (ch = 0; ch < NUM_CH; ch++) check_port(10, 64'(dif.trim_o[ch]), 64'(oxm_ref_trim(ch)), ch);
    check_port(11, 64'(dif.spare_req_o), 64'(oxm_ref_spare()), -1);
    check_port(12, 64'(dif.irq_o), 64'(oxm_ref_irq()), -1);
    check_port(13, 64'(dif.avs_waitrequest_o), 64'd0, -1);
  endfunction

  // ------------------------------------------------- expected records --
  // Per-slot bookkeeping: expected offsets, delay results of the pins, pushes
  function automatic void slot_edge(int slot_k, int slot_c, int frame_num);
    int timeout;
    logic [6:0] decoded;
    if (slot_c == C_CONNECT) begin
      if (u_trk.ofs_enabled(slot_k)) begin
        exp_ofs_uv[rec_key(epoch, frame_num, slot_k, KIND_OFFSET)] = oxm_plant_get_offset(slot_k);
        exp_ofs_fault[rec_key(epoch, frame_num, slot_k, KIND_OFFSET)] = u_plant.plant_fault[slot_k];
      end
      dly_first_high = NO_FINISH;
      dly_code_cap   = '0;
    end
    if (u_trk.dly_enabled(slot_k)) begin
      if (dly_first_high == NO_FINISH && slot_c <= C_DISCONNECT && dif.dm_finish_i[slot_k])
        dly_first_high = slot_c;
      if (dly_first_high != NO_FINISH && slot_c == dly_first_high + SYNC_LAT + DM_CAPTURE_DLY)
        dly_code_cap = dif.dm_code_i[slot_k];
      if (slot_c == C_PUSH_DLY) begin
        timeout = int'(u_trk.mir_tmo_act);
        if (timeout > DM_TIMEOUT_MAX) timeout = DM_TIMEOUT_MAX;
        if (dly_first_high == 0) decoded = {DLY_EARLY_FINISH, 4'd0};
        else if (dly_first_high != NO_FINISH && dly_first_high + SYNC_LAT <= timeout)
          decoded = decode_delay_code(dly_code_cap, TDC_TAPS);
        else decoded = {DLY_INCOMPLETE, 4'd0};
        exp_dly[rec_key(epoch, frame_num, slot_k, KIND_DELAY)] = decoded;
      end
    end
    if (slot_c == C_PUSH_OFS && u_trk.ofs_enabled(slot_k)) begin
      exp_push_q.push_back(rec_key(epoch, frame_num, slot_k, KIND_OFFSET));
      pushes_scheduled++;
    end
    if (slot_c == C_PUSH_DLY && u_trk.dly_enabled(slot_k)) begin
      exp_push_q.push_back(rec_key(epoch, frame_num, slot_k, KIND_DELAY));
      pushes_scheduled++;
    end
  endfunction

  // Noise-free result of the C model's ideal search for a recorded offset
  function automatic int ideal_of(longint key);
    return oxm_ideal_search(exp_ofs_uv[key], exp_ofs_fault[key], int'(CFG.floor_code_rst),
                            int'(exp_sm_table_rst(CFG)));
  endfunction

  function automatic void noise_check(record_t rec, longint key);
    int ideal;
    int beta_exact;
    int sign_exact;
    int set_exact;
    if (!noise_on || !exp_ofs_uv.exists(key)) return;
    ideal = ideal_of(key);
    beta_exact = ideal_beta(ideal);
    sign_exact = ideal_sign(ideal);
    set_exact = ideal_setting(ideal);
    noise_total++;
    if (within_one_code(
            int'(rec.beta), int'(rec.sign), int'(rec.setting), beta_exact, sign_exact, set_exact
        )) begin
      noise_within++;
    end else begin
      $display(
          "NOISE MISS ch %0d offset %0.3f uV: beta %0d S %0d setting %0d %s, ideal beta %0d S %0d setting %0d %s",
          rec.channel, exp_ofs_uv[key], rec.beta, rec.sign, rec.setting, ofs_status_name(
          int'(rec.status)), beta_exact, sign_exact, set_exact, ofs_status_name(ideal_status(ideal)
          ));
    end
  endfunction

  // ------------------------------------------------------ record checks --
  // Every beat accepted by the sink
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
    if (rec.rsvd_hi != 0 || rec.rsvd_lo != 0 || (rec.beta >> DAC_BITS) != 0)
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
        ideal = ideal_of(key);
        ideal_checked++;
        exp_status = ideal_status(ideal);
        if (int'(rec.status) != exp_status || int'(rec.setting) != ideal_setting(
                ideal
            ) || int'(rec.sign) != ideal_sign(
                ideal
            ) || int'(rec.beta) != ideal_beta(
                ideal
            )) begin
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
                   ideal_beta(
                       ideal
                   ),
                   ideal_sign(
                       ideal
                   ),
                   ideal_setting(
                       ideal
                   )
                   ));
        end
      end
      noise_check(rec, key);
    end
    u_cov.sample_record(rec);
  endfunction

  // ------------------------------------------------ recalibration monitor --
  // Trim predicted from the plant offset by 5.4 (noise-free codes)
  function automatic logic [TRIM_W-1:0] predict_trim(real offset_uv, output bit updates);
    real seen;
    int  code;
    bit  sign;
    seen = offset_uv / lsb_uv(CFG);
    updates = 1'b1;
    if (seen > 0.0) begin
      code = int'($ceil(seen)) - 1;
      sign = 1'b0;
    end else begin
      code = int'($floor(-seen));
      sign = 1'b1;
    end
    if (code >= int'(DAC_FULL)) return {sign, DAC_BITS'(DAC_FULL)};
    if (code <= 0) updates = 1'b0;
    return {sign, DAC_BITS'(code)};
  endfunction

  // Spare requests: every rise and clear counted; for the watched channels
  // a rise only at the channel's trim update edge
  function automatic void recal_monitor();
    logic [NUM_CH-1:0] rises;
    int idx;
    rises = dif.spare_req_o & ~spare_prev;
    if (rises != 0) spare_rises++;
    if ((spare_prev & ~dif.spare_req_o) != 0 && dif.rst_ni) spare_clears++;
    spare_prev = dif.spare_req_o;
    if (!recal_on) return;
    for (idx = 0; idx < 2; idx++) begin
      if (rises[recal_ch[idx]]) begin
        if (!(u_trk.exp_in_slot && u_trk.exp_slot == recal_ch[idx] && u_trk.exp_cyc == C_PUSH_OFS))
          tb_error($sformatf("spare_req_o[%0d] rose outside its trim update edge_no", recal_ch[idx]
                   ));
        if (recal_spare_frame[idx] == 0) recal_spare_frame[idx] = u_trk.exp_frame_num;
      end
    end
  endfunction

  // Reset asserted: the pushes still expected are abandoned
  function automatic void flush();
    exp_push_q.delete();
  endfunction

  initial begin
    compare_on = 1'b0;
    spare_prev = '0;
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
  end

endmodule
