// tb_rst_join: unit bench of the clk_i crossing ends' reset (oxbow_rst_join)
// against the rule of doc/oxbow_ijtag.rst section 4: rst_ni asserts the
// output at once; a sync_rst_ni (trst) fall sets a pending flag at once, held
// until the output is in reset; the first clk_i edge that samples the flag
// captures it, the output clears at the second; the flag falls at the first
// edge with the output in reset and the pulse input high; the output
// releases two edges after that, with rst_ni high. Stimulus: pulses of 0.1 ns
// to three periods at random phases, back to back, with clk_i stopped, and
// rst_ni pulses; no input changes in a clk_i edge's time step. +same_step:
// trst_ni changes in the very time step of an edge too (both process orders,
// the TCK = 2 T_c case), to show what the simulator does there (not listed).
module tb_rst_join;

  int n_err = 0;
  int seed = 1;
  task automatic err(string msg);
    n_err++;
    if (n_err < 30) $display("ERROR: %0t: %s", $realtime, msg);
  endtask

  localparam int HALF = 10000;  // ps: clk_i at 50 MHz, rising edges at 10 + 20k ns
  logic clk = 0;
  bit   clk_run = 1;
  logic rst_n = 1;
  logic trst_n = 1;
  logic rst_o;
  initial
    forever begin
      #(HALF * 1ps);
      if (clk_run) clk = ~clk;
    end

  oxbow_rst_join u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .sync_rst_ni(trst_n),
      .rst_no     (rst_o)
  );

  // ------------------------------------------------ the rule, as a model ----
  // State {pend, cap, run}: the pending flag, the captured flag (0 = taken at
  // the first edge) and the output. Input changes are replayed in order at
  // each edge + 1 ps; one in the edge's own time step (+same_step only) may
  // have come before or after the edge, so the model keeps every state
  // reachable either way and prunes by the output it sees.
  typedef struct packed {
    bit pend;
    bit cap;
    bit run;
  } jst_t;
  typedef struct {
    realtime t;
    bit trst;
    bit rst;
  } ev_t;
  ev_t  evs  [$];
  jst_t cands[$];
  int clears = 0, releases = 0, edges = 0, forks = 0;
  bit same_step = 0;
  bit armed = 0;  // from the first power-on reset on
  realtime t_edge = -1;
  bit trst_q = 1, rst_q = 1;  // the inputs as the last replay left them

  function automatic jst_t apply_in(jst_t st, bit trst_v, bit rst_v);
    if (!trst_v) st.pend = 1;
    if (!rst_v) begin
      st.cap = 0;
      st.run = 0;
    end
    return st;
  endfunction
  function automatic jst_t edge_step(jst_t st, bit trst_v, bit rst_v);
    jst_t n;
    n.pend = st.pend && !(trst_v && !st.run);
    n.cap  = rst_v && !st.pend;
    n.run  = rst_v && st.cap;
    return n;
  endfunction

  always @(trst_n or rst_n) if (armed) evs.push_back('{$realtime, trst_n, rst_n});
  always @(posedge clk) t_edge = $realtime;
  always @(posedge clk) begin
    realtime te;
    jst_t next[$];
    bit any_run, any_stop;
    te = $realtime;
    #(1ps);
    if (armed) begin
      edges++;
      next.delete();
      foreach (cands[c]) begin
        jst_t st;
        bit tv, rv, split;
        ev_t at_edge;
        st = cands[c];
        tv = trst_q;
        rv = rst_q;
        split = 0;
        foreach (evs[e]) begin
          if (evs[e].t < te) begin
            st = apply_in(st, evs[e].trst, evs[e].rst);
            tv = evs[e].trst;
            rv = evs[e].rst;
          end else if (evs[e].t == te) begin
            split   = 1;
            at_edge = evs[e];
          end
        end
        if (!split) next.push_back(edge_step(st, tv, rv));
        else begin
          // the change before the edge, or the edge before the change
          next.push_back(edge_step(
                         apply_in(st, at_edge.trst, at_edge.rst), at_edge.trst, at_edge.rst));
          next.push_back(apply_in(edge_step(st, tv, rv), at_edge.trst, at_edge.rst));
          forks++;
        end
      end
      foreach (evs[e]) begin
        trst_q = evs[e].trst;
        rst_q  = evs[e].rst;
      end
      evs.delete();
      // keep the states that show the output seen
      cands.delete();
      any_run  = 0;
      any_stop = 0;
      foreach (next[c]) begin
        if (next[c].run) any_run = 1;
        else any_stop = 1;
        if (next[c].run === rst_o) begin
          bit dup;
          dup = 0;
          foreach (cands[k]) if (cands[k] == next[c]) dup = 1;
          if (!dup) cands.push_back(next[c]);
        end
      end
      if (cands.size() == 0) begin
        err($sformatf("rst_no %b after the edge at %0t, the rule's %b", rst_o, te, !rst_o));
        // carry on from the rule's states
        foreach (next[c]) cands.push_back(next[c]);
      end
      // statistics on the (then unique) rule output
      if (any_run && !any_stop && !run_q) releases++;
      if (!any_run && any_stop && run_q) clears++;
      run_q = rst_o;
    end
  end
  bit run_q = 0;
  // the output changes only at an edge, or at once with rst_ni
  always @(rst_o) begin
    if (armed && $realtime != t_edge && !(rst_o === 1'b0 && !rst_n))
      err($sformatf("rst_no changed to %b at %0t, between edges", rst_o, $realtime));
  end
  always @(rst_n) begin
    #(1ps);
    if (!rst_n && rst_o !== 1'b0) err("rst_no not low at once with rst_ni");
  end

  // ------------------------------------------------------------ stimulus ----
  // now + d_ps, moved 1 ps off any clk_i edge's (and half period's) time step
  task automatic wait_off(int d_ps);
    realtime t;
    t = $realtime + d_ps * 1ps;
    if (longint'(t / 1ps) % HALF == 0) d_ps++;
    #(d_ps * 1ps);
  endtask
  task automatic trst_pulse(int w_ps);
    trst_n = 0;
    wait_off(w_ps);
    trst_n = 1;
  endtask
  task automatic to_phase(int p_ps);
    @(posedge clk);
    wait_off(p_ps < 1 ? 1 : p_ps);
  endtask

  int n_pulses = 0, n_stopped = 0, n_b2b = 0, n_rst = 0;
  task automatic run_nominal(int n);
    for (int i = 0; i < n; i++) begin
      int kind;
      kind = $urandom_range(9);
      to_phase($urandom_range(2 * HALF - 2));
      if (kind <= 4) begin
        // one pulse, 0.1 ns to three periods (mostly under one)
        trst_pulse(kind <= 2 ? 100 + $urandom_range(2 * HALF) : 100 + $urandom_range(6 * HALF));
        n_pulses++;
      end else if (kind <= 6) begin
        // back to back: two to four pulses, gaps of 0.1 ns to four periods
        int k;
        k = 2 + $urandom_range(2);
        for (int j = 0; j < k; j++) begin
          trst_pulse(100 + $urandom_range(3000));
          wait_off(100 + $urandom_range(8 * HALF));
        end
        n_b2b++;
      end else if (kind == 7) begin
        // clk_i stopped through one or more pulses, then restarted
        wait_off(2000);
        clk_run = 0;
        wait_off(1000 + $urandom_range(50000));
        repeat (1 + $urandom_range(
            2
        )) begin
          trst_pulse(100 + $urandom_range(60000));
          wait_off(100 + $urandom_range(20000));
        end
        clk_run = 1;
        n_stopped++;
      end else begin
        // rst_ni pulse, with or without a trst pulse inside it
        rst_n = 0;
        wait_off(100 + $urandom_range(30000));
        if ($urandom_range(1)) begin
          trst_pulse(100 + $urandom_range(3000));
          wait_off(100 + $urandom_range(3000));
        end
        rst_n = 1;
        n_rst++;
      end
      repeat ($urandom_range(8)) @(posedge clk);
    end
  endtask

  // trst_ni changing in an edge's own time step (+same_step): the fall and
  // the rise on a rising edge, driven from a process woken by the edge
  // (after the clock process) and from a delay that ends at the edge
  int n_same = 0;
  task automatic run_same_step(int n);
    same_step = 1;
    for (int i = 0; i < n; i++) begin
      int mode;
      mode = i % 4;
      @(posedge clk);
      case (mode)
        0: begin  // fall on an edge (woken by it), rise on a later edge
          trst_n = 0;
          repeat (1 + $urandom_range(2)) @(posedge clk);
          trst_n = 1;
        end
        1: begin  // fall and rise on edges, by delays ending there
          #((2 * HALF) * 1ps);
          trst_n = 0;
          #((2 * HALF * (1 + $urandom_range(2))) * 1ps);
          trst_n = 1;
        end
        2: begin  // fall off an edge, rise on one (the TCK = 2 T_c release)
          #((HALF / 2) * 1ps);
          trst_n = 0;
          #((2 * HALF * (1 + $urandom_range(3)) - HALF / 2) * 1ps);
          trst_n = 1;
        end
        default: begin  // fall on an edge, rise off one
          #((2 * HALF) * 1ps);
          trst_n = 0;
          #((HALF / 3 + 2 * HALF * $urandom_range(2)) * 1ps);
          trst_n = 1;
        end
      endcase
      n_same++;
      if ($test$plusargs("trace"))
        $display("%0t: same-step case %0d (mode %0d) done", $realtime, i, mode);
      repeat (6) @(posedge clk);
    end
  endtask

  int n_nom;
  initial begin
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    #(1ps);
    rst_n  = 0;
    trst_n = 0;
    #(1ps);
    // both resets low: flag set, output in reset
    cands  = '{'{1'b1, 1'b0, 1'b0}};
    trst_q = 0;
    rst_q  = 0;
    armed  = 1;
    #(30ns);
    rst_n  = 1;
    trst_n = 1;
    repeat (6) @(posedge clk);
    if (rst_o !== 1'b1) err("rst_no not released after power-on");
    n_nom = 3000;
    void'($value$plusargs("nominal=%d", n_nom));
    run_nominal(n_nom);
    if ($test$plusargs("same_step")) run_same_step(400);
    repeat (8) @(posedge clk);
    $display(
        "tb_rst_join: %0d pulses, %0d back-to-back groups, %0d with clk_i stopped, %0d rst_ni pulses, %0d same-step cases (%0d edges with two allowed outcomes); %0d clears and %0d releases of the output over %0d edges",
        n_pulses, n_b2b, n_stopped, n_rst, n_same, forks, clears, releases, edges);
    if (n_nom >= 3000 && clears < 1000) err("too few clears: the stimulus did not work");
    if (n_err == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", n_err);
    $finish;
  end

endmodule
