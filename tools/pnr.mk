# PLACE AND ROUTE
# The stock flow runs with the router in place of its OpenROAD executable and starts from the netlist of
# synthesis. Make would otherwise rebuild the flow's own synthesis outputs, so they are passed with -o.
PNR_ROUTER := laypnr
PNR_CORES ?= 3
PNR_FLOW_MAKEFILE = $(or $(FLOW_HOME),$(error FLOW_HOME is not set))/Makefile
# Run after the floorplan, and kept in the design database for the later steps
PNR_ALIGN_SCRIPT := tools/pnr_align.tcl
# Run after detailed routing for the units whose row sets PNR_ROUTED_HOLD_MARGIN
PNR_ROUTED_REPAIR_SCRIPT := tools/pnr_routed_repair.tcl
# A unit whose row sets PNR_CORNER_PORTS runs PNR_CORNER_PORTS_SCRIPT after the floorplan instead of the
# alignment, and again after the clock tree.
pnr_floorplan_script = $(abspath $(if $(PNR_CORNER_PORTS_$(1)),$(PNR_CORNER_PORTS_SCRIPT),$(PNR_ALIGN_SCRIPT)))
# $(call pnr_flow,CONFIG,WORK_HOME,UNIT,NETLIST,FLOW_RESULTS,TARGETS)
# WORK_HOME, NETLIST and FLOW_RESULTS may be shell variables of the recipe, so the shell makes them absolute.
pnr_shell_path = "$$(realpath -m $(1))"
pnr_flow = MAKEFLAGS= $(MAKE) --no-print-directory -f $(PNR_FLOW_MAKEFILE) DESIGN_CONFIG=$(abspath $(1)) \
  WORK_HOME=$(call pnr_shell_path,$(2)) PNR_UNIT=$(3) SYNTH_NETLIST_FILES=$(call pnr_shell_path,$(4)) NUM_CORES=$(PNR_CORES) \
  POST_FLOORPLAN_TCL=$(call pnr_floorplan_script,$(3)) \
  $(if $(PNR_CORNER_PORTS_$(3)),POST_CTS_TCL=$(abspath $(PNR_CORNER_PORTS_SCRIPT))) \
  $(if $(PNR_ROUTED_HOLD_MARGIN_$(3)),POST_DETAIL_ROUTE_TCL=$(abspath $(PNR_ROUTED_REPAIR_SCRIPT))) \
  OPENROAD_EXE=$$(command -v $(PNR_ROUTER)) -o $(call pnr_shell_path,$(5))/1_2_yosys.v -o $(call pnr_shell_path,$(5))/1_2_yosys.sdc $(6)
# $(call pnr_script,CONFIG,WORK_HOME,UNIT,NETLIST,FLOW_RESULTS,SCRIPT): an OpenROAD script in the flow's environment
pnr_script = $(call pnr_flow,$(1),$(2),$(3),$(4),$(5),run RUN_SCRIPT=$(abspath $(6)))
# $(call pnr_abstract,CONFIG,WORK_HOME,UNIT,NETLIST,FLOW_RESULTS): the stock flow's abstract of the routed
# unit, a LEF view and a timing model per corner. The final files are passed with -o, since make would
# otherwise merge the GDS again.
pnr_abstract = $(call pnr_flow,$(1),$(2),$(3),$(4),$(5),$(foreach file,gds def v sdc,-o $(call pnr_shell_path,$(5))/6_final.$(file)) \
  generate_abstract)
# $(call pnr_abstract_files,FLOW_RESULTS,TOP): LEF first, then one Liberty file per corner of PNR_CORNERS
pnr_abstract_files = $(1)/$(2).lef $(foreach corner,$(PNR_CORNERS),$(1)/$(2)_$(corner).lib)
# The detailed router's count after its last iteration
PNR_DRC_COUNT := DRT-0199\] *Number of violations = [0-9]+

# GATE-LEVEL SIMULATION
# The cell models run without their timing, so the netlist starts from unknown values with no delays.
SIM_NETLIST_FLAGS := -nospecify
# Threads of a netlist run
SIM_NETLIST_THREADS ?= 3
# $(call sim_netlist_run,TOP,SEED,SOURCES): four-state, every flop and macro output starts unknown
sim_netlist_run = $(call sim_run,$(1),$(2),--threads $(SIM_NETLIST_THREADS) --build-threads $(SIM_NETLIST_THREADS) \
  $(SIM_NETLIST_FLAGS) $(3))

# EQUIVALENCE
EQUIV := eqcheck
EQUIV_BUDGET_S ?= 7200
# Findings of the reference that let an unknown value of the RTL match anything
EQUIV_DONT_CARE := ^(x|undriven|full_case|parallel_case)\b
# $(call equiv_ref,TOP,PARAMS,FILELIST,REFERENCE,FINDINGS,LIBS[,BLACKBOXES[,BOX_NAMES]]): REFERENCE.boxes
# lists the ports of the black boxes, which are compared at their pins. BOX_NAMES is as for synth_run, and
# a box of several parameter sets is named by them either way.
equiv_ref = $(SYNTH) ref --top $(1) $(addprefix -G,$(2)) $(addprefix --lib ,$(6)) $(addprefix --blackbox ,$(7)) \
  $(if $(filter parameters,$(8)),--boxes-by-parameters) -f $(3) -o $(4) --findings $(5)
# $(call equiv_boxes,REFERENCE): the modules that the reference keeps as black boxes, one a line
equiv_boxes = sed -n 's/^module \([A-Za-z0-9_$$]*\).*/\1/p' $(1).boxes
# $(call equiv_box_sets,REFERENCE): each black box as its name, its module and the parameters that it stands
# for (NAME=VALUE), one box a line. A box named by parameters has a comment such as
# "// m__hash: m #(.A(32'sh00000001), .B(...))", and a box without one stands for its module as it is.
equiv_box_sets = awk ' \
  /^\/\/ [A-Za-z0-9_$$]+: [A-Za-z0-9_$$]+ \#\(\..*\)$$/ { \
    name = substr($$2, 1, length($$2) - 1); text = $$0; \
    sub(/^[^\#]*\#\(\./, "", text); sub(/\)\)$$/, "", text); \
    count = split(text, pairs, /\), \./); set[name] = $$3; \
    for (i = 1; i <= count; i++) { pair = pairs[i]; sub(/\(/, "=", pair); set[name] = set[name] " " pair }; \
    next }; \
  /^module / { name = $$2; sub(/\(.*/, "", name); print name, (name in set ? set[name] : name) }' $(1).boxes
# $(call equiv_job,TOP,LIBS,CLOCK,GOLDEN_X): the job, with the reference in ref/ and the netlist in net/
equiv_job = printf '%s\n' \
  "input_paths:" \
  "  - ['ref/ref.v', 'ref/ref.v.boxes']" \
  "  - ['net/$(1).v', 'ref/ref.v.boxes']" \
  "verilog_design1_top: '$(1)'" \
  "verilog_design2_top: '$(1)'" \
  "liberty_files: [$(subst $(equiv_space),$(equiv_comma)$(equiv_space),$(foreach lib,$(2),'$(lib)'))]" \
  "mode: replace" \
  "golden_x: $(4)" \
  "coarse_cells: true" \
  "clock: ['$(3)']" \
  "threads: $(PNR_CORES)" \
  "budget_wall_s: $(EQUIV_BUDGET_S)" \
  "report_json: report.json"
equiv_comma := ,
equiv_empty :=
equiv_space := $(equiv_empty) $(equiv_empty)
# $(call equiv_hints,DIR): the stages that synthesis wrote, which guide the search and are not believed
equiv_hints = printf '%s\n' "hints: ['$(1)']"
# $(call equiv_run,DIR,JOB)
equiv_run = cd $(1) && $(EQUIV) --config $(2)
EQUIV_PASS_EXIT := 0
EQUIV_PASS := Verdict: EQUIVALENT \(exit 0\)
