include $(dir $(DESIGN_CONFIG))pnr/units.mk

ifeq ($(PNR_TOP_$(PNR_UNIT)),)
$(error PNR_UNIT '$(PNR_UNIT)' has no row in syn/pnr/units.mk)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(PNR_TOP_$(PNR_UNIT))
export DESIGN_NICKNAME = $(PNR_UNIT)

# SOURCES
# Synthesis runs ahead of the flow, which is handed its netlist in SYNTH_NETLIST_FILES.
export VERILOG_FILES = $(addprefix $(dir $(DESIGN_CONFIG))../,$(filter %.sv,$(file < $(dir $(DESIGN_CONFIG))../rtl/tgl_rtl.f)))
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# MACROS
export ADDITIONAL_LEFS = $(foreach macro,$(PNR_MACROS_$(PNR_UNIT)),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(PNR_MACROS_$(PNR_UNIT)),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# BLOCKS
# The abstracts of the blocks are placed as macros, with a timing model for each corner. Each is read from
# the unit's own folder, where it was copied under the name of its box in the unit's netlist.
pnr_blocks := $(PNR_BLOCKS_$(PNR_UNIT))
pnr_box_dir := $(PNR_ABSTRACT_DIR)/$(PNR_UNIT)/blocks
pnr_boxes := $(if $(pnr_blocks),$(or $(strip $(file < $(pnr_box_dir)/boxes.txt)),$(error \
  PNR_UNIT '$(PNR_UNIT)' has blocks and no box names in $(pnr_box_dir)/boxes.txt)))
export ADDITIONAL_LEFS += $(foreach box,$(pnr_boxes),$(pnr_box_dir)/$(box).lef)
export ADDITIONAL_GDS = $(foreach box,$(pnr_boxes),$(pnr_box_dir)/$(box).gds)

# CORNERS
# The memory macros have one typical library, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(foreach box,$(pnr_boxes),$(pnr_box_dir)/$(box)_WC.lib)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS) $(foreach box,$(pnr_boxes),$(pnr_box_dir)/$(box)_BC.lib)

# LAYERS AND POWER GRID
# Each level of the hierarchy keeps one metal layer more than the level below it. A block without
# blocks routes and lays the platform's block grid up to M5, with its power pins there. A block that
# holds blocks keeps M6, with its pins there, and the top of the hierarchy uses every layer. A unit
# with blocks lays its grid by syn/pnr/pdn.tcl, whose stripes of the next layer pass over each block.
pnr_holders := $(strip $(foreach unit,$(PNR_UNITS),$(if $(filter $(PNR_UNIT),$(PNR_BLOCKS_$(unit))),$(unit))))
export PNR_POWER_PINS = $(if $(pnr_holders),1,0)
ifneq ($(pnr_holders),)
  export MAX_ROUTING_LAYER = $(if $(pnr_blocks),M6,M5)
endif
ifneq ($(pnr_blocks),)
  export PDN_TCL = $(dir $(DESIGN_CONFIG))pnr/pdn.tcl
else ifneq ($(pnr_holders),)
  export PDN_TCL = $(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl
endif
# A unit whose timing repair after the clock tree and global routing runs out of memory may skip both
# repairs. Its timing is still checked on the routed result.
ifneq ($(PNR_SKIP_REPAIR_$(PNR_UNIT)),)
export SKIP_CTS_REPAIR_TIMING = 1
export SKIP_INCREMENTAL_REPAIR = 1
endif

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = $(PNR_UTIL_$(PNR_UNIT))
export MACRO_PLACEMENT_TCL = $(addprefix $(dir $(DESIGN_CONFIG))../,$(PNR_PLACEMENT_$(PNR_UNIT)))
# A unit may keep a wider ring free of cells around its macros and blocks, in um (x y), where the nets
# that cross a block's edge need the tracks that cells would take.
export MACRO_PLACE_HALO = $(or $(PNR_HALO_$(PNR_UNIT)),2 2)
# A unit whose cells fill far less of the core than the platform's placement density may set its own
# density, so that its cells spread over the whole core instead of packing into part of it.
ifneq ($(PNR_DENSITY_$(PNR_UNIT)),)
export PLACE_DENSITY = $(PNR_DENSITY_$(PNR_UNIT))
endif
# A unit whose cells crowd under its pins may keep free sites on both sides of every cell, in global
# and detailed placement alike.
ifneq ($(PNR_PAD_SITES_$(PNR_UNIT)),)
export CELL_PAD_IN_SITES_GLOBAL_PLACEMENT = $(PNR_PAD_SITES_$(PNR_UNIT))
export CELL_PAD_IN_SITES_DETAIL_PLACEMENT = $(PNR_PAD_SITES_$(PNR_UNIT))
endif

# PINS
# A unit with more ports than its edge holds at the platform's setting lists its own pin layers and the
# least distance between pins in tracks.
ifneq ($(PNR_PIN_LAYERS_H_$(PNR_UNIT)),)
export IO_PLACER_H = $(PNR_PIN_LAYERS_H_$(PNR_UNIT))
export IO_PLACER_V = $(PNR_PIN_LAYERS_V_$(PNR_UNIT))
endif
ifneq ($(PNR_PIN_TRACKS_$(PNR_UNIT)),)
export PLACE_PINS_ARGS = -min_distance $(PNR_PIN_TRACKS_$(PNR_UNIT)) -min_distance_in_tracks
endif
# A unit may also constrain its pins by a script that runs just before the pin placer.
export PRE_IO_PLACEMENT_TCL = $(addprefix $(dir $(DESIGN_CONFIG))../,$(PNR_PINS_$(PNR_UNIT)))

# HOLD REPAIR
# A unit may have the repair keep a hold margin in ps, for what detailed routing later takes away.
ifneq ($(PNR_HOLD_MARGIN_$(PNR_UNIT)),)
export HOLD_SLACK_MARGIN = $(PNR_HOLD_MARGIN_$(PNR_UNIT))
endif
# A unit may also have timing repaired on the extracted routes after detailed routing, with its own
# hold margin in ps.
export PNR_ROUTED_HOLD_MARGIN = $(PNR_ROUTED_HOLD_MARGIN_$(PNR_UNIT))

# RESET TIMING
# The reset ports get their delays once placement has buffered the reset net.
export PNR_SDC_FILE = $(SDC_FILE)
export PRE_CTS_TCL = $(dir $(DESIGN_CONFIG))pnr/reset_delays.tcl
