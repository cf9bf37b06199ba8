// tb_sync_point: unit bench of oxbow_spare_sync_point against the model's
// sync-point class: random syncs (accepted, early, missing), H and T changes
// and resets; every output compared at every edge, and every strobe edge
// checked against R + H - 2 from the bench's own sync log.
module tb_sync_point;
  import oxbow_spare_pkg::*;
  import oxbow_spare_model_pkg::*;

  localparam time CLK_HALF = 10ns;

  logic clk_i, rst_ni, sync_i;
  logic [TIME_W-1:0] handover_ofs_i, sync_timeout_i;
  logic sync_strobe_o, free_strobe_o, sync_missing_o, sync_missing_ev_o, sync_early_ev_o;

  oxbow_spare_sync_point u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .sync_i           (sync_i),
      .handover_ofs_i   (handover_ofs_i),
      .sync_timeout_i   (sync_timeout_i),
      .sync_strobe_o    (sync_strobe_o),
      .free_strobe_o    (free_strobe_o),
      .sync_missing_o   (sync_missing_o),
      .sync_missing_ev_o(sync_missing_ev_o),
      .sync_early_ev_o  (sync_early_ev_o)
  );

  m_sync_point model;
  longint edge_n = 0;
  int n_errors = 0;
  bit armed = 0;
  int n_strobes = 0, n_free = 0, n_early = 0, n_missing = 0;
  longint last_sample = -1;
  longint accepted_sample = -1;

  initial begin
    clk_i = 0;
    forever #(CLK_HALF) clk_i = ~clk_i;
  end

  function automatic void error(string msg);
    n_errors++;
    if (n_errors < 30) $display("%%Error-TB edge %0d: %s", edge_n, msg);
  endfunction

  longint trace_at = -1;
  initial void'($value$plusargs("trace=%d", trace_at));

  always @(posedge clk_i) begin
    edge_n++;
    if (trace_at >= 0 && edge_n + 40 >= trace_at && edge_n <= trace_at + 3)
      $display(
          "trace edge %0d: rst %b sync %b H %0d T %0d | dut ss %b fs %b miss %b mev %b eev %b | model ref %0d R %0d H %0d T %0d miss %b",
          edge_n - 1,
          rst_ni,
          sync_i,
          handover_ofs_i,
          sync_timeout_i,
          sync_strobe_o,
          free_strobe_o,
          sync_missing_o,
          sync_missing_ev_o,
          sync_early_ev_o,
          model.ref_kind,
          model.ref_r,
          model.ref_h,
          model.ref_t,
          model.missing
      );
    // asynchronous reset: the outputs are at reset before the edge
    if (rst_ni !== 1'b1) model.reset();
    if (armed) begin
      if (sync_strobe_o !== model.sync_strobe)
        error($sformatf("sync_strobe %b, model %b", sync_strobe_o, model.sync_strobe));
      if (free_strobe_o !== model.free_strobe)
        error($sformatf("free_strobe %b, model %b", free_strobe_o, model.free_strobe));
      if (sync_missing_o !== model.missing)
        error($sformatf("sync_missing %b, model %b", sync_missing_o, model.missing));
      if (sync_missing_ev_o !== model.missing_ev)
        error($sformatf("sync_missing_ev %b, model %b", sync_missing_ev_o, model.missing_ev));
      if (sync_early_ev_o !== model.early_ev)
        error($sformatf("sync_early_ev %b, model %b", sync_early_ev_o, model.early_ev));
      // independent: a real strobe lies exactly H - 2 after an accepted sync's sample edge
      if (sync_strobe_o === 1'b1) begin
        n_strobes++;
        if (edge_n - 1 != model.strobe_r + model.strobe_h - 2 || model.strobe_r != model.last_accept_r)
          error("sync strobe not at R + H - 2 of the last accepted sync");
      end
      if (free_strobe_o === 1'b1) n_free++;
      if (sync_early_ev_o === 1'b1) n_early++;
      if (sync_missing_ev_o === 1'b1) n_missing++;
    end
    if (rst_ni !== 1'b1) begin
      model.reset();
      armed = 1;
    end else model.step(edge_n, sync_i === 1'b1, int'(handover_ofs_i), int'(sync_timeout_i));
  end

  task automatic pulse(int width);
    @(negedge clk_i);
    sync_i = 1;
    last_sample = edge_n + 1;
    repeat (width) @(negedge clk_i);
    sync_i = 0;
  endtask

  initial begin
    int seed, h, t;
    model = new();
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_ni = 1;
    sync_i = 0;
    handover_ofs_i = 20'd128;
    sync_timeout_i = 20'd3000;
    #1 rst_ni = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1;
    // directed: phaseless timeout, regular syncs, an early one, the sync at R + T wins
    repeat (3000 + 20) @(negedge clk_i);
    if (n_missing != 1) error("no sync-missing event after the phaseless reference's timeout");
    pulse(2);
    repeat (400) @(negedge clk_i);
    pulse(3);
    accepted_sample = last_sample;
    repeat (50) @(negedge clk_i);
    pulse(2);  // early: before R + H
    repeat (400) @(negedge clk_i);
    if (n_early != 1) error("early sync not flagged");
    n_missing = 0;
    // a sync sampled exactly at R + T: wins over the free-running reference
    wait (edge_n == accepted_sample + 3000 - 1);
    @(negedge clk_i);
    sync_i = 1;
    last_sample = edge_n + 1;
    repeat (2) @(negedge clk_i);
    sync_i = 0;
    repeat (500) @(negedge clk_i);
    if (n_missing != 0)
      error("the sync sampled at R + T did not win over the free-running reference");
    // acceptance edge: a sync at R + H - 1 is early, one at R + H is accepted
    pulse(2);
    accepted_sample = last_sample;
    n_early = 0;
    wait (edge_n == accepted_sample + 128 - 2);
    @(negedge clk_i);
    sync_i = 1;
    repeat (2) @(negedge clk_i);
    sync_i = 0;
    repeat (300) @(negedge clk_i);
    if (n_early != 1) error("a sync sampled at R + H - 1 was not flagged early");
    pulse(2);
    accepted_sample = last_sample;
    wait (edge_n == accepted_sample + 128 - 1);
    @(negedge clk_i);
    sync_i = 1;
    last_sample = edge_n + 1;
    repeat (2) @(negedge clk_i);
    sync_i = 0;
    repeat (10) @(negedge clk_i);
    if (n_early != 1 || model.last_accept_r != last_sample)
      error("a sync sampled at R + H was not accepted");
    repeat (300) @(negedge clk_i);
    // random phase
    for (int k = 0; k < 3000; k++) begin
      int what;
      what = $urandom % 100;
      if (what < 60) begin
        pulse(2 + $urandom % 4);
        repeat ($urandom % 400) @(negedge clk_i);
      end else if (what < 70) begin
        h = 8 + $urandom % 150;
        t = h + 20 + $urandom % 600;
        @(negedge clk_i);
        handover_ofs_i = 20'(h);
        sync_timeout_i = 20'(t);
      end else if (what < 72) begin
        @(negedge clk_i);
        rst_ni = 0;
        repeat (1 + $urandom % 3) @(negedge clk_i);
        rst_ni = 1;
      end else if (what < 80) begin
        repeat (800 + $urandom % 2000) @(negedge clk_i);
      end else begin
        repeat ($urandom % 50) @(negedge clk_i);
      end
    end
    repeat (10) @(negedge clk_i);
    $display(
        "tb_sync_point: %0d edges, %0d sync strobes, %0d free strobes, %0d early, %0d missing events",
        edge_n, n_strobes, n_free, n_early, n_missing);
    if (n_strobes < 100 || n_free < 10 || n_early < 10)
      error("too few strobes or events to be a test");
    if (n_errors == 0) $display("TEST PASSED: sync_point");
    else $display("TEST FAILED: sync_point (%0d errors)", n_errors);
    $finish;
  end
endmodule
