// oxbow_ijtag_tb_pkg: independent model of the oxbow_ijtag TAP and network,
// written from doc/oxbow_ijtag.rst (sections 5 to 10 and 16) and, for the lock
// mode AUTH, doc/oxbow_auth.rst (sections 5, 6, 8, 9). It is stepped at every
// TCK rising edge with the pins and predicts TDO and TDO_EN, with a care bit
// for capture fields whose value depends on clk_i timing.
package oxbow_ijtag_tb_pkg;
  import oxbow_auth_model_pkg::*;

  // TAP states, encoded as in the specification's table (5.1)
  localparam int ST_EXIT2_DR = 4'h0;
  localparam int ST_EXIT1_DR = 4'h1;
  localparam int ST_SHIFT_DR = 4'h2;
  localparam int ST_PAUSE_DR = 4'h3;
  localparam int ST_SELECT_IR = 4'h4;
  localparam int ST_UPDATE_DR = 4'h5;
  localparam int ST_CAPTURE_DR = 4'h6;
  localparam int ST_SELECT_DR = 4'h7;
  localparam int ST_EXIT2_IR = 4'h8;
  localparam int ST_EXIT1_IR = 4'h9;
  localparam int ST_SHIFT_IR = 4'hA;
  localparam int ST_PAUSE_IR = 4'hB;
  localparam int ST_IDLE = 4'hC;
  localparam int ST_UPDATE_IR = 4'hD;
  localparam int ST_CAPTURE_IR = 4'hE;
  localparam int ST_TLR = 4'hF;

  // Element identifiers of the scan path
  localparam int EL_SIB_KEY = 0;
  localparam int EL_SIB_MON = 1;
  localparam int EL_SIB_OFS = 2;
  localparam int EL_SIB_DLY = 3;
  localparam int EL_SIB_CH0 = 4;  // SIB_dly[k] = EL_SIB_CH0 + k
  localparam int EL_KEY = 100;
  localparam int EL_BR = 101;
  localparam int EL_MON = 102;
  localparam int EL_OFS = 103;
  localparam int EL_DLY0 = 110;  // dly_tdr[k] = EL_DLY0 + k
  localparam int EL_IDCODE = 200;
  localparam int EL_BYPASS = 201;

  // Fixed layouts (section 8)
  localparam int OFS_W = 26;
  localparam int OFS_UPD_W = 22;
  localparam int DLY_W = 18;
  localparam int BR_W = 98;
  localparam int BR_UPD_W = 54;
  localparam int MON_CH_W = 16;

  // Settle windows (edges of both clocks after the last change) beyond which a
  // clk_i-dependent capture field is predicted exactly: derived from the
  // bounds of section 9.3 (update: 4 T_c + 4 T_t held wait, load by d4,
  // pending low 4 T_t after; snapshots 8 T_t + 4 T_c) with margin.
  localparam int SETTLE_T = 14;
  localparam int SETTLE_C = 14;
  localparam int ARB_SETTLE_T = 24;
  localparam int ARB_SETTLE_C = 24;

  // Lock mode AUTH (doc/oxbow_auth.rst): the auth TDR, its commands, capture
  // tags and status word layout (section 5), and the settle window of a
  // command: acceptance (4 clk_i edges, one more when a synchronizer misses),
  // the command's own clk_i cycles (section 11), the response's return (4
  // tck_i edges) and the status snapshot (section 7.2), with margin
  localparam int AUTH_TDR_W = 68;
  localparam int AUTH_CMD_NOP = 0;
  localparam int AUTH_CMD_LOAD_CONFIG = 1;
  localparam int AUTH_CMD_GET_CHALLENGE = 2;
  localparam int AUTH_CMD_RESPONSE = 3;
  localparam int AUTH_CMD_LOCK = 4;
  localparam bit [3:0] AUTH_TAG_STATUS = 4'h5;
  localparam bit [3:0] AUTH_TAG_CHALLENGE = 4'hA;
  localparam bit [3:0] AUTH_VERSION = 4'h1;
  localparam int AUTH_SETTLE_T = 24;
  localparam int AUTH_SETTLE_C = 30;  // beyond the command's own cycles
  localparam int AUTH_LOAD_CYC = 66;
  localparam int AUTH_VERIFY_CYC = 34;  // VERIFY_CYC 33 and the verdict edge
  localparam int AUTH_FETCH_MAX = 16;  // the bench's TRNG answers within this

  function automatic int tap_next(int state, bit tms);
    case (state)
      ST_TLR: return tms ? ST_TLR : ST_IDLE;
      ST_IDLE: return tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_DR: return tms ? ST_SELECT_IR : ST_CAPTURE_DR;
      ST_CAPTURE_DR: return tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_SHIFT_DR: return tms ? ST_EXIT1_DR : ST_SHIFT_DR;
      ST_EXIT1_DR: return tms ? ST_UPDATE_DR : ST_PAUSE_DR;
      ST_PAUSE_DR: return tms ? ST_EXIT2_DR : ST_PAUSE_DR;
      ST_EXIT2_DR: return tms ? ST_UPDATE_DR : ST_SHIFT_DR;
      ST_UPDATE_DR: return tms ? ST_SELECT_DR : ST_IDLE;
      ST_SELECT_IR: return tms ? ST_TLR : ST_CAPTURE_IR;
      ST_CAPTURE_IR: return tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_SHIFT_IR: return tms ? ST_EXIT1_IR : ST_SHIFT_IR;
      ST_EXIT1_IR: return tms ? ST_UPDATE_IR : ST_PAUSE_IR;
      ST_PAUSE_IR: return tms ? ST_EXIT2_IR : ST_PAUSE_IR;
      ST_EXIT2_IR: return tms ? ST_UPDATE_IR : ST_SHIFT_IR;
      ST_UPDATE_IR: return tms ? ST_SELECT_DR : ST_IDLE;
      default: return ST_TLR;
    endcase
  endfunction

  function automatic string tap_name(int state);
    case (state)
      ST_TLR: return "Test-Logic-Reset";
      ST_IDLE: return "Run-Test/Idle";
      ST_SELECT_DR: return "Select-DR-Scan";
      ST_CAPTURE_DR: return "Capture-DR";
      ST_SHIFT_DR: return "Shift-DR";
      ST_EXIT1_DR: return "Exit1-DR";
      ST_PAUSE_DR: return "Pause-DR";
      ST_EXIT2_DR: return "Exit2-DR";
      ST_UPDATE_DR: return "Update-DR";
      ST_SELECT_IR: return "Select-IR-Scan";
      ST_CAPTURE_IR: return "Capture-IR";
      ST_SHIFT_IR: return "Shift-IR";
      ST_EXIT1_IR: return "Exit1-IR";
      ST_PAUSE_IR: return "Pause-IR";
      ST_EXIT2_IR: return "Exit2-IR";
      ST_UPDATE_IR: return "Update-IR";
      default: return "?";
    endcase
  endfunction

  // Instrument-side pins seen by the network at a TCK edge
  typedef struct {
    bit        comp;
    bit [15:0] finish;
    bit [14:0] code[16];
  } tck_pins_t;

  // Capture value of one element: bits and care mask, bit 0 nearest TDO
  typedef struct {
    bit val[$];
    bit care[$];
  } bits_t;

  class ijtag_model;
    // Parameters of the configuration under test
    int num_ch, key_w, max_fail, ir_w, dac_bits, tdc_taps, csr_aw, br_timeout;
    bit [31:0] idcode;
    bit [255:0] key;  // key_i

    // TAP
    int state;
    bit [7:0] ir_upd;
    bit ir_q[$];
    bit tap_rst;  // trst_n (synchronized) asserted
    int tap_rel;  // TCK edges since trst_ni rose while tap_rst
    bit trst_pin;

    // xrst_tck_n, the tck_i ends' reset (section 4): the reset synchronizer
    // of trst_ni AND rst_ni (x_rel: its edges since both pins high, released
    // at the second) ANDed with two TCK flops of the pending flag's complement
    // (x_w1, x_w2, reset with the synchronizer): the ends release at the
    // later of the second TCK edge after both pins are high and the second
    // TCK edge after the flag has fallen
    bit x_rst;
    int x_rel;
    bit x_w1;
    bit x_w2;
    bit rst_pin;
    // oxbow_auth's own tck_i end (doc/oxbow_auth.rst section 4): the same
    // structure on trst_ni AND rst_ni AND por_ni, held by its own pending flag
    // (a_pend, set by a fall of trst_ni AND rst_ni), whose clk_i end is reset
    // by por_ni and through two flops by the flag (a_cap, a_run); AUTH only
    bit a_rst;
    int a_rel;
    bit a_w1;
    bit a_w2;
    bit a_pend;
    bit a_cap;
    bit a_run;
    // times of the last TCK edge and of the last fall of either pending flag:
    // a flag that falls in a TCK edge's own time step is a race the
    // specification leaves open (the edge may see it either way)
    realtime t_tck_edge;
    realtime t_flag_fall;
    // xrst_clk_n, the clk_i ends' reset (section 4): a trst_ni fall sets a
    // pending flag at once (x_pend), held until the clk_i ends are in reset;
    // the first clk_i edge that samples the flag captures it (x_cap low) and
    // the ends clear at the second (x_clk_run low); the flag falls at the
    // first edge with the ends in reset and trst_ni high, and the ends
    // release two edges after that, with rst_ni high. So a pulse of any
    // width, or one while clk_i is stopped, clears the ends once.
    bit x_pend;
    bit x_cap;  // 0: the flag captured (first of the two edges)
    bit x_clk_run;  // xrst_clk_n as predicted: 1 = the clk_i ends run
    // an X1/X3/X5 send while the clk_i ends were pending or in reset: its
    // word loads after the release, so its window restarts there
    bit x_sent_in_rst;
    int x_clears;  // clears of the clk_i ends by trst_ni (statistics)

    // Data-register path of the current scan: index 0 nearest TDO
    bit pv[$];
    bit pc[$];
    int el_id[$];
    int el_off[$];
    int el_len[$];

    // SIBs: 0 key, 1 mon, 2 ofs, 3 dly, 4+k dly[k]
    bit sib_u[20];
    bit unlocked;
    int fail_cnt;

    // Lock mode AUTH: oxbow_auth behind SIB_key (doc/oxbow_auth.rst)
    bit auth_mode;
    int lock_w;  // width of the TDR behind SIB_key
    int backoff_base;
    bit [127:0] akey;  // circuit key
    bit por_pin;
    // tck_i side: unlock bits (bit 0 SIB_mon, 1 SIB_ofs, 2 SIB_dly), sticky
    // flags, the challenge register and SHOW_CHALLENGE
    bit [2:0] a_open;
    bit [2:0] a_open_next;  // the mask a matched response in flight opens
    bit a_open_due;
    bit a_refused, a_bad_cmd, a_show_chal;
    bit [63:0] a_chal_reg;
    bit a_cap_chal;  // the last capture loaded the challenge
    // clk_i side, as it is once the command in flight has completed
    bit a_cfg_loaded, a_chal_valid, a_last_match, a_no_entropy;
    bit [63:0] a_config, a_chal;
    int a_fail;
    bit a_lockout;
    int a_repeat;
    bit [63:0] a_last_ent;
    bit a_last_ent_valid;
    bit a_fetching;  // a GET_CHALLENGE waits for its entropy word
    bit a_chal_due;  // its response will show the challenge
    // settle window of the last command or reset release
    longint a_evt_t, a_evt_c;
    int a_need_c;
    bit a_chal_unsettled;  // a GET_CHALLENGE in flight: even the tag is unknown
    int a_verdicts, a_matches;
    bit a_refused_due;  // the command in flight was refused in clk_i
    longint a_backoff_hi;  // clk_i edge by which a back-off has surely ended
    int model_errors;  // commands or openings the bench issued inside a window

    // TDR update stages
    bit [OFS_UPD_W-1:0] ofs_upd;
    bit [15:0] dly_en;
    bit [BR_UPD_W-1:0] br_upd;

    // Edge counters and the settle bookkeeping of the crossings
    longint tck_n, clk_n;
    longint ofs_send_t, ofs_send_c;
    longint dly_send_t, dly_send_c;
    longint arb_t, arb_c;
    longint mon_t, mon_c;

    // Arbiter, tracked while the engine is idle: possible states (bit 0
    // engine, bit 1 network) and the sticky conflict
    bit eng_idle;
    bit trace;  // print the bridge commands (+trace)
    bit [1:0] arb_set;
    bit arb_conflict;
    bit arb_conflict_known;
    bit [15:0] clk_dly_en;  // last delay-enable word sent towards clk_i
    // every word sent towards clk_i (X1, X3) since the bench last cleared it
    bit [OFS_UPD_W-1:0] ofs_hist[$];
    bit [15:0] den_hist[$];
    bit [OFS_UPD_W-1:0] clk_ofs;

    // Monitor snapshot inputs (from clk_i)
    bit [15:0][12:0] mon_trim;  // {sign, mag[11:0]} per channel
    bit [15:0] mon_spare;
    bit mon_valid_known;

    // Bridge: tck_i state and an independent memory of the answering slave
    bit br_oracle;  // 1: the bench's memory slave, predicted from br_mem
    bit br_known;  // the response fields are predictable
    bit br_upd_known;  // the update stage is predictable
    bit br_inflight;
    longint br_acc_t, br_acc_c;
    int br_lat_c;  // clk_i edges a transaction may take at most (slave side)
    bit br_answer;  // slave answers (0: timeout)
    bit [31:0] br_mem[int];
    bit br_pending, br_overrun, br_done, br_error;
    bit [7:0] br_count;
    bit [31:0] br_rdata;
    bit [7:0] br_master_count;
    bit [31:0] br_master_rdata;  // the bus master's result register (rst_ni only)
    bit [7:0] br_next_count;
    bit br_next_error;
    bit [31:0] br_next_rdata;

    // Pin histories at TCK edges: [0] newest
    bit comp_h[3];
    bit [15:0] fin_h[3];
    tck_pins_t pins_now;

    // Predictions and statistics
    int last_path_len;
    int updates, captures;

    function new(int num_ch, int key_w, int max_fail, int ir_w, bit [31:0] idcode, int dac_bits,
                 int tdc_taps, int csr_aw, int br_timeout, bit [255:0] key, bit auth_mode = 0,
                 int backoff_base = 256);
      this.auth_mode = auth_mode;
      this.lock_w = auth_mode ? AUTH_TDR_W : key_w;
      this.backoff_base = backoff_base;
      this.akey = key[127:0];
      this.por_pin = 0;
      this.a_fail = 0;
      this.a_lockout = 0;
      this.a_last_ent_valid = 0;
      this.a_repeat = 0;
      this.num_ch = num_ch;
      this.key_w = key_w;
      this.max_fail = max_fail;
      this.ir_w = ir_w;
      this.idcode = idcode;
      this.dac_bits = dac_bits;
      this.tdc_taps = tdc_taps;
      this.csr_aw = csr_aw;
      this.br_timeout = br_timeout;
      this.key = key;
      eng_idle = 1;
      br_oracle = 1;
      br_answer = 1;
      br_lat_c = 8;
      trst_pin = 0;
      rst_pin = 0;
      br_master_rdata = 0;
      power_on();
    endfunction

    // Everything as at power-on (both resets asserted)
    function void power_on();
      tck_n = 0;
      clk_n = 0;
      state = ST_TLR;
      ir_upd = 8'(idcode_code());
      tap_rst = 1;
      tap_rel = 0;
      x_rst = 1;
      x_rel = 0;
      x_w1 = 0;
      x_w2 = 0;
      x_pend = 1;
      x_cap = 0;
      x_clk_run = 0;
      a_rst = 1;
      a_rel = 0;
      a_w1 = 0;
      a_w2 = 0;
      a_pend = 1;
      a_cap = 0;
      a_run = 0;
      t_tck_edge = -1;
      t_flag_fall = -1;
      x_sent_in_rst = 0;
      x_clears = 0;
      trst_reset();
      rst_reset();
      br_master_count = 0;
      arb_set = 2'b01;
      arb_conflict = 0;
      arb_conflict_known = 1;
      mon_valid_known = 1;
      mon_t = 0;
      mon_c = 0;
    endfunction

    function int idcode_code();
      return 1;
    endfunction

    // ------------------------------------------------------------ resets ----
    function void trst_reset();
      state  = ST_TLR;
      ir_upd = 8'(idcode_code());
      foreach (sib_u[i]) sib_u[i] = 0;
      unlocked = 0;
      fail_cnt = 0;
      auth_reset();
      pv.delete();
      pc.delete();
      el_id.delete();
      el_off.delete();
      el_len.delete();
      ir_q.delete();
      tdr_reset();
      // the clk_i drive words go to 0 when the clk_i ends clear (clk_tick)
    endfunction

    // The clk_i ends' clear by trst_ni: the drive words to 0, the arbiter
    // released (break-before-make) one edge later
    function void trst_clk_clear();
      arb_words(0, 0);
      if (eng_idle) arb_set = 2'b01;
    endfunction

    function void tdr_reset();
      ofs_upd = 0;
      dly_en = 0;
      br_upd = 0;
      br_pending = 0;
      br_overrun = 0;
      br_done = 0;
      br_error = 0;
      br_count = 0;
      br_rdata = 0;
      br_inflight = 0;
      br_known = 1;
      br_upd_known = 1;
      mon_valid_known = 0;  // the shadow refills after the release
      mon_t = tck_n;
      mon_c = clk_n;
    endfunction

    function void rst_reset();
      tdr_reset();
      auth_reset();
      // bus master and arbiter (rst_ni alone)
      br_master_count = 0;
      br_master_rdata = 0;
      arb_set = 2'b01;
      arb_conflict = 0;
      arb_conflict_known = 1;
      arb_words(0, 0);
      // rst_ni asserts the clk_i ends at once (the pending flag is trst_ni's
      // and stays as it is)
      x_cap = 0;
      x_clk_run = 0;
    endfunction

    function void set_trst(bit value);
      if (!value) begin
        trst_reset();
        // the pending flag is set at once, whatever clk_i and rst_ni do
        x_pend  = 1;
        tap_rst = 1;
        tap_rel = 0;
        x_tck_assert();
        a_tck_assert(1);
      end
      trst_pin = value;
    endfunction

    function void set_rst(bit value);
      if (!value) begin
        rst_reset();
        x_tck_assert();
        a_tck_assert(1);
        // TDR flops in the current path hold their reset value
        zero_tdrs_in_path(1, 1);
      end
      rst_pin = value;
    endfunction

    // xrst_tck_n asserted (trst_ni or rst_ni low): the synchronizer and the
    // wait flops reset at once
    function void x_tck_assert();
      x_rst = 1;
      x_rel = 0;
      x_w1  = 0;
      x_w2  = 0;
    endfunction

    // oxbow_auth's tck_i end asserted (trst_ni, rst_ni or por_ni low); a fall
    // of trst_ni or rst_ni (set_flag) sets its pending flag: a fall of their
    // AND, or the AND low already, where the flag is up anyway (it falls
    // only with the AND high)
    function void a_tck_assert(bit set_flag);
      a_rst = 1;
      a_rel = 0;
      a_w1  = 0;
      a_w2  = 0;
      if (set_flag) a_pend = 1;
    endfunction

    // TDR flops in the current path to their reset value: the network's
    // TDRs (net) and, in AUTH, the auth TDR (auth)
    function void zero_tdrs_in_path(bit net, bit auth_tdr);
      foreach (el_id[i]) begin
        if ((net && el_id[i] >= EL_BR && el_id[i] < EL_IDCODE) ||
            (auth_tdr && auth_mode && el_id[i] == EL_KEY)) begin
          for (int b = 0; b < el_len[i]; b++) begin
            pv[el_off[i]+b] = 0;
            pc[el_off[i]+b] = 1;
          end
        end
      end
    endfunction

    // --------------------------------------------------------- clk_i side ----
    function void clk_tick(bit [15:0][12:0] trim, bit [15:0] spare);
      clk_n++;
      x_clk_edge();
      if (trim != mon_trim || spare != mon_spare) begin
        mon_trim = trim;
        mon_spare = spare;
        mon_t = tck_n;
        mon_c = clk_n;
      end
    endfunction

    // One clk_i edge of xrst_clk_n (section 4), with the values before it
    function void x_clk_edge();
      bit pend_n, cap_n, run_n;
      pend_n = x_pend && !(trst_pin && !x_clk_run);
      cap_n  = rst_pin && !x_pend;
      run_n  = rst_pin && x_cap;
      if (x_clk_run && !run_n) begin
        // the clk_i ends clear at this edge (with rst_ni high: a trst)
        x_clears++;
        trst_clk_clear();
      end
      if (!x_clk_run && run_n && x_sent_in_rst) begin
        // what was sent while the ends were held loads after the release:
        // the last words sent, their settle windows from here
        x_sent_in_rst = 0;
        ofs_send_t = tck_n;
        ofs_send_c = clk_n;
        dly_send_t = tck_n;
        dly_send_c = clk_n;
        if (br_inflight) begin
          br_acc_t = tck_n;
          br_acc_c = clk_n;
        end
        arb_words(ofs_upd, dly_en);
      end
      if (x_pend && !pend_n) flag_fell(trst_pin && rst_pin);
      x_pend = pend_n;
      x_cap = cap_n;
      x_clk_run = run_n;
      // oxbow_auth's join: input trst_ni AND rst_ni, its clk_i end reset by
      // por_ni directly
      pend_n = a_pend && !(trst_pin && rst_pin && !a_run);
      cap_n = por_pin && !a_pend;
      run_n = por_pin && a_cap;
      if (auth_mode && a_pend && !pend_n) flag_fell(trst_pin && rst_pin && por_pin);
      a_pend = pend_n;
      a_cap  = cap_n;
      a_run  = run_n;
    endfunction

    // A pending flag falls at this clk_i edge: a TCK edge in the same time
    // step may sample it either way (a race the specification leaves open),
    // which the model cannot predict; only while the wait flops sample it
    // (src, their synchronizer's source, high)
    function void flag_fell(bit src);
      if (!src) return;
      t_flag_fall = $realtime;
      if (t_tck_edge == $realtime)
        bench_error("a pending flag fell in a TCK edge's time step (release edge a race)");
    endfunction

    // The clk_i ends cannot take a word now (pending flag or reset)
    function bit x_clk_held();
      return x_pend || !x_clk_run;
    endfunction

    function bit settled(longint t, longint c, int need_t, int need_c);
      return (tck_n - t) >= need_t && (clk_n - c) >= need_c;
    endfunction

    // ----------------------------------------------------------- arbiter ----
    function void arb_event();
      arb_t = tck_n;
      arb_c = clk_n;
    endfunction

    function bit [1:0] arb_step(bit [1:0] states, bit [OFS_UPD_W-1:0] ofs, bit [15:0] den);
      bit net_sw_any;
      bit net_open;
      bit [1:0] result;
      net_sw_any = ofs[1] && (int'(ofs[5:2]) < num_ch);
      net_open = !net_sw_any && ((den & mask_ch()) == 0);
      result = states;
      if (net_open) result = ofs[0] ? 2'b10 : 2'b01;
      return result;
    endfunction

    function bit [15:0] mask_ch();
      return 16'((32'h1 << num_ch) - 1);
    endfunction

    // New clk_i words from X1 and/or X3: they may land in either order
    function void arb_words(bit [OFS_UPD_W-1:0] new_ofs, bit [15:0] new_den);
      bit [1:0] s1, s2, s3;
      bit [1:0] was;
      was = arb_set;
      s1 = arb_step(arb_set, new_ofs, new_den);
      s2 = arb_step(arb_step(arb_set, new_ofs, clk_dly_en), new_ofs, new_den);
      s3 = arb_step(arb_step(arb_set, clk_ofs, new_den), new_ofs, new_den);
      arb_set = s1 | s2 | s3;
      // an engine-to-network grant clears the conflict flag
      if (was[0] && arb_set[1]) arb_conflict = (arb_set == 2'b10) ? 0 : arb_conflict;
      clk_ofs = new_ofs;
      clk_dly_en = new_den;
      ofs_hist.push_back(new_ofs);
      den_hist.push_back(new_den);
      while (ofs_hist.size() > 64) void'(ofs_hist.pop_front());
      while (den_hist.size() > 64) void'(den_hist.pop_front());
      arb_event();
    endfunction

    // -------------------------------------------------------- the bridge ----
    function bit br_settled();
      int need_c;
      need_c = 12 + (br_answer ? br_lat_c : br_timeout + 2);
      return !br_inflight || settled(br_acc_t, br_acc_c, SETTLE_T, need_c);
    endfunction

    function void br_retire();
      if (br_inflight && br_settled()) begin
        br_inflight = 0;
        br_pending = 0;
        br_done = 1;
        br_count = br_next_count;
        br_error = br_next_error;
        br_rdata = br_next_rdata;
      end
    endfunction

    // Response fields once the test has found them (non-oracle slave)
    function void br_resync(bit [7:0] count, bit error, bit [31:0] rdata, bit done);
      br_known = 1;
      br_upd_known = 1;
      br_inflight = 0;
      br_pending = 0;
      br_count = count;
      br_master_count = count;
      br_master_rdata = rdata;
      br_error = error;
      br_rdata = rdata;
      br_done = done;
      br_overrun = 0;
    endfunction

    // A write the slave is known to have taken (tests that resolve a drop)
    function void br_mem_write(int addr, bit [31:0] wdata, bit [3:0] be);
      bit [31:0] old;
      addr = addr & ((1 << csr_aw) - 1);
      old  = br_mem.exists(addr) ? br_mem[addr] : 32'h0;
      for (int lane = 0; lane < 4; lane++) if (be[lane]) old[lane*8+:8] = wdata[lane*8+:8];
      br_mem[addr] = old;
    endfunction

    function void br_command(bit [BR_UPD_W-1:0] word);
      bit [1:0] cmd;
      int addr;
      bit [31:0] wdata;
      bit [3:0] be;
      cmd = word[1:0];
      if (cmd == 2'b00 || cmd == 2'b11) return;
      if (trace)
        $display(
            "model %0t: bridge cmd %0d addr 0x%0h wdata 0x%0h be 0x%0h inflight %0d settled %0d",
            $realtime,
            cmd,
            word[53:38],
            word[37:6],
            word[5:2],
            br_inflight,
            br_settled()
        );
      br_retire();
      if (br_inflight) begin
        // accepted or dropped depends on clk_i timing: the test resolves it
        br_known = 0;
        br_upd_known = 0;
        br_upd = word;
        return;
      end
      br_upd = word;
      br_overrun = 0;
      br_inflight = 1;
      br_pending = 1;
      br_acc_t = tck_n;
      br_acc_c = clk_n;
      br_master_count = br_master_count + 1;
      br_next_count = br_master_count;
      br_next_rdata = br_master_rdata;  // a write leaves the master's rdata
      addr = int'(word[53:38]) & ((1 << csr_aw) - 1);
      wdata = word[37:6];
      be = word[5:2];
      br_next_error = !br_answer;
      if (!br_oracle) begin
        br_known = 0;
        return;
      end
      if (cmd == 2'b01) begin
        if (!br_answer) br_next_rdata = 0;
        else br_next_rdata = br_mem.exists(addr) ? br_mem[addr] : 32'h0;
        br_master_rdata = br_next_rdata;
      end else if (br_answer) begin
        bit [31:0] old;
        old = br_mem.exists(addr) ? br_mem[addr] : 32'h0;
        for (int lane = 0; lane < 4; lane++) if (be[lane]) old[lane*8+:8] = wdata[lane*8+:8];
        br_mem[addr] = old;
      end
    endfunction


    // -------------------------------------------------------- oxbow_auth ----
    // trst_ni, rst_ni or por_ni low (doc/oxbow_auth.rst section 4): the
    // command in flight, the SSAK, the challenge, the flags and the unlock
    // bits are dropped; the guard and the last challenge word stay
    function void auth_reset();
      a_open = 0;
      a_open_next = 0;
      a_open_due = 0;
      a_refused = 0;
      a_bad_cmd = 0;
      a_show_chal = 0;
      a_chal_reg = 0;
      a_cap_chal = 0;
      a_cfg_loaded = 0;
      a_chal_valid = 0;
      a_last_match = 0;
      a_no_entropy = 0;
      a_repeat = 0;
      a_config = 0;
      a_chal = 0;
      a_fetching = 0;
      a_chal_due = 0;
      a_chal_unsettled = 0;
      a_refused_due = 0;
      auth_event(0);
    endfunction

    // por_ni low: the guard (failure count, back-off, lockout) and the last
    // challenge word too (doc/oxbow_auth.rst sections 4 and 8)
    function void set_por(bit value);
      if (!value) begin
        a_fail = 0;
        a_lockout = 0;
        a_backoff_hi = 0;
        a_last_ent_valid = 0;
        a_last_ent = 0;
        if (auth_mode) begin
          auth_reset();
          zero_tdrs_in_path(0, 1);
        end
        // por_ni resets oxbow_auth's tck_i end and, directly, its clk_i end;
        // it sets no pending flag and does not reach the network's resets
        a_tck_assert(0);
        a_cap = 0;
        a_run = 0;
      end
      por_pin = value;
    endfunction

    // One TCK edge of a tck_i end's reset, with the values before it: while
    // src (the synchronizer's source) is low everything stays reset; else the
    // synchronizer counts the edge and the wait flops shift the complement
    // of the pending flag; the end runs with both the synchronizer's second
    // edge and the second wait flop
    function void tck_end_edge(input bit src, input bit pend, inout int rel, inout bit w1,
                               inout bit w2, inout bit rst);
      if (!src) return;
      if (rel < 2) rel++;
      w2  = w1;
      w1  = !pend;
      rst = !(rel >= 2 && w2);
    endfunction

    // One TCK edge of xrst_tck_n and of oxbow_auth's tck_i end
    function void x_tck_edge();
      bit was;
      t_tck_edge = $realtime;
      if (t_flag_fall == $realtime)
        bench_error("a TCK edge in a pending flag's falling time step (release edge a race)");
      tck_end_edge(trst_pin && rst_pin, x_pend, x_rel, x_w1, x_w2, x_rst);
      was = a_rst;
      tck_end_edge(trst_pin && rst_pin && por_pin, a_pend, a_rel, a_w1, a_w2, a_rst);
      if (was && !a_rst) auth_event(0);
    endfunction

    function void auth_event(int need_c);
      a_evt_t  = tck_n;
      a_evt_c  = clk_n;
      a_need_c = need_c;
    endfunction

    function bit auth_settled();
      return settled(a_evt_t, a_evt_c, AUTH_SETTLE_T, a_need_c + AUTH_SETTLE_C);
    endfunction

    function bit auth_no_key();
      return akey == '0 || akey == '1;
    endfunction

    // What the response of the command in flight changes in tck_i, applied
    // once its window has passed (it arrived somewhere inside)
    function void auth_retire();
      if (!auth_mode || !auth_settled()) return;
      if (a_open_due) a_open = a_open_next;
      if (a_chal_due) begin
        a_chal_reg  = a_chal;
        a_show_chal = 1;
      end
      if (a_refused_due) a_refused = 1;
      a_open_due = 0;
      a_chal_due = 0;
      a_refused_due = 0;
      a_chal_unsettled = 0;
    endfunction

    // A word the bench's TRNG offered while entropy_req_o was high (section 6.3)
    function void auth_entropy(bit [63:0] word);
      if (!a_fetching) return;
      if (a_last_ent_valid && word == a_last_ent) begin
        if (a_repeat < 255) a_repeat++;
        return;
      end
      a_fetching = 0;
      a_last_ent = word;
      a_last_ent_valid = 1;
      a_chal = word;
      a_chal_valid = 1;
      a_no_entropy = 0;
      a_chal_due = 1;
    endfunction

    function void bench_error(string msg);
      model_errors++;
      $display("ERROR: model: %s", msg);
    endfunction

    // Update-DR with the auth TDR active (sections 5.1, 5.2, 6)
    function void auth_update(bit [255:0] w);
      int cmd;
      bit [63:0] payload;
      cmd = int'(w[67:64]);
      payload = w[63:0];
      if (a_cap_chal) a_show_chal = 0;  // the challenge has been read
      if (cmd == AUTH_CMD_NOP) return;
      if (cmd > AUTH_CMD_LOCK) begin
        a_bad_cmd = 1;
        return;
      end
      if (!auth_settled())
        bench_error($sformatf("auth command %0d inside the previous window", cmd));
      // BUSY is clear once settled: the command is launched
      a_refused   = 0;
      a_bad_cmd   = 0;
      a_show_chal = 0;
      if (cmd == AUTH_CMD_LOCK) begin
        a_open = 0;
        a_cfg_loaded = 0;
        a_chal_valid = 0;
        a_chal = 0;
        auth_event(1);
        return;
      end
      // a launched LOAD_CONFIG closes every segment whatever clk_i decides
      if (cmd == AUTH_CMD_LOAD_CONFIG) a_open = 0;
      if (a_lockout || auth_no_key() || clk_n < a_backoff_hi) begin
        a_refused_due = 1;
        auth_event(1);
        return;
      end
      case (cmd)
        AUTH_CMD_LOAD_CONFIG: begin
          a_config = payload;
          a_cfg_loaded = 1;
          a_chal_valid = 0;
          auth_event(AUTH_LOAD_CYC);
        end
        AUTH_CMD_GET_CHALLENGE: begin
          a_chal_valid = 0;
          a_fetching = 1;
          a_chal_unsettled = 1;
          auth_event(AUTH_FETCH_MAX);
        end
        default: begin  // RESPONSE: E_SSAK(challenge) with the model's PRESENT-128
          bit [127:0] ssak;
          bit [63:0] expected;
          bit match;
          int backoff;
          ssak = security_provider::derive_ssak(akey, a_config);
          expected = present_model::encrypt(a_chal, ssak, 128);
          match = (payload == expected) && a_cfg_loaded && a_chal_valid;
          a_chal_valid = 0;
          a_last_match = match;
          a_verdicts++;
          if (match) begin
            a_matches++;
            a_fail = 0;
            a_open_next = a_config[2:0];
            a_open_due = 1;
            auth_event(AUTH_VERIFY_CYC);
          end else begin
            if (a_fail < max_fail) a_fail++;
            backoff = 0;
            if (a_fail == max_fail) a_lockout = 1;
            else backoff = backoff_base << a_fail;
            a_backoff_hi = clk_n + 8 + AUTH_VERIFY_CYC + backoff;
            auth_event(AUTH_VERIFY_CYC + backoff + 8);
          end
        end
      endcase
    endfunction

    // Test-Logic-Reset with RELOCK_ON_TLR = 1: every segment closes, a
    // response in flight is cancelled, SHOW_CHALLENGE clears (section 5.2)
    function void auth_scan_reset();
      a_open = 0;
      a_open_due = 0;
      a_chal_due = 0;
      a_refused_due = 0;
      a_show_chal = 0;
    endfunction

    function bit [63:0] auth_status();
      bit [63:0] st;
      st = '0;
      st[5] = a_lockout;
      st[7] = auth_no_key();
      st[8] = a_no_entropy;
      st[9] = a_refused;
      st[10] = a_bad_cmd;
      st[11] = a_cfg_loaded;
      st[12] = a_chal_valid;
      st[13] = a_last_match;
      st[19:16] = 4'(a_fail);
      st[27:20] = 8'(a_repeat);
      st[31:28] = AUTH_VERSION;
      st[34:32] = a_open;
      return st;
    endfunction

    // Capture of the auth TDR: {tag, status word or challenge}; inside a
    // window the fields the command or reset changes are don't-care
    function void cap_auth();
      bit [255:0] v, c;
      v = '0;
      c = '0;
      c[AUTH_TDR_W-1:0] = '1;
      a_cap_chal = 0;
      if (a_rst) begin
        push_word(EL_KEY, AUTH_TDR_W, v, c);
        return;
      end
      if (a_chal_unsettled && !auth_settled())
        bench_error("auth TDR captured while a GET_CHALLENGE is in flight");
      if (a_show_chal) begin
        v[63:0] = a_chal_reg;
        v[67:64] = AUTH_TAG_CHALLENGE;
        a_cap_chal = 1;
      end else begin
        v[63:0]  = auth_status();
        v[67:64] = AUTH_TAG_STATUS;
        if (!auth_settled()) begin
          c[9:0]   = '0;  // STATE, BUSY, LOCKOUT, BACKOFF, NO_KEY, NO_ENTROPY, REFUSED
          c[13:11] = '0;  // CONFIG_LOADED, CHALLENGE_VALID, LAST_MATCH
          c[27:16] = '0;  // FAIL_CNT, REPEAT_CNT
          c[34:32] = '0;  // OPEN
        end
      end
      push_word(EL_KEY, AUTH_TDR_W, v, c);
    endfunction

    // Lock of a lockable SIB: key_lock's state or its unlock bit
    function bit sib_locked(int idx);
      if (!auth_mode) return !unlocked;
      return !a_open[idx-EL_SIB_MON];
    endfunction

    // ----------------------------------------------------------- capture ----
    function void push_bits(int id, bit val[$], bit care[$]);
      el_id.push_back(id);
      el_off.push_back(pv.size());
      el_len.push_back(val.size());
      foreach (val[i]) begin
        pv.push_back(val[i]);
        pc.push_back(care[i]);
      end
    endfunction

    function void push_word(int id, int width, bit [255:0] val, bit [255:0] care);
      bit v[$];
      bit c[$];
      for (int i = 0; i < width; i++) begin
        v.push_back(val[i]);
        c.push_back(care[i]);
      end
      push_bits(id, v, c);
    endfunction

    function bit lock();
      return !unlocked;
    endfunction

    function bit sib_open(int idx);
      if (idx >= EL_SIB_MON && idx <= EL_SIB_DLY) return sib_u[idx] && !sib_locked(idx);
      return sib_u[idx];
    endfunction

    // Synchronized level captured at this edge: the pin two edges ago, known
    // when the pin was the same one edge before and after that sample
    function void sync_level(bit h0, bit h1, bit h2, output bit val, output bit care);
      val  = h1;
      care = (h0 == h1) && (h1 == h2);
    endfunction

    function void cap_ofs();
      bit [25:0] v, c;
      bit lv, lc;
      v = '0;
      c = '1;
      v[21:0] = ofs_upd;
      v[22] = 0;
      c[22] = settled(ofs_send_t, ofs_send_c, SETTLE_T, SETTLE_C);
      sync_level(comp_h[0], comp_h[1], comp_h[2], lv, lc);
      v[23] = lv;
      c[23] = lc;
      v[24] = arb_set[1];
      c[24] = eng_idle && (arb_set != 2'b11) && settled(arb_t, arb_c, ARB_SETTLE_T, ARB_SETTLE_C);
      v[25] = arb_conflict;
      c[25] = eng_idle && arb_conflict_known && settled(arb_t, arb_c, ARB_SETTLE_T, ARB_SETTLE_C);
      if (x_rst) begin
        v = 0;
        c = '1;
      end
      push_word(EL_OFS, OFS_W, 256'(v), 256'(c));
    endfunction

    function void cap_dly(int k);
      bit [17:0] v, c;
      bit lv, lc;
      v = '0;
      c = '1;
      v[0] = dly_en[k];
      c[1] = settled(dly_send_t, dly_send_c, SETTLE_T, SETTLE_C);
      sync_level(fin_h[0][k], fin_h[1][k], fin_h[2][k], lv, lc);
      v[2] = lv;
      c[2] = lc;
      if (lv) v[17:3] = pins_now.code[k] & 15'((1 << tdc_taps) - 1);
      c[17:3] = lc ? '1 : '0;
      if (x_rst) begin
        v = 0;
        c = '1;
      end
      push_word(EL_DLY0 + k, DLY_W, 256'(v), 256'(c));
    endfunction

    function void cap_mon();
      bit v[$];
      bit c[$];
      bit known;
      bit [15:0] entry;
      known = mon_valid_known ? 1 : settled(mon_t, mon_c, SETTLE_T, SETTLE_C);
      if (x_rst) known = 1;
      v.push_back(!x_rst);
      c.push_back(known);
      for (int k = 0; k < num_ch; k++) begin
        entry = 0;
        entry[11:0] = mon_trim[k][11:0] & 12'((1 << dac_bits) - 1);
        entry[12] = mon_trim[k][12];
        entry[13] = mon_spare[k];
        if (x_rst) entry = 0;
        for (int b = 0; b < MON_CH_W; b++) begin
          v.push_back(entry[b]);
          c.push_back(known);
        end
      end
      push_bits(EL_MON, v, c);
    endfunction

    function void cap_br();
      bit [97:0] v, c;
      bit kn;
      br_retire();
      v = '0;
      c = '1;
      v[53:0] = br_upd;
      kn = br_known && !br_inflight;
      v[54] = br_pending;
      v[55] = br_overrun;
      v[56] = br_done;
      v[57] = br_error;
      v[65:58] = br_count;
      v[97:66] = br_rdata;
      c[54] = kn;
      c[55] = br_known;
      c[97:56] = kn ? '1 : '0;
      if (!br_upd_known) c[53:0] = '0;
      if (x_rst) begin
        v = 0;
        c = '1;
      end
      push_word(EL_BR, BR_W, 256'(v), 256'(c));
    endfunction

    function void cap_key();
      bit [255:0] v;
      if (auth_mode) begin
        cap_auth();
        return;
      end
      v = '0;
      v[0] = unlocked;
      v[1] = (fail_cnt == max_fail);
      v[5:2] = 4'(fail_cnt);
      push_word(EL_KEY, key_w, v, '1);
    endfunction

    function void cap_sib(int idx);
      push_word(idx, 1, 256'(sib_open(idx)), 256'(1));
    endfunction

    // Build the path of the network as captured, from the TDO end
    function void capture_network();
      pv.delete();
      pc.delete();
      el_id.delete();
      el_off.delete();
      el_len.delete();
      if (sib_open(EL_SIB_DLY)) begin
        for (int k = num_ch - 1; k >= 0; k--) begin
          if (sib_open(EL_SIB_CH0 + k)) cap_dly(k);
          cap_sib(EL_SIB_CH0 + k);
        end
      end
      cap_sib(EL_SIB_DLY);
      if (sib_open(EL_SIB_OFS)) cap_ofs();
      cap_sib(EL_SIB_OFS);
      if (sib_open(EL_SIB_MON)) begin
        cap_mon();
        cap_br();
      end
      cap_sib(EL_SIB_MON);
      if (sib_open(EL_SIB_KEY)) cap_key();
      cap_sib(EL_SIB_KEY);
      last_path_len = pv.size();
      captures++;
    endfunction

    function int path_len();
      int len;
      len = 4;
      if (sib_open(EL_SIB_KEY)) len += lock_w;
      if (sib_open(EL_SIB_MON)) len += BR_W + 1 + MON_CH_W * num_ch;
      if (sib_open(EL_SIB_OFS)) len += OFS_W;
      if (sib_open(EL_SIB_DLY)) begin
        len += num_ch;
        for (int k = 0; k < num_ch; k++) if (sib_open(EL_SIB_CH0 + k)) len += DLY_W;
      end
      return len;
    endfunction

    // ------------------------------------------------------------ update ----
    function bit [255:0] el_bits(int i);
      bit [255:0] w;
      w = '0;
      for (int b = 0; b < el_len[i] && b < 256; b++) w[b] = pv[el_off[i]+b];
      return w;
    endfunction

    function bit el_known(int i);
      for (int b = 0; b < el_len[i]; b++) if (!pc[el_off[i]+b]) return 0;
      return 1;
    endfunction

    function void update_network();
      bit lock_before[4];
      bit key_in;
      bit key_match;
      bit ofs_in, dly_in;
      bit [OFS_UPD_W-1:0] new_ofs;
      bit [15:0] new_den;
      bit [255:0] w;
      for (int idx = EL_SIB_MON; idx <= EL_SIB_DLY; idx++) lock_before[idx] = sib_locked(idx);
      key_in  = 0;
      ofs_in  = 0;
      dly_in  = 0;
      new_ofs = ofs_upd;
      new_den = dly_en;
      updates++;
      foreach (el_id[i]) begin
        w = el_bits(i);
        if (el_id[i] < EL_KEY) begin
          if (el_id[i] >= EL_SIB_MON && el_id[i] <= EL_SIB_DLY) begin
            if (auth_mode && w[0] && a_open_due && a_open_next[el_id[i]-EL_SIB_MON])
              bench_error("a lockable SIB set while its unlock is still in flight");
            sib_u[el_id[i]] = w[0] && !lock_before[el_id[i]];
          end else sib_u[el_id[i]] = w[0];
        end else if (el_id[i] == EL_KEY && auth_mode) begin
          if (!a_rst) auth_update(w);
        end else if (el_id[i] == EL_KEY) begin
          key_in = 1;
          key_match = 1;
          for (int b = 0; b < key_w; b++) if (w[b] != key[b]) key_match = 0;
        end else if (el_id[i] == EL_OFS && !x_rst) begin
          ofs_in  = 1;
          new_ofs = w[OFS_UPD_W-1:0];
        end else if (el_id[i] >= EL_DLY0 && el_id[i] < EL_DLY0 + 16 && !x_rst) begin
          dly_in = 1;
          new_den[el_id[i]-EL_DLY0] = w[0];
        end else if (el_id[i] == EL_BR && !x_rst) begin
          br_command(w[BR_UPD_W-1:0]);
        end
      end
      if (key_in && fail_cnt != max_fail) begin
        if (key_match) begin
          unlocked = 1;
          fail_cnt = 0;
        end else begin
          unlocked = 0;
          fail_cnt++;
        end
      end
      if (ofs_in) begin
        ofs_upd = new_ofs;
        ofs_send_t = tck_n;
        ofs_send_c = clk_n;
      end
      if (dly_in) begin
        dly_en = new_den;
        dly_send_t = tck_n;
        dly_send_c = clk_n;
      end
      if (ofs_in || dly_in) arb_words(ofs_in ? new_ofs : clk_ofs, dly_in ? new_den : clk_dly_en);
      if ((ofs_in || dly_in || br_inflight) && x_clk_held()) x_sent_in_rst = 1;
    endfunction

    function void scan_reset();
      foreach (sib_u[i]) sib_u[i] = 0;
      unlocked = 0;
      if (auth_mode) auth_scan_reset();
      ofs_upd = 0;
      dly_en = 0;
      br_upd = 0;
      ofs_send_t = tck_n;
      ofs_send_c = clk_n;
      dly_send_t = tck_n;
      dly_send_c = clk_n;
      if (clk_ofs != 0 || clk_dly_en != 0) arb_words(0, 0);
      if (x_clk_held()) x_sent_in_rst = 1;
    endfunction

    // ----------------------------------------------------------- TCK edge ----
    // Expected TDO/TDO_EN sampled at the coming rising edge
    function void predict(output bit tdo, output bit tdo_en, output bit care);
      tdo = 0;
      tdo_en = 0;
      care = 1;
      if (tap_rst) return;
      if (state == ST_SHIFT_IR) begin
        tdo = ir_q.size() > 0 ? ir_q[0] : 0;
        tdo_en = 1;
      end else if (state == ST_SHIFT_DR) begin
        tdo_en = 1;
        if (pv.size() > 0) begin
          tdo  = pv[0];
          care = pc[0];
        end
      end
    endfunction

    function int instr();
      if (ir_upd == 8'(idcode_code())) return 1;
      if (ir_upd == 8'd2) return 2;
      return 0;
    endfunction

    // One TCK rising edge with the pins as sampled there
    function void step(bit tms, bit tdi, tck_pins_t pins);
      bit lock_before[4];
      int nxt;
      tck_n++;
      if (auth_mode) auth_retire();
      pins_now  = pins;
      comp_h[2] = comp_h[1];
      comp_h[1] = comp_h[0];
      comp_h[0] = pins.comp;
      fin_h[2]  = fin_h[1];
      fin_h[1]  = fin_h[0];
      fin_h[0]  = pins.finish;
      // the comp and finish synchronizers are on xrst_tck_n: an edge in
      // reset leaves their first flop at 0
      if (x_rst) begin
        comp_h[0] = 0;
        fin_h[0]  = '0;
      end
      if (tap_rst) begin
        if (trst_pin) begin
          tap_rel++;
          if (tap_rel >= 2) tap_rst = 0;
        end
        x_tck_edge();
        return;
      end
      for (int idx = EL_SIB_MON; idx <= EL_SIB_DLY; idx++) lock_before[idx] = sib_locked(idx);
      nxt = tap_next(state, tms);
      case (state)
        ST_TLR: begin
          ir_upd = 8'(idcode_code());
          scan_reset();
        end
        ST_CAPTURE_IR: begin
          ir_q.delete();
          for (int i = 0; i < ir_w; i++) ir_q.push_back(i == 0);
        end
        ST_SHIFT_IR: begin
          void'(ir_q.pop_front());
          ir_q.push_back(tdi);
        end
        ST_UPDATE_IR: begin
          ir_upd = 0;
          foreach (ir_q[i]) ir_upd[i] = ir_q[i];
        end
        ST_CAPTURE_DR: begin
          if (instr() == 2) capture_network();
          else begin
            pv.delete();
            pc.delete();
            el_id.delete();
            el_off.delete();
            el_len.delete();
            if (instr() == 1) push_word(EL_IDCODE, 32, 256'(idcode), '1);
            else push_word(EL_BYPASS, 1, 0, '1);
          end
        end
        ST_SHIFT_DR: begin
          if (pv.size() > 0) begin
            void'(pv.pop_front());
            void'(pc.pop_front());
            pv.push_back(tdi);
            pc.push_back(1);
          end
        end
        ST_UPDATE_DR: begin
          if (instr() == 2) update_network();
        end
        default: ;
      endcase
      // a lock keeps every lockable SIB closed, at every edge
      for (int idx = EL_SIB_MON; idx <= EL_SIB_DLY; idx++) if (lock_before[idx]) sib_u[idx] = 0;
      if (x_rst) begin
        tdr_reset();
        if (instr() == 2) zero_tdrs_in_path(1, 0);
      end
      if (a_rst && auth_mode) begin
        auth_reset();
        if (instr() == 2) zero_tdrs_in_path(0, 1);
      end
      x_tck_edge();
      state = nxt;
    endfunction

    // ------------------------------------------------------------- views ----
    // Element and bit of path position p as captured (for messages)
    function string where_bit(int p);
      foreach (el_id[i]) begin
        if (p >= el_off[i] && p < el_off[i] + el_len[i])
          return $sformatf("element %0d bit %0d", el_id[i], p - el_off[i]);
      end
      return "shifted-in bit";
    endfunction

    function int open_dly_count();
      int n;
      n = 0;
      for (int k = 0; k < num_ch; k++) if (sib_u[EL_SIB_CH0+k]) n++;
      return n;
    endfunction

    function bit lockout();
      if (auth_mode) return a_lockout;
      return fail_cnt == max_fail;
    endfunction

  endclass


  // JTAG driver: TCK at a programmable period, TMS/TDI driven after the
  // falling edge, TDO sampled at the rising edge and compared with the model
  // at every edge; IR and DR scans; network scans with a flush marker.
  class tb_drv;
    virtual oxbow_ijtag_tb_if vif;
    ijtag_model m;
    int tck_lo_ps = 11300;
    int tck_hi_ps = 11300;
    bit chk_en = 1;
    bit net2_chk = 0;
    int shift_idx = 0;
    realtime t_upd_dr = 0;  // time of the last Update-DR edge
    realtime t_upd_ir = 0;
    int cov_trans[16][2];
    int pause_pct = 0;
    // Deterministic Pause-DR visits: right after Capture-DR, and after the
    // listed Shift-DR bits (index in the scan), pause_len cycles each
    bit pause_after_capture = 0;
    int pause_bits[$];
    int pause_len = 3;
    int stop_lo_bit = -1;  // Shift-DR bit before which TCK stops low
    int stop_hi_bit = -1;  // Shift-DR bit after whose rising edge TCK stops high
    longint stop_ps = 0;
    int n_err = 0;
    int n_err_print = 0;
    localparam int FLUSH_W = 24;
    // Wanted contents of the next scan, by element (bit 0 nearest TDO)
    bit want_sib[20];
    bit [255:0] want_key;
    bit [25:0] want_ofs;
    bit [17:0] want_dly[16];
    bit [97:0] want_br;
    // Captured contents of the last scan and which elements were in its path
    bit in_path[int];
    bit [255:0] got_el[int];
    bit got_mon[$];
    bit last_din[$];  // TDI and TDO streams of the last network scan
    bit last_dout[$];
    int last_len;
    // The model's TDO (and care bit) at every Shift-DR edge of the current
    // dr_scan, and whether a TDR (network or auth) was held in reset at one
    // of them: it clears the bits that pass it (section 4), so the marker
    // comes out where the model's shift puts it, or not at all
    bit rec_pred = 0;
    bit pred_tdo[$];
    bit pred_care[$];
    bit pred_saw_rst;
    int len_checked = 0;
    int len_min = 100000, len_max = 0;
    bit lens_seen[int];

    function new(virtual oxbow_ijtag_tb_if vif, ijtag_model m);
      this.vif = vif;
      this.m   = m;
    endfunction

    function void err(string msg);
      n_err++;
      if (n_err_print < 40) begin
        n_err_print++;
        $display("ERROR: %0t tck#%0d: %s", $realtime, m.tck_n, msg);
      end
    endfunction

    function void check_eq(string what, longint got, longint exp);
      if (got != exp) err($sformatf("%s: got 0x%0h expected 0x%0h", what, got, exp));
    endfunction

    function tck_pins_t sample_pins();
      tck_pins_t pins;
      pins.comp   = vif.comp;
      pins.finish = vif.finish;
      for (int k = 0; k < 16; k++) pins.code[k] = vif.code[k];
      return pins;
    endfunction

    task drive_net2();
      vif.n2_select  = m.instr() == 2;
      vif.n2_capture = m.state == ST_CAPTURE_DR && !m.tap_rst;
      vif.n2_shift   = m.state == ST_SHIFT_DR && !m.tap_rst;
      vif.n2_update  = m.state == ST_UPDATE_DR && !m.tap_rst;
      vif.n2_reset   = m.state == ST_TLR || m.tap_rst;
    endtask

    task tck_cycle(input bit tms_v, input bit tdi_v, output bit tdo_s);
      tck_rise(tms_v, tdi_v, tdo_s);
      #((tck_hi_ps - 1) * 1ps);
      vif.tck = 0;
    endtask

    task tck_rise(input bit tms_v, input bit tdi_v, output bit tdo_s);
      bit ptdo, pen, pcare;
      tck_pins_t pins;
      int pre;
      vif.tms = tms_v;
      vif.tdi = tdi_v;
      #(tck_lo_ps * 1ps);
      m.predict(ptdo, pen, pcare);
      tdo_s = vif.tdo;
      pre   = m.state;
      if (chk_en) begin
        if (vif.tdo_en !== pen)
          err($sformatf("tdo_en %b expected %b in %s", vif.tdo_en, pen, tap_name(m.state)));
        if (pcare && vif.tdo !== ptdo)
          err($sformatf(
              "tdo %b expected %b in %s (bit %0d of the scan, %s)",
              vif.tdo,
              ptdo,
              tap_name(
                  m.state
              ),
              shift_idx,
              m.where_bit(
                  shift_idx
              )
              ));
      end
      if (net2_chk && pre == ST_SHIFT_DR && m.instr() == 2 && !m.tap_rst && pcare && vif.n2_so !== ptdo)
        err($sformatf(
            "client-port network: scan_out %b expected %b (bit %0d)", vif.n2_so, ptdo, shift_idx));
      if (!m.tap_rst) cov_trans[m.state][tms_v]++;
      if (rec_pred && pre == ST_SHIFT_DR && !m.tap_rst) begin
        pred_tdo.push_back(ptdo);
        pred_care.push_back(pcare);
        if (m.x_rst || (m.auth_mode && m.a_rst)) pred_saw_rst = 1;
      end
      pins = sample_pins();
      vif.tck = 1;
      m.step(tms_v, tdi_v, pins);
      if (pre == ST_UPDATE_DR) t_upd_dr = $realtime;
      if (pre == ST_UPDATE_IR) t_upd_ir = $realtime;
      if (pre == ST_SHIFT_DR) shift_idx++;
      if (pre == ST_CAPTURE_DR) shift_idx = 0;
      // the client-port decodes change after the edge, like the TAP's state
      #(1ps);
      drive_net2();
    endtask

    task tck_n_cycles(bit tms_v, int n);
      bit dummy;
      repeat (n) tck_cycle(tms_v, 1'($urandom), dummy);
    endtask

    task tlr();
      tck_n_cycles(1, 5);
      tck_n_cycles(0, 1);
    endtask

    task ir_scan(input int code, output bit [7:0] cap);
      bit bit_out;
      cap = 0;
      tck_n_cycles(1, 2);  // Select-DR, Select-IR
      tck_n_cycles(0, 2);  // Capture-IR, Shift-IR
      for (int i = 0; i < m.ir_w; i++) begin
        tck_cycle(i == m.ir_w - 1, 1'(code >> i), bit_out);
        cap[i] = bit_out;
      end
      tck_n_cycles(1, 1);  // Update-IR
      tck_n_cycles(0, 1);  // Run-Test/Idle
    endtask

    task ir_set(int code);
      bit [7:0] cap;
      ir_scan(code, cap);
    endtask

    task dr_scan(input bit din[$], output bit dout[$], input int idle_after = 1);
      bit bit_out;
      dout.delete();
      pred_tdo.delete();
      pred_care.delete();
      pred_saw_rst = 0;
      rec_pred = 1;
      tck_n_cycles(1, 1);  // Select-DR
      tck_n_cycles(0, 1);  // Capture-DR
      if (din.size() == 0) begin
        tck_n_cycles(1, 1);  // Capture-DR -> Exit1-DR
      end else begin
        if (pause_after_capture) begin
          tck_n_cycles(1, 1);  // Capture-DR -> Exit1-DR
          tck_n_cycles(0, pause_len);  // Pause-DR
          tck_n_cycles(1, 1);  // Exit2-DR
        end
        tck_n_cycles(0, 1);  // -> Shift-DR
        foreach (din[i]) begin
          bit last;
          last = (i == din.size() - 1);
          if (!last && (i inside {pause_bits})) begin
            tck_cycle(1, din[i], bit_out);  // -> Exit1-DR
            dout.push_back(bit_out);
            tck_n_cycles(0, pause_len);  // Pause-DR
            tck_n_cycles(1, 1);  // Exit2-DR
            tck_n_cycles(0, 1);  // -> Shift-DR
          end else if (!last && pause_pct > 0 && int'($urandom_range(99)) < pause_pct) begin
            tck_cycle(1, din[i], bit_out);  // -> Exit1-DR
            dout.push_back(bit_out);
            tck_n_cycles(0, 1 + int'($urandom_range(3)));  // Pause-DR
            tck_n_cycles(1, 1);  // Exit2-DR
            tck_n_cycles(0, 1);  // -> Shift-DR
          end else if (i == stop_hi_bit) begin
            // TCK stopped high in the middle of Shift-DR
            tck_rise(last, din[i], bit_out);
            dout.push_back(bit_out);
            #(stop_ps * 1ps);
            vif.tck = 0;
          end else begin
            // TCK stopped low in the middle of Shift-DR
            if (i == stop_lo_bit) #(stop_ps * 1ps);
            tck_cycle(last, din[i], bit_out);
            dout.push_back(bit_out);
          end
        end
      end
      rec_pred = 0;
      tck_n_cycles(1, 1);  // Exit1-DR -> Update-DR
      tck_n_cycles(0, 1);  // the update edge, -> Run-Test/Idle
      tck_n_cycles(0, idle_after);
    endtask

    task want_from_model();
      foreach (want_sib[i]) want_sib[i] = m.sib_u[i];
      // KEY: the key again (every Update-DR compares); AUTH: NOP
      want_key = m.auth_mode ? '0 : 256'(m.key);
      want_ofs = 26'(m.ofs_upd);
      for (int k = 0; k < 16; k++) want_dly[k] = 18'(m.dly_en[k]);
      want_br = 98'(m.br_upd) & ~98'h3;  // NOP
    endtask

    task layout(output int ids[$], output int lens[$]);
      ids.delete();
      lens.delete();
      if (m.sib_open(EL_SIB_DLY)) begin
        for (int k = m.num_ch - 1; k >= 0; k--) begin
          if (m.sib_open(EL_SIB_CH0 + k)) begin
            ids.push_back(EL_DLY0 + k);
            lens.push_back(DLY_W);
          end
          ids.push_back(EL_SIB_CH0 + k);
          lens.push_back(1);
        end
      end
      ids.push_back(EL_SIB_DLY);
      lens.push_back(1);
      if (m.sib_open(EL_SIB_OFS)) begin
        ids.push_back(EL_OFS);
        lens.push_back(OFS_W);
      end
      ids.push_back(EL_SIB_OFS);
      lens.push_back(1);
      if (m.sib_open(EL_SIB_MON)) begin
        ids.push_back(EL_MON);
        lens.push_back((1 + 16 * m.num_ch));
        ids.push_back(EL_BR);
        lens.push_back(BR_W);
      end
      ids.push_back(EL_SIB_MON);
      lens.push_back(1);
      if (m.sib_open(EL_SIB_KEY)) begin
        ids.push_back(EL_KEY);
        lens.push_back(m.lock_w);
      end
      ids.push_back(EL_SIB_KEY);
      lens.push_back(1);
    endtask

    function bit [255:0] want_bits(int id);
      if (id < EL_KEY) return 256'(want_sib[id]);
      if (id == EL_KEY) return want_key;
      if (id == EL_OFS) return 256'(want_ofs);
      if (id == EL_BR) return 256'(want_br);
      if (id >= EL_DLY0 && id < EL_DLY0 + 16) return 256'(want_dly[id-EL_DLY0]);
      return 256'($urandom);  // mon_tdr: read only, anything
    endfunction

    task net_scan(input int idle_after = 2);
      int ids[$];
      int lens[$];
      bit din[$];
      bit dout[$];
      bit marker[$];
      int len, off, measured;
      bit [255:0] w;
      layout(ids, lens);
      len = 0;
      foreach (lens[i]) len += lens[i];
      if (len != m.path_len())
        err($sformatf("bench layout %0d vs model path %0d", len, m.path_len()));
      for (int i = 0; i < FLUSH_W; i++) marker.push_back(1'($urandom));
      foreach (marker[i]) din.push_back(marker[i]);
      foreach (ids[i]) begin
        w = want_bits(ids[i]);
        if (ids[i] == EL_MON) for (int b = 0; b < lens[i]; b++) din.push_back(1'($urandom));
        else for (int b = 0; b < lens[i]; b++) din.push_back(w[b]);
      end
      dr_scan(din, dout, idle_after);
      last_din  = din;
      last_dout = dout;
      // path length measured by the marker
      measured  = -1;
      for (int d = 0; d + FLUSH_W <= dout.size() && measured < 0; d++) begin
        bit hit;
        if (d < len - 8) continue;
        hit = 1;
        for (int j = 0; j < FLUSH_W; j++) if (dout[d+j] != marker[j]) hit = 0;
        if (hit) measured = d;
      end
      if (!pred_saw_rst) begin
        if (measured != len) err($sformatf("path length by flush %0d, model %0d", measured, len));
      end else begin
        // a TDR of the path held in reset at a Shift-DR edge (the pending
        // flag or a release still due, section 4): the marker as the model's
        // stream has it (a bit of unknown value never hits)
        int exp_meas;
        exp_meas = -1;
        if (pred_tdo.size() != dout.size())
          err($sformatf("bench: %0d predicted bits for %0d scanned", pred_tdo.size(), dout.size()));
        for (int d = 0; d + FLUSH_W <= pred_tdo.size() && exp_meas < 0; d++) begin
          bit hit;
          if (d < len - 8) continue;
          hit = 1;
          for (int j = 0; j < FLUSH_W; j++) begin
            if (!pred_care[d+j] || pred_tdo[d+j] != marker[j]) hit = 0;
          end
          if (hit) exp_meas = d;
        end
        if (measured != exp_meas)
          err($sformatf(
              "path length by flush %0d, model %0d (a TDR of the path in reset in the scan: marker expected at %0d)",
              measured,
              len,
              exp_meas
              ));
      end
      len_checked++;
      lens_seen[len] = 1;
      if (len < len_min) len_min = len;
      if (len > len_max) len_max = len;
      last_len = measured;
      // captured contents by element
      in_path.delete();
      got_el.delete();
      got_mon.delete();
      off = 0;
      foreach (ids[i]) begin
        w = '0;
        for (int b = 0; b < lens[i]; b++) begin
          if (b < 256) w[b] = dout[off+b];
          if (ids[i] == EL_MON) got_mon.push_back(dout[off+b]);
        end
        in_path[ids[i]] = 1;
        got_el[ids[i]]  = w;
        off += lens[i];
      end
    endtask

    function bit got(int id, int b);
      if (!in_path.exists(id)) return 0;
      return got_el[id][b];
    endfunction

    task enter_ijtag();
      ir_set(2);
    endtask

    // ------------------------------------------------ lock mode AUTH ----
    bit [67:0] auth_cap;  // the auth TDR as captured by the last auth scan
    int auth_unlocks = 0;

    // One scan with a command in the auth TDR (SIB_key opened first if closed)
    task auth_cmd(int cmd, bit [63:0] payload, input int idle_after = 2);
      if (!m.sib_open(EL_SIB_KEY)) begin
        want_from_model();
        want_sib[EL_SIB_KEY] = 1;
        net_scan();
      end
      want_from_model();
      want_sib[EL_SIB_KEY] = 1;
      want_key = 256'({4'(cmd), payload});
      net_scan(idle_after);
      auth_cap = 68'(got_el[EL_KEY]);
    endtask

    // TCK idles and clk_i runs until the model's window of the last command
    // (or reset) has passed
    task auth_wait();
      int guard;
      guard = 0;
      while (!m.auth_settled() && guard < 100000) begin
        tck_n_cycles(0, 4);
        guard++;
      end
      if (!m.auth_settled()) err("auth window never passed");
    endtask

    // LOAD_CONFIG, GET_CHALLENGE, a read of the challenge, RESPONSE computed
    // by the security provider's user (oxbow_auth_model_pkg: PRESENT-128,
    // independent of the RTL), and a status read: returns the status word.
    // wrong_bit >= 0 flips that bit of the response; other_mask >= 0 answers
    // with the credential of another configuration; read_after >= 0 reads the
    // status that many TCK cycles after the RESPONSE instead of after its window
    task auth_unlock(input bit [2:0] mask, output bit [63:0] status, input int wrong_bit = -1,
                     input int other_mask = -1, input int read_after = -1);
      security_provider provider;
      credential_t cred;
      auth_user user;
      bit [63:0] config_vec, challenge, response;
      provider   = new(m.akey);
      config_vec = security_provider::make_config(32'(mask), 24'($urandom), 8'h11);
      auth_wait();
      auth_cmd(AUTH_CMD_LOAD_CONFIG, config_vec);
      auth_wait();
      auth_cmd(AUTH_CMD_GET_CHALLENGE, 64'($urandom));
      auth_wait();
      auth_cmd(AUTH_CMD_NOP, 64'($urandom));
      check_eq("auth capture tag after GET_CHALLENGE", auth_cap[67:64], AUTH_TAG_CHALLENGE);
      challenge = auth_cap[63:0];
      if (other_mask >= 0)
        cred = provider.issue(
            security_provider::make_config(32'(other_mask), 24'($urandom), 8'h11)
        );
      else cred = provider.issue(config_vec);
      user = new(cred);
      response = user.respond(challenge);
      if (wrong_bit >= 0) response[wrong_bit] ^= 1'b1;
      auth_cmd(AUTH_CMD_RESPONSE, response);
      if (read_after >= 0) tck_n_cycles(0, read_after);
      else auth_wait();
      auth_cmd(AUTH_CMD_NOP, 64'($urandom));
      check_eq("auth capture tag after RESPONSE", auth_cap[67:64], AUTH_TAG_STATUS);
      status = auth_cap[63:0];
      auth_unlocks++;
    endtask

    task unlock_and_open(bit mon_o, bit ofs_o, bit dly_o);
      if (m.auth_mode) begin
        bit [63:0] status;
        // the credential for every lockable segment, then open the wanted ones
        auth_unlock(3'b111, status);
        check_eq("auth: OPEN after the unlock", status[34:32], 3'b111);
        want_from_model();
        want_sib[EL_SIB_KEY] = 0;
        want_sib[EL_SIB_MON] = mon_o;
        want_sib[EL_SIB_OFS] = ofs_o;
        want_sib[EL_SIB_DLY] = dly_o;
        net_scan();
        return;
      end
      want_from_model();
      want_sib[EL_SIB_KEY] = 1;
      net_scan();
      want_from_model();
      want_sib[EL_SIB_KEY] = 1;
      want_key = 256'(m.key);
      net_scan();
      if (!m.unlocked) err("model not unlocked after the right key");
      want_from_model();
      want_sib[EL_SIB_KEY] = 0;
      want_sib[EL_SIB_MON] = mon_o;
      want_sib[EL_SIB_OFS] = ofs_o;
      want_sib[EL_SIB_DLY] = dly_o;
      net_scan();
    endtask

    task idle_tck(int n);
      tck_n_cycles(0, n);
    endtask
  endclass

endpackage
