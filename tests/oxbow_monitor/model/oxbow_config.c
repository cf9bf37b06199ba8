/* oxbow_config.c: the run-time configuration of the C model. The testbench
 * passes its parameters once at time 0; every derived constant of the plant
 * and of the cycle reference is computed here from the specification's
 * formulas (section 2, register reset values of 9.3). */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>

#include "oxbow_model.h"
#include "oxbow_model_params.h"

oxm_config_t oxm_cfg;

static int in_range(int value, int lo, int hi) { return value >= lo && value <= hi; }

int oxm_model_configure(int num_ch, int dac_bits, int settle_cyc, int sm_settings, int tdc_taps, int sync_ofs,
                        int fifo_depth) {
  oxm_config_t *cfg = &oxm_cfg;
  /* Legal ranges of section 2; the model refuses anything else. */
  if (!in_range(num_ch, 1, OXM_NUM_CH_MAX) || !in_range(dac_bits, 4, OXM_DAC_BITS_MAX) ||
      !in_range(settle_cyc, 16, 64) || !in_range(sm_settings, 1, 4) || !in_range(tdc_taps, 2, OXM_TDC_TAPS_MAX) ||
      !in_range(sync_ofs, 8, 4095) || !in_range(fifo_depth, 4, OXM_FIFO_DEPTH_MAX) ||
      (fifo_depth & (fifo_depth - 1)) != 0) {
    return 1;
  }
  cfg->num_ch = num_ch;
  cfg->dac_bits = dac_bits;
  cfg->settle_cyc = settle_cyc;
  cfg->sm_settings = sm_settings;
  cfg->tdc_taps = tdc_taps;
  cfg->sync_ofs = sync_ofs;
  cfg->fifo_depth = fifo_depth;

  cfg->step_cyc = settle_cyc;
  cfg->steps = sm_settings * 2 * dac_bits;
  cfg->c_disconnect = OXM_CONNECT_CYC + cfg->steps * cfg->step_cyc;
  cfg->slot_cyc = cfg->c_disconnect + OXM_REPORT_CYC;
  cfg->frame_cyc = num_ch * cfg->slot_cyc;
  /* The shortest frame spacing: the slots' length, longer only where the
   * sync offset is as long as they are (one edge past slot 0's connect). */
  cfg->frame_spacing = cfg->frame_cyc;
  if (sync_ofs + 1 > cfg->frame_spacing) cfg->frame_spacing = sync_ofs + 1;
  cfg->frame_busy = sync_ofs + cfg->frame_cyc;
  cfg->c_push_ofs = cfg->c_disconnect + 4;
  cfg->c_push_dly = cfg->c_disconnect + 5;
  cfg->c_slot_done = cfg->c_push_dly + 1;
  cfg->dm_timeout_max = cfg->c_disconnect - 2;

  cfg->dac_full = (1 << dac_bits) - 1;
  cfg->tdc_full = (1 << tdc_taps) - 1;
  cfg->ch_mask = (1 << num_ch) - 1;
  /* DM_TIMEOUT has 13 bits: it holds DM_TIMEOUT_MAX of every configuration. */
  cfg->timeout_mask = 0x1FFF;
  /* SM_TABLE holds the settings m < SM_SETTINGS; bit 4m+3 and the nibbles of
   * absent settings read 0. */
  cfg->sm_table_mask = 0x7777 & ((1 << (4 * sm_settings)) - 1);
  cfg->sm_table_rst = 0x3210 & cfg->sm_table_mask;

  /* Register reset values (9.3): TRIM_LIMIT keeps its fraction of the full
   * code, FLOOR_CODE is 20 codes or the full code if smaller. */
  cfg->trim_limit_rst = (1000 << dac_bits) / 1024;
  /* 200 uV in setting-0 codes (20 at 10 bits), at least one code */
  cfg->floor_code_rst = 20 * (cfg->dac_full + 1) / 1024;
  if (cfg->floor_code_rst < 1) cfg->floor_code_rst = 1;

  /* Plant scaling: the analog full scale of setting 0 stays 10.24 mV whatever
   * the DAC width, so one LSB is 10.24 mV / 2^DAC_BITS (10 uV at the default
   * 10 bits, 160 uV at 6, 2.5 uV at 12). Setting m still sees the offset at
   * 1/2^m, so the largest offset found is about (2^DAC_BITS - 1) x
   * 2^(SM_SETTINGS-1) LSB: 81.84 mV at the defaults, 20.2 mV with 6 bits and
   * two settings. */
  cfg->lsb_uv = ldexp(10.0, 10 - dac_bits);
  cfg->configured = 1;
  return 0;
}

double oxm_plant_lsb_uv(void) {
  oxm_require_config();
  return oxm_cfg.lsb_uv;
}

void oxm_require_config(void) {
  if (!oxm_cfg.configured) {
    fprintf(stderr, "%%Error: oxbow C model used before oxm_model_configure()\n");
    exit(1);
  }
}
