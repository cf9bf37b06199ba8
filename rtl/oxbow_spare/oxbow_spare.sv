// oxbow_spare: spare-AFE isolation and bypass controller. NUM_CH primary
// front-ends share NUM_SPARE spares; a spare is warmed up, settled on the
// channel's input and handed the channel's output at a fixed phase of the
// servo cycle, break-before-make, before the primary is isolated.
module oxbow_spare
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             sync_i,               // asynchronous
    input  logic [   NUM_CH-1:0]             spare_req_i,          // levels, registered once
    input  logic [NUM_SPARE-1:0]             spare_fault_i,        // asynchronous levels
    // Avalon-MM slave
    input  logic [   CSR_AW-1:0]             avs_address_i,
    input  logic                             avs_read_i,
    input  logic                             avs_write_i,
    input  logic [   DATA_W-1:0]             avs_writedata_i,
    input  logic [     BE_W-1:0]             avs_byteenable_i,
    output logic [   DATA_W-1:0]             avs_readdata_o,
    output logic                             avs_readdatavalid_o,
    output logic                             avs_waitrequest_o,
    output logic                             irq_o,
    // analog controls, all registered
    output logic [   NUM_CH-1:0]             pri_in_iso_o,
    output logic [   NUM_CH-1:0]             pri_out_iso_o,
    output logic [   NUM_CH-1:0]             pri_pwr_dn_o,
    output logic [NUM_SPARE-1:0]             sp_pwr_en_o,
    output logic [NUM_SPARE-1:0]             sp_in_en_o,
    output logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_o,
    output logic [NUM_SPARE-1:0]             sp_out_en_o,
    output logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_o
);

  `include "oxbow_assert.svh"

  // Elaboration-time range checks of the parameters (spec section 2)
  if (NUM_CH < NUM_CH_MIN || NUM_CH > NUM_CH_MAX) begin : g_bad_num_ch
    $error("NUM_CH %0d outside %0d..%0d", NUM_CH, NUM_CH_MIN, NUM_CH_MAX);
  end
  if (NUM_SPARE < NUM_SPARE_MIN || NUM_SPARE > NUM_SPARE_MAX) begin : g_bad_num_spare
    $error("NUM_SPARE %0d outside %0d..%0d", NUM_SPARE, NUM_SPARE_MIN, NUM_SPARE_MAX);
  end

  logic                         rst_n;
  logic         [   NUM_CH-1:0] spare_req_q;
  timing_t                      timing_active;
  logic                         ctrl_enable;
  logic                         ctrl_force;
  logic         [   NUM_CH-1:0] auto_mask;
  logic                         cmd_valid;
  cmd_t                         cmd;
  logic         [NUM_SPARE-1:0] fault_clr;
  logic                         sync_strobe;
  logic                         free_strobe;
  logic                         sync_missing;
  logic                         sync_missing_ev;
  logic                         sync_early_ev;
  seq_t                         seq;
  logic                         head_valid;
  cmd_t                         head;
  logic                         wait_valid;
  logic         [     CH_W-1:0] wait_ch;
  logic                         head_pop;
  logic                         park_valid;
  logic         [     CH_W-1:0] park_ch;
  logic                         wait_take;
  logic                         retire_valid;
  logic         [     SP_W-1:0] retire_idx;
  ch_state_e    [   NUM_CH-1:0] ch_state;
  logic         [NUM_SPARE-1:0] retire_queued;
  cmd_status_t                  cmd_status;
  logic                         cmd_err_ev;
  map_entry_t   [   NUM_CH-1:0] spare_map;
  spare_state_t [NUM_SPARE-1:0] pool_state;
  logic                         alloc_valid;
  logic         [     SP_W-1:0] alloc_idx;
  logic                         move_valid;
  logic         [     CH_W-1:0] move_ch;
  logic         [     SP_W-1:0] move_old;
  logic                         fault_ev;
  logic                         done_ev;
  logic                         no_spare_ev;
  logic                         forced_ev;
  logic         [     EV_W-1:0] events;

  // Asynchronous assert returns every switch to its reset state at once;
  // release is synchronous.
  oxbow_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  // spare_req_i comes from oxbow_monitor's flops on this clock, but the
  // monitor's own reset can clear it at any point of a cycle. One flop per bit
  // is its only reader, so every flop of the queue sees one value of a request
  // at each edge; a sample that goes metastable at the monitor's reset edge has
  // the rest of the cycle to resolve before the queue reads it.
  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      spare_req_q <= '0;
    end else begin
      spare_req_q <= spare_req_i;
    end
  end

  oxbow_spare_sync_point u_sync_point (
      .clk_i            (clk_i),
      .rst_ni           (rst_n),
      .sync_i           (sync_i),
      .handover_ofs_i   (timing_active.handover_ofs),
      .sync_timeout_i   (timing_active.sync_timeout),
      .sync_strobe_o    (sync_strobe),
      .free_strobe_o    (free_strobe),
      .sync_missing_o   (sync_missing),
      .sync_missing_ev_o(sync_missing_ev),
      .sync_early_ev_o  (sync_early_ev)
  );

  oxbow_spare_request_queue #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_request_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .spare_req_i    (spare_req_q),
      .auto_mask_i    (auto_mask),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .seq_i          (seq),
      .map_i          (spare_map),
      .pool_i         (pool_state),
      .head_pop_i     (head_pop),
      .park_valid_i   (park_valid),
      .park_ch_i      (park_ch),
      .wait_take_i    (wait_take),
      .head_valid_o   (head_valid),
      .head_o         (head),
      .wait_valid_o   (wait_valid),
      .wait_ch_o      (wait_ch),
      .ch_state_o     (ch_state),
      .retire_queued_o(retire_queued),
      .cmd_status_o   (cmd_status),
      .cmd_err_ev_o   (cmd_err_ev)
  );

  oxbow_spare_pool #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_pool (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .spare_fault_i (spare_fault_i),
      .fault_clr_i   (fault_clr),
      .seq_i         (seq),
      .retire_valid_i(retire_valid),
      .retire_idx_i  (retire_idx),
      .map_o         (spare_map),
      .pool_o        (pool_state),
      .alloc_valid_o (alloc_valid),
      .alloc_idx_o   (alloc_idx),
      .move_valid_o  (move_valid),
      .move_ch_o     (move_ch),
      .move_old_o    (move_old),
      .fault_ev_o    (fault_ev)
  );

  oxbow_spare_sequencer #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_sequencer (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .timing_i      (timing_active),
      .enable_i      (ctrl_enable),
      .force_i       (ctrl_force),
      .sync_strobe_i (sync_strobe),
      .free_strobe_i (free_strobe),
      .head_valid_i  (head_valid),
      .head_i        (head),
      .wait_valid_i  (wait_valid),
      .wait_ch_i     (wait_ch),
      .map_i         (spare_map),
      .pool_i        (pool_state),
      .alloc_valid_i (alloc_valid),
      .alloc_idx_i   (alloc_idx),
      .move_valid_i  (move_valid),
      .move_ch_i     (move_ch),
      .move_old_i    (move_old),
      .seq_o         (seq),
      .head_pop_o    (head_pop),
      .park_valid_o  (park_valid),
      .park_ch_o     (park_ch),
      .wait_take_o   (wait_take),
      .retire_valid_o(retire_valid),
      .retire_idx_o  (retire_idx),
      .done_ev_o     (done_ev),
      .no_spare_ev_o (no_spare_ev),
      .forced_ev_o   (forced_ev)
  );

  oxbow_spare_switch_drive #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_switch_drive (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .seq_i        (seq),
      .pool_i       (pool_state),
      .pri_in_iso_o (pri_in_iso_o),
      .pri_out_iso_o(pri_out_iso_o),
      .pri_pwr_dn_o (pri_pwr_dn_o),
      .sp_pwr_en_o  (sp_pwr_en_o),
      .sp_in_en_o   (sp_in_en_o),
      .sp_in_sel_o  (sp_in_sel_o),
      .sp_out_en_o  (sp_out_en_o),
      .sp_out_sel_o (sp_out_sel_o)
  );

  always_comb begin
    events                  = '0;
    events[EV_DONE]         = done_ev;
    events[EV_NO_SPARE]     = no_spare_ev;
    events[EV_SPARE_FAULT]  = fault_ev;
    events[EV_SYNC_MISSING] = sync_missing_ev;
    events[EV_SYNC_EARLY]   = sync_early_ev;
    events[EV_CMD_ERR]      = cmd_err_ev;
    events[EV_FORCED]       = forced_ev;
  end

  oxbow_spare_csr #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_csr (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .avs_address_i      (avs_address_i),
      .avs_read_i         (avs_read_i),
      .avs_write_i        (avs_write_i),
      .avs_writedata_i    (avs_writedata_i),
      .avs_byteenable_i   (avs_byteenable_i),
      .avs_readdata_o     (avs_readdata_o),
      .avs_readdatavalid_o(avs_readdatavalid_o),
      .avs_waitrequest_o  (avs_waitrequest_o),
      .seq_i              (seq),
      .sync_missing_i     (sync_missing),
      .events_i           (events),
      .cmd_status_i       (cmd_status),
      .ch_state_i         (ch_state),
      .map_i              (spare_map),
      .pool_i             (pool_state),
      .retire_queued_i    (retire_queued),
      .timing_o           (timing_active),
      .enable_o           (ctrl_enable),
      .force_o            (ctrl_force),
      .auto_mask_o        (auto_mask),
      .cmd_valid_o        (cmd_valid),
      .cmd_o              (cmd),
      .fault_clr_o        (fault_clr),
      .irq_o              (irq_o)
  );

  `OXB_ASSERT_KNOWN(a_spare_req_known, spare_req_q, clk_i, rst_n)

endmodule
