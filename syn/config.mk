# OpenROAD flow configuration for Vergennes-HN on ASAP7
export PLATFORM = asap7
export DESIGN_NAME = vh_home
export DESIGN_NICKNAME = vh_home

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_FILES = $(shell sed -n 's|^rtl/|$(PROJECT_ROOT)/rtl/|p' $(PROJECT_ROOT)/rtl/vh_home.f)
export VERILOG_INCLUDE_DIRS = $(PROJECT_ROOT)/rtl/include
export VERILOG_TOP_PARAMS = SET_W $(SET_W)
export SDC_FILE = $(PROJECT_ROOT)/syn/constraint.sdc

# Arrays are not yet mapped to macros: memories past the flow's limit are cut to one row
export SYNTH_MOCK_LARGE_MEMORIES = 1

export CORNER = WC
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.5
export ADDER_MAP_FILE :=
