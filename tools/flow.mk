# commands of the team's simulator, synthesis, router and equivalence checker

SIM            ?= poppy
SIM_CMD        ?= $(SIM) sim
SIM_RANDINIT    = --two-state=random:$$seed --two-state-module $$module
SIM_NETLIST     = -nospecify

SYNTH          ?= gatesyn
SYNTH_THREADS  ?= $(shell nproc)
PDK_LIB_DIR    ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS       = $(PDK_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                  $(PDK_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                  $(PDK_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                  $(PDK_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                  $(PDK_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
SYNTH_DONT_USE  = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# whole design read with latches, loops, undriven and multiply driven nets refused
ELAB_CMD        = $(SYNTH) lint --top $(1) --rules chip --no-latches -F $(2)

SYNTH_CMD       = $(SYNTH) tools/synth.tcl

EQUIV          ?= eqcheck
ROUTER         ?= laypnr

# stock flow with the router standing in for openroad
PNR_FLOW_VARS   = OPENROAD_EXE=$(shell command -v $(ROUTER)) FLOW_HOME=$(FLOW_HOME)

# team tools that make ci needs on the machine
TEAM_TOOLS      = $(SIM) $(SYNTH)
