// tb_request_queue: unit bench of oxbow_spare_request_queue against the
// model's queue class: directed ordering and tie-break, then random
// requests, commands, job states, map and pool, pops, parks and wait takes
// (legal ones only); every output compared at every edge.
module tb_request_queue #(
    parameter int NUM_CH = 16,
    parameter int NUM_SPARE = 2
);
  import oxbow_spare_pkg::*;
  import oxbow_spare_model_pkg::*;

  localparam time CLK_HALF = 10ns;

  logic clk_i, rst_ni;
  logic [NUM_CH-1:0] spare_req_i, auto_mask_i;
  logic cmd_valid_i;
  cmd_t cmd_i;
  seq_t seq_i;
  map_entry_t [NUM_CH-1:0] map_i;
  spare_state_t [NUM_SPARE-1:0] pool_i;
  logic head_pop_i, park_valid_i, wait_take_i;
  logic [CH_W-1:0] park_ch_i;
  logic head_valid_o, wait_valid_o, cmd_err_ev_o;
  cmd_t head_o;
  logic [CH_W-1:0] wait_ch_o;
  ch_state_e [NUM_CH-1:0] ch_state_o;
  logic [NUM_SPARE-1:0] retire_queued_o;
  cmd_status_t cmd_status_o;

  oxbow_spare_request_queue #(
      .NUM_CH   (NUM_CH),
      .NUM_SPARE(NUM_SPARE)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .spare_req_i    (spare_req_i),
      .auto_mask_i    (auto_mask_i),
      .cmd_valid_i    (cmd_valid_i),
      .cmd_i          (cmd_i),
      .seq_i          (seq_i),
      .map_i          (map_i),
      .pool_i         (pool_i),
      .head_pop_i     (head_pop_i),
      .park_valid_i   (park_valid_i),
      .park_ch_i      (park_ch_i),
      .wait_take_i    (wait_take_i),
      .head_valid_o   (head_valid_o),
      .head_o         (head_o),
      .wait_valid_o   (wait_valid_o),
      .wait_ch_o      (wait_ch_o),
      .ch_state_o     (ch_state_o),
      .retire_queued_o(retire_queued_o),
      .cmd_status_o   (cmd_status_o),
      .cmd_err_ev_o   (cmd_err_ev_o)
  );

  m_queue model;
  longint edge_n = 0;
  int n_errors = 0;
  bit armed = 0;
  m_seq_t mseq;
  bit map_served[16], map_unhealthy[16], retired[4];
  int pops_seen[$];
  int n_pops = 0, n_parks = 0, n_takes = 0, n_cmds = 0;
  int results[6];

  initial begin
    clk_i = 0;
    forever #(CLK_HALF) clk_i = ~clk_i;
  end

  function automatic void error(string msg);
    n_errors++;
    if (n_errors < 30) $display("%%Error-TB edge %0d: %s", edge_n, msg);
  endfunction

  // The bench's inputs as the model sees them
  function automatic void model_inputs();
    mseq = '{
        state: int'(seq_i.state),
        kind: int'(seq_i.kind),
        ch: int'(seq_i.ch),
        new_sp: int'(seq_i.new_sp),
        old_sp: int'(seq_i.old_sp)
    };
    for (int c = 0; c < 16; c++) begin
      map_served[c] = c < NUM_CH ? map_i[c].served : 1'b0;
      map_unhealthy[c] = c < NUM_CH ? map_i[c].unhealthy : 1'b0;
    end
    for (int s = 0; s < 4; s++) retired[s] = s < NUM_SPARE ? pool_i[s].retired : 1'b0;
  endfunction

  always @(posedge clk_i) begin
    edge_n++;
    // asynchronous reset: the outputs are at reset before the edge
    if (rst_ni !== 1'b1) model.reset();
    model_inputs();
    model.eval(mseq, map_served, map_unhealthy);
    if (armed && rst_ni === 1'b1) begin
      if (head_valid_o !== model.head_valid)
        error($sformatf("head_valid %b, model %b", head_valid_o, model.head_valid));
      else if (model.head_valid && (int'(head_o.op) != model.head_op || int'(head_o.idx) != model.head_idx))
        error($sformatf(
              "head %0d/%0d, model %0d/%0d", head_o.op, head_o.idx, model.head_op, model.head_idx));
      if (wait_valid_o !== model.wait_valid)
        error($sformatf("wait_valid %b, model %b", wait_valid_o, model.wait_valid));
      else if (model.wait_valid && int'(wait_ch_o) != model.wait_ch)
        error($sformatf("wait_ch %0d, model %0d", wait_ch_o, model.wait_ch));
      for (int c = 0; c < NUM_CH; c++)
      if (int'(ch_state_o[c]) != model.ch_state[c])
        error($sformatf("ch_state[%0d] %0d, model %0d", c, ch_state_o[c], model.ch_state[c]));
      for (int s = 0; s < NUM_SPARE; s++)
      if (retire_queued_o[s] !== model.retire_q[s])
        error($sformatf("retire_queued[%0d] %b, model %b", s, retire_queued_o[s], model.retire_q[s]
              ));
      if (int'(cmd_status_o.result) != model.st_result || int'(cmd_status_o.op) != model.st_op ||
          int'(cmd_status_o.idx) != model.st_idx)
        error($sformatf(
              "cmd_status %0d/%0d/%0d, model %0d/%0d/%0d",
              cmd_status_o.result,
              cmd_status_o.op,
              cmd_status_o.idx,
              model.st_result,
              model.st_op,
              model.st_idx
              ));
      if (cmd_err_ev_o !== model.cmd_err_ev)
        error($sformatf("cmd_err_ev %b, model %b", cmd_err_ev_o, model.cmd_err_ev));
    end
    if (rst_ni !== 1'b1) begin
      model.reset();
      armed = 1;
    end else begin
      if (head_pop_i) begin
        pops_seen.push_back(model.head_idx);
        n_pops++;
      end
      if (cmd_valid_i)
        results[model.check_cmd(int'(cmd_i.op), int'(cmd_i.idx), mseq, map_served, retired)]++;
      model.step(16'(spare_req_i), 16'(auto_mask_i), cmd_valid_i, int'(cmd_i.op), int'(cmd_i.idx),
                 mseq, map_served, retired, head_pop_i, park_valid_i, int'(park_ch_i), wait_take_i);
    end
  end

  // Random pool state and the map derived from it
  task automatic random_pool();
    bit used[16];
    for (int c = 0; c < 16; c++) used[c] = 0;
    for (int s = 0; s < NUM_SPARE; s++) begin
      int c = $urandom % NUM_CH;
      pool_i[s] = '0;
      pool_i[s].faulty = ($urandom % 4) == 0;
      pool_i[s].retired = ($urandom % 6) == 0;
      if (($urandom % 2) && !used[c]) begin
        pool_i[s].serving = 1;
        pool_i[s].ch = CH_W'(c);
        used[c] = 1;
      end
    end
    map_i = '0;
    for (int s = 0; s < NUM_SPARE; s++) begin
      if (pool_i[s].serving) begin
        map_i[pool_i[s].ch].served = 1;
        map_i[pool_i[s].ch].unhealthy = pool_i[s].faulty | pool_i[s].retired;
        map_i[pool_i[s].ch].spare = SP_W'(s);
      end
    end
  endtask

  // Inputs for the coming edge, legal as the sequencer would give them
  task automatic drive_random(int pop_pct, int cmd_pct);
    @(negedge clk_i);
    // job and pool first: the park decisions below refer to them
    if (($urandom % 30) == 0) random_pool();
    if (($urandom % 15) == 0) begin
      seq_i.state = seq_state_e'($urandom % 9);
      seq_i.kind = seq_i.state == SEQ_IDLE ? JOB_NONE : job_kind_e'(1 + $urandom % 3);
      seq_i.ch = CH_W'($urandom % NUM_CH);
      seq_i.new_sp = SP_W'($urandom % NUM_SPARE);
      seq_i.old_sp = SP_W'($urandom % NUM_SPARE);
    end
    model_inputs();
    model.eval(mseq, map_served, map_unhealthy);
    cmd_valid_i = ($urandom % 100) < cmd_pct;
    cmd_i.op = cmd_op_e'(1 + $urandom % 3);
    cmd_i.idx = IDX_W'($urandom % 16);
    head_pop_i = model.head_valid && ($urandom % 100) < pop_pct;
    park_valid_i = 0;
    park_ch_i = '0;
    // park: the popped head REPLACE (no spare), or the job's channel (abort)
    if (head_pop_i && model.head_op == OP_REPLACE && ($urandom % 2)) begin
      park_valid_i = 1;
      park_ch_i = CH_W'(model.head_idx);
    end else if (!head_pop_i && seq_i.kind == JOB_REPLACE && seq_i.state inside {SEQ_WARMUP, SEQ_SETTLE, SEQ_WAIT}
                 && !model.wait_b[seq_i.ch] && !model.repl_q[seq_i.ch] && !model.rest_q[seq_i.ch]
                 && ($urandom % 20) == 0) begin
      park_valid_i = 1;
      park_ch_i = seq_i.ch;
    end
    if (park_valid_i) n_parks++;
    // wait_take is rank 2 of the dispatch: never with a pop or a park
    wait_take_i = model.wait_valid && !head_pop_i && !park_valid_i && ($urandom % 100) < 15;
    if (wait_take_i) n_takes++;
    if (cmd_valid_i) n_cmds++;
    if (($urandom % 10) == 0) spare_req_i[$urandom%NUM_CH] ^= 1'b1;
    if (($urandom % 100) == 0) auto_mask_i = NUM_CH'($urandom);
  endtask

  task automatic idle_inputs();
    @(negedge clk_i);
    cmd_valid_i  = 0;
    head_pop_i   = 0;
    park_valid_i = 0;
    wait_take_i  = 0;
  endtask

  initial begin
    int seed;
    model = new(NUM_CH, NUM_SPARE);
    foreach (results[k]) results[k] = 0;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    rst_ni = 1;
    spare_req_i = '0;
    auto_mask_i = '0;
    cmd_valid_i = 0;
    cmd_i = '0;
    seq_i = SEQ_RST;
    map_i = '0;
    pool_i = '0;
    head_pop_i = 0;
    park_valid_i = 0;
    park_ch_i = '0;
    wait_take_i = 0;
    #1 rst_ni = 0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1;
    // directed: every channel requests at once, a command at the same edge
    // goes first, then channels in index order, one per edge
    @(negedge clk_i);
    auto_mask_i = '1;
    spare_req_i = '1;
    cmd_valid_i = 1;
    cmd_i.op = CMD_RETIRE;
    cmd_i.idx = IDX_W'(NUM_SPARE - 1);
    idle_inputs();
    repeat (NUM_CH + 4) @(negedge clk_i);
    for (int k = 0; k <= NUM_CH; k++) begin
      @(negedge clk_i);
      head_pop_i = 1;
    end
    idle_inputs();
    if (pops_seen.size() != NUM_CH + 1)
      error($sformatf("%0d entries popped, expected %0d", pops_seen.size(), NUM_CH + 1));
    else begin
      if (pops_seen[0] != NUM_SPARE - 1) error("the command was not enqueued first");
      for (int c = 0; c < NUM_CH; c++)
      if (pops_seen[c+1] != c) error($sformatf("entry %0d is channel %0d", c + 1, pops_seen[c+1]));
    end
    // requests still high: popped channels are NORMAL again and queued anew
    spare_req_i = '0;
    repeat (NUM_CH + 4) @(negedge clk_i);
    model_inputs();
    model.eval(mseq, map_served, map_unhealthy);
    while (model.head_valid) begin
      head_pop_i = 1;
      @(negedge clk_i);
      head_pop_i = 0;
      model_inputs();
      model.eval(mseq, map_served, map_unhealthy);
    end
    idle_inputs();
    // random
    for (int k = 0; k < 60000; k++) begin
      drive_random(k % 2000 < 1000 ? 10 : 40, 15);
      if (($urandom % 5000) == 0) begin
        @(negedge clk_i);
        rst_ni = 0;
        head_pop_i = 0;
        cmd_valid_i = 0;
        park_valid_i = 0;
        wait_take_i = 0;
        @(negedge clk_i);
        rst_ni = 1;
      end
    end
    idle_inputs();
    repeat (5) @(negedge clk_i);
    $display(
        "tb_request_queue: %0d edges, %0d pops, %0d parks, %0d wait takes, %0d commands (accepted %0d index %0d busy %0d queued %0d state %0d), deepest %0d entries",
        edge_n, n_pops, n_parks, n_takes, n_cmds, results[1], results[2], results[3], results[4],
        results[5], model.max_entries);
    for (int r = 1; r <= 5; r++)
    if (results[r] == 0) error($sformatf("command result %0d never produced", r));
    if (n_errors == 0) $display("TEST PASSED: request_queue");
    else $display("TEST FAILED: request_queue (%0d errors)", n_errors);
    $finish;
  end
endmodule
