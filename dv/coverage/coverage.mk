# COVERAGE
# Include after the unit and top-level test lists. Line and branch points are counted on the design files
# only (coverage.vlt), while the cover properties of the checkers and the testbench covergroup count everywhere.
COV_DIR := $(BUILD_DIR)/coverage
COV_CONFIG := dv/coverage/coverage.vlt
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_KNOWN_MISSES := dv/coverage/known_misses.txt
COV_REPORT_SCRIPT := dv/coverage/cov_report.py
COV_LINE_MIN ?= 90
COV_BRANCH_MIN ?= 90
COV_COVER_FILES := rtl/*_check.sv dv/tb/*.sv
COV_BUILDS ?= $(BUILDS)
COV_UNITS ?= $(sort $(UNIT_TESTS))
COV_SOURCES := $(wildcard rtl/*.sv rtl/*.f rtl/macros/*.sv formal/*.sv dv/tb/*.sv dv/tb/*.svh dv/tb/*.f) $(COV_CONFIG) \
  tools/tools.mk

# TOP-LEVEL TESTS
# The full build runs framing errors on every input, both resets, the register map, heavy backpressure, every
# layer count, modulation and K, the flagged endings of the reduction, the window rules of the iterative pass,
# context preparation while the other bank is loaded, and every credit held in egress. The other two builds
# differ from it only where a unit is left out, so they run a smoke set and the tests of the unit they keep. The
# throughput runs are left out for their length. Every build reads whole contexts back, and the full build also
# reads them during detection, while BUSY and while a bank is refilled.
COV_TOP_COMMON := regs random_mixed_a re_early_last_split soft_reset_hold ctx_readback
COV_TOP_TESTS_full ?= $(COV_TOP_COMMON) random_mixed_b layers_modulations random_k_sweep_backpressure re_late_last_wide \
  ch_early_last ch_late_last invalid_descriptor hard_reset flush_restart status_wait packing_gaps \
  bank_reuse_short_backpressure lll_cap lll_corner iter_store_rescore iter_window_wrap iter_unwritten \
  iter_truncated_store iter_ch_error iter_apr_early_last iter_apr_late_last iter_soft_reset iter_status_wait \
  ctx_readback_loads ctx_readback_busy lll_cap_degenerate prep_loaded credits_full iter_push_on_pop \
  lll_d_saturated
COV_TOP_TESTS_nolr ?= $(COV_TOP_COMMON) iter_store_rescore iter_window_wrap
COV_TOP_TESTS_noiter ?= $(COV_TOP_COMMON) lll_cap lll_degenerate

# UNIT RUNS
# A run is UNIT or UNIT_NAME, and UNIT_NAME runs the model of UNIT with the arguments of that name.
COV_QRD_RUNS := $(foreach run,$(QRD_RUNS),qrd_$(word 1,$(subst :, ,$(run))))
COV_UNIT_RUNS := $(foreach unit,$(COV_UNITS),$(if $(filter qrd,$(unit)),$(COV_QRD_RUNS),$(unit)))
cov_unit_of = $(firstword $(subst _, ,$(1)))

COV_ROTLLR_VECTORS := $(COV_DIR)/vectors/rotllr
COV_DEPS_kbest = $(KBEST_RUNS)
COV_ARGS_kbest = $(KBEST_ARGS)
COV_DEPS_lll = $(LLL_VECTORS)/plan.hex
COV_ARGS_lll = $(LLL_ARGS)
COV_DEPS_rotllr = $(COV_ROTLLR_VECTORS)/count.hex
COV_ARGS_rotllr = +vectors=$(COV_ROTLLR_VECTORS)
COV_MODEL_DEPS_regs = build/header/tb_regs_header_pkg.sv
COV_SOURCES_qrd = $(QRD_SOURCES)

# $(call cov_qrd_field,RUN,FIELD): a field of the QRD_RUNS entry of RUN
cov_qrd_field = $(word $(2),$(subst :, ,$(filter $(patsubst qrd_%,%,$(1)):%,$(QRD_RUNS))))
$(foreach run,$(COV_QRD_RUNS),\
  $(eval COV_DEPS_$(run) = $(QRD_BUILD)/$(call cov_qrd_field,$(run),2).txt)\
  $(eval COV_ARGS_$(run) = +VECTORS=$(QRD_BUILD)/$(call cov_qrd_field,$(run),2).txt \
    +COUNT=$$$$(grep -c '^P 0 0 ' $(QRD_BUILD)/$(call cov_qrd_field,$(run),2).txt) \
    $(subst +, +,$(call cov_qrd_field,$(run),3))))

$(COV_ROTLLR_VECTORS)/count.hex: dv/unit/rotllr/rotllr_vectors.py $(wildcard dv/model/tgl_model/*.py)
	@mkdir -p $(@D)
	@PYTHONPATH=dv/model python3 dv/unit/rotllr/rotllr_vectors.py --seed $(SEED) --runs 48 --out $(@D) \
	  > $(@D)/vectors.log 2>&1 || { cat $(@D)/vectors.log; exit 1; }

# MODELS
# $(call cov_model,OBJ_DIR,TB_TOP,SOURCES)
define cov_model
mkdir -p $(1); \
if ! $(call cov_build,$(2),$(1),$(COV_CONFIG) $(3)) > $(1)/../build.log 2>&1; then \
  tail -n 30 $(1)/../build.log; echo "coverage: $(2) did not build, see $(1)/../build.log"; exit 1; \
fi
endef

$(COV_DIR)/top_%/obj/Vtb_top: $(COV_SOURCES)
	@echo "coverage: building $(TOP_TB) for build $*"
	@$(call cov_model,$(@D),$(TOP_TB),$(SIM_SOURCES) -f $(TOP_TB_LIST) $(addprefix -G,$(call build_params,$*)))

# $(call cov_unit_model_rule,UNIT)
define cov_unit_model_rule
$(COV_DIR)/unit_$(1)/obj/Vtb_$(1): $(COV_SOURCES) $(wildcard dv/unit/$(1)/*.sv dv/unit/$(1)/*.f) $(COV_MODEL_DEPS_$(1))
	@echo "coverage: building tb_$(1)"
	@$$(call cov_model,$$(@D),tb_$(1),$(or $(COV_SOURCES_$(1)),$(SIM_SOURCES) -f dv/unit/$(1)/tb.f))
endef
$(foreach unit,$(COV_UNITS),$(eval $(call cov_unit_model_rule,$(unit))))

# RUNS
# A run leaves NAME.dat and NAME.result, which holds PASS or the reason it failed. A failed run does not
# stop the others, and the report step fails on it.
# $(call cov_execute,NAME,BINARY,ARGS)
define cov_execute
mkdir -p $(COV_DIR)/runs; \
rm -f $(COV_DIR)/runs/$(1).dat $(COV_DIR)/runs/$(1).result; \
log=$(COV_DIR)/runs/$(1).log; \
status=0; \
timeout $(TEST_TIMEOUT) $(call cov_run,$(dir $(2)),$(patsubst V%,%,$(notdir $(2))),$(SEED),$(COV_DIR)/runs/$(1).dat) \
  $(3) > $$log 2>&1 || status=$$?; \
if [ $$status -ne 0 ]; then result="FAIL exit status $$status"; \
elif ! grep -q '^TEST PASSED' $$log; then result="FAIL no TEST PASSED line"; \
elif grep -Eq '$(SIM_FAIL_PATTERN)' $$log; then result="FAIL error in the log"; \
elif [ ! -s $(COV_DIR)/runs/$(1).dat ]; then result="FAIL no coverage data"; \
else result=PASS; fi; \
echo "$$result" > $(COV_DIR)/runs/$(1).result; \
if [ "$$result" = PASS ]; then echo "coverage: PASS $(1)"; \
else echo "coverage: $$result $(1), see $$log"; tail -n 10 $$log; fi
endef

# $(call cov_top_rules,BUILD)
define cov_top_rules
$(COV_DIR)/runs/top_$(1)_%.result: $(COV_DIR)/top_$(1)/obj/Vtb_top
	@$$(call cov_execute,top_$(1)_$$*,$$<,+case_dir=$(call tb_case_out,$(1)) +test=$$* $$(TB_PLUSARGS_$$*))
endef
$(foreach build,$(COV_BUILDS),$(eval $(call cov_top_rules,$(build))))

$(foreach build,$(COV_BUILDS),$(foreach test,$(filter $(TB_CASE_TESTS),$(COV_TOP_TESTS_$(build))),\
  $(eval $(COV_DIR)/runs/top_$(build)_$(test).result: $(call tb_case_out,$(build))/$(call tb_case_of,$(test))/host.txt)))

$(foreach run,$(COV_UNIT_RUNS),$(eval $(COV_DIR)/runs/unit_$(run).result: \
  $(COV_DIR)/unit_$(call cov_unit_of,$(run))/obj/Vtb_$(call cov_unit_of,$(run)) $(COV_DEPS_$(run))))
$(COV_DIR)/runs/unit_%.result:
	@$(call cov_execute,unit_$*,$(COV_DIR)/unit_$(call cov_unit_of,$*)/obj/Vtb_$(call cov_unit_of,$*),$(COV_ARGS_$*))

# MERGE AND REPORT
# A partial report (one unit alone) goes to its own folder and is printed without the targets.
COV_REPORT_DIR ?= $(COV_DIR)/all
COV_PARTIAL ?= 0
COV_GROUPS := $(COV_BUILDS) unit
COV_RUNS_unit := $(COV_UNIT_RUNS:%=unit_%)
$(foreach build,$(COV_BUILDS),$(eval COV_RUNS_$(build) := $(addprefix top_$(build)_,$(COV_TOP_TESTS_$(build)))))
COV_RUNS := $(foreach group,$(COV_GROUPS),$(COV_RUNS_$(group)))

# A failed run is left out of the merge and fails the report once the tables are written.
# $(call cov_merge,GROUP)
define cov_merge
data=""; \
for run in $(COV_RUNS_$(1)); do \
  if [ "$$(cat $(COV_DIR)/runs/$$run.result 2>/dev/null)" = PASS ]; then data="$$data $(COV_DIR)/runs/$$run.dat"; fi; \
done; \
[ -n "$$data" ] || { echo "coverage: group $(1) has no passed run"; exit 1; }; \
$(VERILATOR_COV_REPORT) --write $(COV_REPORT_DIR)/$(1).dat $$data > $(COV_REPORT_DIR)/merge_$(1).log 2>&1 \
  || { echo "coverage: group $(1) not merged"; cat $(COV_REPORT_DIR)/merge_$(1).log; exit 1; }
endef

.PHONY: coverage-report
coverage-report: $(COV_RUNS:%=$(COV_DIR)/runs/%.result)
	@rm -rf $(COV_REPORT_DIR) && mkdir -p $(COV_REPORT_DIR)
	@for run in $(COV_RUNS); do \
	  result=$$(cat $(COV_DIR)/runs/$$run.result 2>/dev/null || echo "FAIL no result"); \
	  [ "$$result" = PASS ] || echo "$$run: $$result" >> $(COV_REPORT_DIR)/failed_runs.txt; \
	done
	@$(foreach group,$(COV_GROUPS),$(call cov_merge,$(group));)
	@$(VERILATOR_COV_REPORT) --write $(COV_REPORT_DIR)/total.dat $(COV_GROUPS:%=$(COV_REPORT_DIR)/%.dat) \
	  > $(COV_REPORT_DIR)/merge_total.log 2>&1 || { cat $(COV_REPORT_DIR)/merge_total.log; exit 1; }
	@$(call cov_report,$(COV_REPORT_DIR)/total.dat,$(COV_REPORT_DIR)/annotated) > $(COV_REPORT_DIR)/annotate.log 2>&1 \
	  || { cat $(COV_REPORT_DIR)/annotate.log; exit 1; }
	@status=0; \
	python3 $(COV_REPORT_SCRIPT) $(foreach group,$(COV_GROUPS),--group $(group)=$(COV_REPORT_DIR)/$(group).dat) \
	  --design $(RTL_LIST) --cover-files "$(COV_COVER_FILES)" --exclusions $(COV_EXCLUSIONS) --known-misses $(COV_KNOWN_MISSES) \
	  --line-min $(COV_LINE_MIN) --branch-min $(COV_BRANCH_MIN) $(if $(filter 1,$(COV_PARTIAL)),--partial) \
	  --out $(COV_REPORT_DIR)/report.txt --holes $(COV_REPORT_DIR)/holes.txt || status=1; \
	if [ -s $(COV_REPORT_DIR)/failed_runs.txt ]; then \
	  sed 's/^/coverage: FAIL run /' $(COV_REPORT_DIR)/failed_runs.txt; status=1; \
	fi; \
	exit $$status
