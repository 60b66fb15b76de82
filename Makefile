# elver-seq checks: lint, test, elab (per landing), formal, synth (to
# floorplan), clean. Lint and elab cover the sequencer, each companion block
# alone and the system top. All output goes under build/ or, for the OpenROAD flow,
# under FLOW_WORK outside the repository.

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
# Yosys' abc hangs on a long TMPDIR; keep it short for every tool.
export TMPDIR := /tmp

TOP := elver_top
RTL_F := rtl/elver.f
CHECKERS_F := rtl/checkers/checkers.f
BUILD := build
FORMAT_FILES = $(shell find $(wildcard rtl tests/tb tests/unit formal) -name '*.sv' -o -name '*.svh' | sort)
FLOW_WORK ?= /tmp/elver_flow
NUM_CORES ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang lint-format test elab formal synth clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(RTL_F)
	verilator --lint-only -Wall --top-module elver_drain_top rtl/lint/verilator.vlt rtl/lint/drain.vlt \
	  -f rtl/drain/drain.f
	verilator --lint-only -Wall --top-module elver_jtag_top rtl/lint/verilator.vlt -f rtl/jtag/jtag.f
	verilator --lint-only -Wall --top-module elver_sys_top rtl/lint/verilator.vlt rtl/lint/drain.vlt \
	  -f rtl/sys/sys.f

# The checkers are linted with the design they bind to.
lint-slang:
	slang --top $(TOP) -Werror -f $(RTL_F) $(if $(wildcard $(CHECKERS_F)),-f $(CHECKERS_F))
	slang --top elver_drain_top -Werror -f rtl/drain/drain.f -f rtl/checkers/drain_checkers.f
	slang --top elver_jtag_top -Werror -f rtl/jtag/jtag.f
	slang --top elver_sys_top -Werror -f rtl/sys/sys.f -f $(CHECKERS_F) -f rtl/checkers/drain_checkers.f

# verible-verilog-format checks one file at a time; report every offender.
lint-format:
	@bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --verify "$$f" || { echo "not formatted: $$f"; bad=1; }; \
	done; exit $$bad

test:
	python3 tests/run_tests.py

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s rtl/lint/elab.ys
	yosys -q -l $(BUILD)/elab/elab_drain.log -s rtl/lint/elab_drain.ys
	yosys -q -l $(BUILD)/elab/elab_jtag.log -s rtl/lint/elab_jtag.ys
	yosys -q -l $(BUILD)/elab/elab_sys.log -s rtl/lint/elab_sys.ys

formal:
	@sbys=$$(ls formal/*.sby 2>/dev/null) || { echo "no formal/*.sby" >&2; exit 1; }; \
	mkdir -p $(BUILD)/formal; bad=0; \
	for f in $$sbys; do \
	  name=$$(basename "$$f" .sby); log=$(BUILD)/formal/$$name.log; start=$$(date +%s); rc=0; \
	  timeout -k 10 300 sby -f -d $(BUILD)/formal/$$name "$$f" > "$$log" 2>&1 || rc=$$?; \
	  status=$$(sed -n 's/.*DONE (\([A-Z]*\), rc=.*/\1/p' "$$log" | tail -n 1); \
	  secs=$$(( $$(date +%s) - start )); \
	  if [ "$$rc" -eq 0 ] && [ "$$status" = PASS ]; then echo "PASS $$f ($$secs s)"; \
	  else echo "FAIL $$f: $${status:-no result} (rc $$rc, $$secs s, $$log)"; bad=1; fi; \
	done; exit $$bad

# The stock flow writes into its working folder, so it runs on a copy of the
# sources there; MAKEFLAGS of this make must not reach it.
synth:
	mkdir -p $(FLOW_WORK) $(BUILD)/synth
	rm -rf $(FLOW_WORK)/rtl $(FLOW_WORK)/flow $(FLOW_WORK)/results $(FLOW_WORK)/logs \
	  $(FLOW_WORK)/reports $(FLOW_WORK)/objects
	cp -r rtl flow $(FLOW_WORK)/
	cd $(FLOW_WORK) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$$FLOW_HOME/Makefile" \
	  DESIGN_CONFIG=$(FLOW_WORK)/flow/config.mk NUM_CORES=$(NUM_CORES) floorplan \
	  > $(CURDIR)/$(BUILD)/synth/flow.log 2>&1 || { tail -40 $(CURDIR)/$(BUILD)/synth/flow.log; exit 1; }
	cd $(FLOW_WORK) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$$FLOW_HOME/Makefile" \
	  DESIGN_CONFIG=$(FLOW_WORK)/flow/config.mk RUN_SCRIPT=$(FLOW_WORK)/flow/report.tcl run \
	  > $(CURDIR)/$(BUILD)/synth/report.log 2>&1 || { tail -40 $(CURDIR)/$(BUILD)/synth/report.log; exit 1; }
	sed -n '/^=== elver report/,$$p' $(BUILD)/synth/report.log | tee $(BUILD)/synth/report.txt
	grep -q '^=== elver report end' $(BUILD)/synth/report.txt

# Drain engine throughput (drain engine specification, section 9): sustained
# records per second with back-to-back SAMPLE records at 0 and 4 wait states,
# burst latency and FIFO level; fails on an overflow or a missed bound.
DRAIN_RATE_DIR := $(BUILD)/drain_ver/rate
.PHONY: drain-rate
drain-rate:
	mkdir -p $(DRAIN_RATE_DIR)
	verilator --binary --timing -j 2 --top-module tb_drain --timescale 1ps/1ps \
	  --x-initial unique --x-assign unique --assert -Wno-fatal -Wno-lint -Wno-style \
	  -Mdir $(DRAIN_RATE_DIR) -o tb_drain $$(cat tests/unit/tb_drain.f) \
	  > $(DRAIN_RATE_DIR)/build.log 2>&1 || { tail -20 $(DRAIN_RATE_DIR)/build.log; exit 1; }
	$(DRAIN_RATE_DIR)/tb_drain +rate_only +verilator+rand+reset+2 > $(DRAIN_RATE_DIR)/run.log 2>&1 \
	  || { tail -20 $(DRAIN_RATE_DIR)/run.log; exit 1; }
	grep '^MEASURE' $(DRAIN_RATE_DIR)/run.log
	grep -q '^PASS tb_drain' $(DRAIN_RATE_DIR)/run.log

# Only the folders these targets write: build/ also holds other work.
clean:
	rm -rf $(BUILD)/elab $(BUILD)/formal $(BUILD)/synth $(BUILD)/test
	rm -rf $(FLOW_WORK)/rtl $(FLOW_WORK)/flow $(FLOW_WORK)/results $(FLOW_WORK)/logs \
	  $(FLOW_WORK)/reports $(FLOW_WORK)/objects
