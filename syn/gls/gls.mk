# GATE-LEVEL SIMULATION
# Include after dv/tb/tb.mk. The netlist of a build's synthesis runs from unknown values, first through
# reset with idle inputs and then through one top-level test whose LLR beats are compared with the model.

# Keep the goal of a plain make call, whichever file is included first.
gls_default_goal := $(.DEFAULT_GOAL)

# SETTINGS
GLS_DIR = $(BUILD_DIR)/gls
GLS_BUILD ?= $(firstword $(BUILDS))
GLS_TEST ?= single_layer_qpsk
GLS_TIMEOUT ?= 2400
GLS_NETLIST_TOP := tgl_top_gates
GLS_SHELL := syn/gls/tgl_top.sv
GLS_PACKAGES := rtl/tgl_pkg.sv
# $(call gls_netlist,BUILD)
gls_netlist = $(BUILD_DIR)/synth/$(1)/$(TOP).v
# The cell models set their own time unit, which would carry over into the testbench, so they are read
# after it.
GLS_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
GLS_MEASURE := /usr/bin/time

# Control outputs, which the interface holds low in every cycle in which rst_n is low
GLS_LOW_OUTPUTS := s_axil_awready s_axil_wready s_axil_arready s_axil_bvalid s_axil_rvalid s_ch_tready \
  s_re_tready s_apr_tready m_llr_tvalid irq
# Outputs that must be known whenever their valid is high
GLS_QUALIFIED_OUTPUTS := m_llr_tvalid=m_llr_tlast,m_llr_tkeep,m_llr_tuser s_axil_bvalid=s_axil_bresp \
  s_axil_rvalid=s_axil_rresp
# The interface's minimum, the hardest case for a netlist that starts unknown
GLS_RESET_CYCLES := 2
GLS_IDLE_CYCLES := 64

.PHONY: gls
gls: gls-$(GLS_BUILD)

# ONE BUILD
# The build passes only if both runs end with TEST PASSED, no error and exit 0. A missing netlist, model
# case or tool fails the run, and the summary shows a dash for every figure not reached.
gls-%:
	@[ -n "$(filter $*,$(BUILD_NAMES))" ] || { echo "gls $*: no such build"; exit 1; }
	@rm -rf $(GLS_DIR)/$* && mkdir -p $(GLS_DIR)/$*/reset $(GLS_DIR)/$*/test $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/gls_$*.pass && touch $(RESULTS_DIR)/gls_$*.fail
	@[ -z "$(filter $(GLS_TEST),$(TB_CASE_TESTS))" ] || $(MAKE) -s --no-print-directory -f $(firstword $(MAKEFILE_LIST)) \
	  BUILD_DIR=$(BUILD_DIR) $(call tb_case_out,$*)/$(call tb_case_of,$(GLS_TEST))/host.txt
	@dir=$(GLS_DIR)/$*; netlist=$(call gls_netlist,$*); \
	reset=-; reset_s=-; reset_mb=-; test=-; test_s=-; test_mb=-; beats=-; \
	failures=(); \
	fail() { failures+=("$$1"); echo "gls $*: $$1"; }; \
	finish() { \
	  printf '%-8s %-7s %7s %7s %-24s %5s %7s %7s %s\n' build reset wall_s rss_mb test beats wall_s rss_mb result \
	    > $$dir/summary.txt; \
	  printf '%-8s %-7s %7s %7s %-24s %5s %7s %7s %s\n' $* $$reset $$reset_s $$reset_mb "$(GLS_TEST):$$test" $$beats \
	    $$test_s $$test_mb $$([ $${#failures[@]} -eq 0 ] && echo pass || echo fail) >> $$dir/summary.txt; \
	  printf '%s\n' "$${failures[@]}" > $$dir/failures.txt; \
	  cat $$dir/summary.txt; \
	  [ $${#failures[@]} -eq 0 ] || exit 1; \
	  mv $(RESULTS_DIR)/gls_$*.fail $(RESULTS_DIR)/gls_$*.pass; \
	}; \
	measured() { sed -n 's/^measured wall_s \([0-9.]*\) rss_kb \([0-9]*\)$$/\1 \2/p' $$1 | tail -n 1; }; \
	passed() { grep -q '^TEST PASSED' $$1 && ! grep -Eq '$(SIM_FAIL_PATTERN)' $$1; }; \
	echo "gls $*: $$netlist"; \
	command -v $(GLS_MEASURE) > /dev/null || { fail "no $(GLS_MEASURE) to measure the runs"; finish; }; \
	test -s $$netlist || { fail "no netlist $$netlist, run make synth-$* first"; finish; }; \
	\
	python3 syn/pnr/reset_bench.py --netlist $$netlist --top $(TOP) --reset-cycles $(GLS_RESET_CYCLES) \
	  --idle-cycles $(GLS_IDLE_CYCLES) --low "$(GLS_LOW_OUTPUTS)" $(addprefix --when ,$(GLS_QUALIFIED_OUTPUTS)) \
	  --out $$dir/reset/tb_reset.sv > $$dir/reset/sim.log 2>&1 \
	  || { fail "no reset bench, see $$dir/reset/sim.log"; finish; }; \
	code=0; \
	$(GLS_MEASURE) -f 'measured wall_s %e rss_kb %M' -a -o $$dir/reset/sim.log timeout $(GLS_TIMEOUT) \
	  $(call sim_netlist_run,tb_reset,$(SEED),$$dir/reset/tb_reset.sv $(GLS_CELL_MODELS) -f $(MACRO_LIST) \
	    $$netlist) >> $$dir/reset/sim.log 2>&1 || code=$$?; \
	read -r reset_s reset_mb < <(measured $$dir/reset/sim.log) || true; \
	[ -n "$$reset_mb" ] && reset_mb=$$(( reset_mb / 1024 )) || { reset_s=-; reset_mb=-; }; \
	if [ $$code -eq 0 ] && passed $$dir/reset/sim.log; then reset=known; \
	else reset=unknown; fail "reset run failed with exit code $$code, see $$dir/reset/sim.log"; fi; \
	grep -h '^reset bench:' $$dir/reset/sim.log | sed 's/^/gls $*: /' || true; \
	\
	sed 's/^module $(TOP)(/module $(GLS_NETLIST_TOP)(/' $$netlist > $$dir/test/$(GLS_NETLIST_TOP).v; \
	[ "$$(grep -c '^module $(GLS_NETLIST_TOP)(' $$dir/test/$(GLS_NETLIST_TOP).v)" = 1 ] \
	  || { fail "module $(TOP) of $$netlist was not renamed"; finish; }; \
	grep -v '/tb_top\.sv$$' $(TOP_TB_LIST) > $$dir/test/tb.f; \
	[ $$(( $$(wc -l < $(TOP_TB_LIST)) - $$(wc -l < $$dir/test/tb.f) )) -eq 1 ] \
	  || { fail "$(TOP_TB_LIST) does not list tb_top.sv once"; finish; }; \
	python3 syn/gls/netlist_tb.py --testbench dv/tb/tb_top.sv --out $$dir/test/tb_top.sv > $$dir/test/sim.log 2>&1 \
	  || { fail "no netlist testbench, see $$dir/test/sim.log"; finish; }; \
	code=0; \
	$(GLS_MEASURE) -f 'measured wall_s %e rss_kb %M' -a -o $$dir/test/sim.log timeout $(GLS_TIMEOUT) \
	  $(call sim_netlist_run,$(TOP_TB),$(SEED),$(GLS_PACKAGES) $(GLS_SHELL) -f $$dir/test/tb.f $$dir/test/tb_top.sv \
	    $(GLS_CELL_MODELS) -f $(MACRO_LIST) $$dir/test/$(GLS_NETLIST_TOP).v \
	    $(call sim_params,$(call build_params,$*)) +case_dir=$(call tb_case_out,$*) +test=$(GLS_TEST)) \
	  >> $$dir/test/sim.log 2>&1 || code=$$?; \
	read -r test_s test_mb < <(measured $$dir/test/sim.log) || true; \
	[ -n "$$test_mb" ] && test_mb=$$(( test_mb / 1024 )) || { test_s=-; test_mb=-; }; \
	beats=$$(sed -n 's/.*scoreboard: \([0-9]*\) beats.*/\1/p' $$dir/test/sim.log | tail -n 1); \
	[ -n "$$beats" ] || beats=-; \
	if [ $$code -eq 124 ]; then test=timeout; fail "test stopped after $(GLS_TIMEOUT) s, see $$dir/test/sim.log"; \
	elif [ $$code -eq 0 ] && passed $$dir/test/sim.log; then test=pass; \
	else test=fail; fail "test failed with exit code $$code, see $$dir/test/sim.log"; fi; \
	grep -h 'scoreboard:' $$dir/test/sim.log | sed 's/^/gls $*: /' || true; \
	rm -f $$dir/test/$(GLS_NETLIST_TOP).v; \
	finish

.DEFAULT_GOAL := $(gls_default_goal)
