UNV_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# One unit of the reduced build, laid out alone (UNIT=unv_fetch)
ifeq ($(UNIT),)
$(error UNIT must name the unit to lay out)
endif

export PLATFORM = asap7
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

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

# The register files' views are rewritten with each M4 signal pin drawn 0.5 um into the macro
# and the M4 rails and blockage 0.1 um behind it, so that the router can drop a via from M5
# onto a pin clear of the blockage. The new views go to a folder of the unit in the flow's work
# folder, so that units laid out side by side do not share them.
UNV_REGFILES = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
UNV_VIEWS = $(abspath $(or $(WORK_HOME),.))/views/$(UNIT)
UNV_VIEWS_WRITTEN := $(shell python3 $(UNV_ROOT)/syn/regfile_pins.py --depth 0.5 --clearance 0.1 \
  --out $(UNV_VIEWS) $(foreach macro,$(UNV_REGFILES),$(FLOW_HOME)/platforms/asap7/lef/$(macro).lef) \
  && echo yes)
ifneq ($(UNV_VIEWS_WRITTEN),yes)
$(error register-file views were not written to $(UNV_VIEWS))
endif
export ADDITIONAL_LEFS = $(foreach macro,$(filter-out $(UNV_REGFILES),$(UNV_MACROS)), \
                           $(PLATFORM_DIR)/lef/$(macro).lef) \
                         $(foreach macro,$(UNV_REGFILES),$(UNV_VIEWS)/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(UNV_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# Macro placement
# The register files have every pin on M4 along one edge, three tracks apart. Each macro is
# placed on the M4 and M5 track grid so that every pin has a track through it, and the halo
# keeps cells and their M1 to M3 wiring clear of the pin edge.
export MACRO_PLACE_HALO = 4 4
export POST_MACRO_PLACE_TCL = $(UNV_ROOT)/syn/macro_snap.tcl

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
# unv_arb (3,739 ports) and unv_irq (4,207) have more ports than cells need die edge for, so
# their dies are sized by the pin places on M4 and M5
CORE_UTILIZATION_unv_arb = 2
CORE_UTILIZATION_unv_irq = 10
export CORE_UTILIZATION = $(or $(CORE_UTILIZATION_$(UNIT)),40)
export PLACE_DENSITY = 0.55

# Setup is repaired to a 20 ps margin, because detailed routing takes some picoseconds from
# paths that repair left just met after global routing (unv_cmd's mailbox SQE output ended
# 0.7 ps short with no margin).
export SETUP_SLACK_MARGIN = 20

# Hold is repaired to 5 ps, because detailed routing took up to 2 ps of hold slack at BC from
# paths that repair had left at zero after global routing. At 20 ps the repair of unv_irq
# reached its limit of buffers, a fifth of the cells, and left more unrepaired. unv_cmd ended
# 4.1 ps short at BC after repair to 5 ps, on an input path into its decode FIFO, so it is
# repaired to 15 ps.
HOLD_SLACK_MARGIN_unv_cmd = 15
# unv_dma ended 4.4 ps short at BC after repair to 5 ps, on its buffer read data input, where
# repair after global routing would not take the setup slack to mend it, so it is repaired
# to 15 ps as well.
HOLD_SLACK_MARGIN_unv_dma = 15
# unv_fw ended 0.6 ps short at BC after repair to 5 ps, so it is repaired to 15 ps too.
HOLD_SLACK_MARGIN_unv_fw = 15
export HOLD_SLACK_MARGIN = $(or $(HOLD_SLACK_MARGIN_$(UNIT)),5)

# The repair after the clock tree stops adding hold buffers at a fifth of the cells (the
# repair's default cap), which unv_dma, unv_pi and unv_fw reached with thousands of ends
# still short of hold. A hook runs hold repair once more where hold still misses the margin,
# with the cap raised to half of the cells.
export UNV_HOLD_BUFFER_PERCENT = 50
export POST_CTS_TCL = $(UNV_ROOT)/syn/hold_repair.tcl

# Slack of each corner, unrouted nets and size, for the layout check
export POST_FINAL_REPORT_TCL = $(UNV_ROOT)/syn/corner_report.tcl
