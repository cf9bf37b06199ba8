// tb_xfer: unit bench of the toggle request/acknowledge crossing
// (doc/oxbow_ijtag.rst section 9.1) at random clock ratios 1/10..3, both
// acknowledge modes, random destination readiness and completion delays,
// resets in operation. Checks: every delivered word is a sent one, in order,
// never torn; the last one always arrives; load latency d3..d4; response and
// done; busy and held as specified. Then a source reset with a toggle in
// flight, in section 4's order of the two ends' resets (rs_trial).
module tb_xfer;

  localparam int W = 16;
  localparam int RW = 8;
  localparam logic [W-1:0] RST_VAL = 16'hC35A;

  int n_err = 0;
  int seed = 1;
  task automatic err(string msg);
    n_err++;
    if (n_err < 30) $display("ERROR: %0t: %s", $realtime, msg);
  endtask

  // clocks with programmable half periods (ps)
  logic src_clk = 0, dst_clk = 0;
  int src_half = 10000, dst_half = 10000;
  initial
    forever begin
      #(src_half * 1ps);
      src_clk = ~src_clk;
    end
  initial
    forever begin
      #(dst_half * 1ps);
      dst_clk = ~dst_clk;
    end

  // one reset for both ends, through each domain's synchronizer
  logic rst_n = 1;
  logic src_rst_n, dst_rst_n;
  oxbow_rst_sync u_src_rst (
      .clk_i (src_clk),
      .rst_ni(rst_n),
      .rst_no(src_rst_n)
  );
  oxbow_rst_sync u_dst_rst (
      .clk_i (dst_clk),
      .rst_ni(rst_n),
      .rst_no(dst_rst_n)
  );

  // Two instances: acknowledge at load, and at done with a response
  logic [1:0] send;
  logic [1:0][W-1:0] sdata;
  logic [1:0] busy, held, sdone, ready, dvalid, ddone;
  logic [1:0][RW-1:0] srsp, drsp;
  logic [1:0][W-1:0] ddata;

  oxbow_xfer #(
      .WIDTH(W),
      .RSP_W(RW),
      .RST_VAL(RST_VAL),
      .ACK_ON_DONE(1'b0)
  ) u_ack_load (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_send_i (send[0]),
      .src_data_i (sdata[0]),
      .src_busy_o (busy[0]),
      .src_held_o (held[0]),
      .src_done_o (sdone[0]),
      .src_rsp_o  (srsp[0]),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_ready_i(ready[0]),
      .dst_valid_o(dvalid[0]),
      .dst_data_o (ddata[0]),
      .dst_done_i (ddone[0]),
      .dst_rsp_i  (drsp[0])
  );

  oxbow_xfer #(
      .WIDTH(W),
      .RSP_W(RW),
      .RST_VAL(RST_VAL),
      .ACK_ON_DONE(1'b1)
  ) u_ack_done (
      .src_clk_i  (src_clk),
      .src_rst_ni (src_rst_n),
      .src_send_i (send[1]),
      .src_data_i (sdata[1]),
      .src_busy_o (busy[1]),
      .src_held_o (held[1]),
      .src_done_o (sdone[1]),
      .src_rsp_o  (srsp[1]),
      .dst_clk_i  (dst_clk),
      .dst_rst_ni (dst_rst_n),
      .dst_ready_i(ready[1]),
      .dst_valid_o(dvalid[1]),
      .dst_data_o (ddata[1]),
      .dst_done_i (ddone[1]),
      .dst_rsp_i  (drsp[1])
  );

  // --------------------------------------------------- source side model ----
  // Sent words are unique (a counter), so a torn word matches none of them
  logic [W-1:0] sent[2][$];
  int next_idx[2];  // index in sent[] of the next word that may arrive
  int n_sent[2], n_dlv[2], n_done[2], n_launch[2];
  int ph_launch[2], ph_done[2];  // since the last reset
  int send_pct = 30;
  bit src_active = 1;
  logic [W-1:0] counter[2];
  longint src_edges = 0, dst_edges = 0;
  longint launch_dst_edge[2];  // dst edge count at the last launch
  bit launch_open[2];
  int worst_lat[2];
  bit exp_held[2];

  initial begin
    send = '0;
    sdata = '0;
    counter[0] = 1;
    counter[1] = 1;
  end

  always @(posedge src_clk) begin
    logic [1:0] pre_busy, pre_held, pre_send;
    src_edges++;
    pre_busy = busy;
    pre_held = held;
    pre_send = send;
    for (int i = 0; i < 2; i++) begin
      if (src_rst_n) begin
        // a launch at this edge: the next load must come by d4
        if (!pre_busy[i] && (pre_send[i] || pre_held[i])) begin
          n_launch[i]++;
          ph_launch[i]++;
          launch_dst_edge[i] = dst_edges;
          launch_open[i] = 1;
        end
        // held is set by a send while busy and kept until the launch
        if (pre_send[i] && pre_busy[i]) exp_held[i] = 1;
        else if (!pre_busy[i]) exp_held[i] = 0;
      end else exp_held[i] = 0;
    end
    #1;
    for (int i = 0; i < 2; i++) begin
      if (src_rst_n && held[i] !== exp_held[i])
        err($sformatf("inst %0d: src_held_o %b expected %b", i, held[i], exp_held[i]));
      if (src_rst_n && sdone[i]) begin
        n_done[i]++;
        ph_done[i]++;
        if (i == 1 && srsp[i] !== rsp_of(last_loaded[i]))
          err($sformatf("inst 1: response 0x%0h expected 0x%0h", srsp[i], rsp_of(last_loaded[i])));
      end
    end
    // new sends: data is the update stage (holds the newest value)
    for (int i = 0; i < 2; i++) begin
      if (src_active && src_rst_n && $urandom_range(99) < send_pct) begin
        send[i]  <= 1'b1;
        sdata[i] <= counter[i];
        sent[i].push_back(counter[i]);
        counter[i] <= counter[i] + 1;
        n_sent[i]++;
      end else send[i] <= 1'b0;
    end
  end

  function automatic logic [RW-1:0] rsp_of(logic [W-1:0] d);
    return d[RW-1:0] ^ 8'h5A;
  endfunction

  // ---------------------------------------------- destination side model ----
  logic [W-1:0] last_loaded[2];
  int done_wait[2];
  bit dst_outstanding[2];
  int ready_pct = 80;

  initial begin
    ready = '1;
    ddone = '0;
    drsp  = '0;
  end

  always @(posedge dst_clk) begin
    logic [1:0] pre_valid;
    dst_edges++;
    pre_valid = dvalid;
    // the latency bound holds with the destination ready throughout
    for (int i = 0; i < 2; i++) if (!ready[i] || (i == 1 && dst_outstanding[1])) launch_open[i] = 0;
    #1;
    for (int i = 0; i < 2; i++) begin
      if (dst_rst_n && dvalid[i] && !pre_valid[i]) begin
        // a load happened at this edge
        int found;
        n_dlv[i]++;
        last_loaded[i] = ddata[i];
        found = -1;
        for (int j = next_idx[i]; j < sent[i].size(); j++) if (sent[i][j] == ddata[i]) found = j;
        if (found < 0)
          err($sformatf("inst %0d: delivered 0x%0h was never sent or is out of order", i, ddata[i]
              ));
        else next_idx[i] = found + 1;
        if (launch_open[i]) begin
          int lat;
          lat = int'(dst_edges - launch_dst_edge[i]);
          if (lat > worst_lat[i]) worst_lat[i] = lat;
          if (lat > 4)
            err($sformatf("inst %0d: load at d%0d after the launch (spec: d3..d4)", i, lat));
          launch_open[i] = 0;
        end
        if (i == 1) begin
          dst_outstanding[i] = 1;
          done_wait[i] = $urandom_range(6);
        end
      end
      if (dst_rst_n && dvalid[i] && pre_valid[i]) err("dst_valid_o longer than one cycle");
    end
    // completion of the ACK_ON_DONE instance after a random delay
    ddone[1] <= 1'b0;
    if (dst_outstanding[1]) begin
      if (done_wait[1] == 0) begin
        ddone[1] <= 1'b1;
        drsp[1]  <= rsp_of(last_loaded[1]);
        dst_outstanding[1] = 0;
      end else done_wait[1]--;
    end
    drsp[0] <= 8'($urandom);
    for (int i = 0; i < 2; i++) ready[i] <= $urandom_range(99) < ready_pct;
  end

  // ------------------------------------------------------------- phases ----
  task automatic set_ratio(real src_per_dst);
    // source frequency = src_per_dst x destination frequency
    dst_half = 10000;
    src_half = int'(10000.0 / src_per_dst) + 37;  // edges never coincide
  endtask

  task automatic drain_and_check(string where);
    src_active = 0;
    repeat (40) @(posedge src_clk);
    repeat (40) @(posedge dst_clk);
    repeat (40) @(posedge src_clk);
    for (int i = 0; i < 2; i++) begin
      if (sent[i].size() > 0 && ddata[i] !== sent[i][$])
        err($sformatf(
            "%s: inst %0d: last value 0x%0h did not arrive (dst 0x%0h)",
            where,
            i,
            sent[i][$],
            ddata[i]
            ));
      if (busy[i] || held[i]) err($sformatf("%s: inst %0d still busy after draining", where, i));
      if (ph_done[i] != ph_launch[i])
        err($sformatf(
            "%s: inst %0d: %0d launches but %0d done pulses", where, i, ph_launch[i], ph_done[i]));
    end
    src_active = 1;
  endtask

  task automatic do_reset();
    rst_n = 0;
    // longer than a period of either clock
    #((4 * (src_half > dst_half ? src_half : dst_half)) * 1ps);
    for (int i = 0; i < 2; i++) begin
      sent[i].delete();
      next_idx[i] = 0;
      launch_open[i] = 0;
      dst_outstanding[i] = 0;
      ph_launch[i] = 0;
      ph_done[i] = 0;
    end
    #(1ns);
    for (int i = 0; i < 2; i++) begin
      if (ddata[i] !== RST_VAL) err($sformatf("inst %0d: dst_data_o 0x%0h in reset", i, ddata[i]));
      if (busy[i] !== 0 || held[i] !== 0 || dvalid[i] !== 0) err("busy/held/valid not 0 in reset");
    end
    rst_n = 1;
    repeat (4) @(posedge src_clk);
    repeat (4) @(posedge dst_clk);
  endtask

  // ------------------------------ source reset with a toggle in flight ----
  // Two more instances (both acknowledge modes) with the resets in the order
  // of section 4 across a crossing: the source end (tck_i in oxbow_ijtag) is
  // reset asynchronously at the fall, the destination end (clk_i) at the
  // second destination edge after it (a flop); the pending flag falls at a
  // destination edge with that end in reset, the destination releases two
  // edges after it and the source at the second source edge after it. All
  // through the source reset src_send_i is high with new data at every source
  // edge, as a TDR's send in Test-Logic-Reset. Section 9.1: the word changes
  // only at a launch, which toggles the request, so the destination loads the
  // word of the toggle in flight (d3..d4 after its launch) if that edge comes
  // before the clear, and otherwise nothing; never data offered in the reset.
  // After the release the next send crosses normally.
  logic rs_src_rst_n = 1'b1;
  logic rs_dst_rst_n = 1'b1;
  logic rs_send = 1'b0;
  logic [W-1:0] rs_sdata = '0;
  logic [1:0] rs_busy, rs_held, rs_sdone, rs_dvalid;
  logic [1:0] rs_ddone = '0;
  logic [1:0][RW-1:0] rs_srsp;
  logic [1:0][RW-1:0] rs_drsp = '0;
  logic [1:0][W-1:0] rs_ddata;

  for (genvar i = 0; i < 2; i++) begin : g_rs
    oxbow_xfer #(
        .WIDTH(W),
        .RSP_W(RW),
        .RST_VAL(RST_VAL),
        .ACK_ON_DONE(1'(i))
    ) u_xfer (
        .src_clk_i  (src_clk),
        .src_rst_ni (rs_src_rst_n),
        .src_send_i (rs_send),
        .src_data_i (rs_sdata),
        .src_busy_o (rs_busy[i]),
        .src_held_o (rs_held[i]),
        .src_done_o (rs_sdone[i]),
        .src_rsp_o  (rs_srsp[i]),
        .dst_clk_i  (dst_clk),
        .dst_rst_ni (rs_dst_rst_n),
        .dst_ready_i(1'b1),
        .dst_valid_o(rs_dvalid[i]),
        .dst_data_o (rs_ddata[i]),
        .dst_done_i (rs_ddone[i]),
        .dst_rsp_i  (rs_drsp[i])
    );
  end

  // power-on reset of both ends (a falling edge at 1 ps for the asynchronous
  // resets), released at edges of their clocks
  initial begin
    #(1ps);
    rs_src_rst_n = 1'b0;
    rs_dst_rst_n = 1'b0;
    repeat (3) @(posedge dst_clk);
    rs_dst_rst_n <= 1'b1;
    @(posedge src_clk);
    rs_src_rst_n <= 1'b1;
  end

  logic [W-1:0] rs_word = '0;  // unique words of this section (RST_VAL skipped)
  bit rs_offered[logic [W-1:0]];  // every word offered while the source was in reset
  logic [W-1:0] rs_launched = '0;  // the word of the last launch (the toggle in flight)
  bit rs_mon = 0;  // loads are expected and recorded
  bit rs_flag_fell = 0;
  longint rs_dst_n = 0;  // destination rising edges so far
  longint rs_n_launch = 0;  // rs_dst_n at the last launch edge
  int rs_load_d[2];  // destination edge after the launch of the load, 0: none
  realtime rs_load_t[2];
  int rs_done_wait[2];
  int rs_n_done[2];
  int rs_trials = 0, rs_n_loaded = 0, rs_n_unloaded = 0, rs_n_risky = 0, rs_n_after = 0;
  int rs_n_offered = 0;

  function automatic logic [W-1:0] rs_new_word();
    rs_word = rs_word + 1;
    if (rs_word == RST_VAL || rs_word == '0) rs_word = rs_word + 1;
    return rs_word;
  endfunction

  function automatic logic [W-1:0] rs_offer_word();
    logic [W-1:0] w;
    w = rs_new_word();
    rs_offered[w] = 1;
    rs_n_offered++;
    return w;
  endfunction

  always @(posedge dst_clk) begin
    rs_dst_n++;
    #(1ps);
    for (int i = 0; i < 2; i++) begin
      if (rs_offered.exists(rs_ddata[i]))
        err($sformatf(
            "source reset: inst %0d: dst_data_o 0x%0h is a word offered during the source reset (no toggle carried it)",
            i,
            rs_ddata[i]
            ));
      if (rs_dst_rst_n === 1'b1 && rs_dvalid[i] === 1'b1) begin
        // a load at this edge
        if (!rs_mon) err($sformatf("source reset: inst %0d: a load with no send", i));
        else if (rs_load_d[i] != 0) err($sformatf("source reset: inst %0d: a second load", i));
        else begin
          rs_load_d[i] = int'(rs_dst_n - rs_n_launch);
          rs_load_t[i] = $realtime;
        end
        if (rs_ddata[i] !== rs_launched)
          err($sformatf(
              "source reset: inst %0d: loaded 0x%0h, the word its toggle carried is 0x%0h",
              i,
              rs_ddata[i],
              rs_launched
              ));
      end
    end
    // ACK_ON_DONE: completion two edges after the load; the reset drops it
    rs_ddone[1] <= 1'b0;
    if (rs_dst_rst_n !== 1'b1) rs_done_wait[1] = 0;
    else if (rs_dvalid[1] === 1'b1) rs_done_wait[1] = 2;
    else if (rs_done_wait[1] > 0) begin
      rs_done_wait[1]--;
      if (rs_done_wait[1] == 0) begin
        rs_ddone[1] <= 1'b1;
        rs_drsp[1]  <= rsp_of(rs_ddata[1]);
      end
    end
  end

  always @(posedge src_clk) begin
    #(1ps);
    for (int i = 0; i < 2; i++) begin
      if (rs_src_rst_n === 1'b1 && rs_sdone[i] === 1'b1) begin
        rs_n_done[i]++;
        if (rs_srsp[i] !== rsp_of(rs_launched))
          err($sformatf(
              "source reset: inst %0d: response 0x%0h expected 0x%0h",
              i,
              rs_srsp[i],
              rsp_of(
                  rs_launched
              )
              ));
      end
    end
  end

  // A new word sent at the next source edge and launched at the one after it
  // (the crossing idle); returns at the launch edge with loads expected
  task automatic rs_launch_new(output logic [W-1:0] w);
    w = rs_new_word();
    rs_send <= 1'b1;
    rs_sdata <= w;
    rs_drsp[0] <= rsp_of(w);
    @(posedge src_clk);
    rs_launched = w;
    rs_n_launch = rs_dst_n;
    rs_load_d = '{0, 0};
    rs_mon = 1;
    rs_send <= 1'b0;
  endtask

  // One trial: w0 launched at a source edge, the source reset o_ps after that
  // edge (moved off the edges of both clocks, a race between processes and
  // no phase), the destination reset at the second destination edge after
  // the fall, both released in the order of section 4, then one more send.
  task automatic rs_trial(int o_ps, string where);
    realtime t_l, t_f, t_src1;
    longint l_ps, f_ps, wait_ps;
    longint n_fall;
    int n_hold, c2_d;
    logic [W-1:0] w0, w2;
    bit risky;
    n_hold = $urandom_range(4);
    rs_flag_fell = 0;
    t_src1 = 0;
    @(posedge src_clk);
    if (rs_busy !== 2'b00 || rs_held !== 2'b00 || rs_src_rst_n !== 1'b1 || rs_dst_rst_n !== 1'b1)
      err({where, ": crossing not idle and out of reset before the send"});
    rs_launch_new(w0);
    t_l  = $realtime;
    l_ps = longint'(t_l / 1ps);
    if (l_ps % dst_half == 0) err({where, ": bench: the launch edge meets a destination edge"});
    f_ps = l_ps + o_ps;
    while (f_ps % dst_half == 0 || (f_ps - l_ps) % src_half == 0) f_ps++;
    wait_ps = f_ps - l_ps;  // still at the launch edge
    #(wait_ps * 1ps);
    t_f = $realtime;
    rs_src_rst_n = 1'b0;
    rs_send = 1'b1;
    rs_sdata = rs_offer_word();
    n_fall = rs_dst_n;
    fork
      begin
        // destination end: cleared at the second edge after the fall
        @(posedge dst_clk);
        @(posedge dst_clk);
        rs_dst_rst_n <= 1'b0;
        repeat (n_hold) @(posedge dst_clk);
        // trst_ni back high: the flag falls at the next edge, the
        // destination releases two edges after it
        @(posedge dst_clk);
        rs_flag_fell = 1;
        @(posedge dst_clk);
        @(posedge dst_clk);
        rs_dst_rst_n <= 1'b1;
      end
      begin
        // source end: new data offered at every edge until its release at
        // the second edge after the flag's fall
        int after_flag;
        after_flag = 0;
        forever begin
          @(posedge src_clk);
          if (t_src1 == 0) t_src1 = $realtime;
          if (rs_flag_fell) after_flag++;
          if (after_flag == 2) begin
            rs_src_rst_n <= 1'b1;
            rs_send <= 1'b0;
            break;
          end
          rs_sdata <= rs_offer_word();
        end
      end
    join
    repeat (3) @(posedge dst_clk);
    repeat (2) @(posedge src_clk);
    rs_mon = 0;
    rs_trials++;
    // the clear edge C2 as a destination edge after the launch
    c2_d = int'(n_fall + 2 - rs_n_launch);
    for (int i = 0; i < 2; i++) begin
      bit loaded;
      loaded = rs_load_d[i] != 0;
      if (loaded && (rs_load_d[i] < 3 || rs_load_d[i] > 4))
        err($sformatf(
            "%s: inst %0d: loaded at d%0d after the launch (d3..d4)", where, i, rs_load_d[i]));
      if (loaded && rs_load_d[i] >= c2_d)
        err($sformatf(
            "%s: inst %0d: loaded at d%0d, at or after the clear (d%0d)",
            where,
            i,
            rs_load_d[i],
            c2_d
            ));
      if (!loaded && c2_d > 4)
        err($sformatf(
            "%s: inst %0d: not loaded though d4 came before the clear at d%0d", where, i, c2_d));
      if (rs_ddata[i] !== RST_VAL || rs_dvalid[i] !== 1'b0)
        err($sformatf(
            "%s: inst %0d: destination 0x%0h valid %b after the reset, not 0x%0h",
            where,
            i,
            rs_ddata[i],
            rs_dvalid[i],
            RST_VAL
            ));
      if (rs_busy[i] !== 1'b0 || rs_held[i] !== 1'b0)
        err($sformatf("%s: inst %0d: busy or held after the reset", where, i));
      risky = loaded && t_src1 != 0 && t_src1 > t_f && t_src1 < rs_load_t[i];
      if (i == 0) begin
        if (loaded) rs_n_loaded++;
        else rs_n_unloaded++;
        if (risky) rs_n_risky++;
      end
    end
    if (rs_load_d[0] != rs_load_d[1])
      err($sformatf(
          "%s: the two instances loaded at d%0d and d%0d", where, rs_load_d[0], rs_load_d[1]));
    // the next send crosses normally: load at d3..d4, acknowledged once
    @(posedge src_clk);
    rs_launch_new(w2);
    rs_n_done = '{0, 0};
    repeat (12) @(posedge dst_clk);
    repeat (8) @(posedge src_clk);
    rs_mon = 0;
    for (int i = 0; i < 2; i++) begin
      if (rs_load_d[i] < 3 || rs_load_d[i] > 4 || rs_ddata[i] !== w2)
        err($sformatf(
            "%s: inst %0d: the send after the release: 0x%0h at d%0d, expected 0x%0h at d3..d4",
            where,
            i,
            rs_ddata[i],
            rs_load_d[i],
            w2
            ));
      if (rs_n_done[i] != 1 || rs_busy[i] !== 1'b0)
        err($sformatf(
            "%s: inst %0d: the send after the release: %0d done pulses, busy %b",
            where,
            i,
            rs_n_done[i],
            rs_busy[i]
            ));
    end
    rs_n_after++;
  endtask

  // Falls from 0.1 ns to four destination periods after the launch edge, at
  // 0.25 ns steps: before the toggle reaches the synchronizer, between its
  // flops, around the load and after it; both outcomes must occur
  task automatic rs_sweep(real ratio);
    int loaded0, unloaded0, risky0;
    set_ratio(ratio);
    src_active = 0;
    repeat (4) @(posedge src_clk);
    loaded0 = rs_n_loaded;
    unloaded0 = rs_n_unloaded;
    risky0 = rs_n_risky;
    for (int o = 100; o < 8 * dst_half; o += 250)
      rs_trial(o, $sformatf(
               "source reset (ratio %0.2f, fall %0.2f ns after the launch)", ratio, o / 1000.0));
    $display(
        "xfer: source reset, ratio %0.2f: %0d loaded before the clear (%0d after source edges with offered data), %0d not loaded",
        ratio, rs_n_loaded - loaded0, rs_n_risky - risky0, rs_n_unloaded - unloaded0);
    if (rs_n_loaded == loaded0 || rs_n_unloaded == unloaded0)
      err($sformatf("source reset, ratio %0.2f: the sweep did not reach both outcomes", ratio));
  endtask

  initial begin
    real ratios[$];
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    ratios = '{1.0, 0.1, 3.0, 0.5, 2.0, 0.33, 1.37};
    for (int i = 0; i < 8; i++) ratios.push_back(0.1 + 2.9 * $urandom_range(1000) / 1000.0);
    src_active = 0;
    do_reset();
    src_active = 1;
    foreach (ratios[r]) begin
      set_ratio(ratios[r]);
      // latency phase: sparse sends, always ready
      ready_pct = 100;
      send_pct  = 2;
      repeat (3000) @(posedge dst_clk);
      drain_and_check($sformatf("ratio %0.2f sparse", ratios[r]));
      // stress phase: dense sends, random readiness
      ready_pct = 60;
      send_pct  = 40;
      repeat (3000) @(posedge dst_clk);
      drain_and_check($sformatf("ratio %0.2f dense", ratios[r]));
      if (r % 3 == 2) begin
        // reset in operation
        repeat ($urandom_range(50)) @(posedge src_clk);
        do_reset();
      end
    end
    $display(
        "xfer: %0d ratios; inst 0: %0d sent %0d launched %0d delivered %0d done; worst ready load d%0d",
        ratios.size(), n_sent[0], n_launch[0], n_dlv[0], n_done[0], worst_lat[0]);
    $display(
        "xfer: inst 1 (ACK_ON_DONE): %0d sent %0d launched %0d delivered %0d done; worst load d%0d",
        n_sent[1], n_launch[1], n_dlv[1], n_done[1], worst_lat[1]);
    if (n_dlv[0] < 100 || n_dlv[1] < 100) err("too few deliveries");
    // the source reset with a toggle in flight, at source/destination ratios
    // of oxbow_ijtag's TCK 8.23 ns / clk_i 20 ns, equal, slower, and random
    rs_sweep(2.43);
    rs_sweep(1.0);
    rs_sweep(0.37);
    rs_sweep(0.1 + 2.9 * $urandom_range(1000) / 1000.0);
    $display(
        "xfer: source reset in flight: %0d trials, %0d loaded before the clear (%0d after source edges with offered data), %0d not loaded; %0d words offered in reset; %0d sends after the release crossed",
        rs_trials, rs_n_loaded, rs_n_risky, rs_n_unloaded, rs_n_offered, rs_n_after);
    if (rs_n_risky == 0) err("source reset: no load came after a source edge of offered data");
    if (n_err == 0) $display("TEST PASSED: xfer");
    else $display("TEST FAILED: xfer (%0d errors)", n_err);
    $finish;
  end

endmodule
