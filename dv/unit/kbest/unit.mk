UNIT_TESTS += kbest

KBEST_DIR = $(BUILD_DIR)/tests/unit_kbest
KBEST_DUMP = $(KBEST_DIR)/dump_$(SEED).txt
KBEST_RUNS = $(KBEST_DIR)/runs_$(SEED).txt
KBEST_DUMP_RES ?= 192
KBEST_RUN_COUNT ?= 128
KBEST_ARGS = +DUMP=$(KBEST_DUMP) +RUNS=$(KBEST_RUNS)

.PRECIOUS: $(KBEST_DIR)/dump_%.txt $(KBEST_DIR)/runs_%.txt

$(KBEST_DIR)/dump_%.txt:
	@mkdir -p $(@D)
	cd dv/model && python3 -m tgl_model.vectors kbest --seed $* --count $(KBEST_DUMP_RES) --out $(abspath $@)

$(KBEST_DIR)/runs_%.txt: $(KBEST_DIR)/dump_%.txt dv/unit/kbest/kbest_runs.py
	PYTHONPATH=dv/model python3 dv/unit/kbest/kbest_runs.py --dump $< --runs $(KBEST_RUN_COUNT) --out $@

run-unit_kbest: $(KBEST_RUNS)
	@$(call run_test,unit_kbest,tb_kbest,$(SIM_SOURCES) -f dv/unit/kbest/tb.f $(KBEST_ARGS))

cov-unit_kbest: $(KBEST_RUNS)
	@mkdir -p $(BUILD_DIR)/coverage/unit_kbest
	@$(call cov_build,tb_kbest,$(BUILD_DIR)/coverage/unit_kbest/obj,$(SIM_SOURCES) -f dv/unit/kbest/tb.f) \
	  > $(BUILD_DIR)/coverage/unit_kbest/build.log 2>&1 || { cat $(BUILD_DIR)/coverage/unit_kbest/build.log; exit 1; }
	@timeout $(TEST_TIMEOUT) $(call cov_run,$(BUILD_DIR)/coverage/unit_kbest/obj,tb_kbest,$(SEED),$(BUILD_DIR)/coverage/unit_kbest/coverage.dat) \
	  $(KBEST_ARGS) > $(BUILD_DIR)/coverage/unit_kbest/sim.log 2>&1 || { tail -n 20 $(BUILD_DIR)/coverage/unit_kbest/sim.log; exit 1; }
	@grep -q '^TEST PASSED' $(BUILD_DIR)/coverage/unit_kbest/sim.log || { tail -n 20 $(BUILD_DIR)/coverage/unit_kbest/sim.log; exit 1; }
	@$(call cov_report,$(BUILD_DIR)/coverage/unit_kbest/coverage.dat,$(BUILD_DIR)/coverage/unit_kbest/annotated) \
	  > $(BUILD_DIR)/coverage/unit_kbest/report.log 2>&1 || { cat $(BUILD_DIR)/coverage/unit_kbest/report.log; exit 1; }
	@grep -E '$(COV_TOTAL_PATTERN)' $(BUILD_DIR)/coverage/unit_kbest/report.log | sed 's/^/coverage unit_kbest: /'
