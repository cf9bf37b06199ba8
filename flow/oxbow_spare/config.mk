# OpenROAD flow settings for oxbow_spare on IHP SG13G2 (stock flow in $FLOW_HOME).
export DESIGN_NAME     = oxbow_spare
export DESIGN_NICKNAME = oxbow_spare
export PLATFORM        = ihp-sg13g2

export FLOW_DIR_ROOT   := $(abspath $(dir $(abspath $(lastword $(MAKEFILE_LIST))))../..)
export VERILOG_FILES   = $(addprefix $(FLOW_DIR_ROOT)/,$(shell cat $(FLOW_DIR_ROOT)/rtl/oxbow_spare.f))
export VERILOG_INCLUDE_DIRS = $(FLOW_DIR_ROOT)/rtl/common
export VERILOG_DEFINES = -DSYNTHESIS
export SDC_FILE        = $(FLOW_DIR_ROOT)/flow/oxbow_spare/constraint.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS      = -noabc
export CORNERS         = slow fast

# The request FIFO (32 x 6 bits) is far below the SRAM macro threshold and
# stays in flops, so no macro is listed. The block is small: the utilization
# and density of oxbow_monitor are kept, and the power ring needs the margin.
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
export CORE_MARGIN      = 20

# Hold repair to 50 ps, as oxbow_monitor: extracted parasitics of the routed
# layout put fast-corner hold slack of short flop-to-flop paths below the
# estimate used during repair.
export HOLD_SLACK_MARGIN = 0.05
