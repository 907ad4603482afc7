QRD_DIR := dv/unit/qrd
QRD_BUILD := $(BUILD_DIR)/qrd
QRD_COUNT ?= 128
QRD_CORNER_COUNT ?= 24
QRD_MODEL_DIR := dv/model

# Until tgl_qrd is in the design lists, the unit test brings its own.
ifeq ($(shell grep -s -c -F 'rtl/tgl_qrd.sv' $(RTL_LIST)),1)
QRD_SOURCES ?= $(SIM_SOURCES) -f $(QRD_DIR)/tb.f
else
QRD_SOURCES ?= -f $(QRD_DIR)/rtl.f -f $(QRD_DIR)/check.f -f $(QRD_DIR)/tb.f
endif

# name, vector file, plusargs
QRD_RUNS := \
  random:random_a_$(SEED):+READY_PCT=100 \
  backpressure:random_b_$(SEED):+READY_PCT=60 \
  gaps:random_b_$(SEED):+READY_PCT=85+GAP_PCT=30 \
  corner:corner_$(SEED):+READY_PCT=100 \
  corner_backpressure:corner_$(SEED):+READY_PCT=40+GAP_PCT=10

# The vectors take the model's complex QR outputs into the real form of the context beats.
$(QRD_BUILD)/random_a_%.txt: $(QRD_DIR)/corner_vectors.py $(wildcard $(QRD_MODEL_DIR)/tgl_model/*.py)
	@mkdir -p $(QRD_BUILD)
	python3 $(QRD_DIR)/corner_vectors.py --style random --seed $* --count $(QRD_COUNT) --out $@

$(QRD_BUILD)/random_b_%.txt: $(QRD_DIR)/corner_vectors.py $(wildcard $(QRD_MODEL_DIR)/tgl_model/*.py)
	@mkdir -p $(QRD_BUILD)
	python3 $(QRD_DIR)/corner_vectors.py --style random --seed $$(( $* + 1000 )) --count $(QRD_COUNT) --out $@

$(QRD_BUILD)/corner_%.txt: $(QRD_DIR)/corner_vectors.py $(wildcard $(QRD_MODEL_DIR)/tgl_model/*.py)
	@mkdir -p $(QRD_BUILD)
	python3 $(QRD_DIR)/corner_vectors.py --seed $* --count $(QRD_CORNER_COUNT) --out $@

.PHONY: run-unit_qrd
run-unit_qrd: $(QRD_BUILD)/random_a_$(SEED).txt $(QRD_BUILD)/random_b_$(SEED).txt \
  $(QRD_BUILD)/corner_$(SEED).txt
	@mkdir -p $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/unit_qrd.pass $(RESULTS_DIR)/unit_qrd.fail
	@$(foreach run,$(QRD_RUNS),$(call qrd_run,$(word 1,$(subst :, ,$(run))),$(word 2,$(subst :, ,$(run))),$(subst +, +,$(word 3,$(subst :, ,$(run)))));)
	@failed=0; \
	for run in $(foreach run,$(QRD_RUNS),$(word 1,$(subst :, ,$(run)))); do \
	  [ -f $(RESULTS_DIR)/unit_qrd_$$run.pass ] || failed=1; \
	done; \
	if [ $$failed -eq 0 ]; then touch $(RESULTS_DIR)/unit_qrd.pass; echo "PASS unit_qrd"; \
	else touch $(RESULTS_DIR)/unit_qrd.fail; echo "FAIL unit_qrd"; fi

# $(call qrd_run,NAME,VECTORS,PLUSARGS)
qrd_run = count=$$(grep -c '^P 0 0 ' $(QRD_BUILD)/$(2).txt); \
  $(call run_test,unit_qrd_$(1),tb_qrd,$(QRD_SOURCES) +VECTORS=$(QRD_BUILD)/$(2).txt +COUNT=$$count $(3))
