// tests_auth.svh: the tests of tb_top (included in its scope)

// Opens exactly the named segments: single segments, empty, full and random
// masks; LOCK and a new LOAD_CONFIG close everything
task automatic t_flow_open();
  int n_seg = (SEG_W <= 8) ? SEG_W : 8;
  int opened_n = 0;
  bit [63:0] st;
  for (int k = 0; k < n_seg + 4; k++) begin
    bit [31:0] mask;
    credential_t cred;
    bit opened;
    if (k < n_seg) mask = 32'(1) << ((SEG_W <= 8) ? k : $urandom_range(SEG_W - 1, 0));
    else if (k == n_seg) mask = '0;
    else if (k == n_seg + 1) mask = '1;
    else mask = $urandom;
    cred = provider.issue(random_config(mask));
    full_unlock(cred, opened);
    check(opened, $sformatf("mask %h: unlock_o %h", mask, unlock));
    if (opened) opened_n++;
    status(st);
    check(st[32+:SEG_W] == seg(cred.config_vec) && st[B_MATCH] && st[B_CFG] && !st[B_CHV],
          $sformatf("status after a match %h", st));
    check(st[19:16] == 0, "fail count after a match");
    // scans into the others: a random status poll and an illegal command change nothing
    cmd(4'($urandom_range(15, 5)));
    check(unlock == seg(cred.config_vec), "open mask changed by an illegal command");
    if (k % 2 == 0) begin
      cmd(C_LOCK);
      wait_quiet();
      check(unlock == '0, "LOCK left segments open");
    end
  end
  cmd(C_LOAD, random_config());
  check(unlock == '0, "LOAD_CONFIG Update-DR left segments open");
  wait_quiet();
  $display("flow_open: %0d of %0d unlocks opened exactly their mask", opened_n, n_seg + 4);
endtask

// Replay of an earlier response: after a new challenge, and with no challenge
task automatic t_replay();
  credential_t cred = provider.issue(random_config());
  auth_user user = new(cred);
  bit [63:0] chal, r1, st;
  bit ok, opened;
  load_config(cred.config_vec);
  get_challenge(chal, ok);
  r1 = user.respond(chal);
  respond(r1);
  check(unlock == seg(cred.config_vec), "first response did not open");
  cmd(C_LOCK);
  wait_quiet();
  respond(r1);  // challenge already used
  check(unlock == '0, "replay without a challenge opened");
  wait_backoff();
  if (MAX_FAIL > 1) begin
    get_challenge(chal, ok);
    respond(r1);  // to a new challenge
    check(unlock == '0, "replay to a new challenge opened");
    status(st);
    check(st[19:16] == ((MAX_FAIL > 2) ? 2 : MAX_FAIL), $sformatf("fail count %0d", st[19:16]));
  end
  $display("replay: fail count %0d after the replays, unlock_o %h", u_pred.fail_cnt, unlock);
endtask

// A response computed for another configuration (other mask; same mask, other user)
task automatic t_other_config();
  bit [63:0] cfg_a = random_config(32'hA5);
  bit [63:0] cfg_b = random_config(32'h5A);
  bit [63:0] cfg_c = {cfg_a[63:32] ^ 32'h0000_0100, cfg_a[31:0]};
  credential_t cred_b = provider.issue(cfg_b);
  credential_t cred_c = provider.issue(cfg_c);
  auth_user user_b = new(cred_b);
  auth_user user_c = new(cred_c);
  bit [63:0] chal;
  bit ok;
  load_config(cfg_a);
  get_challenge(chal, ok);
  respond(user_b.respond(chal));
  check(unlock == '0, "response of another configuration opened");
  wait_backoff();
  if (MAX_FAIL > 1) begin
    get_challenge(chal, ok);
    respond(user_c.respond(chal));
    check(unlock == '0, "response of another user's configuration opened");
    wait_backoff();
  end
  $display("other_config: %0d failures counted, nothing opened", u_pred.fail_cnt);
endtask

// Responses without a challenge and to discarded ones
task automatic t_no_challenge();
  credential_t cred = provider.issue(random_config());
  auth_user user = new(cred);
  bit [63:0] chal1, chal2;
  bit ok, opened;
  int fails = 0;
  for (int variant = 0; variant < 3; variant++) begin
    if (u_pred.fail_cnt + 1 >= MAX_FAIL) begin
      pulse_reset("por");
      settle();
    end
    load_config(cred.config_vec);
    case (variant)
      0: respond(user.respond(64'h0));  // never asked for a challenge
      1: begin  // a second GET_CHALLENGE discards the first
        get_challenge(chal1, ok);
        get_challenge(chal2, ok);
        respond(user.respond(chal1));
      end
      default: begin  // a new LOAD_CONFIG discards the challenge
        get_challenge(chal1, ok);
        load_config(cred.config_vec);
        respond(user.respond(chal1));
      end
    endcase
    check(unlock == '0, $sformatf("variant %0d opened", variant));
    fails++;
    wait_backoff();
  end
  full_unlock(cred, opened);
  check(opened, "a proper unlock after the discarded challenges failed");
  $display("no_challenge: %0d responses to no or discarded challenges, none opened", fails);
endtask

// Brute force: each failure's back-off measured at its exact edges, then lockout
task automatic t_brute_force();
  credential_t cred = provider.issue(random_config());
  auth_user user = new(cred);
  bit [63:0] chal, st;
  bit ok;
  int measured[$];
  int probes_refused = 0, probes_accepted = 0;
  tck_half = 10;  // TCK = clk_i
  // pass 0 probes acceptance at V+N (refused), pass 1 at V+N+1 (accepted)
  for (int pass = 0; pass < 2; pass++) begin
    if (pass == 1) begin
      pulse_reset("por");
      settle();
    end
    load_config(cred.config_vec);
    for (int f = 1; f <= MAX_FAIL; f++) begin
      longint v, n;
      bit [67:0] cap;
      int acc_before;
      get_challenge(chal, ok);
      acc_before = u_pred.n_accepted;
      cmd(C_RESP, {$urandom, $urandom});
      while (u_pred.n_accepted == acc_before) @(posedge clk);
      // the verdict edge V = R + 34 (section 8)
      v = u_pred.last_accept_edge + 34;
      if (f < MAX_FAIL) begin
        n = longint'(BACKOFF_BASE) << f;
        // a 4-bit GET_CHALLENGE scan whose Update-DR makes acceptance V+N (+1)
        if (clk_edges_at($realtime) + 12 < v + n + pass - 4 && n >= 8) begin
          scan(68'(C_GETC), cap, 4, 1'b0, v + n + pass - 4);
          wait_quiet();
          check(u_pred.last_verdict_edge == v, "verdict edge not R+34 in the model");
          check(
              u_pred.last_accept_edge == v + n + pass && u_pred.last_accept_refused == (pass == 0),
              "probe not at its edge in the model");
          poll(cap);
          if (pass == 0) begin
            check(cap[67:64] == TAG_STATUS && cap[B_REFUSED], $sformatf(
                  "GET_CHALLENGE accepted at V+N (f=%0d)", f));
            probes_refused++;
          end else begin
            check(cap[67:64] == TAG_CHAL, $sformatf("GET_CHALLENGE refused at V+N+1 (f=%0d)", f));
            probes_accepted++;
            measured.push_back(int'(n));
          end
        end else begin
          wait_quiet();
          wait_backoff();
        end
      end else wait_quiet();
      check(unlock == '0, "a guess opened");
    end
  end
  status(st);
  check(st[B_LOCKOUT] && st[19:16] == MAX_FAIL, $sformatf("no lockout after %0d: %h", MAX_FAIL, st
        ));
  // in lockout: everything but LOCK refused, the right answer opens nothing
  cmd(C_LOAD, cred.config_vec);
  wait_quiet();
  status(st);
  check(st[B_REFUSED], "LOAD_CONFIG in lockout not refused");
  cmd(C_LOCK);
  wait_quiet();
  status(st);
  check(!st[B_REFUSED], "LOCK in lockout refused");
  respond(user.respond(chal));
  check(unlock == '0, "opened in lockout");
  $display(
      "brute_force: back-off N = BACKOFF_BASE x 2^f confirmed at its edges for %p clk_i cycles (%0d probes refused at V+N, %0d accepted at V+N+1), lockout after %0d",
      measured, probes_refused, probes_accepted, MAX_FAIL);
endtask

task automatic reach_lockout();
  bit [63:0] chal;
  bit ok;
  load_config(random_config());
  while (!u_pred.lockout) begin
    get_challenge(chal, ok);
    respond({$urandom, $urandom});
    wait_backoff();
  end
endtask

// Lockout survives trst, rst_ni and Test-Logic-Reset; por_ni clears it
task automatic t_lockout_resets();
  credential_t cred = provider.issue(random_config(32'hFFFF_FFFF));
  bit [63:0] st;
  bit opened;
  string kinds[3] = '{"trst", "rst", "tlr"};
  reach_lockout();
  foreach (kinds[k]) begin
    if (kinds[k] == "tlr") tlr_pulse();
    else pulse_reset(kinds[k]);
    settle();
    status(st);
    check(st[B_LOCKOUT], $sformatf("lockout lost after %s", kinds[k]));
    full_unlock(cred, opened, 1'b0);
    check(unlock == '0, $sformatf("opened in lockout after %s", kinds[k]));
  end
  pulse_reset("por");
  settle();
  status(st);
  check(!st[B_LOCKOUT] && st[19:16] == 0, "por_ni did not clear the lockout");
  full_unlock(cred, opened);
  check(opened, "no unlock after por_ni");
  $display(
      "lockout_resets: lockout held through trst, rst_ni and Test-Logic-Reset, cleared by por_ni");
endtask

// Unprogrammed key: NO_KEY, every command but LOCK refused, nothing opens
task automatic t_no_key();
  credential_t cred = provider.issue(random_config(32'hFF));
  bit [63:0] st;
  bit opened;
  status(st);
  check(st[B_NO_KEY], "NO_KEY not set");
  full_unlock(cred, opened, 1'b0);
  check(unlock == '0, "opened with an unprogrammed key");
  status(st);
  check(st[B_REFUSED], "RESPONSE with an unprogrammed key not refused");
  cmd(C_LOCK);
  wait_quiet();
  status(st);
  check(!st[B_REFUSED] && st[19:16] == 0, "LOCK refused or failures counted");
  $display("no_key: key %h, NO_KEY %0d, commands refused in clk_i %0d", key, st[B_NO_KEY],
           u_pred.n_refused_clk);
endtask

// No entropy within the timeout
task automatic t_no_entropy();
  credential_t cred = provider.issue(random_config());
  bit [63:0] chal, st;
  bit ok, opened;
  longint req_cycles = 0;
  load_config(cred.config_vec);
  u_trng.silent = 1'b1;
  cmd(C_GETC);
  fork
    begin
      @(posedge ent_req);
      @(negedge clk);
      while (ent_req) begin
        req_cycles++;
        @(negedge clk);
      end
    end
    wait_quiet(ENTROPY_TIMEOUT * 8 + 10_000);
  join
  poll(last_cap);
  check(last_cap[67:64] == TAG_STATUS, "a challenge shown after a timeout");
  status(st);
  check(st[B_NO_ENT] && !st[B_CHV], $sformatf("NO_ENTROPY not set: %h", st));
  check(req_cycles == ENTROPY_TIMEOUT, $sformatf("entropy_req_o high %0d cycles", req_cycles));
  respond(64'h0);
  check(unlock == '0, "opened without a challenge");
  wait_backoff();
  u_trng.silent = 1'b0;
  if (MAX_FAIL > 1) begin
    full_unlock(cred, opened);
    check(opened, "no unlock after the source recovered");
    status(st);
    check(!st[B_NO_ENT], "NO_ENTROPY not cleared");
  end
  $display("no_entropy: entropy_req_o high for %0d clk_i cycles (ENTROPY_TIMEOUT %0d)", req_cycles,
           ENTROPY_TIMEOUT);
endtask

// Repeated entropy words: dropped, counted, fetched again; counter saturates
task automatic t_repeat_entropy();
  credential_t cred = provider.issue(random_config());
  bit [63:0] chal, chal2, st;
  bit ok, opened;
  int expected = 0;
  u_trng.lat_max = 3;
  u_trng.queue.push_back(64'h0);  // before the first challenge after por_ni: taken
  load_config(cred.config_vec);
  get_challenge(chal, ok);
  check(ok && chal == 0, "a first word 0 after por_ni is a challenge");
  u_trng.queue.push_back(chal);
  u_trng.queue.push_back(chal);
  u_trng.queue.push_back(chal);
  expected += 3;
  get_challenge(chal2, ok);
  check(ok && chal2 != chal, "repeated word became the challenge");
  status(st);
  check(st[27:20] == expected, $sformatf("REPEAT_CNT %0d expected %0d", st[27:20], expected));
  begin
    auth_user user = new(cred);
    respond(user.respond(chal2));
  end
  check(unlock == seg(cred.config_vec), "unlock after repetitions");
  // saturation at 255
  u_trng.lat_max = 0;
  for (int i = 0; i < 260; i++) u_trng.queue.push_back(chal2);
  get_challenge(chal, ok);
  status(st);
  check(st[27:20] == 8'hFF, $sformatf("REPEAT_CNT %0d not saturated", st[27:20]));
  $display("repeat_entropy: %0d repetitions counted before saturation, REPEAT_CNT %0d", expected,
           st[27:20]);
endtask

// The last challenge word survives trst and rst_ni (section 6.3, por_ni only):
// offered again after such a reset it is refused; after por_ni it is taken
task automatic t_repeat_after_reset();
  credential_t cred = provider.issue(random_config());
  bit [63:0] chal, chal2, st;
  bit ok;
  int repeats = 0;
  string kinds[3] = '{"rst", "trst", "por"};
  foreach (kinds[k]) begin
    load_config(cred.config_vec);
    get_challenge(chal, ok);
    pulse_reset(kinds[k]);
    settle();
    u_trng.queue.push_back(chal);
    load_config(cred.config_vec);
    get_challenge(chal2, ok);
    if (kinds[k] == "por") begin
      check(ok && chal2 == chal, "after por_ni the earlier word was not taken");
    end else begin
      check(ok && chal2 != chal, $sformatf("after %s the earlier word %h was taken", kinds[k], chal
            ));
      repeats++;
      status(st);
      // REPEAT_CNT itself restarts at the reset (a protocol register)
      check(st[27:20] == 8'd1, $sformatf("REPEAT_CNT %0d expected 1", st[27:20]));
    end
  end
  $display(
      "repeat_after_reset: word repeated across rst_ni and trst refused %0d times, taken after por_ni",
      repeats);
endtask

task automatic t_busy_cmds();
  credential_t cred = provider.issue(random_config());
  bit [63:0] chal, st;
  bit ok, opened;
  bit [3:0] codes[3] = '{C_LOAD, C_GETC, C_RESP};
  load_config(cred.config_vec);
  // commands while a fetch is in flight (the source silent)
  u_trng.silent = 1'b1;
  cmd(C_GETC);
  foreach (codes[c]) begin
    cmd(codes[c], {$urandom, $urandom});
    status(st);
    check(st[B_BUSY] && st[B_REFUSED], $sformatf(
          "command %0d while busy not refused: %h", codes[c], st));
  end
  // LOCK while busy: held, the fetch's response cancelled
  cmd(C_LOCK);
  u_trng.silent = 1'b0;
  wait_quiet(ENTROPY_TIMEOUT * 8 + 10_000);
  poll(last_cap);
  check(last_cap[67:64] == TAG_STATUS, "cancelled fetch showed a challenge");
  status(st);
  check(!st[B_CFG], "held LOCK did not reach clk_i");
  // commands in back-off: refused in clk_i
  load_config(cred.config_vec);
  get_challenge(chal, ok);
  begin
    auth_user user = new(cred);
    respond(~user.respond(chal));
  end
  if (MAX_FAIL > 1) begin
    cmd(C_GETC);
    wait_quiet();
    status(st);
    check(st[B_REFUSED] && st[B_BACKOFF], $sformatf("command in back-off: %h", st));
    cmd(C_LOCK);
    wait_quiet();
    status(st);
    check(!st[B_REFUSED], "LOCK in back-off refused");
    wait_backoff();
    full_unlock(cred, opened);
    check(opened, "no unlock after the back-off");
  end
  $display("busy_cmds: refused in tck_i %0d, in clk_i %0d, cancelled %0d", u_pred.n_refused_tck,
           u_pred.n_refused_clk, u_pred.n_cancelled);
endtask

task automatic t_illegal_cmds();
  bit [63:0] st;
  for (int c = 5; c < 16; c++) begin
    cmd(4'(c), {$urandom, $urandom});
    status(st);
    check(st[B_BAD] && !st[B_REFUSED] && !st[B_BUSY], $sformatf("code %0d: %h", c, st));
  end
  cmd(C_NOP);
  status(st);
  check(st[B_BAD], "NOP cleared BAD_CMD");
  cmd(C_GETC);
  wait_quiet();
  poll(last_cap);  // reads the challenge
  status(st);
  check(!st[B_BAD], "a launched command left BAD_CMD");
  // an illegal code while busy
  u_trng.silent = 1'b1;
  cmd(C_GETC);
  cmd(4'd9);
  status(st);
  check(st[B_BAD] && !st[B_REFUSED], "illegal code while busy");
  u_trng.silent = 1'b0;
  wait_quiet(ENTROPY_TIMEOUT * 8 + 10_000);
  $display("illegal_cmds: codes 5..15 set BAD_CMD only");
endtask

// trst, Test-Logic-Reset and rst_ni in each computation
task automatic t_reset_in_comp();
  string kinds[3] = '{"trst", "tlr", "rst"};
  bit [3:0] codes[3] = '{C_LOAD, C_GETC, C_RESP};
  int n = 0;
  foreach (kinds[k]) begin
    foreach (codes[c]) begin
      credential_t cred = provider.issue(random_config(32'hFFFF_FFFF));
      auth_user user = new(cred);
      bit [63:0] chal, pay;
      bit ok, opened;
      int delay;
      if (u_pred.fail_cnt + 1 >= MAX_FAIL || u_pred.lockout) begin
        pulse_reset("por");
        settle();
      end
      wait_backoff();
      pay = cred.config_vec;
      if (codes[c] == C_RESP) begin
        load_config(cred.config_vec);
        get_challenge(chal, ok);
        pay = user.respond(chal);
      end
      u_trng.lat_min = (ENTROPY_TIMEOUT > 64) ? 30 : ENTROPY_TIMEOUT - 6;
      u_trng.lat_max = (ENTROPY_TIMEOUT > 64) ? 60 : ENTROPY_TIMEOUT - 4;
      cmd(codes[c], pay);
      // into the computation: the command accepted (4 edges) and not yet complete
      delay = $urandom_range((u_trng.lat_min < 24) ? u_trng.lat_min + 2 : 28, 6);
      repeat (delay) @(posedge clk);
      if (kinds[k] == "tlr") tlr_pulse();
      else pulse_reset(kinds[k]);
      check(unlock == '0, $sformatf("%s in command %0d left segments open", kinds[k], codes[c]));
      settle();
      wait_quiet(ENTROPY_TIMEOUT * 8 + 10_000);
      check(unlock == '0 || (kinds[k] == "tlr" && !RELOCK_ON_TLR), $sformatf(
            "%s in command %0d: opened afterwards", kinds[k], codes[c]));
      u_trng.lat_min = 0;
      u_trng.lat_max = (ENTROPY_TIMEOUT > 24) ? 20 : ENTROPY_TIMEOUT - 4;
      wait_backoff();
      if (u_pred.fail_cnt + 1 >= MAX_FAIL || u_pred.lockout) begin
        pulse_reset("por");
        settle();
      end
      full_unlock(cred, opened);
      check(opened, $sformatf("no unlock after %s in command %0d", kinds[k], codes[c]));
      cmd(C_LOCK);
      wait_quiet();
      n++;
    end
  end
  $display("reset_in_comp: %0d reset cases, cancelled responses %0d", n, u_pred.n_cancelled);
endtask

// TCK stopped in each computation and in a shift
task automatic t_tck_stop();
  credential_t cred = provider.issue(random_config());
  auth_user user = new(cred);
  bit [63:0] chal;
  bit [67:0] cap;
  bit ok;
  int stops = 0;
  bit [3:0] codes[3] = '{C_LOAD, C_GETC, C_RESP};
  foreach (codes[c]) begin
    bit [63:0] pay = (codes[c] == C_LOAD) ? cred.config_vec : user.respond(chal);
    cmd(codes[c], pay);
    tck_run = 1'b0;
    repeat ($urandom_range(500, 50)) @(posedge clk);
    check(codes[c] != C_RESP || unlock == '0, "opened while TCK stopped");
    tck_run = 1'b1;
    stops++;
    wait_quiet();
    if (codes[c] == C_GETC) begin
      // stop in the middle of the capture scan too
      fork
        poll(cap);
        begin
          repeat (20) @(negedge tck);
          tck_run = 1'b0;
          repeat (200) @(posedge clk);
          tck_run = 1'b1;
          stops++;
        end
      join
      ok   = (cap[67:64] == TAG_CHAL);
      chal = cap[63:0];
      check(ok, "challenge after a TCK stop");
    end
  end
  check(unlock == seg(cred.config_vec), "no unlock after TCK stops");
  $display("tck_stop: %0d stops, unlock_o %h", stops, unlock);
endtask

// The verdict's edge does not depend on the response or the key: RESPONSE
// Update-DR to the response's arrival, from BUSY at a capture on the
// predicted arrival edge (1) and the edge after (0), and unlock_o for matches
task automatic t_verdict_time();
  int n_keys = 6, per_key = 6;
  longint min_rise = 1 << 30, max_rise = 0;
  int busy_hi = 0, busy_lo = 0, n_match = 0;
  tck_half = 10;
  for (int kk = 0; kk < n_keys; kk++) begin
    credential_t cred;
    auth_user user;
    if (kk > 0) begin
      do key = {$urandom, $urandom, $urandom, $urandom}; while (key == '0 || key == '1);
      provider = new(key);
      pulse_reset("por");
      settle();
    end
    cred = provider.issue(random_config());
    user = new(cred);
    load_config(cred.config_vec);
    for (int r = 0; r < per_key; r++) begin
      bit [63:0] chal, resp;
      bit ok;
      bit [67:0] cap;
      bit want_match = (r == per_key - 1) || (u_pred.fail_cnt + 1 >= MAX_FAIL);
      longint upd;
      if (want_match) load_config(cred.config_vec);  // closed, so the rise is this response's
      get_challenge(chal, ok);
      resp = want_match ? user.respond(chal) : {$urandom, $urandom};
      cmd(C_RESP, resp);
      upd = u_pred.last_launch_tck;
      if (want_match) begin
        while (unlock == '0 && u_pred.tck_cnt < upd + 400) @(posedge tck);
        if (u_pred.tck_cnt - upd < min_rise) min_rise = u_pred.tck_cnt - upd;
        if (u_pred.tck_cnt - upd > max_rise) max_rise = u_pred.tck_cnt - upd;
        check(unlock == seg(cred.config_vec), "matched response did not open");
        n_match++;
        wait_quiet();
      end else begin
        // the model's arrival edge for this response, then a capture on it or after it
        bit on_edge = (r % 2 == 0);
        while (!(u_pred.rsp_pend && u_pred.ack_seen)) @(negedge clk);
        // arrival at the 4th tck_i edge after the acknowledge
        begin
          longint arrive = u_pred.ack_tck + 4;
          longint cap_edge = on_edge ? arrive : arrive + 1;
          // capture_en high at cap_edge: set it at the negedge before
          while (u_pred.tck_cnt < cap_edge - 1) @(negedge tck);
          sel = 1'b1;
          cap_en = 1'b1;
          @(negedge tck);
          cap_en = 1'b0;
          for (int i = 0; i < 68; i++) begin
            cap[i]  = scan_out;
            sh_en   = 1'b1;
            scan_in = 1'b0;
            @(negedge tck);
          end
          sh_en = 1'b0;
          up_en = 1'b1;
          @(negedge tck);
          up_en = 1'b0;
          sel   = 1'b0;
          check(cap[B_BUSY] == on_edge, $sformatf(
                "BUSY %b at arrival%s", cap[B_BUSY], on_edge ? "" : "+1"));
          if (on_edge) busy_hi++;
          else busy_lo++;
        end
        wait_quiet();
        wait_backoff();
      end
    end
  end
  $display(
      "verdict_time: %0d keys, %0d responses: BUSY high at the predicted arrival edge in %0d, low one edge later in %0d; Update-DR to unlock_o rise %0d..%0d tck_i edges over %0d matches",
      n_keys, n_keys * per_key, busy_hi, busy_lo, min_rise, max_rise, n_match);
  check(min_rise == max_rise, "verdict edge varies");
endtask

// Full unlock at TCK = clk_i = 50 MHz: computations within 200 clk_i cycles
// after the last Update-DR (bounded above by the unlock_o rise)
task automatic t_unlock_figure();
  realtime worst = 0, worst_total = 0;
  tck_half = 10;
  for (int n = 0; n < 20; n++) begin
    credential_t cred = provider.issue(random_config(32'hFFFF_FFFF));
    auth_user user = new(cred);
    bit [63:0] chal;
    bit ok;
    realtime t0, t_upd, t_open, total = 0;
    u_trng.lat_max = 10;
    t0 = $realtime;
    cmd(C_LOAD, cred.config_vec);
    t_upd = u_pred.last_launch_time;
    wait_quiet();
    total += u_pred.last_arrival_time - t_upd;
    cmd(C_GETC);
    t_upd = u_pred.last_launch_time;
    wait_quiet();
    total += u_pred.last_arrival_time - t_upd;
    poll(last_cap);
    chal = last_cap[63:0];
    cmd(C_RESP, user.respond(chal));
    t_upd = u_pred.last_launch_time;
    while (unlock == '0 && $realtime - t_upd < 100_000) @(posedge tck);
    t_open = $realtime;
    total += t_open - t_upd;
    check(unlock == seg(cred.config_vec), "figure run did not open");
    if (t_open - t_upd > worst) worst = t_open - t_upd;
    if (total > worst_total) worst_total = total;
    wait_quiet();
    cmd(C_LOCK);
    wait_quiet();
  end
  $display(
      "unlock_figure: last Update-DR to unlock_o rise worst %0.1f clk_i cycles (target: computations within 200); the three commands' Update-DR to response together worst %0.1f cycles",
      worst / 20.0, worst_total / 20.0);
  check(worst / 20.0 <= 200.0, "full unlock over 200 clk_i cycles");
endtask

// Random scans, commands, TCK periods and stops, resets throughout
task automatic t_random_ops();
  int n_ops = 400;
  int counts[12];
  int periods[6] = '{10, 14, 20, 26, 50, 80};
  credential_t creds[4];
  bit [63:0] chal;
  bit ok, opened;
  void'($value$plusargs("ops=%d", n_ops));
  foreach (creds[i]) creds[i] = provider.issue(random_config());
  u_trng.noise = 1'b1;
  pause_pct = 5;
  for (int op = 0; op < n_ops; op++) begin
    int kind = $urandom_range(11, 0);
    counts[kind]++;
    case (kind)
      0, 1: begin
        if (u_pred.fail_cnt + 1 < MAX_FAIL && !u_pred.lockout && u_pred.backoff_rem == 0) begin
          full_unlock(creds[$urandom_range(3, 0)], opened, 1'b0);
        end
      end
      2: begin
        bit [67:0] cap;
        // a partial scan: NOP, GET_CHALLENGE, LOCK or an illegal code
        bit [3:0] codes[5] = '{C_NOP, C_GETC, C_LOCK, 4'd7, 4'd12};
        int n = $urandom_range(67, 4);
        bit [67:0] w = {$urandom, $urandom, $urandom};
        bit [3:0] c = codes[$urandom_range(4, 0)];
        for (int i = 0; i < 4; i++) w[n-4+i] = c[i];
        scan(w, cap, n);
      end
      3: cmd(C_LOAD, creds[$urandom_range(3, 0)].config_vec);
      4: cmd(C_GETC);
      5:
      if (u_pred.fail_cnt + 1 < MAX_FAIL && BACKOFF_BASE <= 1024) cmd(C_RESP, {$urandom, $urandom});
      6: cmd(C_LOCK);
      7: begin
        string kinds[4] = '{"trst", "rst", "trst", "por"};
        if ($urandom_range(2, 0) == 0) tlr_pulse();
        else begin
          pulse_reset(kinds[$urandom_range(3, 0)], $urandom_range(200, 10));
          settle();
        end
      end
      8: tck_half = periods[$urandom_range(5, 0)];
      9: begin
        tck_run = 1'b0;
        repeat ($urandom_range(300, 5)) @(posedge clk);
        tck_run = 1'b1;
      end
      10: u_trng.queue.push_back(u_trng.last_word);
      default: begin
        bit [67:0] cap;
        poll(cap);
      end
    endcase
    if (u_pred.lockout) begin
      pulse_reset("por");
      settle();
    end
    if ($urandom_range(3, 0) == 0) begin
      wait_quiet(ENTROPY_TIMEOUT * 8 + 10_000);
      wait_backoff();
    end
  end
  wait_quiet(ENTROPY_TIMEOUT * 8 + 10_000);
  $display(
      "random_ops: %0d operations (unlocks %0d, partial scans %0d, resets %0d, TCK changes %0d, stops %0d)",
      n_ops, counts[0] + counts[1], counts[2], counts[7], counts[8], counts[9]);
endtask

// TCK stopped while a challenge fetch waits for the entropy source: the fetch
// completes in clk_i and its challenge is shown after TCK resumes; the
// response to it then opens the configuration's segments
task automatic t_tck_stop_fetch();
  credential_t cred = provider.issue(random_config());
  auth_user user = new(cred);
  bit [63:0] chal;
  bit [67:0] cap;
  int stops = 0;
  load_config(cred.config_vec);
  for (int n = 0; n < 3; n++) begin
    longint fetch_start;
    u_trng.lat_min = (ENTROPY_TIMEOUT > 400) ? 120 : ENTROPY_TIMEOUT / 2;
    u_trng.lat_max = (ENTROPY_TIMEOUT > 400) ? 200 : ENTROPY_TIMEOUT / 2 + 2;
    cmd(C_GETC);
    tck_run = 1'b0;
    while (u_pred.st != 4'd3) @(posedge clk);  // FETCH (section 6.1)
    fetch_start = u_pred.clk_cnt;
    while (ent_req) @(posedge clk);
    check(u_pred.clk_cnt - fetch_start >= 32, "fetch ended before the stop was long");
    repeat ($urandom_range(200, 20)) @(posedge clk);
    check(unlock == '0, "opened while TCK stopped");
    tck_run = 1'b1;
    stops++;
    wait_quiet();
    poll(cap);
    chal = cap[63:0];
    check(cap[67:64] == TAG_CHAL, "no challenge after a TCK stop in the fetch");
  end
  u_trng.lat_min = 0;
  u_trng.lat_max = (ENTROPY_TIMEOUT > 24) ? 20 : ENTROPY_TIMEOUT - 4;
  respond(user.respond(chal));
  check(unlock == seg(cred.config_vec), "no unlock after the stopped fetches");
  $display("tck_stop_fetch: %0d stops in a fetch, unlock_o %h", stops, unlock);
endtask

// Test-Logic-Reset with segments open (section 9): RELOCK_ON_TLR closes
// every segment at once, otherwise the open set stays; the status word's
// OPEN field follows unlock_o
task automatic t_tlr_relock();
  int closed = 0;
  for (int n = 0; n < 4; n++) begin
    credential_t cred = provider.issue(random_config($urandom | 32'h1));
    bit [63:0] st;
    bit opened;
    full_unlock(cred, opened);
    check(opened, "no unlock before the Test-Logic-Reset");
    tlr_pulse();
    repeat (2) @(negedge tck);
    if (RELOCK_ON_TLR) check(unlock == '0, $sformatf("Test-Logic-Reset left %h open", unlock));
    else check(unlock == seg(cred.config_vec), "Test-Logic-Reset closed with RELOCK_ON_TLR 0");
    if (unlock == '0) closed++;
    status(st);
    check(st[32+:SEG_W] == unlock, $sformatf("OPEN field %h, unlock_o %h", st[32+:SEG_W], unlock));
    cmd(C_LOCK);
    wait_quiet();
  end
  $display("tlr_relock: %0d of 4 Test-Logic-Resets closed the open segments (RELOCK_ON_TLR %0d)",
           closed, RELOCK_ON_TLR);
endtask

// Resets of 0.2 to 45 ns (section 4: a pulse of any width reaches the clk_i
// end): trst_ni or rst_ni low at phases swept over the clk_i period (never
// in an edge's time step: edges of both clocks are at whole ns, the pulses
// start and end at fractions), into each computation and while idle; every
// captured bit is checked by the predictor, and the full unlock works after
// every pulse. Then the directed check of sections 8 and 12: a wrong
// RESPONSE's verdict is counted by the guard exactly when the clear lands at
// or after the verdict edge V (the second clk_i edge after the fall, at
// which the guard samples before the clear), and never twice.
task automatic short_pulse(string which, real hold_ns);
  case (which)
    "trst":  trst_n = 1'b0;
    default: rst_n = 1'b0;
  endcase
  #(hold_ns);
  trst_n = 1'b1;
  rst_n  = 1'b1;
endtask

// Time of clk_i rising edge k (edges at 10 + 20(k-1) ns, k from 1)
function automatic realtime clk_edge_time(longint k);
  return 10.0 + 20.0 * (k - 1);
endfunction

task automatic t_short_reset_pulse();
  real widths[13] = '{0.2, 0.5, 1.0, 3.0, 7.0, 9.9, 10.1, 15.0, 19.9, 20.1, 25.0, 35.0, 45.0};
  string kinds[2] = '{"trst", "rst"};
  bit [3:0] codes[4] = '{C_LOAD, C_GETC, C_RESP, C_NOP};
  int n_pulses = 0, n_counted = 0, n_not = 0;
  credential_t cred = provider.issue(random_config());
  auth_user user = new(cred);
  bit opened;
  // (1) pulses at swept phases, in each computation and while idle
  foreach (widths[w]) begin
    foreach (kinds[k]) begin
      bit [3:0] code = codes[(w+k)%4];
      bit [63:0] chal, pay;
      bit  ok;
      real phase;
      if (u_pred.fail_cnt + 1 >= MAX_FAIL || u_pred.lockout) begin
        pulse_reset("por");
        settle();
      end
      wait_backoff();
      pay = cred.config_vec;
      if (code == C_RESP) begin
        load_config(cred.config_vec);
        get_challenge(chal, ok);
        pay = user.respond(chal);
      end
      if (code != C_NOP) cmd(code, pay);
      repeat ($urandom_range(30, 0)) @(posedge clk);
      // the phase after an edge: 0.1 to 19.9 ns, off whole ns
      phase = 0.137 + (((w * 2 + k) * 7) % 20) + ((w % 2) ? 0.5 : 0.0);
      if (phase > 19.9) phase = 19.6;
      #(phase);
      short_pulse(kinds[k], widths[w]);
      n_pulses++;
      check(unlock == '0, $sformatf("%s pulse of %0.1f ns left segments open", kinds[k], widths[w]
            ));
      settle();
      wait_quiet(ENTROPY_TIMEOUT * 8 + 10_000);
      wait_backoff();
      if (u_pred.fail_cnt + 1 >= MAX_FAIL || u_pred.lockout) begin
        pulse_reset("por");
        settle();
      end
      full_unlock(cred, opened);
      check(opened, $sformatf(
            "no unlock after a %s pulse of %0.1f ns in command %0d", kinds[k], widths[w], code));
      cmd(C_LOCK);
      wait_quiet();
    end
  end
  // (2) a wrong RESPONSE with the pulse's first edge at V + d
  for (int d = -4; d <= 3; d++) begin
    foreach (kinds[k]) begin
      bit [63:0] chal, st0, st;
      bit ok;
      longint v_edge;
      realtime t_fall;
      real wd;
      int f0;
      bit counted;
      if (u_pred.fail_cnt + 1 >= MAX_FAIL || u_pred.lockout) begin
        pulse_reset("por");
        settle();
      end
      wait_backoff();
      load_config(cred.config_vec);
      get_challenge(chal, ok);
      status(st0);
      f0 = st0[19:16];
      cmd(C_RESP, user.respond(chal) ^ 64'h1);
      while (!(u_pred.last_accept_cmd == C_RESP && u_pred.last_accept_edge > u_pred.clk_cnt - 30))
      @(posedge clk);
      // RESPONSE accepted at edge R; verify completes at R + 33, V = R + 34
      v_edge = u_pred.last_accept_edge + 34;
      wd = widths[$urandom_range(12, 0)];
      t_fall = clk_edge_time(v_edge + d - 1) + 0.137 + $urandom_range(19, 0);
      if (t_fall <= $realtime) begin
        check(0, "verdict check: the fall time already past");
        continue;
      end
      #(t_fall - $realtime);
      short_pulse(kinds[k], wd);
      settle();
      wait_quiet(ENTROPY_TIMEOUT * 8 + 10_000);
      status(st);
      // the clear at the second edge after the fall, V + d + 1: counted iff
      // that is not before V
      counted = (d + 1 >= 0);
      check(st[19:16] == f0 + (counted ? 1 : 0), $sformatf(
            "%s pulse of %0.1f ns, first edge after it at V%s%0d: fail count %0d -> %0d, expected +%0d",
            kinds[k],
            wd,
            d < 0 ? "-" : "+",
            d < 0 ? -d : d,
            f0,
            st[19:16],
            counted
            ));
      if (st[19:16] == f0 + 1) n_counted++;
      else n_not++;
      check(unlock == '0, "a wrong response opened");
      $display("short_reset_pulse: %s %0.1f ns, first edge after the fall V%s%0d: verdict %s",
               kinds[k], wd, d < 0 ? "-" : "+", d < 0 ? -d : d,
               (st[19:16] == f0 + 1) ? "counted once" : "not counted");
      wait_backoff();
    end
  end
  check(n_counted > 0 && n_not > 0, "the verdict sweep did not reach both sides of the clear");
  $display(
      "short_reset_pulse: %0d pulses of 0.2 to 45 ns; wrong responses: %0d counted once, %0d not counted (clear before V); %0d clears of the clk_i end",
      n_pulses, n_counted, n_not, u_pred.n_join_clears);
endtask

task automatic run_test(string name);
  case (name)
    "flow_open": t_flow_open();
    "replay": t_replay();
    "other_config": t_other_config();
    "no_challenge": t_no_challenge();
    "brute_force": t_brute_force();
    "lockout_resets": t_lockout_resets();
    "no_key_zeros", "no_key_ones": t_no_key();
    "no_entropy": t_no_entropy();
    "repeat_entropy": t_repeat_entropy();
    "busy_cmds": t_busy_cmds();
    "repeat_after_reset": t_repeat_after_reset();
    "illegal_cmds": t_illegal_cmds();
    "reset_in_comp": t_reset_in_comp();
    "tck_stop": t_tck_stop();
    "tck_stop_fetch": t_tck_stop_fetch();
    "tlr_relock": t_tlr_relock();
    "verdict_time": t_verdict_time();
    "unlock_figure": t_unlock_figure();
    "random_ops": t_random_ops();
    "short_reset_pulse": t_short_reset_pulse();
    default: begin
      errors++;
      $display("unknown test %s", name);
    end
  endcase
endtask
