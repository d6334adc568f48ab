include tools/flow.mk
include pnr/pnr.mk

BUILD    ?= build
RTL_LIST  = rtl/kfl.f
TOP       = kfl_top
JOBS     ?= $(shell nproc)

export SIM_CMD
export SIM_RANDINIT

.PHONY: all ci check-tools lint elab loop-tf test synth coverage formal mutants clean

all: ci

ci: check-tools lint elab test formal mutants coverage

check-tools:
	@for tool in verilator verilator_coverage slang sby yosys $(TEAM_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done

# slang waiver: defaults are kept in fully covered enum cases so that an
# encoding left by a random initial state still decodes to a known value
lint:
	verilator --lint-only -Wall --top-module $(TOP) -F $(RTL_LIST)
	slang --top $(TOP) -F $(RTL_LIST) -Wextra -Wno-case-redundant-default -Werror

elab:
	$(ELAB_CMD)

# expected closed-loop response, computed from the loop's transfer function
loop-tf:
	python3 dv/model/loop_tf.py --out build/loop_tf/expected.txt

test: loop-tf
	python3 dv/run_tests.py --jobs $(JOBS) --out $(BUILD)/test

synth:
	mkdir -p $(BUILD)/syn
	SYNTH_OUT=$(BUILD)/syn SYNTH_THREADS=$(SYNTH_THREADS) SLOW_LIBS="$(SLOW_LIBS)" \
	  SYNTH_DONT_USE="$(SYNTH_DONT_USE)" RTL_LIST=$(RTL_LIST) SDC=syn/kfl.sdc \
	  $(SYNTH_CMD) > $(BUILD)/syn/synth.log 2>&1 || (tail -30 $(BUILD)/syn/synth.log; exit 1)
	python3 syn/report.py $(BUILD)/syn

coverage: loop-tf
	python3 dv/coverage.py --jobs $(JOBS) --out $(BUILD)/cov

# units whose share of the mutation table runs, added as each unit's own tests pass
MUTANT_UNITS ?= seq,acq,lia,alu,srv,syn,tod,reg

mutants:
	python3 dv/mutants/run.py all --units $(MUTANT_UNITS) --jobs $(JOBS) --out $(BUILD)/mutants

FORMAL_JOBS = $(basename $(notdir $(wildcard formal/*.sby)))

formal:
	@test -n "$(FORMAL_JOBS)" || (echo "no proofs found in formal/"; exit 1)
	mkdir -p $(BUILD)/formal
	set -e; for job in $(FORMAL_JOBS); do \
	  (cd formal && sby -f -d $(abspath $(BUILD))/formal/$$job $$job.sby prove); \
	  (cd formal && sby -f -d $(abspath $(BUILD))/formal/$$job-reach $$job.sby reach); \
	done

clean:
	rm -rf $(BUILD)
