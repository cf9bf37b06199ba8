/* oxbow_plant.c: plant model of the instruments oxbow-monitor drives: the
 * shared offset-voltage detector (specification 5.4) and the per-channel
 * SAR-ADC delay monitors (6.1), plus the noise-free search of 5.1 and 5.3.
 * Deterministic from oxm_plant_reset(seed): one xorshift64* generator.
 * Offsets are in microvolts; the LSB scales with DAC_BITS so that the
 * instrument's analog range stays the same (see oxm_model_configure). */
#include <math.h>
#include <stdint.h>

#include "oxbow_model.h"
#include "oxbow_model_params.h"

#define PLANT_TWO_PI 6.283185307179586476925286766559

typedef struct {
  double offset_uv;      /* offset voltage at the channel's input */
  int fault;             /* enum oxm_fault */
  double drift_uv;       /* added to the offset by every oxm_plant_frame() */
  int dm_mode;           /* enum oxm_dm_mode */
  int dm_finish_cyc;     /* edges from the enable rise to the finish rise */
  int dm_code;           /* thermometer code held while finish is high */
} plant_channel_t;

static plant_channel_t plant_ch[OXM_NUM_CH_MAX];
static double plant_noise_lsb = 0.0;
static uint64_t plant_rng = 0x9E3779B97F4A7C15ULL;
static int plant_gauss_cached = 0;
static double plant_gauss_spare = 0.0;

/* ------------------------------------------------------ random source ---- */

/* splitmix64 spreads a small seed over the whole state of xorshift64*. */
static uint64_t plant_splitmix64(uint64_t value) {
  uint64_t mixed = value + 0x9E3779B97F4A7C15ULL;
  mixed = (mixed ^ (mixed >> 30)) * 0xBF58476D1CE4E5B9ULL;
  mixed = (mixed ^ (mixed >> 27)) * 0x94D049BB133111EBULL;
  return mixed ^ (mixed >> 31);
}

static uint64_t plant_rng_next(void) {
  plant_rng ^= plant_rng >> 12;
  plant_rng ^= plant_rng << 25;
  plant_rng ^= plant_rng >> 27;
  return plant_rng * 0x2545F4914F6CDD1DULL;
}

/* Uniform in (0, 1]: never 0, so the logarithm of Box-Muller is finite. */
static double plant_rng_uniform(void) {
  return ((double)(plant_rng_next() >> 11) + 1.0) * (1.0 / 9007199254740992.0);
}

static double plant_rng_gauss(void) {
  double radius;
  double angle;
  if (plant_gauss_cached) {
    plant_gauss_cached = 0;
    return plant_gauss_spare;
  }
  radius = sqrt(-2.0 * log(plant_rng_uniform()));
  angle = PLANT_TWO_PI * plant_rng_uniform();
  plant_gauss_spare = radius * sin(angle);
  plant_gauss_cached = 1;
  return radius * cos(angle);
}

static int plant_valid_channel(int ch) {
  oxm_require_config();
  return ch >= 0 && ch < oxm_cfg.num_ch;
}

/* Index of the one channel connected by a switch mask, -1 if none or several.
 * spec reading: two closed channels must never happen; the plant then gives
 * an unsettled level, as it does with no channel connected. */
static int plant_connected_channel(int sw) {
  int ch;
  int found = -1;
  for (ch = 0; ch < oxm_cfg.num_ch; ch++) {
    if ((sw >> ch) & 1) {
      if (found >= 0) return -1;
      found = ch;
    }
  }
  return found;
}

/* ----------------------------------------------------------- detector ---- */

/* Offset seen at the detector in LSB (5.4): V_eff / LSB with
 * V_eff = (-1)^SM3 * 2^-(SM1 + 2*SM2) * V_os; the chopper fault adds an
 * inversion whenever SM2 = 1. */
static double plant_seen_lsb(double offset_uv, int fault, int sm) {
  int sm1 = sm & 1;
  int sm2 = (sm >> 1) & 1;
  int sm3 = (sm >> 2) & 1;
  int invert = sm3 ^ ((fault == OXM_FAULT_CHOPPER) && sm2);
  double seen_uv = ldexp(offset_uv, -(sm1 + 2 * sm2));
  if (invert) seen_uv = -seen_uv;
  return seen_uv / oxm_cfg.lsb_uv;
}

/* comp = (r > 0), r = V_eff/LSB - sigma*beta + noise, sigma = +1 for S = 0
 * and -1 for S = 1 (5.1). Stuck faults override the residual. */
static int plant_decide(double offset_uv, int fault, int beta, int sign, int sm, double noise_lsb) {
  double sigma = sign ? -1.0 : 1.0;
  double residual;
  if (fault == OXM_FAULT_STUCK_HIGH) return 1;
  if (fault == OXM_FAULT_STUCK_LOW) return 0;
  residual = plant_seen_lsb(offset_uv, fault, sm) - sigma * (double)beta + noise_lsb;
  return residual > 0.0;
}

/* --------------------------------------------------------- public API ---- */

void oxm_plant_reset(int seed) {
  int ch;
  oxm_require_config();
  for (ch = 0; ch < oxm_cfg.num_ch; ch++) {
    plant_ch[ch].offset_uv = 0.0;
    plant_ch[ch].fault = OXM_FAULT_NONE;
    plant_ch[ch].drift_uv = 0.0;
    plant_ch[ch].dm_mode = OXM_DM_NORMAL;
    plant_ch[ch].dm_finish_cyc = 0;
    plant_ch[ch].dm_code = 0;
  }
  plant_noise_lsb = 0.0;
  plant_rng = plant_splitmix64((uint64_t)(uint32_t)seed);
  if (plant_rng == 0) plant_rng = 0x9E3779B97F4A7C15ULL;
  plant_gauss_cached = 0;
  plant_gauss_spare = 0.0;
}

void oxm_plant_set_offset(int ch, double offset_uv) {
  if (plant_valid_channel(ch)) plant_ch[ch].offset_uv = offset_uv;
}

double oxm_plant_get_offset(int ch) { return plant_valid_channel(ch) ? plant_ch[ch].offset_uv : 0.0; }

void oxm_plant_set_fault(int ch, int fault) {
  if (plant_valid_channel(ch)) plant_ch[ch].fault = fault;
}

void oxm_plant_set_drift(int ch, double uv_per_frame) {
  if (plant_valid_channel(ch)) plant_ch[ch].drift_uv = uv_per_frame;
}

void oxm_plant_set_noise(double sigma_lsb) { plant_noise_lsb = sigma_lsb > 0.0 ? sigma_lsb : 0.0; }

void oxm_plant_frame(void) {
  int ch;
  for (ch = 0; ch < oxm_cfg.num_ch; ch++) plant_ch[ch].offset_uv += plant_ch[ch].drift_uv;
}

int oxm_plant_random_bit(void) { return (int)(plant_rng_next() >> 63); }

int oxm_plant_comp(int sw, int beta, int sign, int sm) {
  int ch = plant_connected_channel(sw);
  /* Without noise no draw is made, so noise-free runs do not depend on how
   * often the comparator is evaluated. */
  double noise = 0.0;
  if (ch < 0) return oxm_plant_random_bit();
  if (plant_noise_lsb > 0.0) noise = plant_noise_lsb * plant_rng_gauss();
  return plant_decide(plant_ch[ch].offset_uv, plant_ch[ch].fault, beta & oxm_cfg.dac_full, sign & 1, sm & 7,
                      noise);
}

/* ------------------------------------------------------- delay monitor ---- */

void oxm_plant_set_delay(int ch, int mode, int finish_cyc, int code) {
  if (!plant_valid_channel(ch)) return;
  plant_ch[ch].dm_mode = mode;
  plant_ch[ch].dm_finish_cyc = finish_cyc;
  plant_ch[ch].dm_code = code & oxm_cfg.tdc_full;
}

int oxm_plant_dm_finish(int ch, int en, int cyc) {
  if (!plant_valid_channel(ch)) return 0;
  switch (plant_ch[ch].dm_mode) {
    case OXM_DM_NEVER:
      return 0;
    case OXM_DM_EARLY:
      /* Already high when the enable rises: a faulty monitor (6.2). */
      return 1;
    default:
      return (en && cyc >= plant_ch[ch].dm_finish_cyc) ? 1 : 0;
  }
}

int oxm_plant_dm_code(int ch, int finish) {
  if (plant_valid_channel(ch) && finish) return plant_ch[ch].dm_code;
  /* Outside the hold window of 6.1 the code is not defined. */
  return (int)(plant_rng_next() >> (64 - oxm_cfg.tdc_taps)) & oxm_cfg.tdc_full;
}

/* ------------------------------------------------------- ideal search ---- */

static int pack_search(int status, int setting, int sign, int beta) {
  return (status << 20) | (setting << 16) | (sign << 15) | (beta & oxm_cfg.dac_full);
}

/* The search of 5.1 run directly on the noise-free plant, one decision per
 * step, then the outcome table of 5.3 (first matching rank wins).
 * spec reading: sm_table is used as given (0x3210 is the reset table). */
int oxm_ideal_search(double offset_uv, int fault, int floor_code, int sm_table) {
  oxm_require_config();
  int setting;
  int sign;
  int bit;
  int every_decision_one = 1;
  int every_decision_zero = 1;
  int every_result_zero = 1;
  int last_code = 0;
  for (setting = 0; setting < oxm_cfg.sm_settings; setting++) {
    int sm = (sm_table >> (4 * setting)) & 7;
    for (sign = 0; sign < 2; sign++) {
      int code = 0;
      for (bit = oxm_cfg.dac_bits - 1; bit >= 0; bit--) {
        int trial = code | (1 << bit);
        int decision = plant_decide(offset_uv, fault, trial, sign, sm, 0.0);
        every_decision_one &= decision;
        every_decision_zero &= !decision;
        /* Keep the trial bit while the detector has not inverted. */
        if (decision != sign) code = trial;
      }
      if (code > 0 && code < oxm_cfg.dac_full) {
        int status =
            (setting == 0 && code < (floor_code & oxm_cfg.dac_full)) ? OXM_OFS_BELOW_FLOOR : OXM_OFS_OK;
        return pack_search(status, setting, sign, code);
      }
      if (code != 0) every_result_zero = 0;
      last_code = code;
    }
  }
  if (every_result_zero) return pack_search(OXM_OFS_BELOW_FLOOR, 0, 0, 0);
  if (every_decision_one) return pack_search(OXM_OFS_STUCK_HIGH, oxm_cfg.sm_settings - 1, 1, last_code);
  if (every_decision_zero) return pack_search(OXM_OFS_STUCK_LOW, oxm_cfg.sm_settings - 1, 1, last_code);
  return pack_search(OXM_OFS_NO_SOLUTION, oxm_cfg.sm_settings - 1, 1, last_code);
}
