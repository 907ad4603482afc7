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

