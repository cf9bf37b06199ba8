// oxbow_spare_model_pkg: cycle reference of oxbow_spare written from its
// specification (doc/oxbow_spare.rst): one class per unit, a top class that
// steps them at every clk_i edge with the inputs held before the edge, and a
// checker of the switch network's electrical rules on the actual outputs.
package oxbow_spare_model_pkg;
  import oxbow_spare_pkg::*;

  // Steps and job kinds of the specification (section 7.1), as model integers
  localparam int M_IDLE = 0;
  localparam int M_WARMUP = 1;
  localparam int M_SETTLE = 2;
  localparam int M_WAIT = 3;
  localparam int M_DEAD = 4;
  localparam int M_OUT = 5;
  localparam int M_ISO_IN = 6;
  localparam int M_PWR_DN = 7;
  localparam int M_DONE = 8;
  localparam int M_NUM_STEPS = 9;

  localparam int K_NONE = 0;
  localparam int K_REPLACE = 1;
  localparam int K_RESTORE = 2;
  localparam int K_MOVE = 3;

  localparam int OP_NONE = 0;
  localparam int OP_REPLACE = 1;
  localparam int OP_RESTORE = 2;
  localparam int OP_RETIRE = 3;

  localparam int R_NONE = 0;
  localparam int R_ACCEPTED = 1;
  localparam int R_ERR_INDEX = 2;
  localparam int R_ERR_BUSY = 3;
  localparam int R_ERR_QUEUED = 4;
  localparam int R_ERR_STATE = 5;

  localparam int S_NORMAL = 0;
  localparam int S_QUEUED = 1;
  localparam int S_NO_SPARE = 2;
  localparam int S_REPLACING = 3;
  localparam int S_SPARED = 4;
  localparam int S_SPARED_FAULTY = 5;
  localparam int S_RESTORE_QUEUED = 6;
  localparam int S_RESTORING = 7;
  localparam int S_MOVING = 8;

  // Timing register index (WARMUP .. SYNC_TIMEOUT, addresses 0x04 .. 0x08)
  localparam int T_WARMUP = 0;
  localparam int T_SETTLE = 1;
  localparam int T_DEADTIME = 2;
  localparam int T_HOFS = 3;
  localparam int T_TIMEOUT = 4;
  localparam int T_NUM = 5;

  // Register minima and reset values of section 2, typed in from the table
  function automatic int m_timing_min(int idx);
    case (idx)
      T_HOFS: return 8;
      T_TIMEOUT: return 16;
      default: return 1;
    endcase
  endfunction

  function automatic int m_timing_rst(int idx);
    case (idx)
      T_WARMUP: return 64;
      T_SETTLE: return 32;
      T_DEADTIME: return 4;
      T_HOFS: return 128;
      default: return 30000;
    endcase
  endfunction

  function automatic int m_clamp(int idx, int value);
    return (value < m_timing_min(idx)) ? m_timing_min(idx) : value;
  endfunction

  function automatic int m_queue_depth(int num_ch, int num_sp);
    int depth = 2;
    while (depth < num_ch + num_sp) depth = depth * 2;
    return depth;
  endfunction

  // Sequencer state as the other units see it (seq_t of the specification)
  typedef struct {
    int state;
    int kind;
    int ch;
    int new_sp;
    int old_sp;
  } m_seq_t;

  // ---------------------------------------------------------------------------
  // Sync point (section 6)
  // ---------------------------------------------------------------------------
  localparam int REF_PHASELESS = 0;
  localparam int REF_REAL = 1;
  localparam int REF_FREE = 2;

  class m_sync_point;
    bit meta, sync2, sync3;
    bit init_pending;  // the phaseless reference acts at the first edge out of reset
    int ref_kind;
    longint ref_r;
    int ref_h, ref_t;
    bit missing;
    bit sync_strobe, free_strobe, missing_ev, early_ev;
    // Reference of the strobe now high (for the rule checker and the tests)
    longint strobe_r;
    int strobe_h;
    // Figures for the tests
    int n_accepted, n_early, n_free_refs;
    longint last_accept_r;

    function new();
      reset();
      n_accepted = 0;
      n_early = 0;
      n_free_refs = 0;
      last_accept_r = -1;
    endfunction

    function void reset();
      meta = 0;
      sync2 = 0;
      sync3 = 0;
      init_pending = 1;
      ref_kind = REF_PHASELESS;
      ref_r = 0;
      ref_h = 0;
      ref_t = 0;
      missing = 0;
      sync_strobe = 0;
      free_strobe = 0;
      missing_ev = 0;
      early_ev = 0;
      strobe_r = -1;
      strobe_h = 0;
    endfunction

    // One edge e; h_act, t_act: the active bank held before the edge
    function void step(longint e, bit sync_i, int h_act, int t_act);
      bit acting, accept, new_ref;
      bit n_ss, n_fs, n_mev, n_eev;
      acting = sync2 && !sync3;
      accept = 0;
      new_ref = 0;
      n_ss = 0;
      n_fs = 0;
      n_mev = 0;
      n_eev = 0;
      if (init_pending) begin
        init_pending = 0;
        ref_kind = REF_PHASELESS;
        ref_r = e - 2;
        ref_h = h_act;
        ref_t = t_act;
        new_ref = 1;
      end else begin
        if (acting) begin
          if (ref_kind == REF_PHASELESS || missing) accept = 1;
          else accept = (e - 2) >= ref_r + ref_h;
        end
        if (accept) begin
          ref_kind = REF_REAL;
          ref_r = e - 2;
          ref_h = h_act;
          ref_t = t_act;
          missing = 0;
          new_ref = 1;
          n_accepted++;
          last_accept_r = e - 2;
        end else if (e == ref_r + ref_t + 2) begin
          ref_kind = REF_FREE;
          ref_r = e - 2;
          ref_h = h_act;
          ref_t = t_act;
          if (!missing) n_mev = 1;
          missing = 1;
          new_ref = 1;
          n_free_refs++;
        end
        if (acting && !accept) begin
          n_eev = 1;
          n_early++;
        end
      end
      // A new reference cancels the previous one's strobe not yet given
      if (!new_ref && e == ref_r + ref_h - 2) begin
        if (ref_kind == REF_REAL) n_ss = 1;
        if (ref_kind == REF_FREE) n_fs = 1;
        strobe_r = ref_r;
        strobe_h = ref_h;
      end
      sync_strobe = n_ss;
      free_strobe = n_fs;
      missing_ev = n_mev;
      early_ev = n_eev;
      sync3 = sync2;
      sync2 = meta;
      meta = sync_i;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Spare pool (section 10)
  // ---------------------------------------------------------------------------
  class m_pool;
    int num_ch, num_sp;
    bit fmeta[4], fsync[4];
    bit faulty[4], retired[4], serving[4];
    int ch[4];
    bit fault_ev;
    // comb, from eval()
    bit in_seq[4];
    bit alloc_valid;
    int alloc_idx;
    bit move_valid;
    int move_ch, move_old;
    bit map_served[16], map_unhealthy[16];
    int map_spare[16];

    function new(int nc, int ns);
      num_ch = nc;
      num_sp = ns;
      reset();
    endfunction

    function void reset();
      for (int s = 0; s < 4; s++) begin
        fmeta[s] = 0;
        fsync[s] = 0;
        faulty[s] = 0;
        retired[s] = 0;
        serving[s] = 0;
        ch[s] = 0;
      end
      fault_ev = 0;
    endfunction

    function bit unhealthy(int s);
      return faulty[s] || retired[s];
    endfunction

    function void eval(m_seq_t seq);
      alloc_valid = 0;
      alloc_idx = 0;
      move_valid = 0;
      move_ch = 0;
      move_old = 0;
      for (int s = 0; s < 4; s++) begin
        in_seq[s] = 0;
        if (s < num_sp && seq.state != M_IDLE) begin
          if ((seq.kind == K_REPLACE || seq.kind == K_MOVE) && seq.new_sp == s) in_seq[s] = 1;
          if ((seq.kind == K_RESTORE || seq.kind == K_MOVE) && seq.old_sp == s) in_seq[s] = 1;
        end
      end
      for (int s = num_sp - 1; s >= 0; s--) begin
        if (!serving[s] && !faulty[s] && !retired[s] && !in_seq[s]) begin
          alloc_valid = 1;
          alloc_idx   = s;
        end
      end
      for (int s = num_sp - 1; s >= 0; s--) begin
        if (serving[s] && unhealthy(s)) begin
          move_valid = alloc_valid;
          move_old = s;
          move_ch = ch[s];
        end
      end
      if (!alloc_valid) move_valid = 0;
      for (int c = 0; c < 16; c++) begin
        map_served[c] = 0;
        map_unhealthy[c] = 0;
        map_spare[c] = 0;
      end
      for (int s = 0; s < num_sp; s++) begin
        if (serving[s]) begin
          map_served[ch[s]] = 1;
          map_unhealthy[ch[s]] = unhealthy(s);
          map_spare[ch[s]] = s;
        end
      end
    endfunction

    // One edge: seq as held before it, the sequencer's retire decision
    function void step(bit [3:0] fault_i, bit [3:0] fault_clr, m_seq_t seq, bit retire_valid,
                       int retire_idx);
      bit n_faulty;
      fault_ev = 0;
      for (int s = 0; s < num_sp; s++) begin
        n_faulty = fault_clr[s] ? fsync[s] : (faulty[s] || fsync[s]);
        if (n_faulty && !faulty[s]) fault_ev = 1;
        faulty[s] = n_faulty;
      end
      if (retire_valid) retired[retire_idx] = 1;
      if (seq.state == M_DONE) begin
        case (seq.kind)
          K_REPLACE: begin
            serving[seq.new_sp] = 1;
            ch[seq.new_sp] = seq.ch;
          end
          K_RESTORE: begin
            serving[seq.old_sp] = 0;
            ch[seq.old_sp] = 0;
          end
          K_MOVE: begin
            serving[seq.old_sp] = 0;
            ch[seq.old_sp] = 0;
            serving[seq.new_sp] = 1;
            ch[seq.new_sp] = seq.ch;
          end
          default: ;
        endcase
      end
      for (int s = 0; s < num_sp; s++) begin
        fsync[s] = fmeta[s];
        fmeta[s] = fault_i[s];
      end
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Request queue (section 9)
  // ---------------------------------------------------------------------------
  class m_queue;
    int num_ch, num_sp;
    int fifo_op[$];
    int fifo_idx[$];
    bit repl_q[16], rest_q[16], wait_b[16], retire_q[4];
    int st_result, st_op, st_idx;
    bit cmd_err_ev;
    // comb, from eval()
    bit head_valid;
    int head_op, head_idx;
    bit wait_valid;
    int wait_ch;
    int ch_state[16];
    int max_entries;

    function new(int nc, int ns);
      num_ch = nc;
      num_sp = ns;
      max_entries = 0;
      reset();
    endfunction

    function void reset();
      fifo_op.delete();
      fifo_idx.delete();
      for (int c = 0; c < 16; c++) begin
        repl_q[c] = 0;
        rest_q[c] = 0;
        wait_b[c] = 0;
      end
      for (int s = 0; s < 4; s++) retire_q[s] = 0;
      st_result = R_NONE;
      st_op = 0;
      st_idx = 0;
      cmd_err_ev = 0;
    endfunction

    // map_* as the pool gives them (served, unhealthy)
    function void eval(m_seq_t seq, bit map_served[16], bit map_unhealthy[16]);
      head_valid = fifo_op.size() > 0;
      head_op = head_valid ? fifo_op[0] : 0;
      head_idx = head_valid ? fifo_idx[0] : 0;
      wait_valid = 0;
      wait_ch = 0;
      for (int c = num_ch - 1; c >= 0; c--) begin
        if (wait_b[c]) begin
          wait_valid = 1;
          wait_ch = c;
        end
      end
      for (int c = 0; c < 16; c++) begin
        ch_state[c] = S_NORMAL;
        if (c >= num_ch) continue;
        if (seq.state != M_IDLE && seq.ch == c && seq.kind == K_REPLACE) ch_state[c] = S_REPLACING;
        else if (seq.state != M_IDLE && seq.ch == c && seq.kind == K_RESTORE)
          ch_state[c] = S_RESTORING;
        else if (seq.state != M_IDLE && seq.ch == c && seq.kind == K_MOVE) ch_state[c] = S_MOVING;
        else if (rest_q[c]) ch_state[c] = S_RESTORE_QUEUED;
        else if (repl_q[c]) ch_state[c] = S_QUEUED;
        else if (wait_b[c]) ch_state[c] = S_NO_SPARE;
        else if (map_served[c] && map_unhealthy[c]) ch_state[c] = S_SPARED_FAULTY;
        else if (map_served[c]) ch_state[c] = S_SPARED;
      end
    endfunction

    function int check_cmd(int op, int idx, m_seq_t seq, bit map_served[16], bit retired[4]);
      if (op == OP_RETIRE) begin
        if (idx >= num_sp) return R_ERR_INDEX;
        if (retire_q[idx]) return R_ERR_QUEUED;
        if (retired[idx]) return R_ERR_STATE;
        return R_ACCEPTED;
      end
      if (idx >= num_ch) return R_ERR_INDEX;
      if (seq.state != M_IDLE && seq.ch == idx) return R_ERR_BUSY;
      if (repl_q[idx] || rest_q[idx] || wait_b[idx]) return R_ERR_QUEUED;
      if (op == OP_REPLACE && map_served[idx]) return R_ERR_STATE;
      if (op == OP_RESTORE && !map_served[idx]) return R_ERR_STATE;
      return R_ACCEPTED;
    endfunction

    function void push(int op, int idx);
      fifo_op.push_back(op);
      fifo_idx.push_back(idx);
      case (op)
        OP_REPLACE: repl_q[idx] = 1;
        OP_RESTORE: rest_q[idx] = 1;
        default: retire_q[idx] = 1;
      endcase
    endfunction

    // One edge; eval() must have run on the state held before it
    function void step(bit [15:0] spare_req, bit [15:0] auto_mask, bit cmd_valid, int cmd_op,
                       int cmd_idx, m_seq_t seq, bit map_served[16], bit retired[4], bit head_pop,
                       bit park_valid, int park_ch, bit wait_take);
      bit wrote;
      int result;
      int state_before[16];
      int pop_op, pop_idx;
      state_before = ch_state;
      wrote = 0;
      cmd_err_ev = 0;
      // The command is checked against the state held before the edge
      result = cmd_valid ? check_cmd(cmd_op, cmd_idx, seq, map_served, retired) : R_NONE;
      if (head_pop) begin
        pop_op  = fifo_op.pop_front();
        pop_idx = fifo_idx.pop_front();
        case (pop_op)
          OP_REPLACE: repl_q[pop_idx] = 0;
          OP_RESTORE: rest_q[pop_idx] = 0;
          default: retire_q[pop_idx] = 0;
        endcase
      end
      if (cmd_valid) begin
        st_result = result;
        st_op = cmd_op;
        st_idx = cmd_idx;
        cmd_err_ev = result != R_ACCEPTED;
        if (result == R_ACCEPTED) begin
          push(cmd_op, cmd_idx);
          wrote = 1;
        end
      end
      if (!wrote) begin
        for (int c = 0; c < num_ch; c++) begin
          if (spare_req[c] && auto_mask[c] && state_before[c] == S_NORMAL) begin
            push(OP_REPLACE, c);
            break;
          end
        end
      end
      if (park_valid) wait_b[park_ch] = 1;
      if (wait_take) wait_b[wait_ch] = 0;
      if (fifo_op.size() > max_entries) max_entries = fifo_op.size();
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Sequencer (section 7)
  // ---------------------------------------------------------------------------
  typedef struct {
    bit head_pop;
    bit park_valid;
    int park_ch;
    bit wait_take;
    bit retire_valid;
    int retire_idx;
    int rank;  // dispatch rank taken at this edge, 0 none
    bit abort;
    bit left_wait;
    bit forced;
  } m_dec_t;

  class m_sequencer;
    m_seq_t seq;
    longint entered;  // edge at which the current step was entered
    int w, s, d;  // the job's copies
    bit done_ev, no_spare_ev, forced_ev;
    // Reference of the strobe taken when leaving WAIT (rule 3)
    longint taken_r;
    int taken_h;
    bit taken_free;
    longint dispatch_edge;

    function new();
      reset();
    endfunction

    function void reset();
      seq = '{state: M_IDLE, kind: K_NONE, ch: 0, new_sp: 0, old_sp: 0};
      entered = 0;
      w = 0;
      s = 0;
      d = 0;
      done_ev = 0;
      no_spare_ev = 0;
      forced_ev = 0;
      taken_r = -1;
      taken_h = 0;
      taken_free = 0;
      dispatch_edge = -1;
    endfunction

    function void enter(int state, longint e);
      seq.state = state;
      entered   = e;
    endfunction

    // One edge e; all arguments are held before the edge; returns the
    // decisions the queue and the pool act on at the same edge.
    function m_dec_t step(longint e, bit enable, bit force_i, m_sync_point sp, m_queue q,
                          m_pool pool, int active[T_NUM]);
      m_dec_t dec;
      dec = '{default: 0};
      done_ev = 0;
      no_spare_ev = 0;
      forced_ev = 0;
      case (seq.state)
        M_IDLE: begin
          if (enable) begin
            if (pool.move_valid) begin
              dec.rank = 1;
              seq.kind = K_MOVE;
              seq.ch = pool.move_ch;
              seq.old_sp = pool.move_old;
              seq.new_sp = pool.alloc_idx;
            end else if (q.wait_valid && pool.alloc_valid) begin
              dec.rank = 2;
              dec.wait_take = 1;
              seq.kind = K_REPLACE;
              seq.ch = q.wait_ch;
              seq.new_sp = pool.alloc_idx;
              seq.old_sp = 0;
            end else if (q.head_valid && q.head_op == OP_REPLACE && pool.alloc_valid) begin
              dec.rank = 3;
              dec.head_pop = 1;
              seq.kind = K_REPLACE;
              seq.ch = q.head_idx;
              seq.new_sp = pool.alloc_idx;
              seq.old_sp = 0;
            end else if (q.head_valid && q.head_op == OP_REPLACE) begin
              dec.rank = 4;
              dec.head_pop = 1;
              dec.park_valid = 1;
              dec.park_ch = q.head_idx;
              no_spare_ev = 1;
            end else if (q.head_valid && q.head_op == OP_RESTORE) begin
              dec.rank = 5;
              dec.head_pop = 1;
              seq.kind = K_RESTORE;
              seq.ch = q.head_idx;
              seq.old_sp = pool.map_spare[q.head_idx];
              seq.new_sp = 0;
            end else if (q.head_valid && q.head_op == OP_RETIRE) begin
              dec.rank = 6;
              dec.head_pop = 1;
              dec.retire_valid = 1;
              dec.retire_idx = q.head_idx;
            end
            if (dec.rank == 1 || dec.rank == 2 || dec.rank == 3 || dec.rank == 5) begin
              w = active[T_WARMUP];
              s = active[T_SETTLE];
              d = active[T_DEADTIME];
              dispatch_edge = e;
              enter(M_WARMUP, e);
            end
          end
        end
        M_WARMUP, M_SETTLE, M_WAIT: begin
          if (seq.kind != K_RESTORE && pool.faulty[seq.new_sp]) begin
            dec.abort = 1;
            if (seq.kind == K_REPLACE) begin
              dec.park_valid = 1;
              dec.park_ch = seq.ch;
            end
            enter(M_IDLE, e);
          end else if (seq.state == M_WARMUP) begin
            if (e == entered + w) enter(M_SETTLE, e);
          end else if (seq.state == M_SETTLE) begin
            if (e == entered + s) enter(M_WAIT, e);
          end else begin
            if (sp.sync_strobe || (sp.free_strobe && force_i)) begin
              dec.left_wait = 1;
              dec.forced = !sp.sync_strobe;
              forced_ev = dec.forced;
              taken_r = sp.strobe_r;
              taken_h = sp.strobe_h;
              taken_free = dec.forced;
              enter(M_DEAD, e);
            end
          end
        end
        M_DEAD: if (e == entered + d) enter(M_OUT, e);
        M_OUT: enter(M_ISO_IN, e);
        M_ISO_IN: enter(M_PWR_DN, e);
        M_PWR_DN: enter(M_DONE, e);
        M_DONE: begin
          done_ev = 1;
          enter(M_IDLE, e);
        end
        default: ;
      endcase
      return dec;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Analog controls (sections 3, 7.1, 8)
  // ---------------------------------------------------------------------------
  typedef struct {
    bit [15:0] pri_in_iso;
    bit [15:0] pri_out_iso;
    bit [15:0] pri_pwr_dn;
    bit [3:0] sp_pwr_en;
    bit [3:0] sp_in_en;
    bit [3:0][15:0] sp_in_sel;
    bit [3:0] sp_out_en;
    bit [3:0][15:0] sp_out_sel;
  } m_ctrl_t;

  function automatic m_ctrl_t m_ctrl_reset();
    m_ctrl_t ctl;
    ctl = '{default: 0};
    return ctl;
  endfunction

  // Per-step rows of 7.1: {N pwr, N in, N out, O out, O in, O pwr}
  function automatic bit [5:0] m_step_row(int state);
    case (state)
      M_WARMUP: return 6'b100_111;
      M_SETTLE, M_WAIT: return 6'b110_111;
      M_DEAD: return 6'b110_011;
      M_OUT: return 6'b111_011;
      M_ISO_IN: return 6'b111_001;
      default: return 6'b111_000;  // PWR_DN, DONE
    endcase
  endfunction

  class m_drive;
    int num_ch, num_sp;
    m_ctrl_t ctl;

    function new(int nc, int ns);
      num_ch = nc;
      num_sp = ns;
      ctl = m_ctrl_reset();
    endfunction

    function void set_spare(ref m_ctrl_t nxt, input int sp, input int c, input bit pwr,
                            input bit in_on, input bit out_on);
      nxt.sp_pwr_en[sp]  = pwr;
      nxt.sp_in_en[sp]   = in_on;
      nxt.sp_in_sel[sp]  = in_on ? (16'd1 << c) : 16'd0;
      nxt.sp_out_en[sp]  = out_on;
      nxt.sp_out_sel[sp] = out_on ? (16'd1 << c) : 16'd0;
    endfunction

    function void set_primary(ref m_ctrl_t nxt, input int c, input bit pwr, input bit in_on,
                              input bit out_on);
      nxt.pri_pwr_dn[c]  = !pwr;
      nxt.pri_in_iso[c]  = !in_on;
      nxt.pri_out_iso[c] = !out_on;
    endfunction

    function void step(m_seq_t seq, m_pool pool);
      m_ctrl_t nxt;
      bit [5:0] row;
      nxt = m_ctrl_reset();
      for (int sp = 0; sp < num_sp; sp++) begin
        if (pool.serving[sp]) begin
          set_spare(nxt, sp, pool.ch[sp], 1, 1, 1);
          set_primary(nxt, pool.ch[sp], 0, 0, 0);
        end
      end
      if (seq.state != M_IDLE) begin
        row = m_step_row(seq.state);
        case (seq.kind)
          K_REPLACE: begin
            set_spare(nxt, seq.new_sp, seq.ch, row[5], row[4], row[3]);
            set_primary(nxt, seq.ch, row[0], row[1], row[2]);
          end
          K_RESTORE: begin
            set_primary(nxt, seq.ch, row[5], row[4], row[3]);
            set_spare(nxt, seq.old_sp, seq.ch, row[0], row[1], row[2]);
          end
          K_MOVE: begin
            set_spare(nxt, seq.new_sp, seq.ch, row[5], row[4], row[3]);
            set_spare(nxt, seq.old_sp, seq.ch, row[0], row[1], row[2]);
          end
          default: ;
        endcase
      end
      ctl = nxt;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Registers (section 13)
  // ---------------------------------------------------------------------------
  function automatic bit [31:0] m_lane_merge(bit [31:0] old, bit [31:0] wdata, bit [3:0] be);
    bit [31:0] res;
    res = old;
    for (int lane = 0; lane < 4; lane++) if (be[lane]) res[8*lane+:8] = wdata[8*lane+:8];
    return res;
  endfunction

  function automatic bit [31:0] m_lane_mask(bit [3:0] be);
    bit [31:0] mask;
    for (int lane = 0; lane < 4; lane++) mask[8*lane+:8] = be[lane] ? 8'hFF : 8'h00;
    return mask;
  endfunction

  class m_csr;
    int num_ch, num_sp;
    bit enable, force_q;
    bit [15:0] auto_mask;
    int shadow[T_NUM];
    int active[T_NUM];
    bit cmd_valid;
    int cmd_op, cmd_idx;
    bit [3:0] fault_clr;
    bit [6:0] events, irq_en;
    bit irq;
    int done_cnt;
    bit rdv;
    bit [31:0] rdata;
    bit [31:0] rmask;  // bits of rdata the specification defines

    function new(int nc, int ns);
      num_ch = nc;
      num_sp = ns;
      reset();
    endfunction

    function void reset();
      enable = 1;
      force_q = 0;
      auto_mask = 0;
      for (int idx = 0; idx < T_NUM; idx++) begin
        shadow[idx] = m_timing_rst(idx);
        active[idx] = m_timing_rst(idx);
      end
      cmd_valid = 0;
      cmd_op = 0;
      cmd_idx = 0;
      fault_clr = 0;
      events = 0;
      irq_en = 0;
      irq = 0;
      done_cnt = 0;
      rdv = 0;
      rdata = 0;
      rmask = 32'hFFFF_FFFF;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // The block: steps every unit at each edge
  // ---------------------------------------------------------------------------
  typedef struct {
    bit rst_n;
    bit sync;
    bit [15:0] spare_req;
    bit [3:0] spare_fault;
    bit [5:0] address;
    bit read;
    bit write;
    bit [31:0] wdata;
    bit [3:0] be;
  } m_in_t;

  class spare_model;
    int num_ch, num_sp;
    bit rst_meta, rst_rel;  // reset synchronizer
    bit internal_rst_n;
    // Input register of spare_req_i (section 4: one register per bit, reset
    // with the block, is the pin's only reader; a request high before edge n
    // is seen by the queue from edge n + 1)
    bit [15:0] req_q;
    m_sync_point sp;
    m_pool pool;
    m_queue q;
    m_sequencer sq;
    m_drive drv;
    m_csr csr;
    longint edge_n;
    m_dec_t last_dec;
    // figures
    int n_done[4];
    int n_abort[4];
    int n_rank[7];
    int n_forced;
    int n_cmd_result[6];
    longint last_done_edge;

    function new(int nc, int ns);
      num_ch = nc;
      num_sp = ns;
      sp = new();
      pool = new(nc, ns);
      q = new(nc, ns);
      sq = new();
      drv = new(nc, ns);
      csr = new(nc, ns);
      edge_n = 0;
      foreach (n_done[k]) n_done[k] = 0;
      foreach (n_abort[k]) n_abort[k] = 0;
      foreach (n_rank[k]) n_rank[k] = 0;
      foreach (n_cmd_result[k]) n_cmd_result[k] = 0;
      n_forced = 0;
      last_done_edge = -1;
      async_reset();
    endfunction

    // rst_ni low: every flop at its reset value at once
    function void async_reset();
      rst_meta = 0;
      rst_rel = 0;
      internal_rst_n = 0;
      units_reset();
    endfunction

    function void units_reset();
      req_q = 0;
      sp.reset();
      pool.reset();
      q.reset();
      sq.reset();
      drv.ctl = m_ctrl_reset();
      csr.reset();
      last_dec = '{default: 0};
      pool.eval(sq.seq);
      q.eval(sq.seq, pool.map_served, pool.map_unhealthy);
    endfunction

    function bit [3:0] nibble_of_map(int c);
      bit [3:0] nib;
      nib = 0;
      if (pool.map_served[c]) begin
        nib[3]   = 1;
        nib[2]   = pool.map_unhealthy[c];
        nib[1:0] = 2'(pool.map_spare[c]);
      end
      return nib;
    endfunction

    // Read data of a register as held now, and the bits the spec defines
    function void read_reg(int addr, output bit [31:0] value, output bit [31:0] mask);
      value = 0;
      mask  = 32'hFFFF_FFFF;
      case (addr)
        'h00: value = 32'h4F53_0101;
        'h01: value = {8'd5, 8'(m_queue_depth(num_ch, num_sp)), 8'(num_sp), 8'(num_ch)};
        'h02: value = {30'd0, csr.force_q, csr.enable};
        'h03: value = {16'd0, csr.auto_mask};
        'h04, 'h05, 'h06, 'h07, 'h08: value = 32'(csr.shadow[addr-'h04]);
        'h0A: value = {12'd0, 4'(q.st_idx), 6'd0, 2'(q.st_op), 5'd0, 3'(q.st_result)};
        'h0B: value = {25'd0, csr.events};
        'h0C: value = {25'd0, csr.irq_en};
        'h0D: begin
          value[3:0] = 4'(sq.seq.state);
          if (sq.seq.state != M_IDLE) begin
            value[5:4]   = 2'(sq.seq.kind);
            value[11:8]  = 4'(sq.seq.ch);
            value[13:12] = 2'(sq.seq.new_sp);
            value[15:14] = 2'(sq.seq.old_sp);
            // The spare field a job kind does not use is not defined
            if (sq.seq.kind == K_RESTORE) mask[13:12] = 0;
            if (sq.seq.kind == K_REPLACE) mask[15:14] = 0;
          end
          value[16] = sp.missing;
          value[17] = sq.seq.state != M_IDLE;
          for (int s = 0; s < num_sp; s++) value[20+s] = q.retire_q[s];
        end
        'h0E: begin
          for (int s = 0; s < num_sp; s++) begin
            value[8*s+0] = pool.serving[s];
            value[8*s+1] = pool.faulty[s];
            value[8*s+2] = pool.retired[s];
            value[8*s+3] = pool.in_seq[s];
            value[8*s+4+:4] = pool.serving[s] ? 4'(pool.ch[s]) : 4'd0;
          end
        end
        'h0F: for (int s = 0; s < num_sp; s++) value[s] = pool.faulty[s];
        'h10, 'h11: begin
          for (int k = 0; k < 8; k++) begin
            int c = (addr - 'h10) * 8 + k;
            if (c < num_ch) value[4*k+:4] = nibble_of_map(c);
          end
        end
        'h12, 'h13: begin
          for (int k = 0; k < 8; k++) begin
            int c = (addr - 'h12) * 8 + k;
            if (c < num_ch) value[4*k+:4] = 4'(q.ch_state[c]);
          end
        end
        'h14: value = {16'd0, 16'(csr.done_cnt)};
        default: value = 0;
      endcase
    endfunction

    function bit [15:0] ch_mask();
      return 16'((32'd1 << num_ch) - 1);
    endfunction

    function void step(m_in_t in);
      bit units_run;
      bit [31:0] value, mask;
      bit [6:0] ev_pulse;
      bit [31:0] clr;
      m_dec_t dec;
      m_seq_t seq_before;
      bit map_served_b[16];
      bit retired_b[4];
      int active_b[T_NUM];
      bit enable_b, force_b;
      edge_n++;
      if (!in.rst_n) begin
        async_reset();
        return;
      end
      units_run = rst_rel;
      rst_rel = rst_meta;
      rst_meta = 1;
      internal_rst_n = units_run;
      if (!units_run) begin
        units_reset();
        return;
      end
      // Comb values from the state held before the edge
      pool.eval(sq.seq);
      q.eval(sq.seq, pool.map_served, pool.map_unhealthy);
      seq_before = sq.seq;
      map_served_b = pool.map_served;
      retired_b = pool.retired;
      active_b = csr.active;
      enable_b = csr.enable;
      force_b = csr.force_q;
      ev_pulse = {
        sq.forced_ev,
        q.cmd_err_ev,
        sp.early_ev,
        sp.missing_ev,
        pool.fault_ev,
        sq.no_spare_ev,
        sq.done_ev
      };
      // Bus read, latency one, values held before the edge
      if (in.read) begin
        read_reg(int'(in.address), value, mask);
        csr.rdv   = 1;
        csr.rdata = value;
        csr.rmask = mask;
      end else begin
        csr.rdv   = 0;
        csr.rdata = 0;
        csr.rmask = 32'hFFFF_FFFF;
      end
      // Unit steps, each from the state held before the edge
      dec = sq.step(edge_n, enable_b, force_b, sp, q, pool, active_b);
      last_dec = dec;
      if (dec.rank != 0) n_rank[dec.rank]++;
      if (dec.abort) n_abort[seq_before.kind]++;
      if (dec.forced) n_forced++;
      if (seq_before.state == M_DONE) begin
        n_done[seq_before.kind]++;
        last_done_edge = edge_n;
      end
      drv.step(seq_before, pool);
      if (csr.cmd_valid)
        n_cmd_result[q.check_cmd(csr.cmd_op, csr.cmd_idx, seq_before, map_served_b, retired_b)]++;
      // Section 9.1: auto eligibility from spare_req_q, the pin as the input
      // register sampled it one edge before
      q.step(req_q, csr.auto_mask, csr.cmd_valid, csr.cmd_op, csr.cmd_idx, seq_before, map_served_b,
             retired_b, dec.head_pop, dec.park_valid, dec.park_ch, dec.wait_take);
      pool.step(in.spare_fault, csr.fault_clr, seq_before, dec.retire_valid, dec.retire_idx);
      req_q = in.spare_req & ch_mask();
      sp.step(edge_n, in.sync, active_b[T_HOFS], active_b[T_TIMEOUT]);
      // csr
      csr.irq = |(csr.events & csr.irq_en);
      csr.done_cnt = (csr.done_cnt + (ev_pulse[EV_DONE] ? 1 : 0)) % 65536;
      if (seq_before.state == M_IDLE)
        for (int idx = 0; idx < T_NUM; idx++) csr.active[idx] = m_clamp(idx, csr.shadow[idx]);
      csr.cmd_valid = 0;
      csr.fault_clr = 0;
      clr = 0;
      if (in.write) begin
        case (int'(in.address))
          'h02: begin
            value = m_lane_merge({30'd0, csr.force_q, csr.enable}, in.wdata, in.be);
            csr.enable = value[0];
            csr.force_q = value[1];
          end
          'h03: begin
            value = m_lane_merge({16'd0, csr.auto_mask}, in.wdata, in.be);
            csr.auto_mask = value[15:0] & ch_mask();
          end
          'h04, 'h05, 'h06, 'h07, 'h08: begin
            value = m_lane_merge(32'(csr.shadow[in.address-'h04]), in.wdata, in.be);
            csr.shadow[in.address-'h04] = int'(value[19:0]);
          end
          'h09: begin
            if (in.be[0] && in.be[1] && in.wdata[1:0] != 0) begin
              csr.cmd_valid = 1;
              csr.cmd_op = int'(in.wdata[1:0]);
              csr.cmd_idx = int'(in.wdata[11:8]);
            end
          end
          'h0B: clr = in.wdata & m_lane_mask(in.be);
          'h0C: begin
            value = m_lane_merge({25'd0, csr.irq_en}, in.wdata, in.be);
            csr.irq_en = value[6:0];
          end
          'h0F: begin
            value = in.wdata & m_lane_mask(in.be);
            for (int s = 0; s < num_sp; s++) csr.fault_clr[s] = value[s];
          end
          default: ;
        endcase
      end
      csr.events = (csr.events & ~clr[6:0]) | ev_pulse;
      // Keep the comb views current for the tests
      pool.eval(sq.seq);
      q.eval(sq.seq, pool.map_served, pool.map_unhealthy);
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Electrical rules of section 11 on the actual outputs
  // ---------------------------------------------------------------------------
  class m_rules;
    int num_ch, num_sp;
    m_ctrl_t prev;
    bit have_prev;
    int undriven_run[16];
    int run_limit[16];
    longint break_edge[16];
    longint pwr_since[4], in_since[4];
    longint pri_pwr_since[16], pri_in_since[16];
    int n_errors;
    string msgs[$];
    // figures: every completed dead window
    int n_windows;
    int dead_min, dead_max;
    longint breaks_at[$];
    int breaks_ch[$];
    longint makes_at[$];
    int makes_ch[$];

    function new(int nc, int ns);
      num_ch = nc;
      num_sp = ns;
      n_errors = 0;
      n_windows = 0;
      dead_min = 1 << 30;
      dead_max = 0;
      restart();
    endfunction

    function void restart();
      have_prev = 0;
      for (int c = 0; c < 16; c++) begin
        undriven_run[c] = 0;
        run_limit[c] = 0;
        break_edge[c] = -1;
        pri_pwr_since[c] = -(1 << 30);
        pri_in_since[c] = -(1 << 30);
      end
      for (int s = 0; s < 4; s++) begin
        pwr_since[s] = -1;
        in_since[s]  = -1;
      end
    endfunction

    function void fail(string msg);
      n_errors++;
      msgs.push_back(msg);
    endfunction

    function int drivers(m_ctrl_t ctl, int c);
      int n = ctl.pri_out_iso[c] ? 0 : 1;
      for (int s = 0; s < num_sp; s++) if (ctl.sp_out_en[s] && ctl.sp_out_sel[s][c]) n++;
      return n;
    endfunction

    // e: the edge after which ctl is held; model supplies the job's copies and
    // the reference of the strobe taken (break edge = R + H)
    function void observe(longint e, bit rst_low, m_ctrl_t ctl, m_sequencer sq);
      int ndrv;
      bit [15:0] csel;
      if (rst_low) begin
        if (ctl != m_ctrl_reset())
          fail($sformatf("edge %0d: control not at reset while rst_ni low", e));
        restart();
        prev = ctl;
        return;
      end
      // rule 2: selects, readiness
      for (int s = 0; s < num_sp; s++) begin
        csel = ctl.sp_in_sel[s];
        if (ctl.sp_in_en[s] ? !$onehot(csel) || (32'(csel) >> num_ch) != 0 : csel != 0)
          fail($sformatf(
               "edge %0d: spare %0d input select %h with enable %0d", e, s, csel, ctl.sp_in_en[s]));
        csel = ctl.sp_out_sel[s];
        if (ctl.sp_out_en[s] ? !$onehot(csel) || (32'(csel) >> num_ch) != 0 : csel != 0)
          fail($sformatf(
               "edge %0d: spare %0d output select %h with enable %0d", e, s, csel, ctl.sp_out_en[s]
               ));
        if (ctl.sp_out_en[s] && (!ctl.sp_pwr_en[s] || !ctl.sp_in_en[s] ||
                                 ctl.sp_in_sel[s] != ctl.sp_out_sel[s]))
          fail($sformatf("edge %0d: spare %0d output on unpowered or on another input", e, s));
        if (have_prev) begin
          if (ctl.sp_pwr_en[s] && !prev.sp_pwr_en[s]) pwr_since[s] = e;
          if (!ctl.sp_pwr_en[s]) pwr_since[s] = -1;
          if (ctl.sp_in_en[s] && (!prev.sp_in_en[s] || prev.sp_in_sel[s] != ctl.sp_in_sel[s]))
            in_since[s] = e;
          if (!ctl.sp_in_en[s]) in_since[s] = -1;
          if (prev.sp_out_en[s] && ctl.sp_out_en[s] && prev.sp_in_sel[s] != ctl.sp_in_sel[s])
            fail($sformatf("edge %0d: spare %0d input select changed with output on", e, s));
          if (prev.sp_out_en[s] && ctl.sp_out_en[s] && prev.sp_out_sel[s] != ctl.sp_out_sel[s])
            fail($sformatf("edge %0d: spare %0d output select changed with output on", e, s));
          if (ctl.sp_out_en[s] && !prev.sp_out_en[s]) begin
            if (pwr_since[s] < 0 || e - pwr_since[s] < sq.w + sq.s)
              fail($sformatf(
                   "edge %0d: spare %0d made after %0d powered cycles, needs %0d",
                   e,
                   s,
                   pwr_since[s] < 0 ? -1 : e - pwr_since[s],
                   sq.w + sq.s
                   ));
            if (in_since[s] < 0 || e - in_since[s] < sq.s)
              fail($sformatf(
                   "edge %0d: spare %0d made after %0d settled cycles, needs %0d",
                   e,
                   s,
                   in_since[s] < 0 ? -1 : e - in_since[s],
                   sq.s
                   ));
          end
        end
      end
      for (int c = 0; c < num_ch; c++) begin
        // rule 4
        if (ctl.pri_pwr_dn[c] && (!ctl.pri_out_iso[c] || !ctl.pri_in_iso[c]))
          fail($sformatf("edge %0d: primary %0d powered down while connected", e, c));
        if (have_prev) begin
          if (ctl.pri_pwr_dn[c] && !prev.pri_pwr_dn[c] && (!prev.pri_out_iso[c] || !prev.pri_in_iso[c]))
            fail($sformatf("edge %0d: primary %0d powered down before isolation", e, c));
          if (!ctl.pri_pwr_dn[c] && prev.pri_pwr_dn[c]) pri_pwr_since[c] = e;
          if (!ctl.pri_in_iso[c] && prev.pri_in_iso[c]) pri_in_since[c] = e;
          if (!ctl.pri_out_iso[c] && prev.pri_out_iso[c]) begin
            if (prev.pri_pwr_dn[c] || prev.pri_in_iso[c])
              fail($sformatf("edge %0d: primary %0d reconnected unpowered or input isolated", e, c
                   ));
            else if (e - pri_pwr_since[c] < sq.w + sq.s || e - pri_in_since[c] < sq.s)
              fail($sformatf(
                   "edge %0d: primary %0d made after %0d powered, %0d settled cycles",
                   e,
                   c,
                   e - pri_pwr_since[c],
                   e - pri_in_since[c]
                   ));
          end
        end
        // rule 1 and rule 3
        ndrv = drivers(ctl, c);
        if (ndrv > 1) fail($sformatf("edge %0d: output node %0d has %0d drivers", e, c, ndrv));
        if (have_prev) begin
          if (ndrv == 0 && drivers(prev, c) == 1) begin
            break_edge[c] = e;
            run_limit[c]  = sq.d;
            breaks_at.push_back(e);
            breaks_ch.push_back(c);
            if (!(sq.seq.state == M_DEAD || (sq.seq.state == M_OUT && sq.d == 1)) || sq.seq.ch != c)
              fail($sformatf("edge %0d: break of node %0d outside the job's dead step", e, c));
            else if (e != sq.taken_r + sq.taken_h)
              fail($sformatf(
                   "edge %0d: break of node %0d not at R + H = %0d + %0d",
                   e,
                   c,
                   sq.taken_r,
                   sq.taken_h
                   ));
          end
          if (ndrv == 0) begin
            undriven_run[c]++;
            if (break_edge[c] < 0)
              fail($sformatf("edge %0d: node %0d undriven without a break", e, c));
            else if (undriven_run[c] > run_limit[c])
              fail($sformatf(
                   "edge %0d: node %0d undriven %0d cycles, dead time %0d",
                   e,
                   c,
                   undriven_run[c],
                   run_limit[c]
                   ));
          end else if (undriven_run[c] > 0) begin
            if (undriven_run[c] != run_limit[c])
              fail($sformatf(
                   "edge %0d: node %0d dead window %0d cycles, dead time %0d",
                   e,
                   c,
                   undriven_run[c],
                   run_limit[c]
                   ));
            n_windows++;
            if (undriven_run[c] < dead_min) dead_min = undriven_run[c];
            if (undriven_run[c] > dead_max) dead_max = undriven_run[c];
            makes_at.push_back(e);
            makes_ch.push_back(c);
            undriven_run[c] = 0;
            break_edge[c]   = -1;
          end
          // Output isolates and selects change only at a break or a make
          if (prev.pri_out_iso[c] != ctl.pri_out_iso[c] && !(ndrv == 0 && drivers(
                  prev, c
              ) == 1) && !(ndrv == 1 && drivers(
                  prev, c
              ) == 0))
            fail($sformatf("edge %0d: primary %0d output changed outside a break or make", e, c));
        end
      end
      if (have_prev) begin
        for (int s = 0; s < num_sp; s++) begin
          if (prev.sp_out_en[s] != ctl.sp_out_en[s]) begin
            for (int c = 0; c < num_ch; c++) begin
              if ((prev.sp_out_sel[s][c] || ctl.sp_out_sel[s][c]) && !(drivers(
                      ctl, c
                  ) == 0 && drivers(
                      prev, c
                  ) == 1) && !(drivers(
                      ctl, c
                  ) == 1 && drivers(
                      prev, c
                  ) == 0))
                fail($sformatf("edge %0d: spare %0d output changed outside a break or make", e, s));
            end
          end
        end
      end
      prev = ctl;
      have_prev = 1;
    endfunction
  endclass

endpackage
