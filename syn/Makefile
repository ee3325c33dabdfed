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
