# Vergennes-HN build, lint and test entry points
SHELL := /bin/bash
export TMPDIR ?= /tmp

BUILD ?= build
JOBS ?= $(shell nproc)
# Compiled testbench objects, shared by the test and mutant builds
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
# Layout runs at the reduced set count over the units and submodules of the README's layout
# table, in its order. The six large units are laid out by their submodules only.
SET_W_PNR ?= 6
PNR_UNITS ?= vh_egr vh_regs vh_ing vh_amo vh_excl vh_fence vh_ras vh_llt vh_cmp vh_arb \
  vh_trk_address vh_trk_request vh_trk_result vh_trk_pin vh_trk_cam vh_trk_p0 vh_trk_hold \
  vh_trk_restore vh_trk_progress vh_trk_pend vh_dir_stage \
  vh_sf_pipe vh_sf_bi \
  vh_dbuf_read vh_dbuf_arm vh_dbuf_place vh_dbuf_owe \
  vh_mem_wq vh_mem_rtn vh_mem_ev vh_mem_rows vh_mem_serve vh_mem_slots vh_mem_axi_addr \
  vh_lld_rtn vh_lld_fill vh_lld_scrub \
  vh_snp_jobs vh_snp_rsp vh_snp_send vh_snp_report

RTL_F := rtl/vh_home.f
CHK_F := rtl/vh_chk.f
# slang gives a bind the default net type of its target module, not of the bind, so the
# checker lint reads the whole design as one unit under `default_nettype none`
NETTYPE_VH := rtl/chk/vh_nettype.vh

.PHONY: all lint lint-verilator lint-verilator-full lint-verilator-pnr lint-verilator-chk \
  lint-slang lint-format test sweep coverage elab formal model mutants synth pnr gate clean

all: lint test elab

# The passes are independent, so they run side by side and the checker pass, the longest,
# sets the time. Each pass prints its messages in one piece.
LINT_PASSES := lint-verilator-full lint-verilator-pnr lint-verilator-chk lint-slang lint-format

lint:
	@$(MAKE) --no-print-directory -j$(words $(LINT_PASSES)) -Otarget $(LINT_PASSES)

lint-verilator: lint-verilator-full lint-verilator-pnr lint-verilator-chk

lint-verilator-full:
	verilator --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module vh_home

lint-verilator-pnr:
	verilator --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module vh_home -GSET_W=$(SET_W_PNR)

lint-verilator-chk:
	verilator --lint-only --assert -Wno-lint -Wno-style -Irtl/include -f $(RTL_F) -f $(CHK_F) \
	  --top-module vh_home

lint-slang:
	slang -q -Irtl/include -f $(RTL_F) --top vh_home
	slang -q -Irtl/include -f $(RTL_F) --top vh_home -G SET_W=$(SET_W_PNR)
	slang -q --single-unit -Irtl/include $(NETTYPE_VH) -f $(RTL_F) -f $(CHK_F) --top vh_home

lint-format:
	@fail=0; for f in $$(git ls-files '*.v' '*.sv' '*.svh' '*.vh'); do \
	  verible-verilog-format --verify $$f >/dev/null 2>&1 || { echo "not formatted: $$f"; fail=1; }; \
	done; exit $$fail

test:
	python3 scripts/run_tests.py --build $(BUILD) --jobs $(JOBS)

# Many seeds of every random test, outside CI, in a build of its own without coverage
sweep:
	python3 scripts/run_tests.py --build $(BUILD)/sweep --jobs $(JOBS) --no-units --no-coverage \
	  --list dv/tests/sweep.txt

# Merges the coverage files that `make test` leaves and checks them against the targets
coverage:
	python3 scripts/coverage.py --build $(BUILD)

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

formal:
	python3 scripts/run_formal.py --build $(BUILD)/formal --jobs $(JOBS)

model:
	python3 scripts/run_models.py --build $(BUILD)/model --threads $(JOBS)

# Both tables share one pool, so the top-level builds of either start first. A script
# ended by a signal prints nothing itself, so it is named here.
mutants:
	python3 scripts/mutants.py run --table dv/mutants/table.tsv --table dv/mutants/checkers.tsv \
	  --build $(BUILD)/mutants --jobs $(JOBS); rc=$$?; \
	if [ $$rc -gt 128 ]; then echo "mutants.py ended by signal $$((rc - 128))"; fi; \
	exit $$rc

synth:
	$(MAKE) -C syn synth $(if $(UNIT),UNIT=$(UNIT))

# A failed unit does not stop the others, and the target fails at the end naming it
pnr:
	@failed=""; for unit in $(or $(UNIT),$(PNR_UNITS)); do \
	  $(MAKE) -C syn pnr UNIT=$$unit SET_W=$(SET_W_PNR) || failed="$$failed $$unit"; \
	done; \
	if [ -n "$$failed" ]; then echo "make pnr failed:$$failed"; exit 1; fi

# Netlist of the slice at the layout set count: reset from unknown state and one top-level test
gate:
	$(MAKE) -C syn gate UNIT=vh_home SET_W=$(SET_W_PNR)

clean:
	rm -rf $(BUILD)
