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

