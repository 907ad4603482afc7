UNIT_TESTS += lll

LLL_DIR = $(BUILD_DIR)/tests/unit_lll
LLL_VECTOR_SEED ?= 1
LLL_VECTORS = $(LLL_DIR)/vectors_$(LLL_VECTOR_SEED)
LLL_ARGS = +vectors=$(LLL_VECTORS)

.PRECIOUS: $(LLL_DIR)/vectors_%/plan.hex

$(LLL_DIR)/vectors_%/plan.hex: dv/unit/lll/lll_vectors.py $(wildcard dv/model/tgl_model/*.py)
	@mkdir -p $(@D)
	PYTHONPATH=dv/model python3 dv/unit/lll/lll_vectors.py --seed $* --out $(@D)

run-unit_lll: $(LLL_VECTORS)/plan.hex
	@$(call run_test,unit_lll,tb_lll,$(SIM_SOURCES) -f dv/unit/lll/tb.f $(LLL_ARGS))

cov-unit_lll: $(LLL_VECTORS)/plan.hex
	@mkdir -p $(BUILD_DIR)/coverage/unit_lll
	@$(call cov_build,tb_lll,$(BUILD_DIR)/coverage/unit_lll/obj,$(SIM_SOURCES) -f dv/unit/lll/tb.f) \
	  > $(BUILD_DIR)/coverage/unit_lll/build.log 2>&1 || { cat $(BUILD_DIR)/coverage/unit_lll/build.log; exit 1; }
	@timeout $(TEST_TIMEOUT) $(call cov_run,$(BUILD_DIR)/coverage/unit_lll/obj,tb_lll,$(SEED),$(BUILD_DIR)/coverage/unit_lll/coverage.dat) \
	  $(LLL_ARGS) > $(BUILD_DIR)/coverage/unit_lll/sim.log 2>&1 || { tail -n 20 $(BUILD_DIR)/coverage/unit_lll/sim.log; exit 1; }
	@grep -q '^TEST PASSED' $(BUILD_DIR)/coverage/unit_lll/sim.log || { tail -n 20 $(BUILD_DIR)/coverage/unit_lll/sim.log; exit 1; }
	@$(call cov_report,$(BUILD_DIR)/coverage/unit_lll/coverage.dat,$(BUILD_DIR)/coverage/unit_lll/annotated) \
	  > $(BUILD_DIR)/coverage/unit_lll/report.log 2>&1 || { cat $(BUILD_DIR)/coverage/unit_lll/report.log; exit 1; }
	@grep -E '$(COV_TOTAL_PATTERN)' $(BUILD_DIR)/coverage/unit_lll/report.log | sed 's/^/coverage unit_lll: /'
