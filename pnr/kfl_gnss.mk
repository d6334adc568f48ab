include $(PROJECT_ROOT)/pnr/common.mk

export DESIGN_NAME     = kfl_gnss_top
export DESIGN_NICKNAME = kfl_gnss_top
export SDC_FILE        = $(PROJECT_ROOT)/syn/kfl_gnss.sdc
