# FORMAL
# Every proof NAME has formal/tgl_NAME.sby with a prove and a cover task, and runs in
# $(FORMAL_DIR)/NAME against a copy of the package with reduced sizes.
FORMAL_PROOFS ?= egress ingress_re ingress_order ctx_state job_table order
FORMAL_DIR := $(BUILD_DIR)/formal
FORMAL_JOBS ?= 8
FORMAL_TIMEOUT ?= 1800
FORMAL_RTL ?= rtl
FORMAL_TASKS ?= prove cover
SBY ?= sby

# Reduced sizes of each proof (RE_CREDITS, JOB_DEPTH, RUN_RES, LOAD_LEAD)
FORMAL_SIZE_egress := 4 4 12 48
FORMAL_SIZE_ingress_re := 4 4 4 4
FORMAL_SIZE_ingress_order := 4 4 4 4
FORMAL_SIZE_ctx_state := 4 4 12 48
FORMAL_SIZE_job_table := 4 4 12 48
FORMAL_SIZE_order := 4 4 4 2

formal_size = $(or $(FORMAL_SIZE_$(1)),$(error proof $(1) has no FORMAL_SIZE_$(1)))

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
	@mkdir -p $(RESULTS_DIR) $(FORMAL_DIR)/$*/pkg
	@rm -f $(RESULTS_DIR)/formal_$*.pass && touch $(RESULTS_DIR)/formal_$*.fail
	@set -- $(call formal_size,$*); \
	sed -E -e "s/(localparam int RE_CREDITS =) [0-9]+;/\1 $$1;/" \
	  -e "s/(localparam int JOB_DEPTH =) [0-9]+;/\1 $$2;/" \
	  -e "s/(localparam int RUN_RES =) [0-9]+;/\1 $$3;/" \
	  -e "s/(localparam int LOAD_LEAD =) RUN_CYCLES;/\1 $$4;/" $(FORMAL_RTL)/tgl_pkg.sv > $(FORMAL_DIR)/$*/pkg/tgl_pkg.sv; \
	for size in "RE_CREDITS = $$1;" "JOB_DEPTH = $$2;" "RUN_RES = $$3;" "LOAD_LEAD = $$4;|LOAD_LEAD = RUN_CYCLES;"; do \
	  grep -Eq "$$size" $(FORMAL_DIR)/$*/pkg/tgl_pkg.sv || { echo "formal $*: package size $$size not set"; exit 1; }; \
	done
	@ln -sfn $(abspath $(FORMAL_RTL)) $(FORMAL_DIR)/$*/rtl
	@ln -sfn $(abspath formal) $(FORMAL_DIR)/$*/formal
	@rm -rf $(FORMAL_DIR)/$*/run_prove $(FORMAL_DIR)/$*/run_cover
	@kind=$$(sed -n 's/^# proof: *//p' formal/tgl_$*.sby); \
	set -- $(call formal_size,$*); \
	echo "formal $*: $$kind, RE_CREDITS $$1, JOB_DEPTH $$2, RUN_RES $$3, LOAD_LEAD $$4"; \
	start=$$(date +%s); status=0; \
	( cd $(FORMAL_DIR)/$* && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) $(SBY) -f $(abspath formal/tgl_$*.sby) --prefix run $(FORMAL_TASKS) ) \
	  > $(FORMAL_DIR)/$*/sby.log 2>&1 || status=$$?; \
	elapsed=$$(( $$(date +%s) - start )); summary=""; \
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
