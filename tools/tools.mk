# SIMULATOR
SIM := poppy
SIM_FLAGS := --timescale 1ns/1ps
SIM_FAIL_PATTERN := ^(%Error|Error|ERROR|FATAL|Fatal)|[Aa]ssertion.*fail
# $(call sim_run,TOP,SEED,SOURCES)
sim_run = $(SIM) sim $(SIM_FLAGS) $(3) --top $(1) --seed $(2)
# $(call sim_params,NAME=VALUE ...): parameters of the simulation top
sim_params = $(addprefix -G,$(1))
# $(call sim_random_init,SEED): every flop and memory of the design starts from a random two-state value
sim_random_init = --two-state=random:$(1) --two-state-module tgl_top

# LINT
VERILATOR := verilator
VERILATOR_LINT_FLAGS := --lint-only -Wall --timescale 1ns/1ps
# $(call verilator_lint,TOP,PARAMS,WAIVERS,SOURCES)
verilator_lint = $(VERILATOR) $(VERILATOR_LINT_FLAGS) --top-module $(1) $(addprefix -G,$(2)) $(3) $(4)

SLANG := slang
SLANG_FLAGS := --error-limit 50
SLANG_PASS := ^Build succeeded: 0 errors
# $(call slang_lint,TOP,PARAMS,SOURCES)
slang_lint = $(SLANG) $(SLANG_FLAGS) --top $(1) $(addprefix -G ,$(2)) $(3)

# COVERAGE
# Verilator stops after writing C++, and a sub-make compiles it in the calling make's job slots. Modules are
# not inlined, so the lanes of the tree search share their code, and the C++ goes into 24 files per model to
# save loading its header for every module. Keep the default loop unrolling: with --unroll-count 1 the LLR
# unit test fails in Verilator alone.
VERILATOR_COV_FLAGS := --cc --exe --main --timing --assert --coverage-line --coverage-user -Wno-fatal \
  --timescale 1ns/1ps -fno-inline --output-groups 24
VERILATOR_COV_OPT := OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0
VERILATOR_COV_REPORT := verilator_coverage
COV_TOTAL_PATTERN := ^ +(line|branch) +: [0-9.]+%
# $(call cov_build,TOP,OBJ_DIR,SOURCES)
cov_build = ( $(VERILATOR) $(VERILATOR_COV_FLAGS) --top-module $(1) -Mdir $(2) $(3) \
  && $(MAKE) -C $(2) -f V$(1).mk $(VERILATOR_COV_OPT) V$(1) )
# $(call cov_run,OBJ_DIR,TOP,SEED,DATA_FILE): every variable without an initial value starts random
cov_run = $(1)/V$(2) +verilator+seed+$(3) +verilator+rand+reset+2 +verilator+coverage+file+$(4)
# $(call cov_report,DATA_FILE,ANNOTATE_DIR)
cov_report = $(VERILATOR_COV_REPORT) --annotate $(2) $(1)

# SYNTHESIS
SYNTH := gatesyn
SYNTH_THREADS ?= $(shell nproc)
SYNTH_PASS := "end": *"pass"
SYNTH_LINT_FLAGS := lint --rules chip --no-latches
# $(call synth_lint,RECORD,TOP,PARAMS,FILELIST,MACRO_MODELS)
synth_lint = $(SYNTH) --run-record $(1) $(SYNTH_LINT_FLAGS) --top $(2) $(addprefix -G ,$(3)) \
  $(foreach model,$(5),--ours $(model) --blackbox $(basename $(notdir $(model)))) -f $(4)
SYNTH_SCRIPT := tools/synth.tcl
# $(call synth_run,RECORD,TOP,PARAMS,FILELIST,SDC,LIBS,DONT_USE,OUT_DIR,DERATE[,BLACKBOXES[,BOX_NAMES]])
# SYNTH_STAGES = 1 also writes the inner stages of synthesis to OUT_DIR/stages, which guide the equivalence
# checker and leave the netlist as it is. BLACKBOXES are modules whose cells come from LIBS. BOX_NAMES is
# modules (the default) or parameters, which names each box given parameters as equiv_ref does.
# SYNTH_SEED above 0 has synthesis take the gates in another order (its own -seed option).
# SYNTH_PORT_CHECK = 1 writes OUT_DIR/ports.rpt, which lists every port that a path reaches but no timed
# path. SYNTH_RESET_REGISTERS (a cell pattern) writes the slack from those registers to OUT_DIR/reset.rpt,
# and needs SYNTH_RESET_COUNT, the number of them that the netlist must hold. SYNTH_RESET_SHARE, if above
# 0, adds the latest arrival at the ends of each register's net against that share of the period, and the
# nets of SYNTH_RESET_THROUGH (a pattern among those registers) are followed through their gates to the
# next registers.
SYNTH_STAGES ?= 0
SYNTH_PORT_CHECK ?= 0
SYNTH_RESET_REGISTERS ?=
SYNTH_RESET_COUNT ?= 0
SYNTH_RESET_THROUGH ?=
SYNTH_RESET_SHARE ?= 0
SYNTH_SEED ?= 0
synth_run = $(SYNTH) --run-record $(1) $(SYNTH_SCRIPT) -top $(2) -params "$(3)" -files $(4) -sdc $(5) -derate $(9) \
  -libs "$(6)" -blackboxes "$(10)" -box_names $(or $(11),modules) -dont_use "$(7)" -threads $(SYNTH_THREADS) \
  -stages $(SYNTH_STAGES) -port_check $(SYNTH_PORT_CHECK) -reset_registers "$(SYNTH_RESET_REGISTERS)" \
  -reset_count $(SYNTH_RESET_COUNT) -reset_through "$(SYNTH_RESET_THROUGH)" -reset_share $(SYNTH_RESET_SHARE) \
  -seed $(SYNTH_SEED) -out $(8)
# $(call synth_port_hold,TOP,NETLIST,LIBS,SDC,PORTS,OUT): the router's timer reads the hold slack of every port of
# the synthesized NETLIST but those that the port check PORTS lists as having no path, and OUT lists each port
# without a timed hold path
SYNTH_PORT_HOLD_SCRIPT := tools/port_hold.tcl
synth_port_hold = HOLD_TOP=$(1) HOLD_NETLIST=$(2) HOLD_LIBS="$(3)" HOLD_SDC=$(4) HOLD_PORTS=$(5) HOLD_OUT=$(6) \
  $(PNR_ROUTER) -no_init -no_splash -exit $(SYNTH_PORT_HOLD_SCRIPT)
# $(call synth_ports,TOP,FILELIST,OUT): the ports of TOP as JSON, in the layout of Yosys's JSON
synth_ports = $(SYNTH) ports --top $(1) -f $(2) -o $(3)
# $(call synth_port_times,TOP,NETLIST,LIBS,SDC,INSTANCE,INPUTS,OUTPUTS,OUT): the worst setup slack at the pins of
# each input and output group of INSTANCE in the synthesized NETLIST, one group a line of OUT
SYNTH_PORT_TIMES_SCRIPT := tools/port_times.tcl
synth_port_times = $(SYNTH) $(SYNTH_PORT_TIMES_SCRIPT) -top $(1) -netlist $(2) -libs "$(3)" -sdc $(4) -instance $(5) \
  -inputs "$(6)" -outputs "$(7)" -out $(8)
SYNTH_TIMING_MET := FLOW-040.*clock of [0-9.]+ ps is met
SYNTH_PORTS_PASS := ^untimed ports 0$$
SYNTH_PORTS_HOLD_PASS := ^untimed hold ports 0$$
SYNTH_RESET_PASS := ^reset untimed registers 0$$
SYNTH_RESET_COUNT_MET := ^reset count missed 0$$
SYNTH_RESET_BUDGET_MET := ^reset budget missed 0$$
SYNTH_EXPECTED := ^cells.[0-9] ^area.[0-9] ^worst.slack.-?[0-9] ^total.negative.slack

# FORMAT
# The style is set here for both targets. The values are the formatter's defaults, written out so that a
# new version cannot move them.
FORMAT := verible-verilog-format
FORMAT_STYLE := --column_limit=100 --indentation_spaces=2 --wrap_spaces=4
FORMAT_FLAGS := $(FORMAT_STYLE) --inplace
FORMAT_CHECK_FLAGS := $(FORMAT_STYLE) --verify
