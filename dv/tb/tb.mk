# TOP-LEVEL TESTS
# Include before the test list is built. A test named after a case runs the host script that the
# model writes for it. The others are written in the testbench and named in tb_tests.svh.
TB_CASES := random_mixed_a random_mixed_b random_k_sweep layers_back_to_back rank_deficient noise_zero \
  center_outside shared_bit single_layer_qpsk bank_reuse bank_reuse_short re_early_last re_early_last_split \
  re_late_last ch_early_last ch_late_last invalid_descriptor hard_reset soft_reset packing_gaps throughput \
  throughput_full latency_resident llr_bias
TB_OWN_TESTS := regs status_wait soft_reset_hold flush_restart random_k_sweep_backpressure layers_back_to_back_backpressure \
  bank_reuse_short_backpressure re_early_last_split_backpressure
TOP_TESTS ?= $(TB_OWN_TESTS) $(TB_CASES)

TB_MODEL_DIR := dv/model
TB_CASE_DIR := dv/tests/cases
TB_CASE_OUT := $(or $(BUILD_DIR),build)/tb/cases
TB_MODEL_SOURCES := $(wildcard $(TB_MODEL_DIR)/tgl_model/*.py)

# Tests that replay another case under different testbench behaviour
TB_CASE_OF_soft_reset_hold := soft_reset
TB_CASE_OF_flush_restart := soft_reset
TB_CASE_OF_status_wait := single_layer_qpsk
tb_case_of = $(or $(TB_CASE_OF_$(1)),$(patsubst %_backpressure,%,$(1)))

$(foreach test,$(filter-out regs,$(TOP_TESTS)),\
  $(eval run-top_$(test): $(TB_CASE_OUT)/$(call tb_case_of,$(test))/host.txt))

# A model failure leaves no host.txt, so the test fails when it cannot open its case.
$(TB_CASE_OUT)/%/host.txt: $(TB_CASE_DIR)/%.json $(TB_MODEL_SOURCES)
	@mkdir -p $(TB_CASE_OUT)
	@rm -f $@
	@cd $(TB_MODEL_DIR) && python3 -m tgl_model.top $(CURDIR)/$< --out $(CURDIR)/$(TB_CASE_OUT) \
	  > $(CURDIR)/$(TB_CASE_OUT)/$*.log 2>&1 || { echo "model failed on case $*, see $(TB_CASE_OUT)/$*.log"; }

.PHONY: tb-cases tb-verilator
tb-cases: $(TB_CASES:%=$(TB_CASE_OUT)/%/host.txt)

# The testbench must keep building in Verilator, which later measures coverage.
tb-verilator:
	@mkdir -p $(or $(BUILD_DIR),build)/tb/verilator
	@$(VERILATOR) $(VERILATOR_COV_FLAGS) --top-module tb_top --Mdir $(or $(BUILD_DIR),build)/tb/verilator/obj \
	  $(SIM_SOURCES) -f $(TOP_TB_LIST) > $(or $(BUILD_DIR),build)/tb/verilator/build.log 2>&1 \
	  || { tail -n 30 $(or $(BUILD_DIR),build)/tb/verilator/build.log; exit 1; }
	@echo "tb-verilator: built"
