// oxbow_spare_switch_drive: the only driver of the analog controls; registers
// them from the map and the sequencer step, so every control is a flop.
module oxbow_spare_switch_drive
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  seq_t                                     seq_i,
    input  spare_state_t [NUM_SPARE-1:0]             pool_i,
    output logic         [   NUM_CH-1:0]             pri_in_iso_o,
    output logic         [   NUM_CH-1:0]             pri_out_iso_o,
    output logic         [   NUM_CH-1:0]             pri_pwr_dn_o,
    output logic         [NUM_SPARE-1:0]             sp_pwr_en_o,
    output logic         [NUM_SPARE-1:0]             sp_in_en_o,
    output logic         [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_o,
    output logic         [NUM_SPARE-1:0]             sp_out_en_o,
    output logic         [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_o
);

  `include "oxbow_assert.svh"

  // ---------------------------------------------------------------------------
  // Per-step values of the job's new source N and old source O
  // (1 = powered, connected); they hold from one edge after the step
  // ---------------------------------------------------------------------------
  logic busy;
  logic new_pwr;
  logic new_in;
  logic new_out;
  logic old_out;
  logic old_in;
  logic old_pwr;
  logic new_is_spare;
  logic old_is_spare;

  assign busy = (seq_i.state != SEQ_IDLE);
  assign new_pwr = busy;
  assign new_in = busy && (seq_i.state != SEQ_WARMUP);
  assign new_out = (seq_i.state == SEQ_OUT) || (seq_i.state == SEQ_ISO_IN) ||
      (seq_i.state == SEQ_PWR_DN) || (seq_i.state == SEQ_DONE);
  // The break is the first step that releases O's output
  assign old_out = (seq_i.state == SEQ_WARMUP) || (seq_i.state == SEQ_SETTLE) ||
      (seq_i.state == SEQ_WAIT);
  assign old_in = old_out || (seq_i.state == SEQ_DEAD) || (seq_i.state == SEQ_OUT);
  assign old_pwr = old_in || (seq_i.state == SEQ_ISO_IN);

  assign new_is_spare = busy && ((seq_i.kind == JOB_REPLACE) || (seq_i.kind == JOB_MOVE));
  assign old_is_spare = busy && ((seq_i.kind == JOB_RESTORE) || (seq_i.kind == JOB_MOVE));

  // ---------------------------------------------------------------------------
  // Next control values: steady values from the map, the job's sources
  // overridden with their step values
  // ---------------------------------------------------------------------------
  logic [   NUM_CH-1:0]             pri_in_iso_d;
  logic [   NUM_CH-1:0]             pri_out_iso_d;
  logic [   NUM_CH-1:0]             pri_pwr_dn_d;
  logic [NUM_SPARE-1:0]             sp_pwr_en_d;
  logic [NUM_SPARE-1:0]             sp_in_en_d;
  logic [NUM_SPARE-1:0]             sp_out_en_d;
  logic [NUM_SPARE-1:0][  CH_W-1:0] sp_ch;
  logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_d;
  logic [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_d;
  logic [   NUM_CH-1:0]             served;

  always_comb begin
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      sp_pwr_en_d[sp] = pool_i[sp].serving;
      sp_in_en_d[sp]  = pool_i[sp].serving;
      sp_out_en_d[sp] = pool_i[sp].serving;
      sp_ch[sp]       = pool_i[sp].ch;
      if (new_is_spare && (seq_i.new_sp == SP_W'(sp))) begin
        sp_pwr_en_d[sp] = new_pwr;
        sp_in_en_d[sp]  = new_in;
        sp_out_en_d[sp] = new_out;
        sp_ch[sp]       = seq_i.ch;
      end else if (old_is_spare && (seq_i.old_sp == SP_W'(sp))) begin
        sp_pwr_en_d[sp] = old_pwr;
        sp_in_en_d[sp]  = old_in;
        sp_out_en_d[sp] = old_out;
        sp_ch[sp]       = seq_i.ch;
      end
    end
  end

  // Selects are one-hot of the spare's channel while enabled, zero otherwise
  always_comb begin
    for (int sp = 0; sp < NUM_SPARE; sp++) begin
      for (int ch = 0; ch < NUM_CH; ch++) begin
        sp_in_sel_d[sp][ch]  = sp_in_en_d[sp] && (sp_ch[sp] == CH_W'(ch));
        sp_out_sel_d[sp][ch] = sp_out_en_d[sp] && (sp_ch[sp] == CH_W'(ch));
      end
    end
  end

  // A MOVE keeps its primary isolated and powered down: the channel stays
  // served throughout, so the primary keeps its steady values
  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      served[ch] = 1'b0;
      for (int sp = 0; sp < NUM_SPARE; sp++) begin
        if (pool_i[sp].serving && (pool_i[sp].ch == CH_W'(ch))) begin
          served[ch] = 1'b1;
        end
      end
      pri_in_iso_d[ch]  = served[ch];
      pri_out_iso_d[ch] = served[ch];
      pri_pwr_dn_d[ch]  = served[ch];
      if (busy && (seq_i.ch == CH_W'(ch)) && (seq_i.kind == JOB_REPLACE)) begin
        pri_out_iso_d[ch] = !old_out;
        pri_in_iso_d[ch]  = !old_in;
        pri_pwr_dn_d[ch]  = !old_pwr;
      end else if (busy && (seq_i.ch == CH_W'(ch)) && (seq_i.kind == JOB_RESTORE)) begin
        pri_out_iso_d[ch] = !new_out;
        pri_in_iso_d[ch]  = !new_in;
        pri_pwr_dn_d[ch]  = !new_pwr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Control flops: reset is every primary connected and powered, every spare
  // off and disconnected
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pri_in_iso_o  <= '0;
      pri_out_iso_o <= '0;
      pri_pwr_dn_o  <= '0;
      sp_pwr_en_o   <= '0;
      sp_in_en_o    <= '0;
      sp_in_sel_o   <= '0;
      sp_out_en_o   <= '0;
      sp_out_sel_o  <= '0;
    end else begin
      pri_in_iso_o  <= pri_in_iso_d;
      pri_out_iso_o <= pri_out_iso_d;
      pri_pwr_dn_o  <= pri_pwr_dn_d;
      sp_pwr_en_o   <= sp_pwr_en_d;
      sp_in_en_o    <= sp_in_en_d;
      sp_in_sel_o   <= sp_in_sel_d;
      sp_out_en_o   <= sp_out_en_d;
      sp_out_sel_o  <= sp_out_sel_d;
    end
  end

  // Health and job membership are decided upstream; only serving and the
  // channel set steady values
  logic unused_pool;
  assign unused_pool = ^{pool_i};

  `OXB_ASSERT_KNOWN(a_controls_known, {pri_in_iso_o, pri_out_iso_o, pri_pwr_dn_o, sp_pwr_en_o,
                                       sp_in_en_o, sp_in_sel_o, sp_out_en_o, sp_out_sel_o}, clk_i,
                    rst_ni)

endmodule
