export PLATFORM = asap7
export DESIGN_NAME = tgl_top
export DESIGN_NICKNAME = tgl_top

# SOURCES
export VERILOG_FILES = $(addprefix $(dir $(DESIGN_CONFIG))../,$(filter %.sv,$(file < $(dir $(DESIGN_CONFIG))../rtl/tgl_rtl.f)))
export VERILOG_TOP_PARAMS ?= LR_EN 1 ITER_EN 1
export SDC_FILE = $(dir $(DESIGN_CONFIG))constraints.sdc

# MACROS
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_64x21.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x25.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x28.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_128x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x32.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x34.lef \
  $(PLATFORM_DIR)/lef/fakeram7_256x256.lef \
  $(PLATFORM_DIR)/lef/fakeram7_2048x39.lef \
  $(PLATFORM_DIR)/lef/fakeram_32x46.lef \
  $(PLATFORM_DIR)/lef/fakeram_64x20.lef \
  $(PLATFORM_DIR)/lef/fakeram_64x22.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
  $(PLATFORM_DIR)/lef/fakeram_256x128.lef \
  $(PLATFORM_DIR)/lef/fakeram_512x8.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x21.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x25.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x28.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x32.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x34.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_2048x39.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_32x46.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_64x20.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_64x22.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_256x128.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram_512x8.lib
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
# The macros have one typical library, which serves both corners.
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export MACRO_PLACE_HALO = 2 2
