# OpenROAD flow configuration for Vergennes-HN on ASAP7
export PLATFORM = asap7
# The slice, or one unit of it as top (make synth UNIT=vh_snp)
UNIT ?= vh_home
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(shell sed -n 's|^rtl/|$(PROJECT_ROOT)/rtl/|p' $(PROJECT_ROOT)/rtl/vh_home.f)
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl/include
export VERILOG_DEFINES = -D VH_ASAP7_MACROS
# Only units that have the set count take it
UNIT_FILE = $(shell grep -lE '^module $(UNIT)\b' $(VERILOG_FILES))
export VERILOG_TOP_PARAMS = $(if $(shell grep -lE 'parameter +SET_W\b' $(UNIT_FILE)),SET_W $(SET_W))
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc

# Map each unit on its own with the area script, because ABC on the flat slice,
# or with the speed script, runs for hours
export SYNTH_HIERARCHICAL = 1
export ABC_AREA = 1

# RAM macros behind vh_ram_1p and vh_ram_1r1w
MACROS = fakeram7_2048x39 fakeram_256x128 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Setup at the slow corner, hold at both
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION = 40
# The event log and the row store of vh_mem, the send side of vh_snp and the read side of
# the line buffers are little more than their register file macros, which are taller than
# the core that 40% gives them (vh_dbuf_read left 26 cells without a place beside them)
ifneq ($(filter $(UNIT),vh_mem_ev vh_mem_rows vh_snp_send vh_dbuf_read),)
export CORE_UTILIZATION = 25
endif
# The tracker issue stage, the address CAM and the pin masks have more pins than the
# perimeter of a 40% core holds (vh_trk_cam: 2,634 pins for 2,516 places)
ifneq ($(filter $(UNIT),vh_trk_p0 vh_trk_cam vh_trk_pin),)
export CORE_UTILIZATION = 30
endif
# The write data of the line buffer RAMs comes straight from the ports of vh_dbuf_read, so
# every one of about 1,400 macro data pins needs hold delay against the 50 ps macro hold
# time, which takes more buffers than the resizer's default cap of a unit this small
ifneq ($(filter $(UNIT),vh_dbuf_read),)
export PRE_CTS_TCL = $(PROJECT_ROOT)/syn/hold_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/syn/hold_repair.tcl
endif
export PLACE_DENSITY = 0.5
# The issue stage's pick runs from tracker set inputs to the issue index output, and the
# detailed route of that path came out 35 ps slower than the global route estimate that
# timing repair had closed, so repair aims for a margin on this unit
ifneq ($(filter $(UNIT),vh_trk_p0),)
export SETUP_SLACK_MARGIN = 50
endif
# Hold is repaired to a margin, because flops that write a register file macro directly
# otherwise end a few picoseconds short at the fast corner after routing (vh_amo, -2.8 ps)
export HOLD_SLACK_MARGIN = 25
export MACRO_PLACE_HALO = 2 2
export ADDER_MAP_FILE :=
