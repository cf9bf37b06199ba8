// tb_dly_drive: unit bench of oxbow_slack_dly_drive (specification section 7):
// a cycle model of the section's rules (codes only with no window open, the
// settle gate, the opening condition, closing on done, time-out or abort, the
// window timer with the held request) predicts every output in every cycle,
// under random requests, settle times, time-outs, aborts and a crossing whose
// done comes late, never, or after an abandoned window.
module tb_dly_drive #(
    parameter int NUM_MON    = 4,
    parameter int DLY_BITS   = 5,
    parameter int HIST_DEPTH = 64  // unused: the configurations' common arguments
);
  import oxbow_slack_pkg::*;

  logic                             clk_i = 1'b0;
  logic                             rst_ni = 1'b1;
  logic [NUM_MON-1:0][DLY_BITS-1:0] code_req_i = '0;
  logic [NUM_MON-1:0]               en_req_i = '0;
  logic                             open_req_i = 1'b0;
  logic                             abort_i = 1'b0;
  logic [        7:0]               settle_cyc_i = 8'd4;
  logic [       19:0]               win_timeout_i = 20'd40;
  logic                             xfer_idle_i = 1'b1;
  logic                             xfer_done_i = 1'b0;
  logic                             opened_o;
  logic                             abandon_o;
  logic                             win_open_o;
  logic                             done_o;
  logic                             timeout_o;
  logic [NUM_MON-1:0][DLY_BITS-1:0] dly_code_o;
  logic [NUM_MON-1:0]               mon_en_o;

  oxbow_slack_dly_drive #(
      .NUM_MON (NUM_MON),
      .DLY_BITS(DLY_BITS)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .code_req_i   (code_req_i),
      .en_req_i     (en_req_i),
      .open_req_i   (open_req_i),
      .abort_i      (abort_i),
      .settle_cyc_i (settle_cyc_i),
      .win_timeout_i(win_timeout_i),
      .xfer_idle_i  (xfer_idle_i),
      .xfer_done_i  (xfer_done_i),
      .opened_o     (opened_o),
      .abandon_o    (abandon_o),
      .win_open_o   (win_open_o),
      .done_o       (done_o),
      .timeout_o    (timeout_o),
      .dly_code_o   (dly_code_o),
      .mon_en_o     (mon_en_o)
  );

  // The bound checker of the top benches, here on the unit alone
  oxbow_slack_dly_drive_chk #(
      .NUM_MON (NUM_MON),
      .DLY_BITS(DLY_BITS)
  ) u_chk (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .settle_cyc_i(settle_cyc_i),
      .opened_o    (opened_o),
      .win_open_o  (win_open_o),
      .done_o      (done_o),
      .abandon_o   (abandon_o),
      .dly_code_o  (dly_code_o),
      .mon_en_o    (mon_en_o)
  );

  always #10ns clk_i = ~clk_i;

  // Reference: the registers of section 7 and the outputs they give
  logic [NUM_MON-1:0][DLY_BITS-1:0] m_code = '0;
  logic [NUM_MON-1:0] m_en = '0;
  bit m_win = 0;
  int m_since = 0;  // edges since the last change, saturating at 255
  int m_timer = 0;
  bit e_open, e_timeout, e_done, e_abandon, e_held;

  function automatic void predict();
    logic [NUM_MON-1:0][DLY_BITS-1:0] code_d;
    bit pending, settled, ready;
    int tmo;
    for (int m = 0; m < NUM_MON; m++) code_d[m] = en_req_i[m] ? code_req_i[m] : '0;
    pending = (code_d != m_code) || (en_req_i != m_en);
    settled = (m_since + 1) >= int'(settle_cyc_i);
    ready = open_req_i && !m_win && !pending && settled && !abort_i;
    e_open = ready && xfer_idle_i;
    e_held = ready && !xfer_idle_i;
    tmo = (win_timeout_i < 20'd16) ? 16 : int'(win_timeout_i);
    e_done = m_win && xfer_done_i;
    e_timeout = (m_win || e_held) && (m_timer + 1 >= tmo) && !e_done;
    e_abandon = e_timeout || abort_i;
  endfunction

  int n_errors = 0, n_cycles = 0, n_opens = 0, n_timeouts = 0, n_held_timeouts = 0;
  int n_dones = 0, n_aborts_in_window = 0, n_changes_in_window = 0;
  int n_past_bound = 0;  // time-outs with the timer already past a lowered bound
  task automatic fail(string msg);
    n_errors++;
    if (n_errors <= 20) $display("%%Error-TB %0t: %s", $realtime, msg);
  endtask

  // Compare before each edge, then advance the model with the same inputs
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      m_code  = '0;
      m_en    = '0;
      m_win   = 0;
      m_since = 0;
      m_timer = 0;
    end else begin
      logic [NUM_MON-1:0][DLY_BITS-1:0] code_d;
      bit pending, timing;
      predict();
      n_cycles++;
      if (opened_o !== e_open || timeout_o !== e_timeout || done_o !== e_done ||
          abandon_o !== e_abandon || win_open_o !== m_win || dly_code_o !== m_code ||
          mon_en_o !== m_en)
        fail($sformatf(
             "opened %b/%b timeout %b/%b done %b/%b abandon %b/%b win %b/%b codes %h/%h en %b/%b",
             opened_o,
             e_open,
             timeout_o,
             e_timeout,
             done_o,
             e_done,
             abandon_o,
             e_abandon,
             win_open_o,
             m_win,
             dly_code_o,
             m_code,
             mon_en_o,
             m_en
             ));
      n_opens += int'(e_open);
      n_timeouts += int'(e_timeout);
      n_held_timeouts += int'(e_timeout && !m_win);
      n_past_bound += int'(e_timeout && (m_timer + 1 > ((win_timeout_i < 20'd16) ? 16 :
                                                         int'(win_timeout_i))));
      n_dones += int'(e_done);
      n_aborts_in_window += int'(abort_i && m_win);
      for (int m = 0; m < NUM_MON; m++) code_d[m] = en_req_i[m] ? code_req_i[m] : '0;
      pending = (code_d != m_code) || (en_req_i != m_en);
      if (m_win && pending) n_changes_in_window++;
      timing = m_win || e_held;
      // Timer: 0 at the opening edge and after a time-out, counts while timing
      if (e_open || !timing || e_timeout) m_timer = 0;
      else m_timer++;
      if (!m_win && pending) m_since = 0;
      else if (m_since < 255) m_since++;
      if (!m_win) begin
        m_code = code_d;
        m_en   = en_req_i;
      end
      if (e_open) m_win = 1;
      else if (m_win && (xfer_done_i || e_timeout || abort_i)) m_win = 0;
    end
  end

  // Crossing: busy from the opening edge; its done returns after a random
  // delay, or never until released (a stopped core clock); an abandoned
  // window's done is not passed on (section 6.2) and only frees the crossing
  int xfer_left = 0;  // cycles to the done, -1 stuck
  bit xfer_busy = 0, xfer_stale = 0;
  int stuck_pct = 15;
  always @(posedge clk_i) begin
    if (rst_ni !== 1'b1) begin
      xfer_busy  <= 0;
      xfer_stale <= 0;
      xfer_left  <= 0;
    end else begin
      bit done_now;
      done_now = xfer_busy && (xfer_left == 0);
      if (opened_o === 1'b1) begin
        xfer_busy  <= 1;
        xfer_stale <= 0;
        xfer_left  <= ($urandom_range(99) < stuck_pct) ? -1 : $urandom_range(60, 2);
      end else if (done_now) begin
        xfer_busy <= 0;
      end else if (xfer_busy && xfer_left > 0) begin
        xfer_left <= xfer_left - 1;
      end else if (xfer_busy && xfer_left < 0 && $urandom_range(99) < 2) begin
        xfer_left <= 0;  // the core clock returns
      end
      if (abandon_o === 1'b1 && xfer_busy && !done_now) xfer_stale <= 1;
    end
  end
  always_comb begin
    xfer_idle_i = !xfer_busy || (xfer_left == 0);
    xfer_done_i = xfer_busy && (xfer_left == 0) && !xfer_stale;
  end

  // Owner requests: new codes and enables now and then, often inside windows
  int change_pct = 8, abort_pct = 1;
  bit hold_off = 0;  // no window requested
  bit tmo_writes = 0;  // WIN_TIMEOUT also written under a running timer
  always @(negedge clk_i) begin
    if ($urandom_range(99) < change_pct) begin
      for (int m = 0; m < NUM_MON; m++) begin
        if ($urandom_range(1)) code_req_i[m] = DLY_BITS'($urandom());
        if ($urandom_range(3) == 0) en_req_i[m] = $urandom_range(1);
      end
    end
    if (hold_off) open_req_i = 1'b0;
    else if ($urandom_range(99) < 3) open_req_i = !open_req_i;
    else if ($urandom_range(99) < 10) open_req_i = 1'b1;
    abort_i = ($urandom_range(999) < abort_pct * 10);
  end

  initial begin
    int seed;
    if ($value$plusargs("seed=%d", seed)) void'($urandom(seed));
    tmo_writes = $test$plusargs("tmo_writes");
    rst_ni = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_ni = 1'b1;
    // Phases: settle and time-out values, including 0 (acts as 1) and below 16
    for (int phase = 0; phase < 12; phase++) begin
      // WIN_TIMEOUT changes with no window and no held request, the timer
      // then 0; with +tmo_writes at any time, as the host may (section 13.1),
      // so a new bound can fall below the running timer
      if (!tmo_writes) begin
        hold_off = 1;
        while (win_open_o !== 1'b0 || m_timer != 0) @(negedge clk_i);
      end
      settle_cyc_i  = (phase % 4 == 0) ? 8'd0 : (phase % 4 == 1) ? 8'd1 : 8'($urandom_range(40, 2));
      win_timeout_i = (phase % 3 == 0) ? 20'd3 : 20'($urandom_range(120, 16));
      change_pct    = (phase % 2) ? 2 : 12;
      @(negedge clk_i);
      hold_off = 0;
      repeat (3000) @(negedge clk_i);
      if (phase == 6) begin
        // A reset in operation
        rst_ni = 1'b0;
        repeat (2) @(negedge clk_i);
        rst_ni = 1'b1;
      end
    end
    $display(
        "tb_dly_drive: %0d cycles, %0d opens, %0d dones, %0d time-outs (%0d of a held request, %0d past a lowered bound), %0d aborts in a window, %0d cycles with a change held by a window",
        n_cycles, n_opens, n_dones, n_timeouts, n_held_timeouts, n_past_bound, n_aborts_in_window,
        n_changes_in_window);
    if (n_opens < 100 || n_held_timeouts == 0 || n_aborts_in_window == 0 || n_changes_in_window == 0)
      fail("a case of the plan was not reached");
    if (tmo_writes && n_past_bound == 0) fail("no time-out with the timer past a lowered bound");
    if (n_errors == 0) $display("TEST PASSED: dly_drive");
    else $display("TEST FAILED: dly_drive (%0d errors)", n_errors);
    $finish;
  end

  initial begin
    #5ms;
    $display("%%Error-TB watchdog: no end after 5 ms");
    $display("TEST FAILED: dly_drive (watchdog)");
    $finish;
  end

  // Cover points of the unit test plan item (settle, gate, time-out)
  c_open_at_settle :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      opened_o && settle_cyc_i > 1 && m_since + 1 == int'(settle_cyc_i));
  c_held_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) timeout_o && !win_open_o);
  c_window_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) timeout_o && win_open_o);
  c_abort_in_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_i && win_open_o);
  c_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_o);
endmodule
