// oxbow_spare_switch_drive_chk: the electrical rules of the specification
// (section 11, rules 1, 2 and 4) at oxbow_spare_switch_drive's outputs: one
// driver per output node, undriven only in the dead time of a job on it,
// spare selects and readiness, primary power-down only after isolation.
module oxbow_spare_switch_drive_chk
  import oxbow_spare_pkg::*;
#(
    parameter int unsigned NUM_CH    = 16,
    parameter int unsigned NUM_SPARE = 2
) (
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input seq_t                                     seq_i,
    input spare_state_t [NUM_SPARE-1:0]             pool_i,
    input logic         [   NUM_CH-1:0]             pri_in_iso_o,
    input logic         [   NUM_CH-1:0]             pri_out_iso_o,
    input logic         [   NUM_CH-1:0]             pri_pwr_dn_o,
    input logic         [NUM_SPARE-1:0]             sp_pwr_en_o,
    input logic         [NUM_SPARE-1:0]             sp_in_en_o,
    input logic         [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_o,
    input logic         [NUM_SPARE-1:0]             sp_out_en_o,
    input logic         [NUM_SPARE-1:0][NUM_CH-1:0] sp_out_sel_o
);

  `include "oxbow_assert.svh"

  localparam int unsigned CTRL_W = 3 * NUM_CH + NUM_SPARE * (3 + 2 * NUM_CH);

  // Drivers of each node: its primary (bit NUM_SPARE) and the spares
  logic [NUM_CH-1:0][NUM_SPARE:0] node_drivers;
  logic [NUM_CH-1:0]              undriven;
  logic [CTRL_W-1:0]              controls;

  always_comb begin
    for (int ch = 0; ch < NUM_CH; ch++) begin
      node_drivers[ch][NUM_SPARE] = !pri_out_iso_o[ch];
      for (int sp = 0; sp < NUM_SPARE; sp++) begin
        node_drivers[ch][sp] = sp_out_en_o[sp] && sp_out_sel_o[sp][ch];
      end
      undriven[ch] = (node_drivers[ch] == '0);
    end
  end

  assign controls = {
    pri_in_iso_o,
    pri_out_iso_o,
    pri_pwr_dn_o,
    sp_pwr_en_o,
    sp_in_en_o,
    sp_in_sel_o,
    sp_out_en_o,
    sp_out_sel_o
  };

  // History: the job as held before the last edge and the one before, and
  // the controls as held before the last edge. Reset values are the ones the
  // unit holds in reset.
  seq_state_e                             state_p1_q;
  seq_state_e                             state_p2_q;
  logic       [     CH_W-1:0]             ch_p1_q;
  logic       [   NUM_CH-1:0]             pri_in_iso_p_q;
  logic       [   NUM_CH-1:0]             pri_out_iso_p_q;
  logic       [   NUM_CH-1:0]             pri_pwr_dn_p_q;
  logic       [NUM_SPARE-1:0]             sp_pwr_en_p_q;
  logic       [NUM_SPARE-1:0]             sp_in_en_p_q;
  logic       [NUM_SPARE-1:0][NUM_CH-1:0] sp_in_sel_p_q;
  logic       [NUM_SPARE-1:0]             sp_out_en_p_q;
  logic       [   CTRL_W-1:0]             controls_p_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_p1_q      <= SEQ_IDLE;
      state_p2_q      <= SEQ_IDLE;
      ch_p1_q         <= '0;
      pri_in_iso_p_q  <= '0;
      pri_out_iso_p_q <= '0;
      pri_pwr_dn_p_q  <= '0;
      sp_pwr_en_p_q   <= '0;
      sp_in_en_p_q    <= '0;
      sp_in_sel_p_q   <= '0;
      sp_out_en_p_q   <= '0;
      controls_p_q    <= '0;
    end else begin
      state_p1_q      <= seq_i.state;
      state_p2_q      <= state_p1_q;
      ch_p1_q         <= seq_i.ch;
      pri_in_iso_p_q  <= pri_in_iso_o;
      pri_out_iso_p_q <= pri_out_iso_o;
      pri_pwr_dn_p_q  <= pri_pwr_dn_o;
      sp_pwr_en_p_q   <= sp_pwr_en_o;
      sp_in_en_p_q    <= sp_in_en_o;
      sp_in_sel_p_q   <= sp_in_sel_o;
      sp_out_en_p_q   <= sp_out_en_o;
      controls_p_q    <= controls;
    end
  end

  logic [NUM_SPARE-1:0] sp_make;
  assign sp_make = sp_out_en_o & ~sp_out_en_p_q;

  // The pool is read by the unit; the rules here need only its outputs and seq
  logic unused_inputs;
  assign unused_inputs = ^{pool_i, seq_i.kind, seq_i.new_sp, seq_i.old_sp};

  // ---------------------------------------------------------------------------
  // Simulation: concurrent assertions (empty under SYNTHESIS)
  // ---------------------------------------------------------------------------
  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_node_rules
    // One driver per output node; undriven only in the dead time of a job on it
    `OXB_ASSERT_ONEHOT0(a_one_driver, node_drivers[ch], clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_undriven_in_dead, undriven[ch],
                     (state_p1_q == SEQ_DEAD) && (ch_p1_q == CH_W'(ch)), clk_i, rst_ni)
    // Primary powered down only when isolated; reconnected only when powered
    // with its input on
    `OXB_ASSERT_IMPL(a_pwr_dn_isolated, pri_pwr_dn_o[ch], pri_in_iso_o[ch] && pri_out_iso_o[ch],
                     clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_pwr_dn_after_iso, pri_pwr_dn_o[ch] && !pri_pwr_dn_p_q[ch],
                     pri_in_iso_p_q[ch] && pri_out_iso_p_q[ch], clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_reconnect_powered, !pri_out_iso_o[ch] && pri_out_iso_p_q[ch],
                     !pri_pwr_dn_p_q[ch] && !pri_in_iso_p_q[ch], clk_i, rst_ni)
  end

  for (genvar sp = 0; sp < NUM_SPARE; sp++) begin : g_spare_rules
    `OXB_ASSERT_IMPL(a_in_sel_onehot, sp_in_en_o[sp], $onehot(sp_in_sel_o[sp]), clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_in_sel_zero, !sp_in_en_o[sp], sp_in_sel_o[sp] == '0, clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_out_sel_onehot, sp_out_en_o[sp], $onehot(sp_out_sel_o[sp]), clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_out_sel_zero, !sp_out_en_o[sp], sp_out_sel_o[sp] == '0, clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_out_ready, sp_out_en_o[sp],
                     sp_pwr_en_o[sp] && sp_in_en_o[sp] && (sp_in_sel_o[sp] == sp_out_sel_o[sp]),
                     clk_i, rst_ni)
    `OXB_ASSERT_IMPL(a_in_sel_held, sp_out_en_o[sp] && sp_out_en_p_q[sp],
                     sp_in_sel_o[sp] == sp_in_sel_p_q[sp], clk_i, rst_ni)
    // A make only onto a spare already powered and seeing the same sensor
    `OXB_ASSERT_IMPL(
        a_make_settled, sp_make[sp],
        sp_pwr_en_p_q[sp] && sp_in_en_p_q[sp] && (sp_in_sel_o[sp] == sp_in_sel_p_q[sp]), clk_i,
        rst_ni)
  end

  // The DONE step already drives the new steady values
  `OXB_ASSERT_IMPL(a_no_change_after_done, state_p2_q == SEQ_DONE, controls == controls_p_q, clk_i,
                   rst_ni)

  // ---------------------------------------------------------------------------
  // Formal: the same properties as immediate assertions
  // ---------------------------------------------------------------------------
`ifdef FORMAL
  function automatic logic onehot(logic [NUM_CH-1:0] sel);
    return (sel != '0) && ((sel & (sel - 1'b1)) == '0);
  endfunction

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_node_rules_f
    always_comb begin
      if (rst_ni) begin
        a_one_driver : assert ((node_drivers[ch] & (node_drivers[ch] - 1'b1)) == '0);
        if (undriven[ch]) begin
          a_undriven_in_dead : assert ((state_p1_q == SEQ_DEAD) && (ch_p1_q == CH_W'(ch)));
        end
        if (pri_pwr_dn_o[ch]) begin
          a_pwr_dn_isolated : assert (pri_in_iso_o[ch] && pri_out_iso_o[ch]);
        end
        if (pri_pwr_dn_o[ch] && !pri_pwr_dn_p_q[ch]) begin
          a_pwr_dn_after_iso : assert (pri_in_iso_p_q[ch] && pri_out_iso_p_q[ch]);
        end
        if (!pri_out_iso_o[ch] && pri_out_iso_p_q[ch]) begin
          a_reconnect_powered : assert (!pri_pwr_dn_p_q[ch] && !pri_in_iso_p_q[ch]);
        end
      end
    end
  end

  for (genvar sp = 0; sp < NUM_SPARE; sp++) begin : g_spare_rules_f
    always_comb begin
      if (rst_ni) begin
        if (sp_in_en_o[sp]) begin
          a_in_sel_onehot : assert (onehot(sp_in_sel_o[sp]));
        end else begin
          a_in_sel_zero : assert (sp_in_sel_o[sp] == '0);
        end
        if (sp_out_en_o[sp]) begin
          a_out_sel_onehot : assert (onehot(sp_out_sel_o[sp]));
          a_out_ready :
          assert (sp_pwr_en_o[sp] && sp_in_en_o[sp] && (sp_in_sel_o[sp] == sp_out_sel_o[sp]));
        end else begin
          a_out_sel_zero : assert (sp_out_sel_o[sp] == '0);
        end
        if (sp_out_en_o[sp] && sp_out_en_p_q[sp]) begin
          a_in_sel_held : assert (sp_in_sel_o[sp] == sp_in_sel_p_q[sp]);
        end
        if (sp_make[sp]) begin
          a_make_settled :
          assert (sp_pwr_en_p_q[sp] && sp_in_en_p_q[sp] && (sp_in_sel_o[sp] == sp_in_sel_p_q[sp]));
        end
      end
    end
  end

  always_comb begin
    if (rst_ni && (state_p2_q == SEQ_DONE)) begin
      a_no_change_after_done : assert (controls == controls_p_q);
    end
  end
`endif

endmodule
