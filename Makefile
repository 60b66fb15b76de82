# elver-seq checks: lint, test, elab, coverage, formal, mutants (per
# landing), synth, pnr, gls (before a release), clean. Lint and elab cover the
# sequencer, each companion block alone and the system top. All output goes
# under build/ or, for the OpenROAD flow, under FLOW_WORK outside the
# repository.

SHELL := bash
.SHELLFLAGS := -euo pipefail -c
# Yosys' abc hangs on a long TMPDIR; keep it short for every tool.
export TMPDIR := /tmp

TOP := elver_top
# Checker lists of the companion blocks on the system top, where they exist.
COMPANION_CHECKERS_F = $(wildcard rtl/checkers/hkmon_checkers.f rtl/checkers/tsync_checkers.f \
  rtl/checkers/mbist_checkers.f)
RTL_F := rtl/elver.f
CHECKERS_F := rtl/checkers/checkers.f
BUILD := build
FORMAT_FILES = $(shell find $(wildcard rtl tests/tb tests/unit formal) -name '*.sv' -o -name '*.svh' | sort)
NUM_CORES ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang lint-format test elab coverage formal synth pnr gls gls-bist clean

all: lint test elab

lint: lint-verilator lint-slang lint-format

lint-verilator:
	verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -f $(RTL_F)
	verilator --lint-only -Wall --top-module elver_drain_top rtl/lint/verilator.vlt rtl/lint/drain.vlt \
	  -f rtl/drain/drain.f
	verilator --lint-only -Wall --top-module elver_jtag_top rtl/lint/verilator.vlt -f rtl/jtag/jtag.f
	verilator --lint-only -Wall --top-module elver_tsync_top rtl/lint/verilator.vlt rtl/lint/tsync.vlt \
	  -f rtl/tsync/tsync.f
	verilator --lint-only -Wall --top-module elver_mbist_top rtl/lint/verilator.vlt rtl/lint/mbist.vlt \
	  -f rtl/mbist/mbist.f
	verilator --lint-only -Wall --top-module elver_sys_top rtl/lint/verilator.vlt rtl/lint/drain.vlt \
	  rtl/lint/tsync.vlt rtl/lint/mbist.vlt -f rtl/sys/sys.f
	verilator --lint-only -Wall --top-module elver_hkmon_top rtl/lint/verilator.vlt \
	  -f rtl/hkmon/hkmon.f

# The checkers are linted with the design they bind to.
lint-slang:
	slang --top $(TOP) -Werror -f $(RTL_F) $(if $(wildcard $(CHECKERS_F)),-f $(CHECKERS_F))
	slang --top elver_drain_top -Werror -f rtl/drain/drain.f -f rtl/checkers/drain_checkers.f
	slang --top elver_jtag_top -Werror -f rtl/jtag/jtag.f -f rtl/checkers/jtag_checkers.f
	slang --top elver_tsync_top -Werror -f rtl/tsync/tsync.f \
	  $(if $(wildcard rtl/checkers/tsync_checkers.f),-f rtl/checkers/tsync_checkers.f)
	slang --top elver_mbist_top -Werror -f rtl/mbist/mbist.f \
	  $(if $(wildcard rtl/checkers/mbist_checkers.f),-f rtl/checkers/mbist_checkers.f)
	slang --top elver_sys_top -Werror -f rtl/sys/sys.f -f $(CHECKERS_F) -f rtl/checkers/drain_checkers.f \
	  -f rtl/checkers/jtag_checkers.f -f rtl/checkers/sys_checkers.f $(foreach list,$(COMPANION_CHECKERS_F),-f $(list))
	slang --top elver_hkmon_top -Werror -f rtl/hkmon/hkmon.f \
	  $(if $(wildcard rtl/checkers/hkmon_checkers.f),-f rtl/checkers/hkmon_checkers.f)

# verible-verilog-format checks one file at a time; report every offender.
lint-format:
	@bad=0; for f in $(FORMAT_FILES); do \
	  verible-verilog-format --verify "$$f" || { echo "not formatted: $$f"; bad=1; }; \
	done; exit $$bad

test:
	python3 tests/run_tests.py

# RUN and ABORT over JTAG on the system top, in core edges after the TCK rise
# of bit 7 of the command byte, and the streaming rate (JTAG page, section
# "Figures"): builds the system bench tb_sys (also run by make test) and runs
# its JTAG scenarios that measure them.
JTAG_LATENCY_DIR := $(BUILD)/jtag_ver/latency
JTAG_LATENCY_SCENARIOS := jtag_basic jtag_busy_abort jtag_stream_rate
.PHONY: jtag-latency
jtag-latency:
	mkdir -p $(JTAG_LATENCY_DIR)
	verilator --binary --timing -j 2 --top-module tb_sys --timescale 1ps/1ps --x-initial unique \
	  --x-assign unique --assert -Wno-fatal -Wno-lint -Wno-style -CFLAGS -O1 -Mdir $(JTAG_LATENCY_DIR) \
	  -o tb_sys $$(grep -v '^//' tests/tb/tb_sys.f) > $(JTAG_LATENCY_DIR)/build.log 2>&1 \
	  || { grep '%Error' $(JTAG_LATENCY_DIR)/build.log | head -20; exit 1; }
	for s in $(JTAG_LATENCY_SCENARIOS); do \
	  $(JTAG_LATENCY_DIR)/tb_sys +scenario=$$s +verilator+rand+reset+2 +verilator+seed+7 \
	    > $(JTAG_LATENCY_DIR)/$$s.log 2>&1 || { grep -i 'fail\|error' $(JTAG_LATENCY_DIR)/$$s.log; exit 1; }; \
	  grep -q "^PASS tb_sys:$$s$$" $(JTAG_LATENCY_DIR)/$$s.log || exit 1; \
	done
	cat $(foreach s,$(JTAG_LATENCY_SCENARIOS),$(JTAG_LATENCY_DIR)/$(s).log) | grep '^MEASURE jtag_'

elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -s rtl/lint/elab.ys
	yosys -q -l $(BUILD)/elab/elab_drain.log -s rtl/lint/elab_drain.ys
	yosys -q -l $(BUILD)/elab/elab_jtag.log -s rtl/lint/elab_jtag.ys
	yosys -q -l $(BUILD)/elab/elab_tsync.log -s rtl/lint/elab_tsync.ys
	yosys -q -l $(BUILD)/elab/elab_mbist.log -s rtl/lint/elab_mbist.ys
	yosys -q -l $(BUILD)/elab/elab_sys.log -s rtl/lint/elab_sys.ys
	yosys -q -l $(BUILD)/elab/elab_hkmon.log -s rtl/lint/elab_hkmon.ys

# Line, branch and test-plan coverage of the RTL over the directed cases, a
# subset of the random programs and every unit bench; fails below 90%.
coverage:
	python3 tests/coverage/coverage.py --jobs $(NUM_CORES)

# One line per .sby. Only "DONE (PASS" with rc 0 passes: a failed proof or
# cover, UNKNOWN (induction not closed), TIMEOUT (each .sby sets one; the
# outer limit catches a hang), ERROR or a missing sby all fail.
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

# Deliberate one-line RTL faults (tests/mutants/mutants.tsv, demos.tsv), each
# applied to its own copy of the tree under build/mutants/; the test each
# names must fail on its copy (tests/mutants/README.md).
.PHONY: mutants
mutants:
	python3 tests/mutants/run_mutants.py --jobs $(NUM_CORES)

# The stock flow writes into its working folder, so it runs on a copy of the
# sources there; MAKEFLAGS of this make must not reach it. BLOCK names the top
# to build (flow/blocks/BLOCK.mk holds its settings); each block has its own
# working folder.
BLOCK ?= elver_top
FLOW_BLOCKS := $(basename $(notdir $(wildcard flow/blocks/*.mk)))
FLOW_ROOT ?= /tmp/elver_flow
FLOW_WORK ?= $(FLOW_ROOT)/$(BLOCK)
# Where the system top's flow leaves its netlists, for make gls-bist.
SYS_FLOW_RESULTS = $(FLOW_ROOT)/elver_sys_top/results/ihp-sg13g2/elver_sys/base
FLOW_NICKNAME = $(if $(filter elver_top,$(BLOCK)),elver,$(BLOCK:_top=))
FLOW_RESULTS = $(FLOW_WORK)/results/ihp-sg13g2/$(FLOW_NICKNAME)/base
FLOW_MAKE = cd $(FLOW_WORK) && env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f "$$FLOW_HOME/Makefile" \
  DESIGN_CONFIG=$(FLOW_WORK)/flow/blocks/$(BLOCK).mk NUM_CORES=$(NUM_CORES)
FLOW_COPY = mkdir -p $(FLOW_WORK) && rm -rf $(FLOW_WORK)/rtl $(FLOW_WORK)/flow $(FLOW_WORK)/results \
  $(FLOW_WORK)/logs $(FLOW_WORK)/reports $(FLOW_WORK)/objects && cp -r rtl flow $(FLOW_WORK)/
FLOW_OUT = $(BUILD)/$(1)/$(BLOCK)
FLOW_CHECK_BLOCK = @test -f flow/blocks/$(BLOCK).mk \
  || { echo "no flow settings for BLOCK=$(BLOCK); blocks: $(FLOW_BLOCKS)" >&2; exit 1; }

# Synthesis and floorplan, with a report of cells, area and worst paths.
synth:
	$(FLOW_CHECK_BLOCK)
	mkdir -p $(call FLOW_OUT,synth)
	$(FLOW_COPY)
	$(FLOW_MAKE) floorplan > $(CURDIR)/$(call FLOW_OUT,synth)/flow.log 2>&1 \
	  || { tail -40 $(CURDIR)/$(call FLOW_OUT,synth)/flow.log; exit 1; }
	$(FLOW_MAKE) ELVER_REPORT_STAGE=floorplan RUN_SCRIPT=$(FLOW_WORK)/flow/report.tcl run \
	  > $(CURDIR)/$(call FLOW_OUT,synth)/report.log 2>&1 || { tail -40 $(CURDIR)/$(call FLOW_OUT,synth)/report.log; exit 1; }
	sed -n '/^=== elver report/,$$p' $(call FLOW_OUT,synth)/report.log | tee $(call FLOW_OUT,synth)/report.txt
	grep -q '^=== elver report end' $(call FLOW_OUT,synth)/report.txt

# The whole flow through detailed routing and the final report; passes when
# flow/report.tcl finds every net routed, no router DRC violation and no
# negative setup or hold slack at either corner. For elver_top it then runs
# the gate-level test on the routed netlist (the only block with a gate-level
# bench).
pnr:
	$(FLOW_CHECK_BLOCK)
	mkdir -p $(call FLOW_OUT,pnr)
	$(FLOW_COPY)
	$(FLOW_MAKE) finish > $(CURDIR)/$(call FLOW_OUT,pnr)/flow.log 2>&1 \
	  || { tail -40 $(CURDIR)/$(call FLOW_OUT,pnr)/flow.log; exit 1; }
	$(FLOW_MAKE) ELVER_REPORT_STAGE=final RUN_SCRIPT=$(FLOW_WORK)/flow/report.tcl run \
	  > $(CURDIR)/$(call FLOW_OUT,pnr)/report.log 2>&1 || { tail -40 $(CURDIR)/$(call FLOW_OUT,pnr)/report.log; exit 1; }
	sed -n '/^=== elver report/,$$p' $(call FLOW_OUT,pnr)/report.log | tee $(call FLOW_OUT,pnr)/report.txt
	grep -q '^=== elver report end: PASS' $(call FLOW_OUT,pnr)/report.txt
	$(if $(filter elver_top,$(BLOCK)),$(MAKE) gls GLS_NETLIST=6_final.v,@echo "no gate-level bench for $(BLOCK)")

# Gate-level test from X: the C model writes the per-cycle stimulus and the
# pins it expects (tests/gls/gls_trace.c); tests/gls/tb_gls.sv applies and
# compares them, first on the RTL (Verilator, random initial state) so that a
# bench fault is not taken for a netlist fault, then on the flow's netlist in
# Icarus with the PDK's cell and SRAM models. GLS_NETLIST is 1_2_yosys.v
# (synthesized, left by make synth) or 6_final.v (routed, left by make pnr).
# It then runs make gls-bist on the system top's netlist.
GLS_NETLIST ?= 1_2_yosys.v
# The netlist of elver_sys_top on which make gls then runs the memory BIST
# (make gls-bist): the synthesized one unless given.
GLS_BIST_NETLIST ?= 1_2_yosys.v
GLS_STDCELL = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GLS_SRAM = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
GLS_MODELS = $(GLS_STDCELL)/sg13g2_udp.v $(GLS_STDCELL)/sg13g2_stdcell.v \
  $(GLS_SRAM)/RM_IHPSG13_2P_64x32_c2.v $(GLS_SRAM)/RM_IHPSG13_2P_64x22_c2.v \
  $(GLS_SRAM)/RM_IHPSG13_2P_core_behavioral_ideal.v

gls: override BLOCK = elver_top
gls:
	@test -f $(FLOW_RESULTS)/$(GLS_NETLIST) \
	  || { echo "no netlist $(FLOW_RESULTS)/$(GLS_NETLIST): run make synth or make pnr first" >&2; exit 1; }
	mkdir -p $(BUILD)/gls
	gcc -O2 -std=c11 -Wall -Itests/model tests/gls/gls_trace.c tests/model/elver_model.c \
	  -o $(BUILD)/gls/gls_trace
	$(BUILD)/gls/gls_trace $(BUILD)/gls/trace.txt | tee $(BUILD)/gls/trace.log
	verilator --binary --timing -j 2 --top-module tb_gls --timescale 1ns/1ps --x-initial unique \
	  --x-assign unique -Wno-fatal -Wno-lint -Wno-style -Mdir $(BUILD)/gls/rtl -o tb_gls \
	  $$(cat $(RTL_F)) tests/gls/tb_gls.sv > $(BUILD)/gls/rtl_build.log 2>&1 \
	  || { tail -20 $(BUILD)/gls/rtl_build.log; exit 1; }
	$(BUILD)/gls/rtl/tb_gls +trace=$(BUILD)/gls/trace.txt +verilator+rand+reset+2 +verilator+seed+1 \
	  | tee $(BUILD)/gls/rtl.log
	grep -q '^PASS tb_gls' $(BUILD)/gls/rtl.log
	iverilog -g2012 -gno-specify -s tb_gls -o $(BUILD)/gls/tb_gls.vvp $(GLS_MODELS) \
	  $(FLOW_RESULTS)/$(GLS_NETLIST) tests/gls/tb_gls.sv > $(BUILD)/gls/netlist_build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(BUILD)/gls/netlist_build.log | tail -20; exit 1; }
	vvp -n $(BUILD)/gls/tb_gls.vvp +trace=$(BUILD)/gls/trace.txt | tee $(BUILD)/gls/netlist.log
	grep -q '^PASS tb_gls' $(BUILD)/gls/netlist.log
	$(MAKE) gls-bist GLS_NETLIST=$(GLS_BIST_NETLIST)

# Gate-level memory BIST of the system top from X: tests/gls/tb_gls_bist.sv
# runs March C- over APB on each memory and background, first on the RTL
# (Verilator, random initial state), then on the flow's netlist of
# elver_sys_top in Icarus with the PDK's cell and SRAM models, so that the
# padding bits of the macros are tested too. Needs make synth
# BLOCK=elver_sys_top (1_2_yosys.v) or make pnr BLOCK=elver_sys_top
# (GLS_NETLIST=6_final.v).
gls-bist:
	@test -f $(SYS_FLOW_RESULTS)/$(GLS_NETLIST) \
	  || { echo "no netlist $(SYS_FLOW_RESULTS)/$(GLS_NETLIST): run make synth BLOCK=elver_sys_top first" >&2; exit 1; }
	mkdir -p $(BUILD)/gls_bist
	verilator --binary --timing -j 2 --top-module tb_gls_bist --timescale 1ns/1ps --x-initial unique \
	  --x-assign unique -Wno-fatal -Wno-lint -Wno-style -Mdir $(BUILD)/gls_bist/rtl -o tb_gls_bist \
	  $$(cat rtl/sys/sys.f) tests/gls/tb_gls_bist.sv > $(BUILD)/gls_bist/rtl_build.log 2>&1 \
	  || { tail -20 $(BUILD)/gls_bist/rtl_build.log; exit 1; }
	$(BUILD)/gls_bist/rtl/tb_gls_bist +verilator+rand+reset+2 +verilator+seed+1 | tee $(BUILD)/gls_bist/rtl.log
	grep -q '^PASS tb_gls_bist' $(BUILD)/gls_bist/rtl.log
	iverilog -g2012 -gno-specify -s tb_gls_bist -o $(BUILD)/gls_bist/tb.vvp $(GLS_MODELS) \
	  $(SYS_FLOW_RESULTS)/$(GLS_NETLIST) tests/gls/tb_gls_bist.sv > $(BUILD)/gls_bist/netlist_build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(BUILD)/gls_bist/netlist_build.log | tail -20; exit 1; }
	vvp -n $(BUILD)/gls_bist/tb.vvp | tee $(BUILD)/gls_bist/netlist.log
	grep -q '^PASS tb_gls_bist' $(BUILD)/gls_bist/netlist.log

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
	rm -rf $(BUILD)/elab $(BUILD)/formal $(BUILD)/synth $(BUILD)/test $(BUILD)/pnr $(BUILD)/gls \
	  $(BUILD)/coverage $(BUILD)/mutants $(BUILD)/drain_ver
	rm -rf $(foreach block,$(FLOW_BLOCKS),$(FLOW_ROOT)/$(block))
