# FORMAL
# Every proof NAME has formal/tgl_NAME.sby with a prove and a cover task, and runs in
# $(FORMAL_DIR)/NAME. The harness instantiates the product's own units with reduced size parameters.
FORMAL_PROOFS ?= order egress ingress_iter ingress_order ingress_order_iter job_table ingress_re ingress_re_iter \
  ctx_state
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS ?= 4
FORMAL_TIMEOUT ?= 1800
FORMAL_RTL ?= rtl
FORMAL_TASKS ?= prove cover
SBY ?= sby

.PHONY: formal formal-proofs formal-mutants
formal:
	@[ -n "$(strip $(FORMAL_PROOFS))" ] || { echo "formal: FORMAL_PROOFS is empty"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(FORMAL_JOBS) formal-proofs || true
	@passed=0; failed=0; \
	for name in $(FORMAL_PROOFS); do \
	  if [ -f $(RESULTS_DIR)/formal_$$name.pass ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "formal: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

formal-proofs: $(FORMAL_PROOFS:%=formal-%)

# Every proof must fail on a copy of the RTL with a planted fault.
formal-mutants:
	@MAKE="$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST))" formal/mutants.sh $(BUILD_DIR)

# The prove task must end in PASS and the cover task must reach every cover statement. A proof
# that fails, times out or ends undecided leaves formal_NAME.fail.
formal-%:
	@[ -f formal/tgl_$*.sby ] || { echo "formal $*: no formal/tgl_$*.sby"; exit 1; }
	@mkdir -p $(RESULTS_DIR) $(FORMAL_DIR)/$*
	@rm -f $(RESULTS_DIR)/formal_$*.pass && touch $(RESULTS_DIR)/formal_$*.fail
	@ln -sfn $(abspath $(FORMAL_RTL)) $(FORMAL_DIR)/$*/rtl
	@ln -sfn $(abspath formal) $(FORMAL_DIR)/$*/formal
	@rm -rf $(FORMAL_DIR)/$*/run_prove $(FORMAL_DIR)/$*/run_cover
	@kind=$$(sed -n 's/^# proof: *//p' formal/tgl_$*.sby); \
	echo "formal $*: $${kind:-kind not stated}"; \
	start=$$(date +%s); status=0; \
	( cd $(FORMAL_DIR)/$* && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f $(abspath formal/tgl_$*.sby) --prefix run $(FORMAL_TASKS) ) \
	  > $(FORMAL_DIR)/$*/sby.log 2>&1 || status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); summary=""; \
	[ -n "$$kind" ] || status=1; \
	for task in $(FORMAL_TASKS); do \
	  result=$$(cat $(FORMAL_DIR)/$*/run_$$task/status 2>/dev/null || true); result=$${result%% *}; \
	  summary="$$summary$$task $${result:-NONE}, "; \
	  [ "$$result" = PASS ] || status=1; \
	done; \
	echo "formal $*: $${summary}$${elapsed} s"; \
	mkdir -p $(RESULTS_DIR); \
	if [ $$status -eq 0 ]; then \
	  rm -f $(RESULTS_DIR)/formal_$*.fail && touch $(RESULTS_DIR)/formal_$*.pass; \
	else \
	  touch $(RESULTS_DIR)/formal_$*.fail; \
	  grep -E "summary|DONE" $(FORMAL_DIR)/$*/sby.log | tail -n 20; \
	  echo "FAIL formal $*, see $(FORMAL_DIR)/$*/sby.log"; \
	fi
