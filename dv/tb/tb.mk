# TOP-LEVEL TESTS
# Include before the test list is built. A test named after a case runs the host script that the
# model writes for it. The others are written in the testbench and named in tb_tests.svh.
TB_MODEL_DIR := dv/model
TB_CASE_DIR := dv/tests/cases
TB_CASES := random_mixed_a random_mixed_b random_k_sweep layers_back_to_back layers_modulations rank_deficient noise_zero \
  center_outside shared_bit single_layer_qpsk bank_reuse bank_reuse_short bank_reuse_disjoint re_early_last \
  re_early_last_split re_late_last re_late_last_wide ch_early_last ch_late_last invalid_descriptor hard_reset soft_reset \
  packing_gaps throughput throughput_full latency_resident latency_configs latency_configs_gaps llr_bias read_ahead \
  job_boundaries
TB_OWN_TESTS := regs status_wait soft_reset_hold flush_restart random_k_sweep_backpressure layers_back_to_back_backpressure \
  bank_reuse_short_backpressure re_early_last_split_backpressure
TB_LONG_TESTS := throughput throughput_full
TB_SHORT_TESTS := $(filter-out $(TB_LONG_TESTS),$(TB_OWN_TESTS) $(TB_CASES))

# Cases named lll_* need reduction, and cases named iter_* need the iterative pass.
TB_LR_CASES := $(sort $(basename $(notdir $(wildcard $(TB_CASE_DIR)/lll_*.json))))
TB_ITER_CASES := $(sort $(basename $(notdir $(wildcard $(TB_CASE_DIR)/iter_*.json))))

# TESTS PER BUILD
# The full build runs every test that applies to it. The two other shipped builds share most of its RTL, so
# they run the tests of what they leave out or change (the iterative pass without reduction, the reduction
# without the iterative pass), the tests of the serious review findings and a smoke set of framing, reset,
# register and latency tests, which keeps the test command near ten minutes. The throughput runs take two to
# three minutes each: the full build takes throughput_full, the figure of the default build, and the two other
# builds take throughput, whose four jobs alternate banks.
TB_LR_TESTS := $(TB_LR_CASES) prep_paced matrix_lead

# CONTEXT READBACK
# Every build runs every readback test, because T, T^-1 and the reduction status read differently without the
# reduction, and the context store loads no transform memory there.
TB_READBACK_CASES := ctx_readback ctx_readback_loads ctx_readback_busy ctx_readback_race

# CORNER CASES
# Every build runs each corner case of detection as its own test, because the search, the bounds and the LLR
# path differ between the builds.
TB_CORNER_TESTS := rank_deficient noise_zero center_outside shared_bit single_layer_qpsk layers_back_to_back \
  job_boundaries

# WHAT EACH REDUCED BUILD CHANGES
# Without reduction the search runs on the sorted QR alone, so that build also runs heavy backpressure, its
# own rate and paced preparation. Without the iterative pass the output path has no rescore jobs to merge, so
# that build also runs the drain, credit and backpressure tests of the output and the rounding case of the
# LLR unit.
TB_NOLR_TESTS := $(TB_CORNER_TESTS) layers_modulations random_k_sweep layers_back_to_back_backpressure llr_bias \
  soft_reset_hold throughput prep_paced credits_full
TB_NOITER_TESTS := $(TB_CORNER_TESTS) soft_reset_hold credits_full layers_back_to_back_backpressure \
  layers_modulations llr_bias

# REVIEW FINDINGS
# The tests of the serious findings DR1, DR3 and DR5 and of SR3 of doc/design_review.rst (bank reuse, packing
# with gaps, s_re and s_ch framing, channels read ahead) that the smoke set lacks. The two reduced builds take
# them, because framing, context ownership and output packing are the same in every build. The review's other
# tests that run on every build are in the smoke set and the lists of those builds.
TB_REVIEW_TESTS := bank_reuse bank_reuse_disjoint packing_gaps re_early_last_split re_late_last ch_late_last \
  read_ahead

# EVERY BUILD
# The wait codes of STATUS, also at the edges of each wait, irq from every ERROR bit, CNT_RE_IN with and without
# s_re framing errors, resets of two cycles in mid-traffic, swept across a job's work and at power-up, and every
# stream presented from the first cycle after each kind of reset (irq_errors is written in the testbench around
# its own case).
TB_EVERY_BUILD_TESTS := status_waits counters counters_framing hard_reset_short irq_errors hard_reset_sweep \
  hard_reset_sweep_dense power_up_min_reset reset_first_cycle status_edges

# LISTS OF THE BUILDS
TB_SMOKE_TESTS := regs status_wait random_mixed_a bank_reuse_short re_early_last re_late_last_wide ch_early_last \
  soft_reset flush_restart latency_resident latency_configs invalid_descriptor
TOP_TESTS_full ?= $(TB_SHORT_TESTS) $(TB_EVERY_BUILD_TESTS) $(TB_LR_TESTS) $(TB_ITER_CASES) $(TB_READBACK_CASES) \
  throughput_full
TOP_TESTS_nolr ?= $(TB_SMOKE_TESTS) $(TB_EVERY_BUILD_TESTS) $(TB_REVIEW_TESTS) $(TB_NOLR_TESTS) $(TB_ITER_CASES) \
  $(TB_READBACK_CASES)
TOP_TESTS_noiter ?= $(TB_SMOKE_TESTS) $(TB_EVERY_BUILD_TESTS) $(TB_REVIEW_TESTS) $(TB_NOITER_TESTS) $(TB_LR_TESTS) \
  $(TB_READBACK_CASES) throughput
TOP_TESTS ?= $(foreach build,$(BUILDS),$(addprefix $(build)_,$(TOP_TESTS_$(build))))

# PREPARATION UNDER LOADS AND FULL CREDITS
# prep_loaded times every context against the limit while detection loads the other bank (about three minutes,
# on the full build only), and credits_full replays random_mixed_b with m_llr held until every credit sits in
# egress.
TB_LOAD_TESTS := prep_loaded credits_full
TB_CASE_OF_credits_full := random_mixed_b
TOP_TESTS_full += $(TB_LOAD_TESTS)

TB_MODEL_SOURCES := $(wildcard $(TB_MODEL_DIR)/tgl_model/*.py)
# $(call tb_case_out,BUILD)
tb_case_out = $(or $(BUILD_DIR),build)/tb/$(1)/cases

# $(call tb_model_flags,BUILD)
tb_model_flags = --lr $(call build_param,$(1),LR_EN) --iter $(call build_param,$(1),ITER_EN)

# Tests that replay another case under different testbench behaviour
TB_CASE_OF_soft_reset_hold := soft_reset
TB_CASE_OF_flush_restart := soft_reset
TB_CASE_OF_status_wait := single_layer_qpsk
tb_case_of = $(or $(TB_CASE_OF_$(1)),$(patsubst %_backpressure,%,$(1)))

# PLUSARGS PER TEST
# TB_PLUSARGS_NAME goes to test NAME on every build, in the soak and in the coverage runs. A final group that
# would take a word of R out of its range is not made, so its context ends with OVERFLOW and can break the size
# condition with no excuse. With +lll_word_limits the reduction checker and the monitor note and count such
# contexts instead of failing them, and unit_lll_strict keeps the failure visible. Every other test must meet
# both conditions or be excused by CAP or by a singular basis that ends with DEGENERATE or OVERFLOW. The model
# breaks a condition without an excuse on one test only:
# * lll_swap_saturates: a DFT channel of 4 layers on 16 ports at sigma^2 code 16, whose final group 2 would
#   take an entry of R past 20 bits, so the group is not made and the size condition stays broken.
TB_WORD_LIMIT_TESTS := lll_swap_saturates
$(foreach test,$(TB_WORD_LIMIT_TESTS),$(eval TB_PLUSARGS_$(test) += +lll_word_limits))

# $(call tb_run,RESULT,BUILD,TEST)
tb_run = $(call run_test,$(1),$(TOP_TB),$(SIM_SOURCES) -f $(TOP_TB_LIST) $(call sim_params,$(call build_params,$(2))) \
  $(call sim_random_init,$(SEED)) +case_dir=$(call tb_case_out,$(2)) +test=$(3) $(TB_PLUSARGS_$(3)))

# A model failure leaves no host.txt, so the test fails when it cannot open its case.
# $(call tb_build_rules,BUILD)
define tb_build_rules
run-top_$(1)_%:
	@$$(call tb_run,top_$(1)_$$*,$(1),$$*)

$(call tb_case_out,$(1))/%/host.txt: $(TB_CASE_DIR)/%.json $(TB_MODEL_SOURCES)
	@mkdir -p $(call tb_case_out,$(1))
	@rm -f $$@
	@cd $(TB_MODEL_DIR) && python3 -m tgl_model.top $(CURDIR)/$$< --out $(abspath $(call tb_case_out,$(1))) \
	  $$(call tb_model_flags,$(1)) > $(abspath $(call tb_case_out,$(1)))/$$*.log 2>&1 \
	  || { echo "model failed on case $$* for build $(1), see $(call tb_case_out,$(1))/$$*.log"; }
endef
$(foreach build,$(BUILD_NAMES),$(eval $(call tb_build_rules,$(build))))

# A test named without a build runs on the first build of BUILDS. The mutant runs use this form.
run-top_%:
	@$(call tb_run,top_$*,$(firstword $(BUILDS)),$*)

TB_CASE_TESTS := $(filter-out regs,$(TB_OWN_TESTS) $(TB_CASES)) $(TB_LR_CASES) $(TB_ITER_CASES) carrier_slots prep_paced \
  matrix_lead $(TB_READBACK_CASES) $(TB_LOAD_TESTS) $(TB_EVERY_BUILD_TESTS)
$(foreach test,$(TB_CASE_TESTS),\
  $(eval run-top_$(test): $(call tb_case_out,$(firstword $(BUILDS)))/$(call tb_case_of,$(test))/host.txt)\
  $(foreach build,$(BUILD_NAMES),\
    $(eval run-top_$(build)_$(test): $(call tb_case_out,$(build))/$(call tb_case_of,$(test))/host.txt)))

.PHONY: tb-cases tb-verilator throughput-carrier
tb-cases: $(foreach build,$(BUILDS),$(patsubst %,$(call tb_case_out,$(build))/%/host.txt,\
  $(filter $(TB_CASES) $(TB_LR_CASES) $(TB_ITER_CASES) $(TB_READBACK_CASES) $(TB_EVERY_BUILD_TESTS),$(TOP_TESTS_$(build)))))

# FULL CARRIER
# Two slots at 273 PRBs with a matrix every 336 cycles. The run is too long for CI.
throughput-carrier: TEST_TIMEOUT = 7200
throughput-carrier: $(BUILDS:%=run-top_%_carrier_slots)

# The testbench must keep building in Verilator, which later measures coverage.
tb-verilator:
	@mkdir -p $(or $(BUILD_DIR),build)/tb/verilator
	@$(call cov_build,tb_top,$(or $(BUILD_DIR),build)/tb/verilator/obj,$(SIM_SOURCES) -f $(TOP_TB_LIST)) \
	  > $(or $(BUILD_DIR),build)/tb/verilator/build.log 2>&1 \
	  || { tail -n 30 $(or $(BUILD_DIR),build)/tb/verilator/build.log; exit 1; }
	@echo "tb-verilator: built"

# SEED SOAK
# make soak runs every test of SOAK_TESTS (named BUILD_TEST, as in TOP_TESTS) once per seed of SOAK_SEEDS, with
# the seed driving both the start state and the testbench's draws (gaps, backpressure, host delays, decoder
# gaps). Each run leaves $(RESULTS_DIR)/soak_TEST_sSEED.pass or .fail and its log in
# $(BUILD_DIR)/tests/soak_TEST_sSEED, and the summary in $(RESULTS_DIR)/soak_summary.txt fails on any run that
# failed or left no result. The soak is not part of make test.
SOAK_SEEDS ?= 2 3 4 5 6 7 8 9
SOAK_TESTS ?= full_random_mixed_b full_random_k_sweep_backpressure full_layers_back_to_back_backpressure \
  full_bank_reuse_short_backpressure full_re_early_last_split_backpressure full_ch_early_last full_ch_late_last \
  full_re_late_last_wide full_soft_reset full_soft_reset_hold full_flush_restart full_hard_reset \
  full_hard_reset_short full_irq_errors full_iter_apr_early_last full_iter_apr_late_last full_iter_status_held \
  full_iter_window_wrap full_iter_soft_reset_store full_iter_hard_reset_store full_iter_push_on_pop \
  full_credits_full full_prep_loaded nolr_layers_back_to_back_backpressure nolr_soft_reset_hold nolr_iter_soft_reset \
  noiter_re_early_last_split noiter_soft_reset_hold noiter_credits_full noiter_lll_reset_prep
SOAK_RUNS := $(foreach test,$(SOAK_TESTS),$(foreach seed,$(SOAK_SEEDS),soak_$(test)_s$(seed)))

# $(call soak_build,TEST) and $(call soak_test,TEST) split BUILD_TEST
soak_build = $(firstword $(subst _, ,$(1)))
soak_test = $(patsubst $(call soak_build,$(1))_%,%,$(1))
# $(call soak_case,TEST): the model's case that the test replays, if any
soak_case = $(if $(filter $(call soak_test,$(1)),$(TB_CASE_TESTS)),$(call tb_case_out,$(call soak_build,$(1)))/$(call \
  tb_case_of,$(call soak_test,$(1)))/host.txt)

.PHONY: soak soak-start $(SOAK_RUNS:%=run-%)
soak: $(SOAK_RUNS:%=run-%)
	@[ -n "$(strip $(SOAK_RUNS))" ] || { echo "soak: SOAK_TESTS or SOAK_SEEDS is empty"; exit 1; }
	@summary=$(RESULTS_DIR)/soak_summary.txt; passed=0; failed=0; missing=0; \
	{ printf '%-48s %s\n' test "seeds: $(strip $(SOAK_SEEDS))"; \
	for test in $(SOAK_TESTS); do \
	  line=""; \
	  for seed in $(SOAK_SEEDS); do \
	    name=soak_$${test}_s$$seed; \
	    if [ -f $(RESULTS_DIR)/$$name.pass ]; then passed=$$((passed + 1)); line="$$line ."; \
	    elif [ -f $(RESULTS_DIR)/$$name.fail ]; then failed=$$((failed + 1)); line="$$line F$$seed"; \
	    else missing=$$((missing + 1)); line="$$line ?$$seed"; fi; \
	  done; \
	  printf '%-48s%s\n' $$test "$$line"; \
	done; \
	echo "soak: $$passed passed, $$failed failed, $$missing without a result"; } > $$summary; \
	grep -E ' [F?][0-9]' $$summary || true; tail -n 1 $$summary; \
	[ $$failed -eq 0 ] && [ $$missing -eq 0 ]

# $(call soak_known,TEST): TEST if its build lists it in TOP_TESTS_BUILD
soak_known = $(if $(filter $(call soak_test,$(1)),$(TOP_TESTS_$(call soak_build,$(1)))),$(1))
SOAK_UNKNOWN = $(strip $(foreach test,$(SOAK_TESTS),$(if $(call soak_known,$(test)),,$(test))))

# A name that its build does not list stops the soak before any run, because it would otherwise fail for a
# reason of its own or run a case that no build tests. Stale results of the listed runs go next, so that a
# run that never starts counts as missing.
soak-start:
	@[ -z "$(SOAK_UNKNOWN)" ] || { echo "soak: not in the TOP_TESTS list of their build: $(SOAK_UNKNOWN)"; exit 1; }
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(foreach run,$(SOAK_RUNS),$(RESULTS_DIR)/$(run).pass $(RESULTS_DIR)/$(run).fail) \
	  $(RESULTS_DIR)/soak_summary.txt

# The seed of a run is forced, because SEED given on the command line would otherwise run every seed of the
# soak under the one value while the results keep their names.
# $(call soak_rules,TEST,SEED)
define soak_rules
run-soak_$(1)_s$(2): override SEED = $(2)
run-soak_$(1)_s$(2): $(call soak_case,$(1)) | soak-start
	@$$(call tb_run,soak_$(1)_s$(2),$(call soak_build,$(1)),$(call soak_test,$(1)))
endef
$(foreach test,$(SOAK_TESTS),$(foreach seed,$(SOAK_SEEDS),$(eval $(call soak_rules,$(test),$(seed)))))
