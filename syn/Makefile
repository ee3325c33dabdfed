# Synthesis and layout through the OpenROAD flow; run from the repository root as make synth or make pnr
PROJECT_ROOT := $(abspath ..)
SET_W ?= 10
UNIT ?= vh_home
WORK ?= $(PROJECT_ROOT)/build/syn/$(UNIT)_$(SET_W)
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
  PROJECT_ROOT=$(PROJECT_ROOT) SET_W=$(SET_W) UNIT=$(UNIT) WORK_HOME=$(WORK) TMPDIR=/tmp
REPORTS = $(WORK)/reports/asap7/$(UNIT)/base

.PHONY: synth pnr

synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(FLOW) synth
	$(FLOW) run RUN_SCRIPT=$(PROJECT_ROOT)/syn/timing.tcl RUN_LOG_NAME_STEM=1_3_timing \
	  > $(REPORTS)/synth_timing.rpt
	@cat $(REPORTS)/synth_timing.rpt

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	$(FLOW) finish
	$(FLOW) run RUN_SCRIPT=$(PROJECT_ROOT)/syn/signoff.tcl RUN_LOG_NAME_STEM=6_signoff

# Gate-level checks on the synthesized netlist (make gate from the root runs it at the
# reduced set count): reset from unknown state in Icarus with the cell library's own
# models, then one top-level test in Verilator on the netlist flattened to logic by Yosys
NETLIST = $(WORK)/results/asap7/$(UNIT)/base/1_2_yosys.v
GATE = $(PROJECT_ROOT)/build/gate
CELLS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v)
CELL_LIBS = $(filter-out %FAKE.lib,$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_*.lib*))
MACRO_MODELS = $(wildcard $(PROJECT_ROOT)/syn/models/*.v)
GATE_TEST ?= lat_llc_hit

.PHONY: gate

gate:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	test -f $(NETLIST) || $(FLOW) synth
	mkdir -p $(GATE)
	iverilog -g2012 -gno-specify -o $(GATE)/reset.vvp -I$(PROJECT_ROOT)/rtl/include \
	  $(PROJECT_ROOT)/dv/gate/tb_gate_reset.sv $(NETLIST) $(CELLS) $(MACRO_MODELS)
	vvp -n $(GATE)/reset.vvp | tee $(GATE)/reset.log
	grep -q "GATE RESET PASSED" $(GATE)/reset.log
	# An edge-triggered model of an asynchronous flop never sees a reset that is already
	# asserted at time zero, which happens behind the reset synchronizer when Verilator starts
	# it at a random value. async2sync makes each flop output follow its set and reset levels
	# at once, and the purge drops the cell pin aliases that flattening leaves behind.
	yosys -q -l $(GATE)/flatten.log -p "$(foreach lib,$(CELL_LIBS),read_liberty -ignore_miss_func $(lib);) \
	  read_verilog $(MACRO_MODELS); read_verilog $(NETLIST); hierarchy -check -top $(UNIT); proc; \
	  flatten; async2sync; opt_clean -purge; write_verilog -noattr $(GATE)/$(UNIT)_flat.v"
	# The netlist has its set count built in and no SET_W parameter left, so the override
	# on the tb_top instance is dropped rather than reported as an error. The model is
	# compiled without optimization because the compile, not the short test, takes the time.
	cd $(PROJECT_ROOT) && verilator --binary --timing --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
	  -Wno-PINNOTFOUND -Irtl/include -Idv/tb -DVH_GATE --x-assign unique --x-initial unique \
	  --output-split 5000 --output-groups 0 \
	  -f dv/tb/tb.f $(GATE)/$(UNIT)_flat.v --top-module tb_top -Mdir $(GATE)/obj \
	  -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O1 $(if $(shell command -v ccache),OBJCACHE=ccache)" \
	  -j $(or $(JOBS),2) > $(GATE)/build.log 2>&1
	$(GATE)/obj/Vtb_top +test=$(GATE_TEST) +seed=1 +sets=$$((1 << $(SET_W))) \
	  +verilator+rand+reset+2 | tee $(GATE)/test.log
	grep -q "TEST PASSED" $(GATE)/test.log && ! grep -q "TEST FAILED" $(GATE)/test.log
