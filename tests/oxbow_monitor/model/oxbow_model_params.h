/* oxbow_model_params.h: parameters and derived constants of oxbow-monitor
 * (specification sections 2, 5.3, 6.3, 8.1), typed in for the C model so that
 * the model never includes a design file. */
#ifndef OXBOW_MODEL_PARAMS_H
#define OXBOW_MODEL_PARAMS_H

/* Parameters (section 2, defaults) */
#define OXM_NUM_CH 16
#define OXM_DAC_BITS 10
#define OXM_SETTLE_CYC 16
#define OXM_SM_SETTINGS 4
#define OXM_TDC_TAPS 8
#define OXM_SYNC_OFS 256
#define OXM_FIFO_DEPTH 32

/* Derived constants (section 2) */
#define OXM_STEP_CYC OXM_SETTLE_CYC
#define OXM_STEPS (OXM_SM_SETTINGS * 2 * OXM_DAC_BITS)
#define OXM_CONNECT_CYC 32
#define OXM_REPORT_CYC 32
#define OXM_SLOT_CYC (OXM_CONNECT_CYC + OXM_STEPS * OXM_STEP_CYC + OXM_REPORT_CYC)
#define OXM_FRAME_CYC (OXM_NUM_CH * OXM_SLOT_CYC)
#define OXM_FRAME_BUSY (OXM_SYNC_OFS + OXM_FRAME_CYC)
#define OXM_C_DISCONNECT (OXM_CONNECT_CYC + OXM_STEPS * OXM_STEP_CYC)
#define OXM_C_PUSH_OFS (OXM_C_DISCONNECT + 4)
#define OXM_C_PUSH_DLY (OXM_C_DISCONNECT + 5)
#define OXM_SYNC_LAT 2
#define OXM_T_FRAME_START (OXM_SYNC_LAT + 1)
#define OXM_DM_TIMEOUT_MAX (OXM_C_DISCONNECT - 2)

#define OXM_DAC_FULL ((1 << OXM_DAC_BITS) - 1)
#define OXM_TDC_FULL ((1 << OXM_TDC_TAPS) - 1)
#define OXM_CH_MASK ((1 << OXM_NUM_CH) - 1)
#define OXM_LSB_UV 10.0 /* setting-0 LSB at the detector input (5.4) */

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
