// tb_strobe_monitor: slot strobe, switch and monitor-enable waveforms
// against the frame tracker's reference edge (not the model), the largest
// strobe variation, and the safe outputs of section 10 while reset is low.
module tb_strobe_monitor
  import oxbow_tb_pkg::*;
#(
    parameter tb_cfg_t CFG = CFG_DEFAULT
) (
    oxbow_tb_if dif
);
  `include "oxbow_tb_cfg.svh"
  `include "oxbow_assert.svh"

  longint strobes_checked;
  longint sw_rises_checked;
  int max_variation;
  int safe_checks;
  logic [NUM_CH-1:0] sw_prev;

  // Distance of an edge from the nearest connect edge of a frame
  function automatic int ref_distance(longint ref_edge);
    longint rel;
    int distance;
    rel = cycle - ref_edge - SYNC_OFS;
    if (rel < 0) return int'(-rel);
    if (rel >= longint'(FRAME_CYC)) return int'(rel - FRAME_CYC + SLOT_CYC);
    distance = int'(rel % SLOT_CYC);
    return (distance < int'(SLOT_CYC) - distance) ? distance : int'(SLOT_CYC) - distance;
  endfunction

  // Distance of this edge from the nearest scheduled connect edge, of the
  // current frame, of the previous one's tail or of the frame before it
  function automatic int strobe_distance();
    int distance;
    if (!u_trk.trk_valid || u_trk.trk_virtual) return int'(FAR_EDGE);
    distance = ref_distance(u_trk.trk_ref);
    if (u_trk.tail_valid && ref_distance(u_trk.tail_ref) < distance)
      distance = ref_distance(u_trk.tail_ref);
    if (u_trk.old_valid && ref_distance(u_trk.old_ref) < distance)
      distance = ref_distance(u_trk.old_ref);
    return distance;
  endfunction

  function automatic void monitor_timing();
    int distance;
    if (dif.slot_strobe_o !== u_trk.exp_strobe) begin
      if (dif.slot_strobe_o) begin
        distance = strobe_distance();
        if (distance > max_variation) max_variation = distance;
        tb_error($sformatf("slot strobe off schedule by %0d cycles", distance));
      end else begin
        tb_error($sformatf("slot strobe missing (slot %0d)", u_trk.exp_slot));
        if (max_variation < 1) max_variation = 1;
      end
    end else if (u_trk.exp_strobe) begin
      strobes_checked++;
    end
    if (dif.sw_o !== u_trk.exp_sw) begin
      tb_error($sformatf(
               "sw_o 0x%0h, schedule gives 0x%0h (slot %0d c=%0d)",
               dif.sw_o,
               u_trk.exp_sw,
               u_trk.exp_slot,
               u_trk.exp_cyc
               ));
    end else if ((dif.sw_o & ~sw_prev) != 0) begin
      sw_rises_checked++;
    end
    if (dif.dm_en_o !== u_trk.exp_dm_en)
      tb_error($sformatf(
               "dm_en_o 0x%0h, schedule gives 0x%0h (slot %0d c=%0d)",
               dif.dm_en_o,
               u_trk.exp_dm_en,
               u_trk.exp_slot,
               u_trk.exp_cyc
               ));
    sw_prev = dif.sw_o;
  endfunction

  // Reset safety: every listed output is zero while reset is asserted
  function automatic void check_safe();
    safe_checks++;
    if (dif.sw_o != 0 || dif.dm_en_o != 0 || dif.dac_beta_o != 0 || dif.dac_sign_o != 0 ||
        dif.sm_o != 0 || dif.aso_valid_o != 0 || dif.aso_data_o != 0 ||
        dif.avs_readdatavalid_o != 0 || dif.avs_readdata_o != 0 || dif.trim_o != 0 ||
        dif.spare_req_o != 0 || dif.slot_strobe_o != 0 || dif.irq_o != 0)
      tb_error("an output is not safe (zero) during reset");
  endfunction

  // Outputs go safe at once when reset asserts
  always @(negedge dif.rst_ni) begin
    #1ns;
    if (cycle > 0) check_safe();
  end

  `OXB_ASSERT_ONEHOT0(a_sw_onehot0, dif.sw_o, dif.clk_i, dif.rst_ni)
  `OXB_ASSERT_ONEHOT0(a_dm_en_onehot0, dif.dm_en_o, dif.clk_i, dif.rst_ni)
  `OXB_ASSERT_KNOWN(a_outputs_known, {dif.avs_readdata_o, dif.avs_readdatavalid_o,
                                      dif.avs_waitrequest_o, dif.aso_data_o, dif.aso_valid_o,
                                      dif.sw_o, dif.dac_beta_o, dif.dac_sign_o, dif.sm_o,
                                      dif.dm_en_o, dif.trim_o, dif.spare_req_o, dif.slot_strobe_o,
                                      dif.irq_o}, dif.clk_i, dif.checks_on)

  initial sw_prev = '0;

endmodule
