/* oxbow_model_params.h: fixed constants of oxbow-monitor (specification
 * sections 2, 5.3, 6.3), typed in for the C model. The configuration
 * (parameters and everything derived from them) arrives at run time through
 * oxm_model_configure(); nothing here depends on it. */
#ifndef OXBOW_MODEL_PARAMS_H
#define OXBOW_MODEL_PARAMS_H

/* Legal maxima of the parameters; the model's arrays are sized to them */
#define OXM_NUM_CH_MAX 16
#define OXM_DAC_BITS_MAX 12
#define OXM_TDC_TAPS_MAX 15
#define OXM_FIFO_DEPTH_MAX 64

/* Fixed schedule constants (section 2) */
#define OXM_CONNECT_CYC 32
#define OXM_REPORT_CYC 32
#define OXM_SYNC_LAT 2
#define OXM_T_FRAME_START (OXM_SYNC_LAT + 1)

/* Offset record statuses (5.3) */
#define OXM_OFS_OK 0
#define OXM_OFS_BELOW_FLOOR 1
#define OXM_OFS_NO_SOLUTION 2
#define OXM_OFS_STUCK_HIGH 3
#define OXM_OFS_STUCK_LOW 4

/* Delay record statuses (6.3) */
#define OXM_DLY_OK 0
#define OXM_DLY_OVERRANGE 1
#define OXM_DLY_BUBBLE 2
#define OXM_DLY_INCOMPLETE 3
#define OXM_DLY_EARLY_FINISH 4

#endif
