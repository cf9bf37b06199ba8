// oxbow_spare_binds: binds the checkers of tests/oxbow_spare/checkers/ into
// every instance of their units, with the unit's own parameters. Compiled
// with the benches and the formal harness, never with the RTL; the binds are
// at file level, so they act in whatever top the file is compiled with.

bind oxbow_spare_sync_point oxbow_spare_sync_point_chk u_sync_point_chk (.*);

bind oxbow_spare_sequencer oxbow_spare_sequencer_chk u_sequencer_chk (.*);

bind oxbow_spare_request_queue oxbow_spare_request_queue_chk u_request_queue_chk (.*);

bind oxbow_spare_pool oxbow_spare_pool_chk #(.NUM_SPARE(NUM_SPARE)) u_pool_chk (.*);

bind oxbow_spare_switch_drive oxbow_spare_switch_drive_chk #(
    .NUM_CH   (NUM_CH),
    .NUM_SPARE(NUM_SPARE)
) u_switch_drive_chk (.*);

// The checks across units read the nets between the unit instances, each a
// unit's port: csr timing_o and force_o, sequencer seq_o, sync_point strobes,
// the reset synchronizer's output; and the block's reset port
bind oxbow_spare oxbow_spare_chk #(
    .NUM_CH   (NUM_CH),
    .NUM_SPARE(NUM_SPARE)
) u_spare_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_n),
    .rst_block_ni (rst_ni),
    .sync_i       (sync_i),
    .timing_i     (timing_active),
    .force_i      (ctrl_force),
    .seq_i        (seq),
    .sync_strobe_i(sync_strobe),
    .free_strobe_i(free_strobe),
    .pri_in_iso_o (pri_in_iso_o),
    .pri_out_iso_o(pri_out_iso_o),
    .pri_pwr_dn_o (pri_pwr_dn_o),
    .sp_pwr_en_o  (sp_pwr_en_o),
    .sp_in_en_o   (sp_in_en_o),
    .sp_in_sel_o  (sp_in_sel_o),
    .sp_out_en_o  (sp_out_en_o),
    .sp_out_sel_o (sp_out_sel_o)
);
