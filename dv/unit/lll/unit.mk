UNIT_TESTS += lll
UNIT_VARIANTS += unit_lll_strict

LLL_DIR = $(BUILD_DIR)/tests/unit_lll
LLL_VECTOR_SEED ?= 1
LLL_VECTORS = $(LLL_DIR)/vectors_$(LLL_VECTOR_SEED)
LLL_ARGS = +vectors=$(LLL_VECTORS) +lll_word_limits

.PRECIOUS: $(LLL_DIR)/vectors_%/plan.hex

$(LLL_DIR)/vectors_%/plan.hex: dv/unit/lll/lll_vectors.py $(wildcard dv/model/tgl_model/*.py)
	@mkdir -p $(@D)
	PYTHONPATH=dv/model python3 dv/unit/lll/lll_vectors.py --seed $* --out $(@D)

run-unit_lll: $(LLL_VECTORS)/plan.hex
	@$(call run_test,unit_lll,tb_lll,$(SIM_SOURCES) -f dv/unit/lll/tb.f $(LLL_ARGS))

# The same run without +lll_word_limits, so the contexts that break a condition under OVERFLOW fail it.
run-unit_lll_strict: $(LLL_VECTORS)/plan.hex
	@$(call run_test,unit_lll_strict,tb_lll,$(SIM_SOURCES) -f dv/unit/lll/tb.f $(filter-out +lll_word_limits,$(LLL_ARGS)))

