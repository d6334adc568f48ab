include $(PROJECT_ROOT)/pnr/common.mk

export DESIGN_NAME     = kfl_top
export DESIGN_NICKNAME = kfl_top
export SDC_FILE        = $(PROJECT_ROOT)/syn/kfl.sdc
