/* oxbow_ref.c: cycle-level reference of every output port of oxbow_monitor,
 * written from the specification (sections 3 to 10). One state struct; each
 * call of oxm_ref_edge() is one rising edge of clk_i and computes the state
 * held after it from the state held before it and the inputs sampled at it. */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "oxbow_model.h"
#include "oxbow_model_params.h"

/* Register map (9.3), word addresses */
#define A_ID 0x00
#define A_PARAM0 0x01
#define A_PARAM1 0x02
#define A_PARAM2 0x03
#define A_CTRL 0x04
#define A_FRAME_PERIOD 0x05
#define A_CH_EN 0x06
#define A_RECAL_EN 0x07
#define A_TRIM_LIMIT 0x08
#define A_DM_TIMEOUT 0x09
#define A_FLOOR_CODE 0x0A
#define A_SM_TABLE 0x0B
#define A_STATUS 0x0C
#define A_IRQ_EN 0x0D
#define A_LIVE 0x0E
#define A_FRAME_NUM 0x0F
#define A_DROP_CNT 0x10
#define A_SPARE 0x11
#define A_PARAM3 0x12
#define A_TRIM0 0x20
#define ADDR_MASK 0x3F

#define ST_SYNC_EARLY 0x01
#define ST_SYNC_MISSING 0x02
#define ST_DROP 0x04
#define ST_ERROR 0x08
#define ST_SPARE 0x10
#define ST_MASK 0x1F

#define ID_VALUE 0x4F580101u
#define FRAME_PERIOD_MASK 0xFFFFFF
#define FRAME_PERIOD_RST 25000
#define DROP_CNT_MAX 0xFFFF
#define FRAME_NUM_MASK 0xFFFF
#define TRIM_SIGN_BIT (1 << oxm_cfg.dac_bits)
#define TRIM_MASK ((1 << (oxm_cfg.dac_bits + 1)) - 1)
#define PRELOAD_PENDING_BIT 31

/* Delay readout phases within a slot (6.2) */
#define DLY_WATCH 0
#define DLY_CAPTURE 1
#define DLY_DONE 2

/* Shadowed registers: the shadow bank and the active bank (9.2). */
typedef struct {
  int filter;
  int frame_period;
  int ofs_mask;
  int dly_mask;
  int recal_mask;
  int trim_limit;
  int dm_timeout;
  int floor_code;
  int sm_table;
} ref_cfg_t;

typedef struct {
  /* reset synchronizer: edges sampled with rst_ni high since it rose */
  int rst_edges;

  /* two-flop synchronizers; sync has a third flop for the edge detector */
  int sync_ff1;
  int sync_ff2;
  int sync_ff3;
  int comp_ff1;
  int comp_ff2;
  int finish_ff1;
  int finish_ff2;

  /* frame_sched (4.3, 4.4): the current frame (real or the virtual one after
   * reset or STOPPED) and the tail of the previous frame, whose last slot and
   * busy window run on after the current frame's reference edge. */
  int stopped;
  int cur_valid;     /* a frame is in progress (not STOPPED) */
  int virtual_frame; /* the WAIT after reset or STOPPED: no slots, no busy window */
  int frame_t;       /* frame time of the last edge */
  int cur_fs_t;      /* frame-start edge of the current frame */
  int cur_started;   /* that edge has passed */
  int start_free_run;
  int tail_valid;
  int tail_t; /* the previous frame's time of the last edge */
  int free_run;
  int frame_num;

  /* csr (9) */
  ref_cfg_t shadow;
  ref_cfg_t active;
  int enable;
  int hold;
  int irq_en;
  int status;
  int drop_cnt;
  int preload[OXM_NUM_CH_MAX];
  int preload_pending;

  /* trim_bank (7) */
  int trim[OXM_NUM_CH_MAX];
  int spare;

  /* offset_search (5): the running search and the slot's outcome */
  int code;
  int found;
  int found_beta;
  int found_sign;
  int found_setting;
  int every_decision_one;
  int every_decision_zero;
  int every_result_zero;
  int last_code;
  int sample_ones;
  int sample_count;
  int ofs_status;
  int ofs_beta;
  int ofs_sign;
  int ofs_setting;

  /* delay_readout (6) */
  int dly_phase;
  int dly_capture_c;
  int dly_status;
  int dly_taps;

  /* result_path (8): occupancy as in 8.3; storage in ref_fifo */
  int fifo_count;
  int fifo_head;
  int fifo_rd;
  int drop_pending;

  /* output flops */
  int sw;
  int dm_en;
  int beta;
  int sign;
  int sm;
  int slot_strobe;
  int aso_valid;
  uint64_t aso_data;
  int readdatavalid;
  uint32_t readdata;
  int irq;
} ref_state_t;

/* Events of one edge that several units produce and the csr collects. */
typedef struct {
  int frame_start;
  int status_set;
  int drop;
  int spare_set;
  int push;
  uint64_t push_record;
} ref_events_t;

static ref_state_t ref;
static uint64_t ref_fifo[OXM_FIFO_DEPTH_MAX];
static int ref_initialized = 0;

/* ------------------------------------------------------------- reset ---- */

static void ref_cfg_reset(ref_cfg_t *cfg) {
  cfg->filter = 0;
  cfg->frame_period = FRAME_PERIOD_RST;
  cfg->ofs_mask = oxm_cfg.ch_mask;
  cfg->dly_mask = oxm_cfg.ch_mask;
  cfg->recal_mask = 0;
  cfg->trim_limit = oxm_cfg.trim_limit_rst;
  cfg->dm_timeout = oxm_cfg.dm_timeout_max;
  cfg->floor_code = oxm_cfg.floor_code_rst;
  cfg->sm_table = oxm_cfg.sm_table_rst;
}

/* Section 10: every control flop to its reset value, outputs safe. The reset
 * state of frame_sched is the WAIT of a virtual frame one edge before its
 * t = 3, so the first edge out of reset (ENABLE resets to 1) is t = 3. */
static void ref_reset(void) {
  memset(&ref, 0, sizeof(ref));
  memset(ref_fifo, 0, sizeof(ref_fifo));
  ref_cfg_reset(&ref.shadow);
  ref_cfg_reset(&ref.active);
  ref.enable = 1;
  ref.cur_valid = 1;
  ref.virtual_frame = 1;
  ref.frame_t = OXM_T_FRAME_START - 1;
  ref.rst_edges = 0;
  ref_initialized = 1;
}

static void ref_ensure_init(void) {
  oxm_require_config();
  if (!ref_initialized) ref_reset();
}

/* Edges with rst_ni high: 1 and 2 are still in reset, 3 (saturated) means
 * the engine has run at least one edge. */
#define RST_SYNC_EDGES 2
static int ref_in_reset(void) { return ref.rst_edges < RST_SYNC_EDGES; }
static int ref_has_run(void) { return ref.rst_edges > RST_SYNC_EDGES; }

/* ------------------------------------------------------- frame_sched ---- */

/* Frame start of a frame whose reference edge is at t = t_r of the previous
 * (real) frame: t = 3, or the previous frame's last slot's edge
 * c = C_SLOT_DONE when that slot has not pushed its records by then (4.3). */
static int fs_start_edge(int t_r) {
  int tail_done = oxm_cfg.frame_busy - (oxm_cfg.slot_cyc - oxm_cfg.c_slot_done) - t_r;
  return tail_done > OXM_T_FRAME_START ? tail_done : OXM_T_FRAME_START;
}

/* LIVE.RUNNING after the edge: a frame between its frame-start edge and
 * t = FRAME_BUSY + 1, the current one or the previous one's tail (4.3). */
static int fs_running(const ref_state_t *state) {
  int cur_busy = state->cur_valid && !state->virtual_frame && state->cur_started &&
                 state->frame_t <= oxm_cfg.frame_busy + OXM_SYNC_LAT - 1;
  int tail_busy = state->tail_valid && state->tail_t <= oxm_cfg.frame_busy + OXM_SYNC_LAT - 1;
  return cur_busy || tail_busy;
}

/* A frame accepted at this edge, its t = 2, with its reference edge at
 * t = t_r of the current frame. A real current frame still in its busy window
 * goes on as the tail: its remaining slots, records and busy window.
 * Frames are spaced by FRAME_SPACING or more (4.3), so a decision comes at
 * t >= FRAME_SPACING + 2 >= SYNC_OFS - 1 of the current frame, after its
 * frame start (at t <= max(3, FRAME_CYC - SLOT_CYC + C_SLOT_DONE + 3,
 * SYNC_OFS - 26)); the frame before it, the older tail, then has at most the
 * slot edge of this very edge left (handled before this call) and a busy
 * window inside the current frame's, so it is dropped. */
static void fs_accept(const ref_state_t *prev, int t_r, int free_run) {
  int t_edge = t_r + OXM_SYNC_LAT;
  ref.tail_valid = 0;
  ref.cur_fs_t = OXM_T_FRAME_START;
  if (prev->cur_valid && !prev->virtual_frame) {
    /* Model invariants of the spacing rule above; a stop here is a model
     * fault, not a reading of the specification. */
    if (prev->tail_valid && prev->tail_t + 2 < oxm_cfg.frame_busy) {
      fprintf(stderr, "%%Error: oxbow C model: older frame still has slots at a frame decision (t %d)\n",
              prev->tail_t + 1);
      exit(1);
    }
    if (!prev->cur_started) {
      fprintf(stderr, "%%Error: oxbow C model: a frame accepted before the current one started (t_r %d)\n", t_r);
      exit(1);
    }
    if (t_edge <= oxm_cfg.frame_busy + OXM_SYNC_LAT - 1) {
      ref.tail_valid = 1;
      ref.tail_t = t_edge;
    }
    ref.cur_fs_t = fs_start_edge(t_r);
  }
  ref.cur_valid = 1;
  ref.virtual_frame = 0;
  ref.frame_t = OXM_SYNC_LAT;
  ref.cur_started = 0;
  ref.start_free_run = free_run;
}

/* One edge of frame_sched. It acts at edge x on the synchronized sync, i.e. on
 * the pin sampled at x - SYNC_LAT (4.1), so a frame accepted here has t = 2. */
static void frame_sched_edge(const ref_state_t *prev, int sync_rise, ref_events_t *events) {
  int t_edge;
  int t_sample;
  int period;
  int accepted = 0;

  if (prev->stopped) {
    /* The edge that leaves STOPPED is t = 3 of the virtual frame; a sync
     * acted on at that very edge is accepted (4.3). */
    if (prev->enable && sync_rise) {
      ref.stopped = 0;
      fs_accept(prev, 0, 0);
    } else if (prev->enable) {
      ref.stopped = 0;
      ref.cur_valid = 1;
      ref.virtual_frame = 1;
      ref.cur_started = 0;
      ref.frame_t = OXM_T_FRAME_START;
    }
    return;
  }

  t_edge = prev->frame_t + 1;
  t_sample = t_edge - OXM_SYNC_LAT;
  ref.frame_t = t_edge;
  if (prev->tail_valid) {
    ref.tail_t = prev->tail_t + 1;
    /* t = FRAME_BUSY + 2 of the previous frame: its busy window has ended */
    if (ref.tail_t > oxm_cfg.frame_busy + OXM_SYNC_LAT) ref.tail_valid = 0;
  }

  /* Frame-start edge: frame number, FREE_RUN, shadow transfer. */
  if (!prev->virtual_frame && !prev->cur_started && t_edge == prev->cur_fs_t) {
    ref.cur_started = 1;
    ref.frame_num = (prev->frame_num + 1) & FRAME_NUM_MASK;
    ref.free_run = prev->start_free_run;
    events->frame_start = 1;
  }
  /* SYNC_MISSING at t = 3 of a free-running frame, deferred start or not. */
  if (!prev->virtual_frame && prev->start_free_run && t_edge == OXM_T_FRAME_START)
    events->status_set |= ST_SYNC_MISSING;

  /* P = max(FRAME_PERIOD, FRAME_SPACING) from the active bank. */
  period =
      prev->active.frame_period > oxm_cfg.frame_spacing ? prev->active.frame_period : oxm_cfg.frame_spacing;
  if (sync_rise) {
    if (!prev->virtual_frame && t_sample < oxm_cfg.frame_spacing) {
      /* Sampled at t < FRAME_SPACING: ignored and flagged, even with ENABLE
       * low; timing untouched. */
      events->status_set |= ST_SYNC_EARLY;
    } else if (prev->enable) {
      fs_accept(prev, t_sample, 0);
      accepted = 1;
    }
    /* spec reading: a sync at t >= FRAME_SPACING with ENABLE low, while a frame
     * is still busy, is ignored and flags nothing (like one while STOPPED). */
  }
  if (!accepted && prev->enable && t_sample >= period) {
    /* No sync sampled at t = FRAME_SPACING .. P-1: the edge t = P is the reference
     * edge of a free-running frame, acted on at its t = 2.
     * spec reading: where ENABLE was low at t = P + 2 (only possible inside a
     * busy window) and is set again before the window ends, the free-running
     * frame starts at the first edge with ENABLE set, its t = 2. */
    fs_accept(prev, t_sample, 1);
    accepted = 1;
  }
  /* ENABLE = 0: STOPPED at once while no frame is busy or committed (WAIT),
   * else at the end of the busy window, t = FRAME_BUSY + 2. */
  if (!accepted && !prev->enable) {
    int committed = ref.cur_valid && !ref.virtual_frame && !ref.cur_started;
    if (!fs_running(&ref) && !committed) {
      ref.stopped = 1;
      ref.cur_valid = 0;
      ref.virtual_frame = 0;
      ref.tail_valid = 0;
      ref.frame_t = -1;
    }
  }
}

/* ----------------------------------------------------- offset_search ---- */

static int step_sign(int step) { return (step / oxm_cfg.dac_bits) % 2; }
static int step_bit(int step) { return oxm_cfg.dac_bits - 1 - (step % oxm_cfg.dac_bits); }
static int step_setting(int step) { return step / (2 * oxm_cfg.dac_bits); }
static int sm_pattern(const ref_cfg_t *cfg, int setting) { return (cfg->sm_table >> (4 * setting)) & 7; }

/* First step cycle at which the decision logic takes a synchronized sample:
 * the pins at c0+STEP_CYC-3, and the 2 or 4 edges before it (c0+13 / 11..13 /
 * 9..13 at STEP_CYC 16), reach it two edges later (4.2). */
static int first_sample_cycle(int filter) {
  int last = oxm_cfg.step_cyc - 1;
  if (filter == 0) return last;
  if (filter == 1) return last - 2;
  return last - 4; /* 2, and the reserved 3 acts as 2 */
}

static void search_slot_start(void) {
  ref.code = 0;
  ref.found = 0;
  ref.found_beta = 0;
  ref.found_sign = 0;
  ref.found_setting = 0;
  ref.every_decision_one = 1;
  ref.every_decision_zero = 1;
  ref.every_result_zero = 1;
  ref.last_code = 0;
  ref.sample_ones = 0;
  ref.sample_count = 0;
  ref.beta = 0;
  ref.sign = 0;
  ref.sm = 0;
}

/* Decision of step j applied (5.1): keep the trial bit iff d != S. After bit
 * 0 the search ends; the first found search ends the slot's searching. */
static void search_apply_decision(int step) {
  int sign = step_sign(step);
  int bit = step_bit(step);
  /* Majority of 1, 3 or 5 samples (5.2). */
  int decision = 2 * ref.sample_ones > ref.sample_count;
  ref.every_decision_one &= decision;
  ref.every_decision_zero &= !decision;
  if (decision != sign) ref.code |= 1 << bit;
  ref.sample_ones = 0;
  ref.sample_count = 0;
  if (bit != 0) return;
  if (ref.code > 0 && ref.code < oxm_cfg.dac_full) {
    ref.found = 1;
    ref.found_beta = ref.code;
    ref.found_sign = sign;
    ref.found_setting = step_setting(step);
    /* The remaining steps idle: beta holds the found code, S and SM already
     * hold its sign and pattern. */
    ref.beta = ref.code;
  } else {
    if (ref.code != 0) ref.every_result_zero = 0;
    ref.last_code = ref.code;
    ref.code = 0;
  }
}

static void search_drive_trial(const ref_cfg_t *cfg, int step) {
  ref.beta = ref.code | (1 << step_bit(step));
  ref.sign = step_sign(step);
  ref.sm = sm_pattern(cfg, step_setting(step));
}

/* Outcome table of 5.3, decided at the disconnect; first matching rank wins. */
static void search_outcome(const ref_cfg_t *cfg) {
  if (ref.found) {
    ref.ofs_status = (ref.found_setting == 0 && ref.found_beta < cfg->floor_code) ? OXM_OFS_BELOW_FLOOR
                                                                                   : OXM_OFS_OK;
    ref.ofs_beta = ref.found_beta;
    ref.ofs_sign = ref.found_sign;
    ref.ofs_setting = ref.found_setting;
    return;
  }
  if (ref.every_result_zero) {
    ref.ofs_status = OXM_OFS_BELOW_FLOOR;
    ref.ofs_beta = 0;
    ref.ofs_sign = 0;
    ref.ofs_setting = 0;
    return;
  }
  if (ref.every_decision_one) {
    ref.ofs_status = OXM_OFS_STUCK_HIGH;
  } else if (ref.every_decision_zero) {
    ref.ofs_status = OXM_OFS_STUCK_LOW;
  } else {
    ref.ofs_status = OXM_OFS_NO_SOLUTION;
  }
  /* "Of the last search": setting SM_SETTINGS-1 with S = 1. */
  ref.ofs_beta = ref.last_code;
  ref.ofs_sign = 1;
  ref.ofs_setting = oxm_cfg.sm_settings - 1;
}

/* One edge of the offset search in an enabled slot at slot cycle c (4.2). */
static void search_edge(const ref_cfg_t *cfg, int slot_c, int comp_seen) {
  int step;
  int step_c;
  if (slot_c == 0) {
    search_slot_start();
    return;
  }
  if (slot_c < OXM_CONNECT_CYC || slot_c > oxm_cfg.c_disconnect) return;
  step = (slot_c - OXM_CONNECT_CYC) / oxm_cfg.step_cyc;
  step_c = (slot_c - OXM_CONNECT_CYC) % oxm_cfg.step_cyc;
  if (step_c == 0) {
    if (step > 0 && !ref.found) search_apply_decision(step - 1);
    if (step == oxm_cfg.steps) {
      /* Disconnect: beta, S and SM return to 0. */
      ref.beta = 0;
      ref.sign = 0;
      ref.sm = 0;
      search_outcome(cfg);
      return;
    }
    if (!ref.found) search_drive_trial(cfg, step);
  }
  if (!ref.found && step_c >= first_sample_cycle(cfg->filter)) {
    ref.sample_ones += comp_seen;
    ref.sample_count++;
  }
}

static int ofs_is_error(int status) {
  return status == OXM_OFS_NO_SOLUTION || status == OXM_OFS_STUCK_HIGH || status == OXM_OFS_STUCK_LOW;
}

/* ----------------------------------------------------- delay_readout ---- */

static int popcount_taps(int code) {
  int tap;
  int ones = 0;
  for (tap = 0; tap < oxm_cfg.tdc_taps; tap++) ones += (code >> tap) & 1;
  return ones;
}

/* Thermometer decode (6.3). */
static void delay_decode(int code) {
  code &= oxm_cfg.tdc_full;
  if (code == oxm_cfg.tdc_full) {
    ref.dly_status = OXM_DLY_OVERRANGE;
    ref.dly_taps = oxm_cfg.tdc_taps;
  } else if ((code & (code + 1)) == 0) {
    ref.dly_status = OXM_DLY_OK;
    ref.dly_taps = popcount_taps(code);
  } else {
    ref.dly_status = OXM_DLY_BUBBLE;
    ref.dly_taps = popcount_taps(code);
  }
}

/* One edge of the delay readout in an enabled slot (6.2). finish_seen is the
 * channel's synchronized finish (pin two edges earlier), code_pin the
 * channel's dm_code_i sampled at this edge. */
static void delay_edge(const ref_cfg_t *cfg, int slot_c, int finish_seen, int code_pin) {
  int timeout = cfg->dm_timeout < oxm_cfg.dm_timeout_max ? cfg->dm_timeout : oxm_cfg.dm_timeout_max;
  if (slot_c == 0) {
    ref.dly_phase = DLY_WATCH;
    ref.dly_capture_c = -1;
    /* No finish by the timeout unless something below replaces it. */
    ref.dly_status = OXM_DLY_INCOMPLETE;
    ref.dly_taps = 0;
    return;
  }
  if (ref.dly_phase == DLY_CAPTURE && slot_c == ref.dly_capture_c) {
    delay_decode(code_pin);
    ref.dly_phase = DLY_DONE;
    return;
  }
  if (ref.dly_phase != DLY_WATCH) return;
  /* spec reading: the early check is made at c = 2 whatever DM_TIMEOUT; with
   * T < 3 the capture window 3..T is empty and the outcome is INCOMPLETE. */
  if (slot_c == OXM_SYNC_LAT) {
    /* Early check: the pin was already high at the edge the enable rose. */
    if (finish_seen) {
      ref.dly_status = OXM_DLY_EARLY_FINISH;
      ref.dly_taps = 0;
      ref.dly_phase = DLY_DONE;
    }
  } else if (slot_c > OXM_SYNC_LAT && slot_c <= timeout && finish_seen) {
    ref.dly_phase = DLY_CAPTURE;
    ref.dly_capture_c = slot_c + 1;
  }
}

static int dly_is_error(int status) {
  return status == OXM_DLY_BUBBLE || status == OXM_DLY_INCOMPLETE || status == OXM_DLY_EARLY_FINISH;
}

/* --------------------------------------------------------- trim_bank ---- */

/* Section 7, at C_PUSH_OFS of slot k with the offset measurement enabled. */
static void trim_update(const ref_cfg_t *cfg, int channel, ref_events_t *events) {
  int magnitude;
  if (!((cfg->recal_mask >> channel) & 1)) return;
  /* spec reading: every BELOW_FLOOR outcome updates the trim, including the
   * rank-3 one (offset under one LSB), which gives trim {0, 0}. */
  if (ref.ofs_status != OXM_OFS_OK && ref.ofs_status != OXM_OFS_BELOW_FLOOR) return;
  /* A result of a coarser setting lies beyond the trim's setting-0 range. */
  magnitude = ref.ofs_setting == 0 ? ref.ofs_beta : oxm_cfg.dac_full;
  ref.trim[channel] = (ref.ofs_sign ? TRIM_SIGN_BIT : 0) | magnitude;
  if (magnitude >= cfg->trim_limit) events->spare_set |= 1 << channel;
}

/* ------------------------------------------------------- result_path ---- */

static uint64_t offset_record(int channel) {
  uint64_t record = 0;
  record |= (uint64_t)(ref.frame_num & FRAME_NUM_MASK) << 48;
  record |= (uint64_t)channel << 44;
  record |= (uint64_t)ref.ofs_status << 40;
  record |= (uint64_t)ref.free_run << 38;
  record |= (uint64_t)ref.ofs_setting << 36;
  record |= (uint64_t)ref.ofs_sign << 35;
  record |= (uint64_t)ref.ofs_beta << 20;
  return record;
}

static uint64_t delay_record(int channel) {
  uint64_t record = 0;
  record |= (uint64_t)(ref.frame_num & FRAME_NUM_MASK) << 48;
  record |= (uint64_t)channel << 44;
  record |= (uint64_t)1 << 43;
  record |= (uint64_t)ref.dly_status << 40;
  record |= (uint64_t)ref.free_run << 38;
  record |= (uint64_t)ref.dly_taps << 16;
  return record;
}

/* The FIFO's occupancy model, exactly the pseudo-code of 8.3, with the drop
 * rule of 8.2 (a pop at the same edge does not make room). */
static void result_fifo_edge(ref_events_t *events, int aso_ready) {
  int pop = ref.fifo_head && aso_ready;
  int drop = events->push && ref.fifo_count == oxm_cfg.fifo_depth;
  int stored = events->push && !drop;
  int waiting = ref.fifo_count - ref.fifo_head;
  int head_held = ref.fifo_head && !pop;
  if (pop) {
    ref.fifo_rd = (ref.fifo_rd + 1) % oxm_cfg.fifo_depth;
    ref.fifo_count--;
  }
  ref.fifo_head = head_held || waiting > 0;
  if (ref.fifo_head && !head_held) ref.aso_data = ref_fifo[ref.fifo_rd];
  if (stored) {
    uint64_t record = events->push_record;
    if (ref.drop_pending) record |= (uint64_t)1 << 39;
    ref.drop_pending = 0;
    ref_fifo[(ref.fifo_rd + ref.fifo_count) % oxm_cfg.fifo_depth] = record;
    ref.fifo_count++;
  }
  if (drop) {
    ref.drop_pending = 1;
    events->drop = 1;
    events->status_set |= ST_DROP;
  }
  ref.aso_valid = ref.fifo_head;
}

/* ------------------------------------------------------ slot schedule ---- */

/* Everything that happens at an edge of a slot (4.2), on the active bank. */
static void slot_edge(const ref_state_t *prev, int frame_t, int comp_seen, int finish_seen_mask, const int *dm_code,
                      ref_events_t *events) {
  const ref_cfg_t *cfg = &prev->active;
  int slot_t = frame_t - oxm_cfg.sync_ofs;
  int channel = slot_t / oxm_cfg.slot_cyc;
  int slot_c = slot_t % oxm_cfg.slot_cyc;
  int ofs_enabled = (cfg->ofs_mask >> channel) & 1;
  int dly_enabled = (cfg->dly_mask >> channel) & 1;
  int code_pin = dm_code[channel] & oxm_cfg.tdc_full;

  /* afe_switch: connect and disconnect */
  if (slot_c == 0) {
    ref.slot_strobe = 1;
    ref.sw = ofs_enabled << channel;
    ref.dm_en = dly_enabled << channel;
  } else if (slot_c == oxm_cfg.c_disconnect) {
    ref.sw = 0;
    ref.dm_en = 0;
  }
  /* spec reading: a slot whose offset measurement is disabled is idle, so
   * beta, S and SM stay 0 in it. */
  if (ofs_enabled) search_edge(cfg, slot_c, comp_seen);
  if (dly_enabled) delay_edge(cfg, slot_c, (finish_seen_mask >> channel) & 1, code_pin);

  if (slot_c == oxm_cfg.c_push_ofs && ofs_enabled) {
    trim_update(cfg, channel, events);
    events->push = 1;
    events->push_record = offset_record(channel);
    if (ofs_is_error(ref.ofs_status)) events->status_set |= ST_ERROR;
  }
  if (slot_c == oxm_cfg.c_push_dly && dly_enabled) {
    events->push = 1;
    events->push_record = delay_record(channel);
    if (dly_is_error(ref.dly_status)) events->status_set |= ST_ERROR;
  }
}

/* --------------------------------------------------------------- csr ---- */

static uint32_t lane_mask(int byteenable) {
  uint32_t mask = 0;
  int lane;
  for (lane = 0; lane < 4; lane++) {
    if ((byteenable >> lane) & 1) mask |= 0xFFu << (8 * lane);
  }
  return mask;
}

static int merge_field(int old_value, uint32_t writedata, uint32_t lanes, uint32_t field) {
  uint32_t written = lanes & field;
  return (int)(((uint32_t)old_value & ~written) | (writedata & written));
}

static uint32_t read_register(const ref_state_t *prev, int address) {
  uint32_t value = 0;
  if (address >= A_TRIM0 && address < A_TRIM0 + oxm_cfg.num_ch) {
    int channel = address - A_TRIM0;
    value = (uint32_t)prev->trim[channel] & TRIM_MASK;
    value |= (uint32_t)((prev->preload_pending >> channel) & 1) << PRELOAD_PENDING_BIT;
    return value;
  }
  switch (address) {
    case A_ID:
      value = ID_VALUE;
      break;
    case A_PARAM0:
      value = (uint32_t)oxm_cfg.num_ch | ((uint32_t)oxm_cfg.dac_bits << 8) | ((uint32_t)oxm_cfg.settle_cyc << 16) |
              ((uint32_t)oxm_cfg.sm_settings << 24);
      break;
    case A_PARAM1:
      value = (uint32_t)oxm_cfg.tdc_taps | ((uint32_t)oxm_cfg.fifo_depth << 8) | ((uint32_t)oxm_cfg.sync_ofs << 16);
      break;
    case A_PARAM2:
      value = (uint32_t)oxm_cfg.slot_cyc; /* 31:16 read 0 */
      break;
    case A_PARAM3:
      value = (uint32_t)oxm_cfg.frame_cyc & 0xFFFFFFu; /* the full FRAME_CYC */
      break;
    case A_CTRL:
      value = (uint32_t)prev->enable | ((uint32_t)prev->hold << 1) | ((uint32_t)prev->shadow.filter << 4);
      break;
    case A_FRAME_PERIOD:
      value = (uint32_t)prev->shadow.frame_period;
      break;
    case A_CH_EN:
      value = (uint32_t)prev->shadow.ofs_mask | ((uint32_t)prev->shadow.dly_mask << 16);
      break;
    case A_RECAL_EN:
      value = (uint32_t)prev->shadow.recal_mask;
      break;
    case A_TRIM_LIMIT:
      value = (uint32_t)prev->shadow.trim_limit;
      break;
    case A_DM_TIMEOUT:
      value = (uint32_t)prev->shadow.dm_timeout;
      break;
    case A_FLOOR_CODE:
      value = (uint32_t)prev->shadow.floor_code;
      break;
    case A_SM_TABLE:
      value = (uint32_t)prev->shadow.sm_table;
      break;
    case A_STATUS:
      value = (uint32_t)prev->status;
      break;
    case A_IRQ_EN:
      value = (uint32_t)prev->irq_en;
      break;
    case A_LIVE:
      value = (uint32_t)fs_running(prev) | ((uint32_t)prev->free_run << 1) | ((uint32_t)prev->stopped << 2);
      break;
    case A_FRAME_NUM:
      value = (uint32_t)prev->frame_num;
      break;
    case A_DROP_CNT:
      value = (uint32_t)prev->drop_cnt;
      break;
    case A_SPARE:
      value = (uint32_t)prev->spare;
      break;
    default:
      value = 0; /* unmapped */
      break;
  }
  return value;
}

/* Writes to the shadow bank and the RW registers (9.3). Sticky and counting
 * registers are handled with their events in csr_edge. */
static void write_register(const ref_state_t *prev, int address, uint32_t writedata, uint32_t lanes) {
  if (address >= A_TRIM0 && address < A_TRIM0 + oxm_cfg.num_ch) {
    int channel = address - A_TRIM0;
    /* A preload needs lane 0 or 1; it acts at the next shadow transfer. */
    if (lanes & 0xFFFFu) {
      ref.preload[channel] = merge_field(prev->preload[channel], writedata, lanes, TRIM_MASK);
      ref.preload_pending |= 1 << channel;
    }
    return;
  }
  switch (address) {
    case A_CTRL:
      ref.enable = merge_field(prev->enable, writedata, lanes, 0x1);
      ref.hold = merge_field(prev->hold, writedata >> 1, lanes >> 1, 0x1);
      ref.shadow.filter = merge_field(prev->shadow.filter, writedata >> 4, lanes >> 4, 0x3);
      break;
    case A_FRAME_PERIOD:
      /* spec reading: stored as written; the clamp acts where it is used. */
      ref.shadow.frame_period = merge_field(prev->shadow.frame_period, writedata, lanes, FRAME_PERIOD_MASK);
      break;
    case A_CH_EN:
      ref.shadow.ofs_mask = merge_field(prev->shadow.ofs_mask, writedata, lanes, oxm_cfg.ch_mask);
      ref.shadow.dly_mask = merge_field(prev->shadow.dly_mask, writedata >> 16, lanes >> 16, oxm_cfg.ch_mask);
      break;
    case A_RECAL_EN:
      ref.shadow.recal_mask = merge_field(prev->shadow.recal_mask, writedata, lanes, oxm_cfg.ch_mask);
      break;
    case A_TRIM_LIMIT:
      ref.shadow.trim_limit = merge_field(prev->shadow.trim_limit, writedata, lanes, oxm_cfg.dac_full);
      break;
    case A_DM_TIMEOUT:
      /* spec reading: stored as written; T = min(DM_TIMEOUT, DM_TIMEOUT_MAX) at use. */
      ref.shadow.dm_timeout = merge_field(prev->shadow.dm_timeout, writedata, lanes, oxm_cfg.timeout_mask);
      break;
    case A_FLOOR_CODE:
      ref.shadow.floor_code = merge_field(prev->shadow.floor_code, writedata, lanes, oxm_cfg.dac_full);
      break;
    case A_SM_TABLE:
      ref.shadow.sm_table = merge_field(prev->shadow.sm_table, writedata, lanes, oxm_cfg.sm_table_mask);
      break;
    case A_IRQ_EN:
      ref.irq_en = merge_field(prev->irq_en, writedata, lanes, ST_MASK);
      break;
    default:
      break; /* read-only, W1C/WC (below) or unmapped */
  }
}

/* One edge of the csr (9): read, write, shadow transfer, sticky status,
 * counters, spare requests and the interrupt, all from the values held
 * before the edge and the events of this edge. */
static void csr_edge(const ref_state_t *prev, int address, int read, int write, uint32_t writedata,
                     int byteenable, const ref_events_t *events) {
  uint32_t lanes = lane_mask(byteenable);
  int status_clear = 0;
  int spare_clear = 0;
  int drop_cnt_clear = 0;
  int channel;
  address &= ADDR_MASK;

  /* Shadow transfer (9.2): at the frame-start edge and at every edge while
   * STOPPED, unless HOLD; it copies the shadow bank held before the edge, so
   * a write at this edge waits for the next transfer. */
  if (!prev->hold && (events->frame_start || prev->stopped)) {
    ref.active = prev->shadow;
    for (channel = 0; channel < oxm_cfg.num_ch; channel++) {
      if ((prev->preload_pending >> channel) & 1) ref.trim[channel] = prev->preload[channel];
    }
    ref.preload_pending = 0;
  }

  if (write) {
    write_register(prev, address, writedata, lanes);
    if (address == A_STATUS) status_clear = (int)(writedata & lanes & ST_MASK);
    if (address == A_SPARE) spare_clear = (int)(writedata & lanes & oxm_cfg.ch_mask);
    /* spec reading: "any write clears" DROP_CNT, whatever the byteenable. */
    if (address == A_DROP_CNT) drop_cnt_clear = 1;
  }

  /* Spare requests (7): a set and a clear at the same edge leave it set. */
  ref.spare = (prev->spare & ~spare_clear) | events->spare_set;

  /* Sticky status: an event and a W1C clear of the same bit leave it set.
   * spec reading: STATUS.SPARE is set only by a request that rises (low
   * before the edge), not by a trim update while the request is high. */
  ref.status = (prev->status & ~status_clear) | events->status_set |
               ((events->spare_set & ~prev->spare) ? ST_SPARE : 0);

  /* DROP_CNT: an event and a clear at the same edge give 1. */
  ref.drop_cnt = drop_cnt_clear ? 0 : prev->drop_cnt;
  if (events->drop && ref.drop_cnt < DROP_CNT_MAX) ref.drop_cnt++;

  /* irq_o from STATUS & IRQ_EN as held before the edge. */
  ref.irq = (prev->status & prev->irq_en) != 0;

  /* Read latency 1: the values held just before the read edge.
   * spec reading: a read together with a write (a protocol error) does both. */
  if (read) {
    ref.readdatavalid = 1;
    ref.readdata = read_register(prev, address);
  } else {
    ref.readdatavalid = 0;
    ref.readdata = 0;
  }
}

/* ------------------------------------------------------------ one edge ---- */

void oxm_ref_edge(int rst_n, int sync, int avs_address, int avs_read, int avs_write, unsigned int avs_writedata,
                  int avs_byteenable, int aso_ready, int comp, int dm_finish, const int *dm_code) {
  ref_state_t prev;
  ref_events_t events;
  int sync_rise;
  int slot_t;

  ref_ensure_init();
  if (!rst_n) {
    ref_reset();
    return;
  }
  /* oxbow_rst_sync: the internal reset is still asserted at the first two
   * edges that sample rst_ni high; the third is the first that changes
   * state (10). spec reading: the sync, comparator and finish synchronizers
   * are held in reset with the rest, so they capture pins from edge 3 on. */
  if (ref_in_reset()) {
    ref.rst_edges++;
    return;
  }

  ref.rst_edges = RST_SYNC_EDGES + 1;
  prev = ref;
  memset(&events, 0, sizeof(events));
  ref.slot_strobe = 0;

  /* Logic at edge x sees the pins of edge x - 2 (4.1, 4.2, 6.2). */
  sync_rise = prev.sync_ff2 && !prev.sync_ff3;

  /* Slots of the previous frame's tail, else of the current frame; they
   * never overlap (4.3). Frame times advance by one at every edge, a frame
   * accepted here has no slot yet, so this edge's slot is taken from the
   * frames as held before it: a tail dropped by a decision at this edge
   * still runs its edge. */
  slot_t = -1;
  if (!prev.stopped && prev.tail_valid && prev.tail_t + 1 >= oxm_cfg.sync_ofs &&
      prev.tail_t + 1 < oxm_cfg.frame_busy) {
    slot_t = prev.tail_t + 1;
  }
  if (!prev.stopped && prev.cur_valid && !prev.virtual_frame && prev.frame_t + 1 >= oxm_cfg.sync_ofs &&
      prev.frame_t + 1 < oxm_cfg.frame_busy) {
    if (slot_t >= 0) {
      fprintf(stderr, "%%Error: oxbow C model: two frames' slots at one edge (t %d and %d)\n", slot_t,
              prev.frame_t + 1);
      exit(1);
    }
    slot_t = prev.frame_t + 1;
  }

  frame_sched_edge(&prev, sync_rise, &events);
  if (slot_t >= 0) slot_edge(&prev, slot_t, prev.comp_ff2, prev.finish_ff2, dm_code, &events);
  result_fifo_edge(&events, aso_ready);
  csr_edge(&prev, avs_address, avs_read, avs_write, (uint32_t)avs_writedata, avs_byteenable, &events);

  ref.sync_ff3 = prev.sync_ff2;
  ref.sync_ff2 = prev.sync_ff1;
  ref.sync_ff1 = sync & 1;
  ref.comp_ff2 = prev.comp_ff1;
  ref.comp_ff1 = comp & 1;
  ref.finish_ff2 = prev.finish_ff1;
  ref.finish_ff1 = dm_finish & oxm_cfg.ch_mask;
}

/* ------------------------------------------------------------ getters ---- */

int oxm_ref_sw(void) {
  ref_ensure_init();
  return ref.sw;
}
int oxm_ref_dm_en(void) {
  ref_ensure_init();
  return ref.dm_en;
}
int oxm_ref_beta(void) {
  ref_ensure_init();
  return ref.beta;
}
int oxm_ref_sign(void) {
  ref_ensure_init();
  return ref.sign;
}
int oxm_ref_sm(void) {
  ref_ensure_init();
  return ref.sm;
}
int oxm_ref_slot_strobe(void) {
  ref_ensure_init();
  return ref.slot_strobe;
}
int oxm_ref_aso_valid(void) {
  ref_ensure_init();
  return ref.aso_valid;
}
/* spec reading: aso_data_o while aso_valid_o is low is not specified; the
 * model holds the last record presented (0 after reset). Compare it only
 * while valid. */
long long oxm_ref_aso_data(void) {
  ref_ensure_init();
  return (long long)ref.aso_data;
}
int oxm_ref_readdatavalid(void) {
  ref_ensure_init();
  return ref.readdatavalid;
}
unsigned int oxm_ref_readdata(void) {
  ref_ensure_init();
  return ref.readdata;
}
int oxm_ref_trim(int ch) {
  ref_ensure_init();
  return (ch >= 0 && ch < oxm_cfg.num_ch) ? ref.trim[ch] : 0;
}
int oxm_ref_spare(void) {
  ref_ensure_init();
  return ref.spare;
}
int oxm_ref_irq(void) {
  ref_ensure_init();
  return ref.irq;
}
int oxm_ref_frame_num(void) {
  ref_ensure_init();
  return ref.frame_num;
}
int oxm_ref_drop_cnt(void) {
  ref_ensure_init();
  return ref.drop_cnt;
}
int oxm_ref_fifo_count(void) {
  ref_ensure_init();
  return ref.fifo_count;
}
/* Frame time of the last edge. spec reading: in the WAIT after reset or
 * STOPPED it is the virtual frame's time (4.3), from which the free-run
 * deadline counts; -1 in reset and while STOPPED. */
int oxm_ref_frame_t(void) {
  ref_ensure_init();
  if (!ref_has_run() || ref.stopped) return -1;
  return ref.frame_t;
}
