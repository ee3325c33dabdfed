# Synthesis and layout through the OpenROAD flow; run from the repository root as make synth or make pnr
PROJECT_ROOT := $(abspath ..)
SET_W ?= 10
WORK := $(PROJECT_ROOT)/build/syn_$(SET_W)
FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PROJECT_ROOT)/syn/config.mk \
  PROJECT_ROOT=$(PROJECT_ROOT) SET_W=$(SET_W) WORK_HOME=$(WORK) TMPDIR=/tmp

.PHONY: synth pnr

synth:
	$(FLOW) synth
	$(FLOW) floorplan
	@grep -h -A3 -i "worst slack\|tns" $(WORK)/reports/asap7/vh_home/base/2_floorplan_final.rpt 2>/dev/null || \
	  { echo "no timing report found"; exit 1; }

pnr:
	@echo "make pnr needs the arrays mapped to ASAP7 macros, which is not done yet"; exit 1
