include $(PROJECT_ROOT)/pnr/common.mk

export DESIGN_NAME     = kfl_dd_top
export DESIGN_NICKNAME = kfl_dd_top
export SDC_FILE        = $(PROJECT_ROOT)/syn/kfl_dd.sdc
