SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DELETE_ON_ERROR:
.SUFFIXES:
MAKEFLAGS += --no-builtin-rules
.DEFAULT_GOAL := all

include tools/tools.mk
include tools/pnr.mk

# DESIGN
TOP ?= tgl_top
RTL_LIST ?= rtl/tgl_rtl.f
MACRO_LIST ?= rtl/tgl_macros_sim.f
CHECK_LIST ?= rtl/tgl_checks.f
LINT_WAIVERS ?= rtl/lint_waivers.vlt
SDC ?= syn/constraints.sdc
BUILD_DIR ?= build
MACRO_MODELS = $(or $(shell grep -v '^\s*\(#\|//\|$$\)' $(MACRO_LIST)),$(error no macro models in $(MACRO_LIST)))

# BUILDS
BUILDS ?= full nolr noiter
BUILD_PARAMS_full := LR_EN=1 ITER_EN=1
BUILD_PARAMS_nolr := LR_EN=0 ITER_EN=1
BUILD_PARAMS_noiter := LR_EN=1 ITER_EN=0
BUILD_NAMES := full nolr noiter
build_params = $(or $(BUILD_PARAMS_$(1)),$(error build $(1) has no BUILD_PARAMS_$(1)))
# $(call build_param,BUILD,NAME)
build_param = $(patsubst $(2)=%,%,$(filter $(2)=%,$(call build_params,$(1))))

# TESTS
UNIT_TESTS ?= ram regs rotllr qrd
TOP_TB ?= tb_top
TOP_TB_LIST ?= dv/tb/tb.f
SEED ?= 1
TEST_TIMEOUT ?= 600
RESULTS_DIR := $(BUILD_DIR)/results
SIM_SOURCES := -f $(RTL_LIST) -f $(MACRO_LIST) -f $(CHECK_LIST)
KNOWN_FAILING := unit_lll_strict

include dv/tb/tb.mk
include dv/unit/qrd/unit.mk
include dv/unit/kbest/unit.mk
include dv/unit/lll/unit.mk
include dv/mutants/mutants.mk
include formal/formal.mk
include syn/pnr/pnr.mk
include syn/gls/gls.mk

MODEL_TESTS ?= model accuracy rescore_ber
# A unit variant reruns a unit's testbench with other arguments, and coverage leaves it out.
TESTS := $(MODEL_TESTS) $(UNIT_TESTS:%=unit_%) $(UNIT_VARIANTS) $(TOP_TESTS:%=top_%)

# LIBRARIES
PLATFORM_DIR = $(or $(FLOW_HOME),$(error FLOW_HOME is not set))/platforms/asap7
LIB_DIR = $(PLATFORM_DIR)/lib/NLDM
SLOW_LIBS = $(LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
MACRO_LIBS = $(foreach model,$(MACRO_MODELS),$(LIB_DIR)/$(basename $(notdir $(model))).lib)
DONT_USE_CELLS := *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

.PHONY: all lint elab synth test coverage format format-check clean
all: lint test elab

# LINT
lint: format-check $(BUILDS:%=lint-%)
	@[ -n "$(strip $(BUILDS))" ] || { echo "lint: BUILDS is empty"; exit 1; }

lint-%:
	@mkdir -p $(BUILD_DIR)/lint/$* $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/lint_$*.pass && touch $(RESULTS_DIR)/lint_$*.fail
	@echo "lint $*: $(call build_params,$*)"
	@$(call verilator_lint,$(TOP),$(call build_params,$*),$(LINT_WAIVERS),-f $(RTL_LIST) -f $(MACRO_LIST)) \
	  > $(BUILD_DIR)/lint/$*/verilator.log 2>&1 || { cat $(BUILD_DIR)/lint/$*/verilator.log; exit 1; }
	@$(call slang_lint,$(TOP),$(call build_params,$*),-f $(RTL_LIST) -f $(MACRO_LIST)) \
	  > $(BUILD_DIR)/lint/$*/slang.log 2>&1 || { cat $(BUILD_DIR)/lint/$*/slang.log; exit 1; }
	@grep -Eq '$(SLANG_PASS)' $(BUILD_DIR)/lint/$*/slang.log || { cat $(BUILD_DIR)/lint/$*/slang.log; exit 1; }
	@mv $(RESULTS_DIR)/lint_$*.fail $(RESULTS_DIR)/lint_$*.pass
	@echo "lint $*: clean"

# ELABORATION
elab: $(BUILDS:%=elab-%)
	@[ -n "$(strip $(BUILDS))" ] || { echo "elab: BUILDS is empty"; exit 1; }

elab-%:
	@mkdir -p $(BUILD_DIR)/elab/$* $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/elab_$*.pass && touch $(RESULTS_DIR)/elab_$*.fail
	@rm -f $(BUILD_DIR)/elab/$*/record.json
	@echo "elab $*: $(call build_params,$*)"
	@$(call synth_lint,$(BUILD_DIR)/elab/$*/record.json,$(TOP),$(call build_params,$*),$(RTL_LIST),$(MACRO_MODELS)) \
	  > $(BUILD_DIR)/elab/$*/elab.log 2>&1 || { cat $(BUILD_DIR)/elab/$*/elab.log; exit 1; }
	@grep -Eq '$(SYNTH_PASS)' $(BUILD_DIR)/elab/$*/record.json || { cat $(BUILD_DIR)/elab/$*/elab.log; exit 1; }
	@mv $(RESULTS_DIR)/elab_$*.fail $(RESULTS_DIR)/elab_$*.pass
	@echo "elab $*: clean"

# SYNTHESIS
# Sign-off: the layout estimate meets the clock with every register-to-register path lengthened by
# SYNTH_MARGIN (5 % of the period, 136 ps). The slack under ideal clocks before repair is reported only.
SYNTH_MARGIN ?= 0.05

synth: $(BUILDS:%=synth-%)
	@[ -n "$(strip $(BUILDS))" ] || { echo "synth: BUILDS is empty"; exit 1; }

# Every port that a path reaches must be timed for setup and for hold. Each unit's layout takes its reset
# at its pin at the input share of the period, and the net of the unit's reset register must reach its
# ends within that share.
SYNTH_INPUT_SHARE = $(shell sed -n 's/^set io_max_delay \[expr {\([0-9.]*\) \* \$$clk_period}\]$$/\1/p' $(SDC))
# Each build holds one reset register for each of its units, and the QR array's net is followed through
# the AND of the datapath reset to the array's registers.
SYNTH_RESET_COUNT_full := 11
SYNTH_RESET_COUNT_nolr := 9
SYNTH_RESET_COUNT_noiter := 10
synth-%: SYNTH_PORT_CHECK = 1
synth-%: SYNTH_RESET_REGISTERS = *u_*_reset.rst_n_q*
synth-%: SYNTH_RESET_COUNT = $(or $(SYNTH_RESET_COUNT_$*),$(error build $* has no SYNTH_RESET_COUNT_$*))
synth-%: SYNTH_RESET_THROUGH = *u_qrd_reset.rst_n_q*
synth-%: SYNTH_RESET_SHARE = $(or $(SYNTH_INPUT_SHARE),$(error no input share in $(SDC)))

synth-%:
	@mkdir -p $(BUILD_DIR)/synth/$*
	@rm -f $(BUILD_DIR)/synth/$*/record.json $(BUILD_DIR)/synth/$*/ports.rpt $(BUILD_DIR)/synth/$*/reset.rpt \
	  $(BUILD_DIR)/synth/$*/reset_paths.rpt $(BUILD_DIR)/synth/$*/ports_hold.rpt
	@echo "synth $*: $(call build_params,$*)"
	@$(call synth_run,$(BUILD_DIR)/synth/$*/record.json,$(TOP),$(call build_params,$*),$(RTL_LIST),$(SDC),$(SLOW_LIBS) $(MACRO_LIBS),$(DONT_USE_CELLS),$(BUILD_DIR)/synth/$*,$(SYNTH_MARGIN)) \
	  > $(BUILD_DIR)/synth/$*/synth.log 2>&1 || { cat $(BUILD_DIR)/synth/$*/synth.log; exit 1; }
	@grep -Eq '$(SYNTH_PASS)' $(BUILD_DIR)/synth/$*/record.json || { cat $(BUILD_DIR)/synth/$*/synth.log; exit 1; }
	@test -s $(BUILD_DIR)/synth/$*/$(TOP).v || { echo "synth $*: no netlist"; exit 1; }
	@for pattern in $(SYNTH_EXPECTED); do \
	  grep -Eq "$$pattern" $(BUILD_DIR)/synth/$*/results.rpt || { echo "synth $*: results.rpt lacks $$pattern"; exit 1; }; \
	done
	@$(call synth_port_hold,$(TOP),$(BUILD_DIR)/synth/$*/$(TOP).v,$(SLOW_LIBS) $(MACRO_LIBS),$(SDC),$(BUILD_DIR)/synth/$*/ports.rpt,$(BUILD_DIR)/synth/$*/ports_hold.rpt) \
	  > $(BUILD_DIR)/synth/$*/ports_hold.log 2>&1 || { cat $(BUILD_DIR)/synth/$*/ports_hold.log; exit 1; }
	@{ grep -E '^(cells|registers|area|worst slack|total negative slack) ' $(BUILD_DIR)/synth/$*/results.rpt; \
	  awk -v names=" $(basename $(notdir $(MACRO_MODELS))) " 'NF == 3 && index(names, " " $$3 " ") { count += $$1; area += $$2 } \
	    END { printf "macros %d\nmacro area %.3f\n", count, area }' $(BUILD_DIR)/synth/$*/area.rpt; \
	  grep -E '^reset (registers|worst slack|worst arrival|budget) ' $(BUILD_DIR)/synth/$*/reset.rpt; \
	  grep -E '^untimed ports ' $(BUILD_DIR)/synth/$*/ports.rpt; \
	  grep -E '^untimed hold ports ' $(BUILD_DIR)/synth/$*/ports_hold.rpt; } \
	  > $(BUILD_DIR)/synth/$*/summary.txt
	@sed 's/^/synth $*: /' $(BUILD_DIR)/synth/$*/summary.txt
	@grep -Eq '$(SYNTH_PORTS_PASS)' $(BUILD_DIR)/synth/$*/ports.rpt \
	  || { grep '^untimed ' $(BUILD_DIR)/synth/$*/ports.rpt; echo "synth $*: untimed ports, see ports.rpt"; exit 1; }
	@grep -Eq '$(SYNTH_PORTS_HOLD_PASS)' $(BUILD_DIR)/synth/$*/ports_hold.rpt \
	  || { grep '^untimed ' $(BUILD_DIR)/synth/$*/ports_hold.rpt; echo "synth $*: ports without hold timing, see ports_hold.rpt"; exit 1; }
	@grep -Eq '$(SYNTH_RESET_COUNT_MET)' $(BUILD_DIR)/synth/$*/reset.rpt \
	  || { echo "synth $*: not $(SYNTH_RESET_COUNT) reset registers, see reset.rpt"; exit 1; }
	@grep -Eq '$(SYNTH_RESET_PASS)' $(BUILD_DIR)/synth/$*/reset.rpt || { echo "synth $*: untimed reset registers, see reset.rpt"; exit 1; }
	@grep -Eq '$(SYNTH_RESET_BUDGET_MET)' $(BUILD_DIR)/synth/$*/reset.rpt \
	  || { echo "synth $*: a reset net misses its budget, see reset.rpt"; exit 1; }
	@grep -Eq '$(SYNTH_TIMING_MET)' $(BUILD_DIR)/synth/$*/synth.log || { echo "synth $*: clock missed, see timing.rpt"; exit 1; }

# TESTS
# Lint, elab and every test leave $(RESULTS_DIR)/NAME.pass or NAME.fail, or NAME.known for a failed test of
# KNOWN_FAILING, and test fails unless every other test of TESTS passed.
test: $(TESTS:%=run-%)
	@passed=0; failed=0; known=0; \
	for name in $(TESTS); do \
	  if [ -f $(RESULTS_DIR)/$$name.pass ]; then passed=$$((passed + 1)); \
	  elif [ -f $(RESULTS_DIR)/$$name.known ]; then known=$$((known + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	for name in $(filter $(KNOWN_FAILING),$(TESTS)); do \
	  [ ! -f $(RESULTS_DIR)/$$name.pass ] || echo "test: $$name passes and can leave KNOWN_FAILING"; \
	done; \
	echo "test: $$passed passed, $$failed failed, $$known known failures"; \
	[ $(words $(TESTS)) -gt 0 ] && [ $$failed -eq 0 ]

# The bit-true model has its own tests, and the accuracy run compares it with the double-precision model.
run-model:
	@$(call run_script,model,cd dv/model && python3 -m pytest -q -m "not long" tests)

# The long set adds thousands of reduction channels, cap 255 sweeps and every case in a model configuration
# without the reduction and the iterative pass.
.PHONY: model-full
model-full:
	cd dv/model && python3 -m pytest -q tests

run-accuracy:
	@$(call run_script,accuracy,cd dv/model && python3 accuracy.py --mode quick)

# BER after rescoring must fall as the a priori LLRs grow more reliable.
run-rescore_ber:
	@$(call run_script,rescore_ber,cd dv/model && python3 rescore_ber.py --mode quick)

.PHONY: rescore-ber-full
rescore-ber-full:
	cd dv/model && python3 rescore_ber.py --mode full

.PHONY: accuracy-full
accuracy-full:
	cd dv/model && python3 accuracy.py --mode full --bound

# Channels and REs that the clamp of the lattice bounds puts out of the search's reach, and the 8 x 8 256-QAM
# BER against a clamp of 255. BOUND_CLAMP_ARGS takes further options, for example --channels 2000.
.PHONY: bound-clamp
bound-clamp:
	cd dv/model && python3 bound_clamp.py --ber $(BOUND_CLAMP_ARGS)

# Reduction status and widest words over random 8 x 8 channels, outside the test command. LLL_SURVEY_ARGS
# takes further options, for example --population wide --cap 16 255 --channels 200000.
.PHONY: lll-survey
lll-survey:
	cd dv/model && python3 lll_survey.py --channels 20000 $(LLL_SURVEY_ARGS)

# $(call run_script,NAME,COMMAND)
define run_script
mkdir -p $(RESULTS_DIR) $(BUILD_DIR)/tests/$(1); \
rm -f $(RESULTS_DIR)/$(1).pass $(RESULTS_DIR)/$(1).fail; \
log=$(BUILD_DIR)/tests/$(1)/run.log; \
if ( $(2) ) > $$log 2>&1; then \
  touch $(RESULTS_DIR)/$(1).pass; echo "PASS $(1)"; grep -E '^FIGURE' $$log || true; \
else \
  touch $(RESULTS_DIR)/$(1).fail; echo "FAIL $(1), see $$log"; tail -n 20 $$log; \
fi
endef

# A unit test NAME lives in dv/unit/NAME, lists its files in tb.f and has the top tb_NAME.
run-unit_%:
	@$(call run_test,unit_$*,tb_$*,$(SIM_SOURCES) -f dv/unit/$*/tb.f)

# The register test reaches the block through the offsets and fields of the software header.
run-unit_regs: build/header/tb_regs_header_pkg.sv

build/header/tb_regs_header_pkg.sv: sw/tgl_regs.h dv/unit/regs/header_dump.c
	@mkdir -p build/header
	@$(CC) -std=c99 -Wall -Werror -Isw -o build/header/header_dump dv/unit/regs/header_dump.c
	@build/header/header_dump > $@

# The rotation and LLR test reads vectors that the bit-true model writes.
run-unit_rotllr: build/unit_vectors/rotllr/count.hex

build/unit_vectors/rotllr/count.hex: dv/unit/rotllr/rotllr_vectors.py $(wildcard dv/model/tgl_model/*.py)
	@mkdir -p build/unit_vectors/rotllr
	@PYTHONPATH=dv/model python3 dv/unit/rotllr/rotllr_vectors.py --seed 1 --runs 48 --out build/unit_vectors/rotllr

# A top-level test run-top_BUILD_NAME runs the shared testbench with +test=NAME on that build (see dv/tb/tb.mk).

# $(call run_test,NAME,TB_TOP,SOURCES)
define run_test
mkdir -p $(RESULTS_DIR) $(BUILD_DIR)/tests/$(1); \
rm -f $(RESULTS_DIR)/$(1).pass $(RESULTS_DIR)/$(1).fail $(RESULTS_DIR)/$(1).known; \
log=$(BUILD_DIR)/tests/$(1)/sim.log; \
if timeout $(TEST_TIMEOUT) $(call sim_run,$(2),$(SEED),$(3)) > $$log 2>&1 \
  && grep -q '^TEST PASSED' $$log && ! grep -Eq '$(SIM_FAIL_PATTERN)' $$log; then \
  touch $(RESULTS_DIR)/$(1).pass; echo "PASS $(1)"; grep -E '^FIGURE' $$log || true; \
elif [ -n "$(filter $(1),$(KNOWN_FAILING))" ]; then \
  touch $(RESULTS_DIR)/$(1).known; echo "KNOWN FAIL $(1) (KNOWN_FAILING), see $$log"; tail -n 20 $$log; \
else \
  touch $(RESULTS_DIR)/$(1).fail; echo "FAIL $(1), see $$log"; tail -n 20 $$log; \
fi
endef

# COVERAGE
# The unit tests and a set of top-level tests of each shipped build run in Verilator. The report in
# $(BUILD_DIR)/coverage/all fails on a failed run, on a cover point never hit, and below 90 % of the
# design's lines or branches after the exclusions of dv/coverage/exclusions.txt.
include dv/coverage/coverage.mk

coverage: coverage-report

# One unit test alone, reported on the files it reaches and without the targets.
cov-unit_%:
	@$(MAKE) --no-print-directory COV_UNITS=$* COV_BUILDS= COV_PARTIAL=1 COV_REPORT_DIR=$(COV_DIR)/unit_$* \
	  coverage-report

# FORMAT
# Every RTL file must be left unchanged by the formatter. After make format, run make reanchor to move the
# mutant rows and coverage references that the new line breaks displaced.
FORMAT_FILES = $(wildcard rtl/*.sv rtl/macros/*.sv)

format:
	@command -v $(FORMAT) > /dev/null || { echo "format: $(FORMAT) not found"; exit 1; }
	@for file in $(FORMAT_FILES); do $(FORMAT) $(FORMAT_FLAGS) $$file || { echo "format: $$file failed"; exit 1; }; done

format-check:
	@command -v $(FORMAT) > /dev/null || { echo "format-check: $(FORMAT) not found"; exit 1; }
	@[ -n "$(strip $(FORMAT_FILES))" ] || { echo "format-check: no RTL files"; exit 1; }
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/format.pass && touch $(RESULTS_DIR)/format.fail
	@unformatted=0; \
	for file in $(FORMAT_FILES); do \
	  $(FORMAT) $(FORMAT_CHECK_FLAGS) $$file > /dev/null 2>&1 || { echo "not formatted: $$file"; unformatted=1; }; \
	done; \
	[ $$unformatted -eq 0 ] || { echo "format-check: run make format, then make reanchor"; exit 1; }
	@mv $(RESULTS_DIR)/format.fail $(RESULTS_DIR)/format.pass
	@echo "format-check: $(words $(FORMAT_FILES)) files formatted"

clean:
	rm -rf $(BUILD_DIR)/lint $(BUILD_DIR)/elab $(BUILD_DIR)/synth $(BUILD_DIR)/tests $(BUILD_DIR)/results \
	  $(BUILD_DIR)/coverage $(BUILD_DIR)/pnr $(BUILD_DIR)/gls
