// oxbow_tb_cfg.svh: the configuration figures of a bench component, taken from
// its CFG parameter (tb_top's parameters through oxbow_tb_pkg::tb_config).
localparam int unsigned NUM_CH = CFG.num_ch;
localparam int unsigned DAC_BITS = CFG.dac_bits;
localparam int unsigned TDC_TAPS = CFG.tdc_taps;
localparam int unsigned SM_SETTINGS = CFG.sm_settings;
localparam int unsigned SYNC_OFS = CFG.sync_ofs;
localparam int unsigned FIFO_DEPTH = CFG.fifo_depth;
localparam int unsigned STEP_CYC = CFG.step_cyc;
localparam int unsigned STEPS = CFG.steps;
localparam int unsigned SLOT_CYC = CFG.slot_cyc;
localparam int unsigned FRAME_CYC = CFG.frame_cyc;
localparam int unsigned FRAME_SPACING = CFG.frame_spacing;
localparam int unsigned FRAME_BUSY = CFG.frame_busy;
localparam int unsigned C_CONNECT = 0;
localparam int unsigned C_FIRST_STEP = CONNECT_CYC;
localparam int unsigned C_DISCONNECT = CFG.c_disconnect;
localparam int unsigned C_PUSH_OFS = CFG.c_push_ofs;
localparam int unsigned C_PUSH_DLY = CFG.c_push_dly;
localparam int unsigned DM_TIMEOUT_MAX = CFG.dm_timeout_max;
localparam int unsigned DAC_FULL = CFG.dac_full;
localparam int unsigned TDC_FULL = CFG.tdc_full;
localparam int unsigned TRIM_W = DAC_BITS + 1;
