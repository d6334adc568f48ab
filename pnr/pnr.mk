include tools/release.mk

# release settings of each block: clock ports, netlist tests, reset check,
# and inputs whose delays to their sampling registers must match
kfl_CLOCKS         = clk_i
kfl_GLS_TESTS      = reg_reset commit_boundary
kfl_GLS_RESET      = tb_reset
dd_CLOCKS          = clk_i clk_dmtd_i
dd_GLS_TESTS       = dd_ctl_reg_reset dd_stamps
dd_GLS_RESET       = tb_dd_reset
dd_MATCHED_INPUTS  = dd_clk_i
dd_MATCHED_REG     = g_ch[{bit}].u_tag.u_mix.meta_q
dd_MATCHED_SPREAD  = 20
gnss_CLOCKS        = clk_i
gnss_GLS_TESTS     = gnss_ctl_reg_reset
gnss_GLS_RESET     = tb_gnss_reset

PNR_DIR      = $(BUILD)/pnr/$(BLOCK)
PNR_RESULTS  = $(PNR_DIR)/results/asap7/$(TOP)/base
PNR_REPORTS  = $(PNR_DIR)/reports/asap7/$(TOP)/base
PNR_FLOW     = $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile $(PNR_FLOW_VARS) \
               DESIGN_CONFIG=$(CURDIR)/$(PNR_CONFIG) PROJECT_ROOT=$(CURDIR) \
               SYNTH_NETLIST_FILES=$(abspath $(SYN_DIR)/$(TOP).v) \
               WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$(JOBS)

EQUIV_DIR    = $(BUILD)/equiv/$(BLOCK)
EQUIV_NETS   = synth route

GLS_DIR      = $(BUILD)/gls/$(BLOCK)
GLS_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS    = $(sort $(wildcard $(GLS_CELL_DIR)/asap7sc7p5t_*_RVT_TT_*.v)) $(GLS_CELL_DIR)/empty.v
GLS_TESTS    = $($(BLOCK)_GLS_TESTS)
GLS_RESET    = $($(BLOCK)_GLS_RESET)

PNR_REPORT_ARGS = --design $(TOP) $(addprefix --crossing ,$($(BLOCK)_CROSSINGS)) \
                  $(if $($(BLOCK)_MATCHED_INPUTS),--matched $($(BLOCK)_MATCHED_INPUTS) \
                  --matched-endpoint '$($(BLOCK)_MATCHED_REG)' --matched-spread $($(BLOCK)_MATCHED_SPREAD))

.PHONY: pnr pnr-check equiv gls release

release: synth pnr equiv gls

# timing per corner, wiring, antennas and design rules of the final layout
define PNR_CHECK
	rm -f $(addprefix $(PNR_REPORTS)/,final_checks.txt final_check_setup.rpt final_drc.rpt)
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/pnr/final_checks.tcl RUN_LOG_NAME_STEM=7_final_checks \
	  WIRING_HOOK=$(CURDIR)/$(WIRING_HOOK) MATCHED_INPUTS='$($(BLOCK)_MATCHED_INPUTS)' > /dev/null
	python3 pnr/report.py $(PNR_DIR) $(PNR_REPORT_ARGS)
endef

pnr: synth
	mkdir -p $(PNR_DIR)
	$(PNR_FLOW)
	$(PNR_CHECK)

pnr-check:
	$(PNR_CHECK)

# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real folder with copies of its inputs one level below.
equiv: pnr
	@test -n "$($(BLOCK)_CLOCKS)" || (echo "equiv: no clock ports given for block $(BLOCK)"; exit 1)
	rm -rf $(EQUIV_DIR)
	mkdir -p $(EQUIV_DIR)/in
	cp $(SYN_DIR)/$(TOP).v $(EQUIV_DIR)/in/synth.v
	cp $(PNR_RESULTS)/6_final.v $(EQUIV_DIR)/in/route.v
	cp -r $(SYN_DIR)/stages $(EQUIV_DIR)/in/stages
	$(call equiv_ref,$(EQUIV_DIR)/in/ref.v) > $(EQUIV_DIR)/ref.out 2>&1 \
	  || (cat $(EQUIV_DIR)/ref.out; exit 1)
	cd "$$(realpath $(EQUIV_DIR))"; failed=0; for net in $(EQUIV_NETS); do \
	  sed -e "s|@NETLIST@|$$net|g" -e "s|@LIBS@|$(EQUIV_JOB_LIBS)|" -e "s|@TOP@|$(TOP)|g" \
	    -e "s|@CLOCKS@|$(call equiv_list,$($(BLOCK)_CLOCKS))|" \
	    $(CURDIR)/$(EQUIV_JOB_TMPL) > $$net.yaml || exit 1; \
	  status=0; $(EQUIV_RUN) $$net.yaml > $$net.out 2>&1 || status=$$?; \
	  echo "$$net: exit $$status: $$(grep -h '$(EQUIV_VERDICT)' $$net.out | tail -1 | sed 's/.*$(EQUIV_VERDICT) *//')"; \
	  test $$status -eq 0 || failed=1; \
	done; test $$failed -eq 0

# the synthesized netlist runs from unknown state with the platform's cell models
gls: synth
	rm -rf $(GLS_DIR)
	mkdir -p $(GLS_DIR)
	GLS_CMD="$(GLS_CMD)" python3 dv/gls/run.py --netlist $(SYN_DIR)/$(TOP).v --out $(GLS_DIR) \
	  --cells $(GLS_CELLS) --tests $(GLS_TESTS) --reset-check $(GLS_RESET)
