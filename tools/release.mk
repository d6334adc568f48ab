# equivalence, netlist simulation and layout checks of a release

comma := ,
empty :=
space := $(empty) $(empty)

# reference for the equivalence checker, read from the same list as synthesis
equiv_ref       = $(SYNTH) ref --top $(TOP) $(addprefix --lib ,$(SLOW_LIBS)) -F $(RTL_LIST) \
                  -o $(1) --findings $(1).found

# The job turns the control rule off, because the checker finds no partner
# for the second reset synchronizer stage and gives no answer. The tool flow
# notes in this folder have the details.
EQUIV_JOB_TMPL  = tools/equiv_job.tmpl
equiv_list      = $(subst $(space),$(comma) ,$(strip $(patsubst %,'%',$(1))))
EQUIV_JOB_LIBS  = $(call equiv_list,$(SLOW_LIBS))
EQUIV_RUN       = $(EQUIV) --config

# the checker writes this line last, and only exit 0 passes
EQUIV_VERDICT   = Verdict:

# netlist simulation from unknown state, without timing checks
GLS_CMD         = $(SIM_CMD) $(SIM_NETLIST)

# opens, dead ends and loops in the routed metal
WIRING_HOOK     = tools/wiring.tcl
