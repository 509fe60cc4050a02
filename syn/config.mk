UNV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME = unv_top
export DESIGN_NICKNAME = unv_top

# Reduced size for place and route
export VERILOG_FILES = $(addprefix $(UNV_ROOT)/,$(shell sed -e 's|//.*||' $(UNV_ROOT)/rtl/unv_full.f))
export VERILOG_DEFINES = -DUNV_RAM_MACROS
export VERILOG_TOP_PARAMS = NUM_IOQ 8 NUM_CTX 64 BUF_KIB 16
export SYNTH_HDL_FRONTEND = slang
export SDC_FILE = $(UNV_ROOT)/syn/unv_top.sdc

# SRAM macros
UNV_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 fakeram7_256x32 \
             fakeram7_128x64 fakeram7_2048x39 fakeram_512x8 fakeregfile_128x64 \
             fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(UNV_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.55
