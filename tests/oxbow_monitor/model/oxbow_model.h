/* oxbow_model.h: C model of oxbow-monitor for the top-level testbench (DPI-C).
 * Two parts: the plant (analog instruments the block drives) and a
 * cycle-level reference of the block's ports, both written from
 * doc/oxbow_monitor.rst. Every function is called from SystemVerilog; the
 * configuration is set once, at time 0, by oxm_model_configure(). */
#ifndef OXBOW_MODEL_H
#define OXBOW_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* -------------------------------------------------------- configuration ---- */

/* Parameters of the bench and the constants derived from them (section 2). */
typedef struct {
  int configured;
  int num_ch;
  int dac_bits;
  int settle_cyc;
  int sm_settings;
  int tdc_taps;
  int sync_ofs;
  int fifo_depth;
  int step_cyc;
  int steps;
  int slot_cyc;
  int frame_cyc;
  int frame_spacing; /* max(FRAME_CYC, SYNC_OFS + 1): shortest frame spacing (4.3) */
  int frame_busy;
  int c_disconnect;
  int c_push_ofs;
  int c_push_dly;
  int c_slot_done; /* C_PUSH_DLY + 1: a slot's records are pushed (4.3) */
  int dm_timeout_max;
  int dac_full;
  int tdc_full;
  int ch_mask;
  int timeout_mask;
  int sm_table_mask;
  int sm_table_rst;
  int trim_limit_rst;
  int floor_code_rst;
  double lsb_uv; /* plant LSB at the detector input in setting 0 */
} oxm_config_t;

extern oxm_config_t oxm_cfg;

/* Returns 0, or 1 when a parameter is outside the specification's range
 * (the model then stays unconfigured and every later call stops the run). */
int oxm_model_configure(int num_ch, int dac_bits, int settle_cyc, int sm_settings, int tdc_taps, int sync_ofs,
                        int fifo_depth);
/* Stops the simulation with an error if the model was never configured. */
void oxm_require_config(void);
/* Plant LSB in microvolts (10.24 mV / 2^DAC_BITS). */
double oxm_plant_lsb_uv(void);

/* ---------------------------------------------------------------- plant ---- */

enum oxm_fault {
  OXM_FAULT_NONE = 0,
  OXM_FAULT_STUCK_HIGH = 1, /* comparator always 1 */
  OXM_FAULT_STUCK_LOW = 2,  /* comparator always 0 */
  OXM_FAULT_CHOPPER = 3     /* SM2 = 1 inverts the seen offset */
};

enum oxm_dm_mode {
  OXM_DM_NORMAL = 0, /* finish rises finish_cyc edges after the enable rose */
  OXM_DM_NEVER = 1,  /* finish never rises (incomplete) */
  OXM_DM_EARLY = 2   /* finish already high when the enable rises */
};

/* Clear every channel (offset 0, no fault, no drift, delay normal) and seed
 * the plant's random generator (noise, unsettled comparator, code garbage). */
void oxm_plant_reset(int seed);
void oxm_plant_set_offset(int ch, double offset_uv);
double oxm_plant_get_offset(int ch);
void oxm_plant_set_fault(int ch, int fault);
void oxm_plant_set_drift(int ch, double uv_per_frame);
void oxm_plant_set_noise(double sigma_lsb);
/* Apply one frame of drift to every channel. */
void oxm_plant_frame(void);
/* Settled comparator output for the instrument inputs now driven
 * (sw one-hot mask, beta, sign, sm = {SM3,SM2,SM1}), with fresh noise. */
int oxm_plant_comp(int sw, int beta, int sign, int sm);
/* A random level for the comparator while it is not settled. */
int oxm_plant_random_bit(void);

void oxm_plant_set_delay(int ch, int mode, int finish_cyc, int code);
/* dm_finish_i[ch] for an edge: en = dm_en_o[ch], cyc = edges since it rose. */
int oxm_plant_dm_finish(int ch, int en, int cyc);
/* dm_code_i[ch]: the programmed code while finish is high, else random. */
int oxm_plant_dm_code(int ch, int finish);

/* Noise-free result of the specification's search on the plant for an offset
 * and fault, packed as status<<20 | setting<<16 | sign<<15 | beta
 * (filter-independent), with the SM table given. */
int oxm_ideal_search(double offset_uv, int fault, int floor_code, int sm_table);

/* ------------------------------------------------------ cycle reference ---- */

/* One rising edge of clk_i. Arguments are the DUT inputs as sampled at this
 * edge; dm_code holds dm_code_i[ch] of every channel (OXM_NUM_CH_MAX
 * entries, those of absent channels ignored). */
void oxm_ref_edge(int rst_n, int sync, int avs_address, int avs_read, int avs_write,
                  unsigned int avs_writedata, int avs_byteenable, int aso_ready, int comp,
                  int dm_finish, const int *dm_code);

/* Expected outputs as held after the last edge. */
int oxm_ref_sw(void);
int oxm_ref_dm_en(void);
int oxm_ref_beta(void);
int oxm_ref_sign(void);
int oxm_ref_sm(void);
int oxm_ref_slot_strobe(void);
int oxm_ref_aso_valid(void);
long long oxm_ref_aso_data(void);
int oxm_ref_readdatavalid(void);
unsigned int oxm_ref_readdata(void);
int oxm_ref_trim(int ch);
int oxm_ref_spare(void);
int oxm_ref_irq(void);

/* Observability for tests and reports (the reference's own state). */
int oxm_ref_frame_num(void);
int oxm_ref_drop_cnt(void);
int oxm_ref_fifo_count(void);
/* Frame time t of the last edge in the current frame, -1 when no frame. */
int oxm_ref_frame_t(void);

#ifdef __cplusplus
}
#endif

#endif
