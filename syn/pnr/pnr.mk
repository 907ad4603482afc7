include syn/pnr/units.mk

# Keep the goal of a plain make call, whichever file is included first.
pnr_default_goal := $(.DEFAULT_GOAL)

# SETTINGS
PNR_DIR := $(BUILD_DIR)/pnr
PNR_JOBS ?= 2
PNR_CONFIG := syn/config.mk
PNR_CHECK_SCRIPT := syn/pnr/check.tcl
# Port delays measured from the unit's own registers at each corner (PNR_CORNER_PORTS_unit)
PNR_CORNER_PORTS_SCRIPT := syn/pnr/corner_ports.tcl
PNR_CLOCK := clk
PNR_CORNERS := WC BC
# $(call pnr_flow_dir,UNIT,KIND): results, reports or logs of the flow
pnr_flow_dir = $(PNR_DIR)/$(1)/flow/$(2)/asap7/$(1)/base
pnr_macro_libs = $(foreach macro,$(PNR_MACROS_$(1)),$(LIB_DIR)/$(macro).lib)
# Functional models of the cells, for the reset check of the synthesized netlist
PNR_CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v
# Reset check: the outputs are checked in the last cycle of the reset and in every idle cycle after it
PNR_RESET_CYCLES := 16
PNR_IDLE_CYCLES := 32
# Resets that the bench asserts, each NAME=LEVEL, where a row sets none
PNR_RESET_PORTS := rst_n=0
PNR_RESET_DIR := $(BUILD_DIR)/pnr_reset
# $(call pnr_synth,UNIT,DIR): the unit alone, into DIR/synth
pnr_synth = $(call synth_run,$(2)/synth/record.json,$(PNR_TOP_$(1)),$(PNR_PARAMS_$(1)),$(RTL_LIST),$(SDC),$(SLOW_LIBS) \
  $(call pnr_macro_libs,$(1)) $(call pnr_box_libs,$(1)),$(DONT_USE_CELLS),$(2)/synth,$(SYNTH_MARGIN),$(call pnr_block_modules,$(1)),$(call \
  pnr_box_names,$(1))) \
  > $(2)/synth/synth.log 2>&1 || true; \
  grep -Eq '$(SYNTH_PASS)' $(2)/synth/record.json 2>/dev/null && test -s $(2)/synth/$(PNR_TOP_$(1)).v
# $(call pnr_reset,UNIT,DIR): the reset bench on the netlist in DIR/synth, logged to DIR/reset/sim.log
pnr_reset = mkdir -p $(2)/reset && python3 syn/pnr/reset_bench.py --netlist $(2)/synth/$(PNR_TOP_$(1)).v \
  --top $(PNR_TOP_$(1)) --clock $(PNR_CLOCK) $(addprefix --reset ,$(or $(PNR_RESET_PORTS_$(1)),$(PNR_RESET_PORTS))) \
  --reset-cycles $(PNR_RESET_CYCLES) --reset-checks 1 --idle-cycles $(PNR_IDLE_CYCLES) \
  --known "$(PNR_RESET_OUTPUTS_$(1))" $(addprefix --when ,$(PNR_RESET_WHEN_$(1))) \
  --out $(2)/reset/tb_reset.sv > $(2)/reset/sim.log 2>&1 \
  && timeout $(TEST_TIMEOUT) $(call sim_run,tb_reset,$(SEED),$(SIM_NETLIST_FLAGS) $(PNR_CELL_MODELS) \
    -f $(MACRO_LIST) $(2)/synth/$(PNR_TOP_$(1)).v $(2)/reset/tb_reset.sv) >> $(2)/reset/sim.log 2>&1 \
  && grep -q '^TEST PASSED' $(2)/reset/sim.log && ! grep -Eq '$(SIM_FAIL_PATTERN)' $(2)/reset/sim.log

# BLOCKS
# A row may hold other rows as blocks (PNR_BLOCKS_unit). A unit that some row holds leaves its abstract in
# PNR_DIR/unit/abstract once its flow has run, whether or not it passes, and the flow of the parent reads
# it from PNR_ABSTRACT_DIR.
export PNR_ABSTRACT_DIR = $(abspath $(PNR_DIR))
pnr_holders = $(strip $(foreach unit,$(PNR_UNITS),$(if $(filter $(1),$(PNR_BLOCKS_$(unit))),$(unit))))
pnr_abstract_dir = $(PNR_DIR)/$(1)/abstract
pnr_block_tops = $(foreach block,$(PNR_BLOCKS_$(1)),$(PNR_TOP_$(block)))
pnr_block_libs = $(foreach block,$(PNR_BLOCKS_$(1)),$(abspath $(call pnr_abstract_dir,$(block)))/$(PNR_TOP_$(block))_WC.lib)
pnr_unique = $(if $(1),$(firstword $(1)) $(call pnr_unique,$(filter-out $(firstword $(1)),$(1))))
pnr_block_modules = $(strip $(call pnr_unique,$(call pnr_block_tops,$(1))))
# Several rows may lay out one module with other parameters. Synthesis and the equivalence reference of the
# parent name each box that is given parameters by its set of values (module__hash), and a box without
# parameters keeps the module's name. Each box must match exactly one block row of the same module and
# parameters, whose abstract is copied to PNR_DIR/unit/blocks under the box name for the parent's flow.
# Synthesis refuses a timing model under a name that it gives a box by parameters, so only the boxes
# that keep their module's name are timed by their models there, and the others by its default guess at
# the pins. The routed parent is timed with every model. The names are known only once the reference is
# written, so pnr_box_libs reads them from map.txt (box, row, module, parameters) as the recipe runs.
pnr_box_dir = $(PNR_DIR)/$(1)/blocks
pnr_box_names = $(if $(PNR_BLOCKS_$(1)),parameters)
pnr_box_libs = $(if $(PNR_BLOCKS_$(1)),$$(awk '$$1 == $$3 { print "$(abspath $(call pnr_box_dir,$(1)))/" $$1 "_WC.lib" }' \
  $(call pnr_box_dir,$(1))/map.txt))
# $(call pnr_box_count,UNIT,NETLIST,WHAT): in the layout recipe, each box must be instantiated as often in
# NETLIST as in the reference
pnr_box_count = [ -s $(call pnr_box_dir,$(1))/boxes.txt ] || fail "no box names in $(call pnr_box_dir,$(1))"; \
  for box in $$(cat $(call pnr_box_dir,$(1))/boxes.txt 2>/dev/null); do \
    in_ref=$$(grep -Ec "^ *$$box [^ ]+ +\(" $$dir/eq/ref/ref.v || true); \
    in_net=$$(grep -Ec "^ *$$box [^ ]+ +\(" $(2) || true); \
    [ "$$in_ref" -gt 0 ] && [ "$$in_ref" = "$$in_net" ] \
      || fail "$$box is instantiated $$in_ref times in the reference and $$in_net times in $(3)"; \
  done
# A block is laid out before its parent when this call lays it out anyway or when it has no layout yet.
pnr_block_layouts = $(foreach block,$(PNR_BLOCKS_$(1)),$(if \
  $(filter pnr-units pnr-$(block) pnr-layout-$(block),$(MAKECMDGOALS))$(if $(wildcard $(PNR_DIR)/$(block)/summary.txt),,missing),\
  pnr-layout-$(block)))
$(foreach unit,$(PNR_UNITS),$(if $(PNR_BLOCKS_$(unit)),$(eval pnr-layout-$(unit): $(call pnr_block_layouts,$(unit)))))

# ALL UNITS
.PHONY: pnr pnr-units
pnr:
	@[ -n "$(strip $(PNR_UNITS))" ] || { echo "pnr: PNR_UNITS is empty"; exit 1; }
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(PNR_JOBS) -k pnr-units || true
	@passed=0; failed=0; \
	printf '%-11s %7s %6s %8s %5s %8s %8s %8s %8s %4s %6s %7s %7s %6s %6s %6s %s\n' unit cells macros area util \
	  wc_setup wc_hold bc_setup bc_hold drc routed equiv reset synth_s flow_s eq_s result; \
	for unit in $(PNR_UNITS); do \
	  if [ -f $(PNR_DIR)/$$unit/summary.txt ]; then cat $(PNR_DIR)/$$unit/summary.txt; else echo "$$unit no summary"; fi; \
	  if [ -f $(RESULTS_DIR)/pnr_$$unit.pass ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); fi; \
	done; \
	echo "pnr: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

pnr-units: $(PNR_UNITS:%=pnr-%)

# ONE UNIT
# A unit passes only if its synthesized netlist leaves reset with the listed outputs known, every net is
# routed, the router leaves no DRC violation, setup and hold slack are not negative at either corner,
# every port but the clock has a minimum and a maximum delay, the clock keeps its period and the routed
# netlist is proved equal to the RTL. A unit with blocks also needs every block passed, each box of the
# reference matched to exactly one block, each box instantiated as often in the synthesized and routed
# netlists as in the reference, and slack at the block pins at both corners. The proof reads no block library, since a
# library cell would take the place of the box and drop it from the box list. The run ends early only
# when the boxes of the reference and the blocks disagree, or synthesis or the flow leaves nothing to check,
# and the summary shows a dash for every figure not reached. The layout itself ends without error once it has
# written its summary, so that a parent still runs on the abstract of a failed block.
pnr-%: pnr-layout-%
	@[ -f $(RESULTS_DIR)/pnr_$*.pass ] || { echo "pnr $*: failed, see $(PNR_DIR)/$*/failures.txt"; exit 1; }

pnr-layout-%: SYNTH_THREADS = $(PNR_CORES)
pnr-layout-%: SYNTH_STAGES = 1
pnr-layout-%:
	@[ -n "$(PNR_TOP_$*)" ] || { echo "pnr $*: no row in syn/pnr/units.mk"; exit 1; }
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth $(PNR_DIR)/$*/eq/ref $(PNR_DIR)/$*/eq/net $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/pnr_$*.pass && touch $(RESULTS_DIR)/pnr_$*.fail
	@dir=$(PNR_DIR)/$*; results=$(call pnr_flow_dir,$*,results); reports=$(call pnr_flow_dir,$*,reports); \
	logs=$(call pnr_flow_dir,$*,logs); check=$$reports/pnr_check.rpt; \
	cells=-; macros=-; area=-; util=-; drc=-; routed=-; equiv=-; reset=-; synth_s=-; flow_s=-; eq_s=-; \
	declare -A slack=([WC_setup]=- [WC_hold]=- [BC_setup]=- [BC_hold]=-); \
	failures=(); \
	fail() { failures+=("$$1"); echo "pnr $*: $$1"; }; \
	finish() { \
	  printf '%-11s %7s %6s %8s %5s %8s %8s %8s %8s %4s %6s %7s %7s %6s %6s %6s %s\n' $* $$cells $$macros $$area $$util \
	    $${slack[WC_setup]} $${slack[WC_hold]} $${slack[BC_setup]} $${slack[BC_hold]} $$drc $$routed $$equiv $$reset \
	    $$synth_s $$flow_s $$eq_s $$([ $${#failures[@]} -eq 0 ] && echo pass || echo fail) > $$dir/summary.txt; \
	  printf '%s\n' "$${failures[@]}" > $$dir/failures.txt; \
	  cat $$dir/summary.txt; \
	  [ $${#failures[@]} -ne 0 ] || mv $(RESULTS_DIR)/pnr_$*.fail $(RESULTS_DIR)/pnr_$*.pass; \
	  exit 0; \
	}; \
	echo "pnr $*: $(PNR_TOP_$*) $(PNR_PARAMS_$*)$(if $(PNR_BLOCKS_$*), blocks $(PNR_BLOCKS_$*))"; \
	\
	for block in $(PNR_BLOCKS_$*); do \
	  [ -f $(RESULTS_DIR)/pnr_$$block.pass ] || fail "block $$block has not passed, see $(PNR_DIR)/$$block/failures.txt"; \
	done; \
	for file in $(call pnr_block_libs,$*); do \
	  [ -s $$file ] || { fail "no block abstract $$file"; finish; }; \
	done; \
	\
	if [ -n "$(PNR_BLOCKS_$*)" ]; then \
	  box_dir=$(call pnr_box_dir,$*); \
	  mkdir -p $$box_dir; \
	  $(call equiv_ref,$(PNR_TOP_$*),$(PNR_PARAMS_$*),$(RTL_LIST),$$dir/eq/ref/ref.v,$$dir/eq/ref/findings.txt,$(SLOW_LIBS) \
	    $(call pnr_macro_libs,$*),$(call pnr_block_modules,$*),$(call pnr_box_names,$*)) > $$dir/eq/ref.log 2>&1 \
	    || { fail "no equivalence reference, see $$dir/eq/ref.log"; finish; }; \
	  { $(call equiv_box_sets,$$dir/eq/ref/ref.v); } > $$box_dir/reference_all.txt \
	    || { fail "no box list with $$dir/eq/ref/ref.v"; finish; }; \
	  awk '!index(" $(strip $(PNR_MACROS_$*)) ", " " $$1 " ")' $$box_dir/reference_all.txt > $$box_dir/reference.txt; \
	  python3 syn/pnr/block_names.py --boxes $$box_dir/reference.txt --abstracts $(PNR_DIR) --corners $(PNR_CORNERS) \
	    $(foreach block,$(PNR_BLOCKS_$*),--block "$(block) $(PNR_TOP_$(block)) $(PNR_PARAMS_$(block))") \
	    --out $$box_dir > $$box_dir/names.log 2>&1 \
	    || { while read -r line; do fail "$$line"; done < $$box_dir/names.log; \
	      [ -s $$box_dir/names.log ] || fail "no block names, see $$box_dir"; finish; }; \
	fi; \
	\
	start=$$(date +%s); \
	synthesized=yes; { $(call pnr_synth,$*,$$dir); } || synthesized=no; \
	synth_s=$$(( $$(date +%s) - start )); \
	[ $$synthesized = yes ] || { fail "synthesis failed, see $$dir/synth/synth.log"; finish; }; \
	if [ -n "$(PNR_BLOCKS_$*)" ]; then \
	  found=$${#failures[@]}; \
	  $(call pnr_box_count,$*,$$dir/synth/$(PNR_TOP_$*).v,the synthesized netlist); \
	  [ $${#failures[@]} -eq $$found ] || finish; \
	fi; \
	\
	if [ -n "$(PNR_RESET_OUTPUTS_$*)" ]; then \
	  { $(call pnr_reset,$*,$$dir); } && reset=known \
	    || { reset=unknown; fail "control outputs unknown after reset, see $$dir/reset/sim.log"; }; \
	fi; \
	\
	start=$$(date +%s); \
	mkdir -p $$results; \
	cp -p $$dir/synth/$(PNR_TOP_$*).v $$results/1_2_yosys.v; \
	cp -p $(SDC) $$results/1_2_yosys.sdc; \
	$(call pnr_flow,$(PNR_CONFIG),$$dir/flow,$*,$$dir/synth/$(PNR_TOP_$*).v,$$results,finish) \
	  > $$dir/flow.log 2>&1 || fail "the flow failed, see $$dir/flow.log"; \
	flow_s=$$(( $$(date +%s) - start )); \
	outputs=yes; \
	for file in 6_final.odb 6_final.sdc 6_final.spef 6_final.v 6_final.gds; do \
	  [ -s $$results/$$file ] || { outputs=no; fail "the flow left no $$file"; }; \
	done; \
	[ $$outputs = yes ] || finish; \
	\
	if [ -n "$(call pnr_holders,$*)" ]; then \
	  mkdir -p $(call pnr_abstract_dir,$*); \
	  $(call pnr_abstract,$(PNR_CONFIG),$$dir/flow,$*,$$dir/synth/$(PNR_TOP_$*).v,$$results) > $$dir/abstract.log 2>&1 \
	    && cp $(call pnr_abstract_files,$$results,$(PNR_TOP_$*)) $$results/6_final.gds $(call pnr_abstract_dir,$*) \
	    || fail "no abstract, see $$dir/abstract.log"; \
	fi; \
	\
	$(call pnr_script,$(PNR_CONFIG),$$dir/flow,$*,$$dir/synth/$(PNR_TOP_$*).v,$$results,$(PNR_CHECK_SCRIPT)) \
	  > $$dir/check.log 2>&1 || fail "the check script failed, see $$dir/check.log"; \
	[ -s $$check ] || { fail "no $$check"; finish; }; \
	read -r cells macros area util < <(sed -n \
	  's/^cells \([0-9]*\) macros \([0-9]*\) area \([0-9.]*\) utilization \([0-9.]*\)$$/\1 \2 \3 \4/p' $$check) || true; \
	[ -n "$$util" ] || { cells=-; macros=-; area=-; util=-; fail "no cell count in $$check"; }; \
	for corner in $(PNR_CORNERS); do \
	  for kind in setup hold; do \
	    value=$$(sed -n "s/^slack $$corner $$kind worst \(-\{0,1\}[0-9.]*\) total .*/\1/p" $$check); \
	    if [ -z "$$value" ]; then fail "no $$corner $$kind slack in $$check"; continue; fi; \
	    slack[$${corner}_$$kind]=$$value; \
	    awk -v value=$$value 'BEGIN { exit !(value >= 0) }' || fail "$$corner $$kind slack $$value ps, see $$reports/pnr_paths.rpt"; \
	  done; \
	done; \
	sed -n 's/^macro slack /pnr $*: macro slack /p' $$check; \
	if [ -n "$(PNR_BLOCKS_$*)" ]; then \
	  for corner in $(PNR_CORNERS); do \
	    for kind in setup hold; do \
	      values=$$(sed -n "s/^macro slack $$corner $$kind to \(-\{0,1\}[0-9][0-9.]*\) from \(-\{0,1\}[0-9][0-9.]*\)$$/\1 \2/p" $$check); \
	      [ -n "$$values" ] || { fail "no $$corner $$kind slack to and from the block pins in $$check"; continue; }; \
	      for value in $$values; do \
	        awk -v value=$$value 'BEGIN { exit !(value >= 0) }' \
	          || fail "$$corner $$kind slack $$value ps at the block pins, see $$reports/pnr_paths.rpt"; \
	      done; \
	    done; \
	  done; \
	fi; \
	unrouted=$$(sed -n 's/^nets [0-9]* unrouted \([0-9]*\)$$/\1/p' $$check); \
	if [ -z "$$unrouted" ]; then fail "no routing count in $$check"; \
	elif [ "$$unrouted" -eq 0 ]; then routed=yes; else routed=no; fail "$$unrouted nets unrouted, see $$dir/check.log"; fi; \
	missing=$$(sed -n 's/^ports [0-9]* missing delays \([0-9]*\)$$/\1/p' $$check); \
	if [ -z "$$missing" ]; then fail "no port delay count in $$check"; \
	elif [ "$$missing" -ne 0 ]; then fail "$$missing port delays missing, see $$dir/check.log"; fi; \
	period_synth=$$(grep -o -- '-period [0-9.]*' $$results/1_synth.sdc || true); \
	period_final=$$(grep -o -- '-period [0-9.]*' $$results/6_final.sdc || true); \
	[ -n "$$period_synth" ] && [ "$$period_synth" = "$$period_final" ] \
	  || fail "clock period changed from '$$period_synth' to '$$period_final'"; \
	\
	drc=$$(grep -Eo '$(PNR_DRC_COUNT)' $$logs/5_2_route.log 2>/dev/null | tail -n 1 | grep -Eo '[0-9]+$$' || true); \
	if [ -z "$$drc" ]; then drc=-; fail "no DRC count in $$logs/5_2_route.log"; \
	elif [ "$$drc" -ne 0 ]; then fail "$$drc DRC violations, see $$reports/5_route_drc.rpt"; fi; \
	\
	start=$$(date +%s); \
	cp $$results/6_final.v $$dir/eq/net/$(PNR_TOP_$*).v; \
	if [ -z "$(PNR_BLOCKS_$*)" ]; then \
	  $(call equiv_ref,$(PNR_TOP_$*),$(PNR_PARAMS_$*),$(RTL_LIST),$$dir/eq/ref/ref.v,$$dir/eq/ref/findings.txt,$(SLOW_LIBS) $(call pnr_macro_libs,$*)) \
	    > $$dir/eq/ref.log 2>&1 || fail "no equivalence reference, see $$dir/eq/ref.log"; \
	else \
	  $(call pnr_box_count,$*,$$dir/eq/net/$(PNR_TOP_$*).v,the routed netlist); \
	fi; \
	golden_x=free; \
	grep -Eq '$(EQUIV_DONT_CARE)' $$dir/eq/ref/findings.txt 2>/dev/null && golden_x=dont_care; \
	$(call equiv_job,$(PNR_TOP_$*),$(SLOW_LIBS) $(call pnr_macro_libs,$*),$(PNR_CLOCK),$$golden_x) > $$dir/eq/job.yaml; \
	if [ -d $$dir/synth/stages ]; then \
	  cp -r $$dir/synth/stages $$dir/eq/stages; \
	  $(call equiv_hints,stages) >> $$dir/eq/job.yaml; \
	fi; \
	code=0; ( $(call equiv_run,$$dir/eq,job.yaml) ) > $$dir/eq/equiv.log 2>&1 || code=$$?; \
	eq_s=$$(( $$(date +%s) - start )); \
	if [ $$code -eq $(EQUIV_PASS_EXIT) ] && grep -Eq '$(EQUIV_PASS)' $$dir/eq/equiv.log; then equiv=equal; \
	else equiv=exit$$code; fail "equivalence ended with exit code $$code, see $$dir/eq/equiv.log"; fi; \
	finish

# RESET CHECK ALONE
# The unit is synthesized as for its layout, and its netlist taken through reset.
pnr-reset-%: SYNTH_THREADS = $(PNR_CORES)
pnr-reset-%:
	@[ -n "$(PNR_TOP_$*)" ] || { echo "pnr-reset $*: no row in syn/pnr/units.mk"; exit 1; }
	@[ -n "$(PNR_RESET_OUTPUTS_$*)" ] || { echo "pnr-reset $*: the row lists no reset outputs"; exit 1; }
	@rm -rf $(PNR_RESET_DIR)/$* && mkdir -p $(PNR_RESET_DIR)/$*/synth $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/pnr_reset_$*.pass && touch $(RESULTS_DIR)/pnr_reset_$*.fail
	@echo "pnr-reset $*: $(strip $(PNR_TOP_$*) $(PNR_PARAMS_$*)), $(or $(PNR_RESET_PORTS_$*),$(PNR_RESET_PORTS)) in reset"
	@$(call pnr_synth,$*,$(PNR_RESET_DIR)/$*) \
	  || { echo "pnr-reset $*: synthesis failed, see $(PNR_RESET_DIR)/$*/synth/synth.log"; exit 1; }
	@$(call pnr_reset,$*,$(PNR_RESET_DIR)/$*) \
	  || { echo "pnr-reset $*: control outputs unknown after reset, see $(PNR_RESET_DIR)/$*/reset/sim.log"; exit 1; }
	@grep -h '^reset bench:' $(PNR_RESET_DIR)/$*/reset/sim.log | sed 's/^/pnr-reset $*: /'
	@mv $(RESULTS_DIR)/pnr_reset_$*.fail $(RESULTS_DIR)/pnr_reset_$*.pass

# FINAL SIZE REDUCTION BUDGETS
# tgl_lll is synthesized with the final size reduction as a box that is timed at its own pins, with no
# setup or output delay of its own and the load of a port buffer (BUFx2) on each input. The latest
# arrival at each input group and the time that each output group needs after its pins, with the
# capturing setup and the synthesis margin, must then fit the port delays that syn/constraints.sdc
# gives the unit.
LLL_BUDGET_DIR := $(BUILD_DIR)/lll_budgets
LLL_FINAL_TOP := tgl_lll_final
LLL_FINAL_INSTANCE := u_final
LLL_FINAL_INPUTS := start n r t tinv recip
LLL_FINAL_OUTPUTS := done overflow degenerate group_we group_j group_r group_t group_tinv_row
LLL_FINAL_PIN_LOAD := 0.5065
LLL_PERIOD = $(shell sed -n 's/^set clk_period \([0-9.]*\)$$/\1/p' $(SDC))

.PHONY: lll-final-budgets
lll-final-budgets: SYNTH_THREADS = $(PNR_CORES)
lll-final-budgets:
	@rm -rf $(LLL_BUDGET_DIR) && mkdir -p $(LLL_BUDGET_DIR)/synth $(RESULTS_DIR)
	@rm -f $(RESULTS_DIR)/lll_final_budgets.pass && touch $(RESULTS_DIR)/lll_final_budgets.fail
	@[ -n "$(LLL_PERIOD)" ] || { echo "lll-final-budgets: no clk_period in $(SDC)"; exit 1; }
	@$(call synth_ports,$(LLL_FINAL_TOP),$(RTL_LIST),$(LLL_BUDGET_DIR)/ports.json) > $(LLL_BUDGET_DIR)/ports.log 2>&1 \
	  || { echo "lll-final-budgets: no port list, see $(LLL_BUDGET_DIR)/ports.log"; exit 1; }
	@python3 syn/pnr/box_model.py --ports $(LLL_BUDGET_DIR)/ports.json --module $(LLL_FINAL_TOP) --clock $(PNR_CLOCK) \
	  --capacitance $(LLL_FINAL_PIN_LOAD) --out $(LLL_BUDGET_DIR)/$(LLL_FINAL_TOP).lib
	@echo "lll-final-budgets: tgl_lll with $(LLL_FINAL_TOP) as a box"
	@$(call synth_run,$(LLL_BUDGET_DIR)/synth/record.json,tgl_lll,,$(RTL_LIST),$(SDC),$(SLOW_LIBS) \
	  $(LLL_BUDGET_DIR)/$(LLL_FINAL_TOP).lib,$(DONT_USE_CELLS),$(LLL_BUDGET_DIR)/synth,$(SYNTH_MARGIN),$(LLL_FINAL_TOP)) \
	  > $(LLL_BUDGET_DIR)/synth/synth.log 2>&1 || true
	@grep -Eq '$(SYNTH_PASS)' $(LLL_BUDGET_DIR)/synth/record.json 2>/dev/null && test -s $(LLL_BUDGET_DIR)/synth/tgl_lll.v \
	  || { echo "lll-final-budgets: synthesis failed, see $(LLL_BUDGET_DIR)/synth/synth.log"; exit 1; }
	@$(call synth_port_times,tgl_lll,$(LLL_BUDGET_DIR)/synth/tgl_lll.v,$(SLOW_LIBS) $(LLL_BUDGET_DIR)/$(LLL_FINAL_TOP).lib,$(SDC),\
	  $(LLL_FINAL_INSTANCE),$(LLL_FINAL_INPUTS),$(LLL_FINAL_OUTPUTS),$(LLL_BUDGET_DIR)/times.txt) > $(LLL_BUDGET_DIR)/times.log 2>&1 \
	  && test -f $(LLL_BUDGET_DIR)/times.txt || { echo "lll-final-budgets: no pin times, see $(LLL_BUDGET_DIR)/times.log"; exit 1; }
	@python3 syn/pnr/final_budgets.py --sdc $(SDC) --design $(LLL_FINAL_TOP) --ports $(LLL_BUDGET_DIR)/ports.json \
	  --clock $(PNR_CLOCK) --period $(LLL_PERIOD) --margin $(SYNTH_MARGIN) --times $(LLL_BUDGET_DIR)/times.txt \
	  --inputs "$(LLL_FINAL_INPUTS)" --outputs "$(LLL_FINAL_OUTPUTS)" | tee $(LLL_BUDGET_DIR)/budgets.txt
	@mv $(RESULTS_DIR)/lll_final_budgets.fail $(RESULTS_DIR)/lll_final_budgets.pass

.DEFAULT_GOAL := $(pnr_default_goal)
