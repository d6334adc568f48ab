include tools/flow.mk
include pnr/pnr.mk

BUILD    ?= build
JOBS     ?= $(shell nproc)

# blocks: top, file list, constraints, layout settings, area target and the
# clocks whose crossing paths must be bounded; the test lists of the DDMTD
# block are dv/tests/dd_*.list and those of the GNSS block dv/tests/gnss_*.list
BLOCKS       = kfl dd gnss
BLOCK       ?= kfl
kfl_TOP      = kfl_top
kfl_RTL      = rtl/kfl.f
kfl_SDC      = syn/kfl.sdc
kfl_PNR      = pnr/config.mk
kfl_AREA     = 15000
dd_TOP       = kfl_dd_top
dd_RTL       = rtl/kfl_dd.f
dd_SDC       = syn/kfl_dd.sdc
dd_PNR       = pnr/kfl_dd.mk
dd_AREA      = 5000
dd_CROSSINGS = clk:clk_dmtd clk_dmtd:clk
gnss_TOP     = kfl_gnss_top
gnss_RTL     = rtl/kfl_gnss.f
gnss_SDC     = syn/kfl_gnss.sdc
gnss_PNR     = pnr/kfl_gnss.mk
gnss_AREA    = 5000

TOP       = $($(BLOCK)_TOP)
RTL_LIST  = $($(BLOCK)_RTL)
SDC       = $($(BLOCK)_SDC)
PNR_CONFIG = $($(BLOCK)_PNR)
SYN_DIR   = $(BUILD)/syn/$(BLOCK)

export SIM_CMD
export SIM_RANDINIT

.PHONY: all ci check-tools lint elab loop-tf test accept synth coverage formal mutants clean

all: ci

# each step's wall time is printed as it ends, so a run stopped by a time
# limit still shows where the time went
CI_STEPS = check-tools lint elab test formal mutants coverage

ci:
	@for step in $(CI_STEPS); do \
	  start=$$(date +%s); \
	  $(MAKE) --no-print-directory $$step || { echo "ci: $$step failed"; exit 1; }; \
	  echo "ci: $$step took $$(( $$(date +%s) - start )) s"; \
	done

check-tools:
	@for tool in verilator verilator_coverage slang sby yosys $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# slang waiver: defaults are kept in fully covered enum cases so that an
# encoding left by a random initial state still decodes to a known value
define LINT_BLOCK
	verilator --lint-only -Wall --top-module $($(1)_TOP) -F $($(1)_RTL)
	slang --top $($(1)_TOP) -F $($(1)_RTL) -Wextra -Wno-case-redundant-default -Werror

endef

define ELAB_BLOCK
	$(call ELAB_CMD,$($(1)_TOP),$($(1)_RTL))

endef

lint:
	$(foreach block,$(BLOCKS),$(call LINT_BLOCK,$(block)))

elab:
	$(foreach block,$(BLOCKS),$(call ELAB_BLOCK,$(block)))

# expected closed-loop responses, computed from each loop's transfer function
loop-tf:
	python3 dv/model/loop_tf.py --out build/loop_tf/expected.txt
	python3 dv/ddmtd/dd_loop_tf.py --loop helper --out build/dd_loop_tf/helper.txt
	python3 dv/ddmtd/dd_loop_tf.py --loop main --out build/dd_loop_tf/main.txt
	python3 dv/gnss/gnss_loop_tf.py --mode digital --out build/gnss_loop_tf/digital.txt
	python3 dv/gnss/gnss_loop_tf.py --mode osc --out build/gnss_loop_tf/osc.txt

test: loop-tf
	python3 dv/run_tests.py --jobs $(JOBS) --out $(BUILD)/test

# the tests that make test shortens (dv/tests/short.txt), at the lengths of
# their acceptance criteria; not part of make ci
accept: loop-tf
	python3 dv/run_tests.py --accept --jobs $(JOBS) --out $(BUILD)/accept

synth:
	mkdir -p $(SYN_DIR)
	SYNTH_OUT=$(SYN_DIR) SYNTH_THREADS=$(SYNTH_THREADS) SLOW_LIBS="$(SLOW_LIBS)" \
	  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" RTL_LIST=$(RTL_LIST) SDC=$(SDC) TOP=$(TOP) \
	  $(SYNTH_CMD) > $(SYN_DIR)/synth.log 2>&1 || (tail -30 $(SYN_DIR)/synth.log; exit 1)
	python3 syn/report.py $(SYN_DIR) --area-target $($(BLOCK)_AREA) \
	  $(addprefix --crossing ,$($(BLOCK)_CROSSINGS))

# line, branch and cover-point coverage of each block in its own folder; every
# block is measured before the target fails, so one block's failure does not
# hide another's figures
COVERAGE_BLOCKS ?= kfl dd gnss

coverage: loop-tf
	status=0; for block in $(COVERAGE_BLOCKS); do \
	  python3 dv/coverage.py --block $$block --jobs $(JOBS) --out $(BUILD)/cov/$$block || status=1; \
	done; exit $$status

# units whose mutation rows run
MUTANT_UNITS ?= seq,acq,lia,alu,arb,srv,syn,tod,reg,dd_cdc,dd_hctl,dd_tag,dd_pd,dd_mac,dd_srv,dd_reg,gnss_pps,gnss_mac,gnss_srv,gnss_reg

mutants:
	python3 dv/mutants/run.py all --units $(MUTANT_UNITS) --jobs $(JOBS) --out $(BUILD)/mutants

FORMAL_JOBS  = $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_TASKS = $(foreach job,$(FORMAL_JOBS),$(job)-prove $(job)-reach)

# every task of every proof, run side by side
formal:
	@test -n "$(FORMAL_JOBS)" || (echo "no proofs found in formal/"; exit 1)
	mkdir -p $(BUILD)/formal
	$(MAKE) --no-print-directory -j$(JOBS) $(addprefix formal-,$(FORMAL_TASKS))

# the run time of abc pdr varies from run to run of the same model (the servo
# proof took 12 to 22 s in eleven of twelve runs and had not ended after 300 s
# in one), so a proof that has not ended after FORMAL_RETRY seconds is started
# once more, and one that has not ended after FORMAL_LIMIT seconds then fails
FORMAL_RETRY ?= 300
FORMAL_LIMIT ?= 900

formal-%-prove:
	@cd formal && for limit in $(FORMAL_RETRY) $(FORMAL_LIMIT); do \
	  timeout $$limit sby -f -d $(abspath $(BUILD))/formal/$* $*.sby prove > /dev/null; status=$$?; \
	  test $$status -ne 124 && break; \
	  echo "proof $*: not ended within $$limit s"; \
	done; \
	test $$status -eq 0 || { tail -20 $(abspath $(BUILD))/formal/$*/logfile.txt; echo "proof $*: failed"; exit 1; }
	@echo "proof $*: pass"

formal-%-reach:
	cd formal && timeout $(FORMAL_LIMIT) sby -f -d $(abspath $(BUILD))/formal/$*-reach $*.sby reach > /dev/null \
	  || (tail -20 $(abspath $(BUILD))/formal/$*-reach/logfile.txt; echo "reach $*: failed or not ended within $(FORMAL_LIMIT) s"; exit 1)
	@echo "reach $*: pass"

clean:
	rm -rf $(BUILD)
