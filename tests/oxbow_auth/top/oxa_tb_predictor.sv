// oxa_tb_predictor: cycle model of oxbow_auth written from its specification,
// stepped at every tck_i and clk_i rising edge with the port values sampled
// there. It predicts unlock_o at every tck_i edge, entropy_req_o at every
// clk_i edge and every captured bit on scan_out_o: tags, challenge and the
// tck_i fields exactly; the clk_i fields of the status word (section 7.2
// gives the snapshot no fixed latency) as one of the values the clk_i side
// held in the last 12 tck_i edges plus 10 clk_i cycles before the capture.
module oxa_tb_predictor
  import oxbow_auth_model_pkg::*;
#(
    parameter int unsigned SEG_W           = 8,
    parameter int unsigned MAX_FAIL        = 3,
    parameter int unsigned BACKOFF_BASE    = 256,
    parameter int unsigned ENTROPY_TIMEOUT = 1024,
    parameter bit          RELOCK_ON_TLR   = 1'b1
) (
    input logic             tck_i,
    input logic             trst_ni,
    input logic             scan_in_i,
    input logic             scan_out_o,
    input logic             select_i,
    input logic             capture_en_i,
    input logic             shift_en_i,
    input logic             update_en_i,
    input logic             scan_reset_i,
    input logic             clk_i,
    input logic             rst_ni,
    input logic             por_ni,
    input logic [    127:0] key_i,
    input logic             entropy_req_o,
    input logic             entropy_valid_i,
    input logic [     63:0] entropy_i,
    input logic [SEG_W-1:0] unlock_o
);
  timeunit 1ns; timeprecision 1ps;

  // Commands, tags, states and status bits of the specification (5.1, 5.3, 6.1)
  localparam bit [3:0] C_NOP = 4'd0, C_LOAD = 4'd1, C_GETC = 4'd2, C_RESP = 4'd3, C_LOCK = 4'd4;
  localparam bit [3:0] TAG_STATUS = 4'h5, TAG_CHAL = 4'hA;
  localparam bit [3:0] S_IDLE = 4'd0, S_SSAK_LO = 4'd1, S_SSAK_HI = 4'd2, S_FETCH = 4'd3;
  localparam bit [3:0] S_VERIFY = 4'd4, S_VERDICT = 4'd5;
  localparam bit [31:0] C_FIELD_MASK = 32'hFFFF_39EF;  // status bits 31:0 from clk_i
  localparam bit [31:0] RESET_SNAP = 32'h1000_0000;  // VERSION = 1, rest 0
  localparam int HIST_N = 64;

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------
  int errors = 0;
  longint clk_cnt = 0;  // clk_i rising edges since time 0
  longint tck_cnt = 0;  // tck_i rising edges since time 0
  int c_field_checks = 0;
  int bit_checks = 0;
  bit enable_checks = 1'b0;  // set by the bench after the first reset
  bit trace = 1'b0;
  initial trace = $test$plusargs("trace");

  function automatic void fail_msg(string msg);
    errors++;
    if (errors <= 20) $display("%0t PREDICTOR MISMATCH: %s", $realtime, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Reset synchronizers (section 4): active at the third edge after release
  // ---------------------------------------------------------------------------
  wire any_rst_n = trst_ni && rst_ni && por_ni;
  int tck_rel = 0, clk_rel = 0, por_rel = 0;
  // xrst_clk_n (section 4): por_ni asserts it at once; a fall of trst_ni AND
  // rst_ni sets a pending flag at once (j_pend), held until the clk_i end is
  // in reset; the first clk_i edge that samples the flag captures it (j_cap
  // low), the clk_i end clears at the second (j_run low); the flag falls at
  // the first edge with the end in reset and trst_ni AND rst_ni high, and the
  // end releases two edges after that. Until the clear the clk_i side runs on.
  wire j_pulse_n = trst_ni && rst_ni;
  bit j_pend = 1'b1, j_cap = 1'b0, j_run = 1'b0;
  int n_join_clears = 0;
  always @(negedge j_pulse_n) j_pend = 1'b1;

  // ---------------------------------------------------------------------------
  // tck_i side state
  // ---------------------------------------------------------------------------
  bit [67:0] sr;
  bit [1:0] sr_org[68];  // 0 unknown, 1 exact, 2 clk_i field bit (index sr_cidx)
  int sr_cidx[68];
  bit busy_q, refused_q, bad_q, show_q, cancel_q, held_q;
  bit [63:0] chal_q;
  bit [SEG_W-1:0] open_q;
  bit cap_chal;  // this scan's Capture-DR loaded the challenge
  // captured clk_i fields: candidates and what was seen of them
  bit [31:0] cand[$];
  bit [31:0] obs_val, obs_mask;
  bit cand_open = 1'b0;
  // command crossing
  bit launch_pend;
  int launch_edges;
  bit [67:0] launch_word;
  bit rsp_pend;  // response waiting in clk_i after completion (ack at D+1)
  bit ack_seen;
  int ack_edges;
  longint ack_tck;  // tck_i edges counted when the acknowledge was given
  bit rsp_refused, rsp_match, rsp_chal;
  bit [63:0] rsp_word;
  longint tck_hist[16];  // times of the last tck_i edges

  // ---------------------------------------------------------------------------
  // clk_i side state
  // ---------------------------------------------------------------------------
  bit [3:0] st;
  bit [63:0] cfg, resp_q, p_chal, last_ent;
  bit [127:0] ssak;
  bit cfg_loaded, chal_valid, last_match, no_entropy, ent_req, resp_ok;
  bit last_ent_valid;  // with last_ent: reset by por_ni only (section 6.3)
  bit [7:0] repeat_cnt;
  longint acc_edge, done_edge;
  bit [3:0] cur_cmd;
  bit verdict_pend_match, verdict_pend_fail;
  // guard
  bit [3:0] fail_cnt;
  longint backoff_rem;
  bit lockout;
  // status history of the clk_i fields
  bit [31:0] hist_val[$];
  realtime hist_t[$];

  // Events for the tests
  longint last_accept_edge, last_done_edge, last_verdict_edge;
  bit [3:0] last_accept_cmd;
  bit last_accept_refused;
  int n_accepted = 0, n_refused_clk = 0, n_refused_tck = 0, n_verdicts = 0, n_matches = 0;
  int n_arrivals = 0, n_cancelled = 0, n_timeouts = 0, n_repeats_seen = 0;
  longint last_launch_tck;
  realtime last_launch_time, last_arrival_time;
  longint last_arrival_tck;
  bit [3:0] last_launch_cmd;
  longint backoff_n_last;

  function automatic bit no_key();
    return (key_i == '0) || (key_i == '1);
  endfunction

  function automatic bit [31:0] cword();
    bit [31:0] w = '0;
    w[3:0]   = st;
    w[5]     = lockout;
    w[6]     = backoff_rem > 0;
    w[7]     = no_key();
    w[8]     = no_entropy;
    w[11]    = cfg_loaded;
    w[12]    = chal_valid;
    w[13]    = last_match;
    w[19:16] = fail_cnt;
    w[27:20] = repeat_cnt;
    w[31:28] = 4'h1;
    return w;
  endfunction

  function automatic void hist_push(bit [31:0] v);
    if (hist_val.size() == 0 || hist_val[$] != v) begin
      hist_val.push_back(v);
      hist_t.push_back($realtime);
      if (hist_val.size() > HIST_N) begin
        void'(hist_val.pop_front());
        void'(hist_t.pop_front());
      end
    end
  endfunction

  // Values of the clk_i fields the snapshot may show at a capture now
  function automatic void candidates();
    realtime t_lo = $realtime - 200.0;
    cand.delete();
    if (tck_cnt >= 12) t_lo = tck_hist[(tck_cnt-12)%16] - 200.0;
    for (int i = 0; i < hist_val.size(); i++) begin
      realtime t_end = (i + 1 < hist_val.size()) ? hist_t[i+1] : $realtime + 1.0;
      if (t_end > t_lo) cand.push_back(hist_val[i]);
    end
  endfunction

  function automatic void close_capture();
    if (cand_open && obs_mask != 0) begin
      bit ok = 1'b0;
      foreach (cand[i]) if (((cand[i] ^ obs_val) & obs_mask) == 0) ok = 1'b1;
      c_field_checks++;
      if (!ok && enable_checks)
        fail_msg($sformatf(
                 "status clk_i fields seen %h (mask %h) match none of %p", obs_val, obs_mask, cand
                 ));
    end
    cand_open = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Resets
  // ---------------------------------------------------------------------------
  function automatic void reset_tck_side();
    busy_q = 0;
    refused_q = 0;
    bad_q = 0;
    show_q = 0;
    cancel_q = 0;
    held_q = 0;
    chal_q = '0;
    open_q = '0;
    cap_chal = 0;
    close_capture();
    foreach (sr_org[i]) sr_org[i] = 0;
    launch_pend = 0;
    rsp_pend = 0;
    ack_seen = 0;
  endfunction

  function automatic void reset_clk_side();
    st = S_IDLE;
    cfg = '0;
    resp_q = '0;
    p_chal = '0;
    ssak = '0;
    cfg_loaded = 0;
    chal_valid = 0;
    last_match = 0;
    no_entropy = 0;
    ent_req = 0;
    resp_ok = 0;
    repeat_cnt = '0;
    verdict_pend_match = 0;
    verdict_pend_fail = 0;
  endfunction

  function automatic void reset_guard();
    last_ent = '0;
    last_ent_valid = 0;
    fail_cnt = '0;
    backoff_rem = 0;
    lockout = 0;
  endfunction

  initial begin
    reset_tck_side();
    reset_clk_side();
    reset_guard();
  end

  always @(negedge any_rst_n) begin
    if (trace)
      $display("%0t model: reset trst %b rst %b por %b", $realtime, trst_ni, rst_ni, por_ni);
    reset_tck_side();
    // por_ni clears the clk_i end at once; trst_ni or rst_ni at the join's
    // clear edge (clk_edge)
    if (!por_ni) begin
      reset_clk_side();
      j_cap = 1'b0;
      j_run = 1'b0;
    end
    tck_rel = 0;
    clk_rel = 0;
    hist_push(RESET_SNAP);
    hist_push(cword());
  end

  always @(negedge por_ni) begin
    reset_guard();
    por_rel = 0;
    hist_push(cword());
  end

  // ---------------------------------------------------------------------------
  // clk_i edge
  // ---------------------------------------------------------------------------
  function automatic void complete(bit refused, bit match, bit chal, bit [63:0] word);
    // a completion between a reset pulse and the clk_i end's clear belongs
    // to a command from before the reset: no response reaches tck_i
    rsp_pend = !j_pend;
    ack_seen = 0;
    rsp_refused = refused;
    rsp_match = match;
    rsp_chal = chal;
    rsp_word = word;
    done_edge = clk_cnt;
    last_done_edge = clk_cnt;
    if (trace)
      $display("%0t model: complete refused %b match %b chal %b", $realtime, refused, match, chal);
  endfunction

  always @(posedge clk_i) clk_edge();

  task automatic clk_edge();
    bit proto_active, guard_active, j_clear;
    bit v_match, v_fail;
    bit pend_n, cap_n, run_n;
    // the guard's registers as the protocol samples them at this edge
    bit lockout_pre = lockout;
    bit backoff_pre = backoff_rem > 0;
    clk_cnt++;
    // the join, with the values before the edge
    pend_n = j_pend && !(j_pulse_n && !j_run);
    cap_n = por_ni && !j_pend;
    run_n = por_ni && j_cap;
    j_clear = j_run && !run_n;
    proto_active = j_run;
    j_pend = pend_n;
    j_cap = cap_n;
    j_run = run_n;
    guard_active = por_ni && por_rel >= 2;
    if (any_rst_n && clk_rel < 2) clk_rel++;
    if (por_ni && por_rel < 2) por_rel++;
    // entropy_req_o is the register of the previous edge
    if (enable_checks && any_rst_n && entropy_req_o !== ent_req)
      fail_msg($sformatf("entropy_req_o %b expected %b", entropy_req_o, ent_req));
    // the guard samples the verdict pulses of the cycle after D
    v_match = verdict_pend_match;
    v_fail  = verdict_pend_fail;
    if (guard_active) begin
      if (backoff_rem > 0) backoff_rem--;
      if (proto_active && v_match) fail_cnt = 0;
      else if (proto_active && v_fail) begin
        int f = (fail_cnt < MAX_FAIL) ? fail_cnt + 1 : MAX_FAIL;
        fail_cnt = 4'(f);
        if (f >= MAX_FAIL) lockout = 1;
        else begin
          backoff_rem = longint'(BACKOFF_BASE) << f;
          backoff_n_last = backoff_rem;
        end
        last_verdict_edge = clk_cnt;
      end
      if (proto_active && v_match) last_verdict_edge = clk_cnt;
    end
    verdict_pend_match = 0;
    verdict_pend_fail  = 0;
    if (j_clear) begin
      // the clear lands at this edge: the guard above has sampled the
      // verdict pulses before it
      n_join_clears++;
      reset_clk_side();
      rsp_pend = 0;
      ack_seen = 0;
    end else if (proto_active) begin
      // the crossing acknowledges at D+1
      if (rsp_pend && !ack_seen && clk_cnt == done_edge + 1) begin
        ack_seen  = 1;
        ack_edges = 0;
        ack_tck   = tck_cnt;
      end
      if (launch_pend) launch_edges++;
      case (st)
        S_IDLE: begin
          if (launch_pend && launch_edges >= 4) begin
            bit [3:0] cmd = launch_word[67:64];
            bit [63:0] pay = launch_word[63:0];
            bit refuse;
            launch_pend = 0;
            acc_edge = clk_cnt;
            last_accept_edge = clk_cnt;
            if (trace)
              $display("%0t model: accept cmd %0d at clk edge %0d", $realtime, cmd, clk_cnt);
            last_accept_cmd = cmd;
            cur_cmd = cmd;
            n_accepted++;
            // refusal uses the guard's registers before this edge
            refuse = (cmd != C_LOCK) && (lockout_pre || backoff_pre || no_key());
            last_accept_refused = refuse;
            if (refuse) begin
              n_refused_clk++;
              complete(1, 0, 0, '0);
            end else begin
              case (cmd)
                C_LOCK: begin
                  cfg_loaded = 0;
                  chal_valid = 0;
                  ssak = '0;
                  p_chal = '0;
                  complete(0, 0, 0, '0);
                end
                C_LOAD: begin
                  cfg = pay;
                  cfg_loaded = 0;
                  chal_valid = 0;
                  st = S_SSAK_LO;
                end
                C_GETC: begin
                  chal_valid = 0;
                  st = S_FETCH;
                  ent_req = 1;
                end
                C_RESP: begin
                  resp_ok = cfg_loaded && chal_valid;
                  chal_valid = 0;
                  resp_q = pay;
                  st = S_VERIFY;
                end
                default: fail_msg($sformatf("command %0d reached clk_i", cmd));
              endcase
            end
          end
        end
        S_SSAK_LO:
        if (clk_cnt == acc_edge + 33) begin
          ssak[127:64] = present_model::encrypt(cfg, key_i, 128);
          st = S_SSAK_HI;
        end
        S_SSAK_HI:
        if (clk_cnt == acc_edge + 66) begin
          ssak[63:0] = present_model::encrypt(~cfg, key_i, 128);
          cfg_loaded = 1;
          st = S_IDLE;
          complete(0, 0, 0, '0);
        end
        S_FETCH: begin
          bit taken = 0;
          if (entropy_valid_i) begin
            if (last_ent_valid && entropy_i == last_ent) begin
              if (repeat_cnt != 8'hFF) repeat_cnt++;
              n_repeats_seen++;
            end else begin
              last_ent = entropy_i;
              last_ent_valid = 1;
              p_chal = entropy_i;
              chal_valid = 1;
              no_entropy = 0;
              taken = 1;
              st = S_IDLE;
              ent_req = 0;
              complete(0, 0, 1, entropy_i);
            end
          end
          if (!taken && clk_cnt == acc_edge + ENTROPY_TIMEOUT) begin
            no_entropy = 1;
            st = S_IDLE;
            ent_req = 0;
            n_timeouts++;
            complete(0, 0, 0, '0);
          end
        end
        S_VERIFY:
        if (clk_cnt == acc_edge + 33) begin
          bit m = resp_ok && (present_model::encrypt(p_chal, ssak, 128) == resp_q);
          bit [63:0] w = '0;
          last_match = m;
          st = S_VERDICT;
          n_verdicts++;
          if (m) begin
            n_matches++;
            w[SEG_W-1:0] = cfg[SEG_W-1:0];
          end
          verdict_pend_match = m;
          verdict_pend_fail  = !m;
          complete(0, m, 0, w);
        end
        S_VERDICT: st = S_IDLE;
        default:   ;
      endcase
    end
    hist_push(cword());
  endtask

  // ---------------------------------------------------------------------------
  // tck_i edge
  // ---------------------------------------------------------------------------
  function automatic bit [63:0] status_word(bit busy, bit refused, bit bad, bit [SEG_W-1:0] open);
    bit [63:0] w = '0;
    w[4] = busy;
    w[9] = refused;
    w[10] = bad;
    w[32+:SEG_W] = open;
    return w;
  endfunction

  function automatic void launch(bit [67:0] word);
    launch_pend = 1;
    launch_edges = 0;
    launch_word = word;
    last_launch_tck = tck_cnt;
    last_launch_time = $realtime;
    last_launch_cmd = word[67:64];
    if (trace) $display("%0t model: launch cmd %0d", $realtime, word[67:64]);
  endfunction

  always @(posedge tck_i) tck_edge();

  task automatic tck_edge();
    bit active;
    // registers before this edge (capture and acceptance read these)
    bit busy0 = busy_q, refused0 = refused_q, bad0 = bad_q, show0 = show_q;
    bit [63:0] chal0 = chal_q;
    bit [SEG_W-1:0] open0 = open_q;
    tck_cnt++;
    tck_hist[tck_cnt%16] = $realtime;
    active = any_rst_n && tck_rel >= 2;
    if (any_rst_n && tck_rel < 2) tck_rel++;
    if (active) begin
      bit cap = select_i && capture_en_i;
      bit sh = select_i && shift_en_i;
      bit up = select_i && update_en_i;
      bit tlr = scan_reset_i;
      bit arrive = 0;
      bit [3:0] ucmd = sr[67:64];
      bit [SEG_W-1:0] open_d = open_q;
      bit open_clr = 0, open_set = 0;
      bit show_set = 0, show_clr = 0;
      bit lock_here = up && (ucmd == C_LOCK);
      bit tlr_cancel = tlr && RELOCK_ON_TLR;
      // scan output: bit 0 of the shift register
      if (enable_checks && sr_org[0] == 1) begin
        bit_checks++;
        if (scan_out_o !== sr[0])
          fail_msg($sformatf("scan_out_o %b expected %b", scan_out_o, sr[0]));
      end
      if (sr_org[0] == 2 && sh && cand_open) begin
        obs_val[sr_cidx[0]]  = scan_out_o;
        obs_mask[sr_cidx[0]] = 1'b1;
      end
      // the response crossing: 4th tck_i edge after the acknowledge
      if (rsp_pend && ack_seen) begin
        ack_edges++;
        if (ack_edges == 4) begin
          arrive   = 1;
          rsp_pend = 0;
          ack_seen = 0;
          n_arrivals++;
          last_arrival_time = $realtime;
          last_arrival_tck  = tck_cnt;
        end
      end
      if (arrive) begin
        if (cancel_q || lock_here || tlr_cancel) n_cancelled++;
        else begin
          if (rsp_refused) refused_q = 1;
          if (rsp_chal) begin
            chal_q   = rsp_word;
            show_set = 1;
          end
          if (rsp_match) begin
            open_set = 1;
            open_d   = rsp_word[SEG_W-1:0];
          end
        end
        cancel_q = 0;
        if (held_q) begin
          held_q = 0;
          launch({C_LOCK, 64'h0});
        end else busy_q = 0;
      end
      if (up) begin
        if (cap_chal) show_clr = 1;
        case (ucmd)
          C_NOP:   ;
          C_LOAD, C_GETC, C_RESP: begin
            // BUSY as before this edge: refused also at the arrival edge
            if (busy0) begin
              refused_q = 1;
              n_refused_tck++;
            end else begin
              launch(sr);
              busy_q = 1;
              refused_q = 0;
              bad_q = 0;
              show_clr = 1;
              if (ucmd == C_LOAD) open_clr = 1;
            end
          end
          C_LOCK: begin
            open_clr = 1;
            refused_q = 0;
            bad_q = 0;
            show_clr = 1;
            if (!busy0 || arrive) begin
              if (!(arrive && launch_pend && last_launch_tck == tck_cnt)) launch({C_LOCK, 64'h0});
              busy_q = 1;
            end else begin
              cancel_q = 1;
              held_q   = 1;
            end
          end
          default: bad_q = 1;
        endcase
        cap_chal = 0;
        close_capture();
      end
      if (tlr) begin
        show_clr = 1;
        if (RELOCK_ON_TLR) begin
          open_clr = 1;
          if (busy_q && !arrive) cancel_q = 1;
        end
      end
      if (cap) begin
        bit [67:0] w;
        close_capture();
        cap_chal = show0;
        if (show0) begin
          w = {TAG_CHAL, chal0};
          foreach (sr_org[i]) sr_org[i] = 1;
        end else begin
          candidates();
          w = {TAG_STATUS, status_word(busy0, refused0, bad0, open0)};
          for (int i = 0; i < 68; i++) begin
            if (i < 32 && C_FIELD_MASK[i]) begin
              sr_org[i] = 2;
              sr_cidx[i] = i;
              w[i] = cand[cand.size()-1][i];
            end else sr_org[i] = 1;
          end
          obs_val   = '0;
          obs_mask  = '0;
          cand_open = 1;
        end
        sr = w;
      end else if (sh) begin
        for (int i = 0; i < 67; i++) begin
          sr[i] = sr[i+1];
          sr_org[i] = sr_org[i+1];
          sr_cidx[i] = sr_cidx[i+1];
        end
        sr[67] = scan_in_i;
        sr_org[67] = 1;
      end
      if (show_set) show_q = 1;
      else if (show_clr) show_q = 0;
      if (open_clr) open_q = '0;
      else if (open_set) open_q = open_d;
    end
  endtask

  // unlock_o compared with the model in the middle of every tck_i and clk_i cycle
  always @(negedge tck_i or negedge clk_i) begin
    if (enable_checks && unlock_o !== open_q)
      fail_msg($sformatf("unlock_o %h expected %h", unlock_o, open_q));
  end

  // Test helpers
  function automatic bit quiet();
    return !busy_q && !launch_pend && !rsp_pend && st == S_IDLE && !held_q;
  endfunction
  function automatic bit [31:0] model_cword();
    return cword();
  endfunction
endmodule
