// oxs_tb_cov: cover points of the test plan, counted from the model's state
// after every edge (sampled at the falling edge) and printed at the end.
module oxs_tb_cov (
    input logic clk_i,
    input logic rst_ni
);
  import oxbow_spare_model_pkg::*;
  import oxbow_spare_tb_pkg::*;

  int step_kind[M_NUM_STEPS][4];
  int abort_in[M_NUM_STEPS];
  int rank_hit[7];
  int result_hit[6];
  int reset_in[M_NUM_STEPS];
  int forced = 0;
  int early = 0;
  int strobe_at_settle_end = 0;
  int exhausted = 0;
  int recovered = 0;
  int fault_clr_high = 0;
  int prev_state = M_IDLE;
  int prev_kind = K_NONE;
  bit waiting_seen = 0;

  // Called by the test just before it asserts rst_ni
  function automatic void note_reset();
    reset_in[model.sq.seq.state]++;
  endfunction

  always @(negedge clk_i) begin
    if (rst_ni === 1'b1 && model.internal_rst_n) begin
      step_kind[model.sq.seq.state][model.sq.seq.kind]++;
      if (model.last_dec.abort) abort_in[prev_state]++;
      if (model.last_dec.rank != 0) rank_hit[model.last_dec.rank]++;
      if (model.last_dec.forced) forced++;
      if (model.sp.early_ev) early++;
      if (model.last_dec.rank == 4) begin
        exhausted++;
        waiting_seen = 1;
      end
      if (model.last_dec.rank == 2 && waiting_seen) begin
        recovered++;
        waiting_seen = 0;
      end
      // a strobe high at the edge that ends SETTLE is not taken (7.5)
      if (model.sp.sync_strobe && model.sq.seq.state == M_SETTLE &&
          edge_now + 1 == model.sq.entered + model.sq.s)
        strobe_at_settle_end++;
      for (int s = 0; s < 4; s++)
      if (model.csr.fault_clr[s] && model.pool.fsync[s]) fault_clr_high++;
      prev_state = model.sq.seq.state;
      prev_kind  = model.sq.seq.kind;
    end
  end

  function automatic void report();
    int hit = 0, total = 0;
    string missing = "";
    string names[M_NUM_STEPS] = '{
        "IDLE",
        "WARMUP",
        "SETTLE",
        "WAIT",
        "DEAD",
        "OUT",
        "ISO_IN",
        "PWR_DN",
        "DONE"
    };
    for (int k = 1; k < 4; k++)
    for (int st = 1; st < M_NUM_STEPS; st++) begin
      total++;
      if (step_kind[st][k] > 0) hit++;
      else if (!(k == K_RESTORE && st == 0))
        missing = {missing, $sformatf(" step%0d/kind%0d", st, k)};
    end
    for (int r = 1; r <= 6; r++) begin
      total++;
      if (rank_hit[r] > 0) hit++;
      else missing = {missing, $sformatf(" rank%0d", r)};
    end
    for (int r = 1; r <= 5; r++) begin
      total++;
      if (model.n_cmd_result[r] > 0) hit++;
      else missing = {missing, $sformatf(" result%0d", r)};
    end
    for (int st = M_WARMUP; st <= M_WAIT; st++) begin
      total++;
      if (abort_in[st] > 0) hit++;
      else missing = {missing, $sformatf(" abort_in_%s", names[st])};
    end
    for (int st = 0; st < M_NUM_STEPS; st++) begin
      total++;
      if (reset_in[st] > 0) hit++;
      else missing = {missing, $sformatf(" reset_in_%s", names[st])};
    end
    total += 6;
    if (forced > 0) hit++;
    else missing = {missing, " forced"};
    if (early > 0) hit++;
    else missing = {missing, " early_sync"};
    if (strobe_at_settle_end > 0) hit++;
    else missing = {missing, " strobe_at_settle_end"};
    if (exhausted > 0) hit++;
    else missing = {missing, " pool_exhausted"};
    if (recovered > 0) hit++;
    else missing = {missing, " pool_recovered"};
    if (fault_clr_high > 0) hit++;
    else missing = {missing, " fault_clear_while_high"};
    $display("coverage: %0d of %0d test-plan points hit in this test; not hit:%s", hit, total,
             missing);
  endfunction
endmodule
