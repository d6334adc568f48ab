export PLATFORM        = asap7
export VERILOG_FILES   = $(SYNTH_NETLIST_FILES)

# worst and best corners, each with its own libraries
export CORNER          = WC
export CORNERS         = WC BC
export WC_LIB_FILES    = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES    = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*

export CORE_UTILIZATION  = 45
export PLACE_DENSITY     = 0.60
export HOLD_SLACK_MARGIN = 20
