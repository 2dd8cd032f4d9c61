# Testbench dv/tb/<name>/: Verilator argument file tb.f (paths from the repo root) with top module tb_<name>,
# or test.py run by python3 from the repo root. A test passes if it exits 0 and prints a line PASS.
# A file plusargs beside tb.f holds the test's run-time arguments. Tests whose tb.f files expand to
# the same arguments share one build (dv/run_tests.sh).
# Every build file rtl/*.f names its top modules on its first line, as "// top: name ...".

SHELL := bash
export TMPDIR ?= /tmp

BUILD ?= build
JOBS ?= $(shell nproc)
TESTS := $(sort $(patsubst dv/tb/%/,%,$(dir $(wildcard dv/tb/*/tb.f dv/tb/*/test.py))))
T ?= $(TESTS)
FILELISTS ?= $(wildcard rtl/*.f)
MUTANT_UNITS ?= common fe smem code lane loop time dma regs top acq lock epoch

# One test gets every core for its C++ build; a full run spreads them over the tests.
export BUILD_JOBS ?= $(if $(filter 1,$(words $(T))),$(JOBS),2)
export TOP_BUILD_JOBS ?= $(JOBS)
export BUILD

tops = $(shell sed -n '1s|^// top:||p' $(1))

.PHONY: all lint test elab cdc coverage formal formal-ci mutants mutant-proof mutant-miter clean FORCE

all: lint test elab

# LINT
RTL_SOURCES = $(shell find rtl -name '*.sv' | sort)

lint: $(patsubst rtl/%.f,$(BUILD)/lint/%.ok,$(FILELISTS)) $(BUILD)/lint/format.ok cdc

$(BUILD)/lint/%.ok: rtl/%.f FORCE
	@mkdir -p $(@D)
	@tops="$(call tops,$<)"; test -n "$$tops" || { echo "$<: no top line"; exit 1; }; \
	for top in $$tops; do \
	  echo "lint $< $$top"; \
	  verilator --lint-only --quiet -Wall -f $< --top-module $$top || exit 1; \
	done; \
	slang -f $< $$(printf -- '--top %s ' $$tops) -Werror --error-limit 50 -q || exit 1
	@touch $@

# Verible formatting at its default flags, one file per call as --verify takes one. A file that
# does not parse, or is missing, returns 0 with a message, so any output fails the check too.
$(BUILD)/lint/format.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@command -v verible-verilog-format > /dev/null || { echo "verible-verilog-format not found"; exit 1; }
	@test -n "$(RTL_SOURCES)" || { echo "no RTL sources"; exit 1; }
	@echo "format $(words $(RTL_SOURCES)) RTL files"; \
	status=0; for file in $(RTL_SOURCES); do \
	  out=$$(verible-verilog-format --verify $$file 2>&1) && test -z "$$out" || \
	    { echo "$${out:-$$file: verible-verilog-format failed}" | head -n 5; status=1; }; \
	done; exit $$status
	@touch $@

# CLOCK DOMAINS
# Yosys with slang flattens each build of CDC_TOPS and checks the clock of every register and
# every path between the core and the sample clocks (dv/cdc/clock_domains.tcl). A Yosys error,
# a finding or a report line that the script did not write fails the check. The crossings of
# dv/cdc/planted.txt, each planted in a copy of rtl/, must all be reported. make lint runs it.
CDC_TOPS = nen_fe nen_top

cdc: $(patsubst %,$(BUILD)/cdc/%.ok,$(CDC_TOPS)) $(BUILD)/cdc/planted.ok

$(BUILD)/cdc/%.ok: rtl/%.f FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@yosys -q -l $(@D)/$*.log -p "tcl dv/cdc/clock_domains.tcl $< $*" > $(@D)/$*.report 2>&1; \
	  status=$$?; head -n 60 $(@D)/$*.report; \
	  test $$status -eq 0 && grep -qx 'cdc $*: PASS' $(@D)/$*.report && \
	    ! grep -v -E '^cdc $*( finding)?: ' $(@D)/$*.report
	@touch $@

$(BUILD)/cdc/planted.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@dv/cdc/planted.sh
	@touch $@

# TESTS
# The first test of the shared top-level bench goes first, so its long build overlaps the unit
# tests, and its other tests go last, so none holds a job slot waiting for that build.
top_tests = $(shell dv/run_tests.sh top $(T))
test_order = $(firstword $(top_tests)) $(filter-out $(top_tests),$(T)) $(wordlist 2,$(words $(top_tests)),$(top_tests))

test:
	@rm -f $(patsubst %,$(BUILD)/tests/%.result,$(T))
	@$(MAKE) --no-print-directory -k -j$(JOBS) $(patsubst %,$(BUILD)/tests/%.result,$(test_order)) || true
	@dv/run_tests.sh summary $(T)

$(BUILD)/tests/%.result: FORCE
	@dv/run_tests.sh run $*

# ELABORATION
elab: $(patsubst rtl/%.f,$(BUILD)/elab/%.ok,$(FILELISTS))

$(BUILD)/elab/%.ok: rtl/%.f FORCE
	@mkdir -p $(@D)
	@for top in $(call tops,$<); do \
	  echo "elab $< $$top"; \
	  log=$(@D)/$*.$$top.log; \
	  yosys -q -l $$log -p "read_slang -f $< --top $$top; \
	    hierarchy -check -top $$top; proc; flatten; check -assert; \
	    select -assert-none t:\$$dlatch t:\$$adlatch t:\$$sr t:\$$dlatchsr; \
	    write_rtlil $(@D)/$*.$$top.il" >/dev/null 2>&1 || \
	    { grep -E -A4 'Warning|ERROR|error:|Selection contains' $$log | tail -n 40; exit 1; }; \
	  awk '/^ *cell \$$buf/ { buf = 1; undriven = 0 } /^ *end$$/ { buf = 0 } \
	    buf && /connect \\A .*[0-9]+'"'"'[01]*x/ { undriven = 1 } \
	    buf && undriven && /connect \\Y/ { bad = 1; sub(/^ *connect \\Y /, ""); print "undriven net: " $$0 } \
	    END { exit bad }' $(@D)/$*.$$top.il || exit 1; \
	done
	@touch $@

# COVERAGE
# make test builds every test with coverage and writes its data beside its result. The shared
# top-level build counts only rtl/top, rtl/regs and the bound cover points (dv/cover/nen_top_coverage.vlt),
# because every other file is measured by its unit tests. Tests whose data are missing or older
# than their sources run again, then the data of all of them are merged.
COVERAGE_TESTS ?= $(shell dv/coverage.sh tests)

coverage:
	@stale="$$(dv/coverage.sh stale $(BUILD)/tests $(COVERAGE_TESTS))"; \
	  if test -n "$$stale"; then \
	    echo "coverage: running" $$stale; \
	    $(MAKE) --no-print-directory test T="$$(echo $$stale)" || true; \
	  fi
	@status=0; dv/run_tests.sh summary $(COVERAGE_TESTS) >/dev/null || \
	  { dv/run_tests.sh summary $(COVERAGE_TESTS); status=1; }; \
	  dv/coverage.sh report $(BUILD)/tests $(BUILD)/coverage $(COVERAGE_TESTS) || status=1; \
	  exit $$status

# FORMAL
# Proofs in SymbiYosys, each task named <sby file>_<task>. formal runs every task at its full
# depth, outside CI. formal-ci runs the same properties, the bounded ones at the reduced depths of
# the _ci tasks stated in the .sby files, longest first. A failed, undecided or erroring task fails
# the target.
FORMAL_FULL = sched_order sched_release sched_wait sched_cover cmdq_safety cmdq_cover
FORMAL_CI = sched_wait_ci cmdq_cover sched_release_ci cmdq_safety_ci sched_order sched_cover_ci
FORMAL_JOBS ?= 2

formal_file = $(firstword $(subst _, ,$(1)))

formal:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(patsubst %,$(BUILD)/formal/%.ok,$(FORMAL_FULL))

formal-ci:
	@$(MAKE) --no-print-directory -k -j$(FORMAL_JOBS) $(patsubst %,$(BUILD)/formal/%.ok,$(FORMAL_CI))

$(BUILD)/formal/%.ok: FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@file=$(call formal_file,$*); task=$(patsubst $(call formal_file,$*)_%,%,$*); \
	  sby -f -d $(BUILD)/formal/$* dv/formal/$$file.sby $$task > $(BUILD)/formal/$*.log 2>&1; \
	  status=$$?; \
	  echo "formal $$file $$task: $$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $(BUILD)/formal/$*.log | tail -n 1)" \
	    "$$(sed -n 's/.*process time .*(\([0-9]*\))$$/\1 s processor time/p' $(BUILD)/formal/$*.log | tail -n 1)"; \
	  if test $$status -ne 0 || ! grep -q 'DONE (PASS, rc=0)' $(BUILD)/formal/$*.log; then \
	    grep -E 'Assert failed|Unreached cover|ERROR|error:|summary:' $(BUILD)/formal/$*.log | tail -n 20; exit 1; \
	  fi
	@touch $@

# MUTANTS
mutants:
	@MUTANT_UNITS="$(MUTANT_UNITS)" dv/mutants/run.sh

# Equivalence proof of one mutant with eqy, outside CI, e.g.
# make mutant-proof ID=m032 TOP=nen_acq_fft_rom LIST=rtl/nen_acq_fft.f
mutant-proof:
	@dv/mutants/equiv.sh $(ID) $(TOP) $(LIST) $(BOXES)

# Equivalence of one mutant on a miter of both copies in SymbiYosys, k-induction to DEPTH, outside CI, e.g.
# make mutant-miter ID=m007 TOP=nen_dma_rings LIST=rtl/nen_dma.f DEPTH=3 HIDE="cand_len_q*" BOXES="nen_ram_1r1w*"
mutant-miter:
	@dv/mutants/miter.sh $(ID) $(TOP) $(LIST) $(DEPTH) "$(HIDE)" $(VIEW) $(if $(BOXES),-- $(BOXES))

clean:
	rm -rf $(BUILD)

FORCE:

# SYNTHESIS AND LAYOUT
# Both targets drive the OpenROAD flow scripts in FLOW_HOME with syn/config.mk. Without
# rtl/nen_top.f, make synth takes every build file whose top line names the file's own unit.
SYN_BUILD ?= $(BUILD)/syn
SYN_WORK = $(abspath $(SYN_BUILD))/flow
NUM_CORES ?= $(JOBS)
unit_builds = $(foreach f,$(FILELISTS),$(if $(filter $(basename $(notdir $(f))),$(call tops,$(f))),$(basename $(notdir $(f)))))
SYNTH_BLOCKS ?= $(if $(wildcard rtl/nen_top.f),nen_top,$(unit_builds))
BLOCK ?=
CFG ?=

orfs = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYN_WORK) NEN_BLOCK=$(1) NEN_CFG=$(CFG) \
  NUM_CORES=$(NUM_CORES) TMPDIR=/tmp
syn_dirs = $(SYN_WORK)/reports/asap7/$(1)/base $(SYN_WORK)/logs/asap7/$(1)/base

.PHONY: synth pnr check-flow

check-flow:
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || \
	  { echo "FLOW_HOME must point to the OpenROAD flow scripts"; exit 1; }

synth: check-flow
	@mkdir -p $(SYN_BUILD)
	@rm -f $(SYN_BUILD)/synth_summary.txt
	@status=0; \
	for block in $(SYNTH_BLOCKS); do \
	  echo "synth $$block"; \
	  log=$(SYN_BUILD)/$$block.synth.log; \
	  start=$$(date +%s); \
	  $(call orfs,$$block) clean_synth > $$log 2>&1; \
	  $(call orfs,$$block) synth >> $$log 2>&1 && \
	  $(call orfs,$$block) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl NEN_STAGE=synth \
	    RUN_LOG_NAME_STEM=synth_timing >> $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  syn/summary.sh synth $$block$(if $(CFG),:$(CFG)) $(call syn_dirs,$$block) $$(( $$(date +%s) - start )) \
	    >> $(SYN_BUILD)/synth_summary.txt 2>&1 || status=1; \
	done; \
	cat $(SYN_BUILD)/synth_summary.txt; \
	exit $$status

pnr: check-flow
	@test -n "$(BLOCK)" || { echo "usage: make pnr BLOCK=<unit>"; exit 1; }
	@mkdir -p $(SYN_BUILD)
	@set -o pipefail; \
	  log=$(SYN_BUILD)/$(BLOCK).pnr.log; \
	  start=$$(date +%s); \
	  $(call orfs,$(BLOCK)) clean_all > $$log 2>&1; \
	  $(call orfs,$(BLOCK)) finish >> $$log 2>&1 && \
	  $(call orfs,$(BLOCK)) run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl NEN_STAGE=pnr \
	    RUN_LOG_NAME_STEM=pnr_timing >> $$log 2>&1 || { tail -20 $$log; exit 1; }; \
	  syn/summary.sh pnr $(BLOCK)$(if $(CFG),:$(CFG)) $(call syn_dirs,$(BLOCK)) $$(( $$(date +%s) - start )) \
	    2>&1 | tee $(SYN_BUILD)/$(BLOCK).pnr_summary.txt

# GATE LEVEL
# The top at NEN_CFG_SMALL is synthesized by the flow above into its own folder. Its netlist is then
# written as plain gates and flops from the cell functions of the PDK's Liberty files, and the
# macros keep the models of rtl/common/sim. gate-track runs a scenario of the shared top-level bench
# on it in Verilator, and gate-reset checks in Icarus that it leaves reset from X with every control
# output known. Outside CI.
GATE_DIR = $(abspath $(BUILD))/gate
GATE_SYN = $(GATE_DIR)/syn
GATE_NETLIST = $(GATE_SYN)/flow/results/asap7/nen_top/base/1_2_yosys.v
GATE_GATES = $(GATE_DIR)/nen_top_netlist.v
GATE_PARTS = $(GATE_DIR)/nen_top_parts.v
GATE_SCENARIO ?= gate
GATE_MS ?= 2
gate_libs = $(shell $(call orfs,nen_top) print-$(1) | sed -n 's/^$(1): //p')

.PHONY: gate gate-netlist gate-track gate-reset gate-rtl gate-cells

gate: gate-reset gate-track

gate-netlist: $(GATE_GATES) $(GATE_PARTS)

$(GATE_NETLIST): | check-flow
	@$(MAKE) --no-print-directory synth SYNTH_BLOCKS=nen_top CFG=NEN_CFG_SMALL SYN_BUILD=$(GATE_SYN) || true
	@test -f $@ || { echo "no netlist $@"; exit 1; }

# Verilator takes the netlist as one flat module. Icarus takes it spread over modules of a few
# thousand cells, because its build time grows with the square of a module's statements.
$(GATE_GATES) $(GATE_PARTS): $(GATE_NETLIST) syn/gate_netlist.py
	@grep -q "^nen_top:NEN_CFG_SMALL synth:" $(GATE_SYN)/synth_summary.txt || \
	  { echo "$(GATE_SYN)/synth_summary.txt does not name the NEN_CFG_SMALL run"; exit 1; }
	@echo "gate netlist $(notdir $@) from the cell functions"
	@python3 syn/gate_netlist.py $(if $(filter $(GATE_PARTS),$@),parts,flat) $< nen_top nen_top_netlist $@ \
	  $(call gate_libs,WC_NLDM_LIB_FILES) || { rm -f $@; exit 1; }

# The netlist's C++ (about 550 MB) is split into files of 20,000 statements and compiled at a low
# optimization level. Verilator only writes it, and make compiles it afterwards, so the 4.8 GB of
# the Verilator run are free again before the compilers start.
gate-track: $(GATE_GATES)
	@{ sed -e 's|^-f rtl/nen_top.f$$|-f rtl/nen_regs.f|' -e '\|^-f dv/cover/|d' -e '\|^dv/cover/|d' dv/tb/top_env/top.f; \
	  echo "+define+NEN_GATE"; echo "-f rtl/common/sim/macros.f"; echo "dv/gate/nen_top.sv"; \
	  echo "$(GATE_GATES)"; } > $(GATE_DIR)/top.f
	@echo "gate build of the shared top-level bench"
	@verilator --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style --x-initial unique \
	  --x-assign unique -O2 --timescale 1ns/1ps --top-module tb_top --output-split 20000 \
	  -Mdir $(GATE_DIR)/track -o Vtb_top -f $(GATE_DIR)/top.f > $(GATE_DIR)/track.build.log 2>&1 && \
	  $(MAKE) --no-print-directory -C $(GATE_DIR)/track -f Vtb_top.mk -j 2 OPT_FAST=-O1 OPT_SLOW=-O0 Vtb_top \
	  >> $(GATE_DIR)/track.build.log 2>&1 || { tail -n 20 $(GATE_DIR)/track.build.log; exit 1; }
	@$(GATE_DIR)/track/Vtb_top +verilator+rand+reset+2 +verilator+seed+1 +scenario=$(GATE_SCENARIO) \
	  +run_ms=$(GATE_MS) > $(GATE_DIR)/track.log 2>&1; status=$$?; tail -n 4 $(GATE_DIR)/track.log; \
	  test $$status -eq 0 && grep -qx "PASS" $(GATE_DIR)/track.log

# Every standard cell of the netlist as the rewrite renders it against Yosys's own reading of the
# Liberty files, on random inputs in Icarus.
gate-cells: $(GATE_NETLIST)
	@python3 syn/gate_cells.py $< $(GATE_DIR)/cells $(call gate_libs,WC_NLDM_LIB_FILES) \
	  > $(GATE_DIR)/cells.log 2>&1; status=$$?; tail -n 3 $(GATE_DIR)/cells.log; test $$status -eq 0

# The shared top-level bench on the RTL at NEN_CFG_SMALL, built in folder $(1) as $(1)/rtl/Vtb_top
small_bench = mkdir -p $(1) && { cat dv/tb/top_env/top.f; echo "+define+NEN_GATE"; } > $(1)/rtl.f && \
  dv/run_tests.sh build tb_top $(1)/rtl.f $(1)/rtl --top-module tb_top > $(1)/rtl.build.log 2>&1 || \
  { tail -n 20 $(1)/rtl.build.log; exit 1; }

# The same scenario on the RTL at NEN_CFG_SMALL, as the reference for gate-track.
gate-rtl:
	@$(call small_bench,$(GATE_DIR))
	@$(GATE_DIR)/rtl/Vtb_top +verilator+rand+reset+2 +verilator+seed+1 +scenario=$(GATE_SCENARIO) \
	  +run_ms=$(GATE_MS) > $(GATE_DIR)/rtl.log 2>&1; status=$$?; tail -n 4 $(GATE_DIR)/rtl.log; \
	  test $$status -eq 0 && grep -qx "PASS" $(GATE_DIR)/rtl.log

gate-reset: $(GATE_PARTS)
	@verilator --binary -Wno-fatal -Wno-lint -Wno-style -Mdir $(GATE_DIR)/fields \
	  --top-module gate_fields rtl/nen_pkg.sv dv/gate/gate_fields.sv > $(GATE_DIR)/fields.log 2>&1 || \
	  { tail -n 20 $(GATE_DIR)/fields.log; exit 1; }
	@set -o pipefail; $(GATE_DIR)/fields/Vgate_fields | grep '^`define' > $(GATE_DIR)/gate_fields.vh
	@awk -f dv/gate/stage_nets.awk $(GATE_PARTS) > $(GATE_DIR)/gate_stage.vh
	@echo "gate reset from X in Icarus"
	@iverilog -g2012 -I $(GATE_DIR) -o $(GATE_DIR)/reset.vvp -s tb_gate_reset dv/gate/tb_gate_reset.sv \
	  $(GATE_PARTS) $$(sed 's|^|$(CURDIR)/|' rtl/common/sim/macros.f) > $(GATE_DIR)/reset.build.log 2>&1 || \
	  { tail -n 20 $(GATE_DIR)/reset.build.log; exit 1; }
	@! grep -i "padding\|width mismatch" $(GATE_DIR)/reset.build.log
	@vvp -n $(GATE_DIR)/reset.vvp > $(GATE_DIR)/reset.log 2>&1; status=$$?; tail -n 4 $(GATE_DIR)/reset.log; \
	  test $$status -eq 0 && grep -qx "PASS" $(GATE_DIR)/reset.log

# TOP LEVEL AT NEN_CFG_SMALL
# Tests of the shared top-level bench, named without their top_ prefix, on one build of the bench
# at NEN_CFG_SMALL (the build of gate-rtl, in its own folder). Each runs with the arguments of its
# plusargs file, writes its own log and passes on exit 0 with a line PASS. Outside CI, e.g.
# make top-small TOP_SMALL="cmd_order event_order" TOP_SMALL_JOBS=2
TOP_SMALL ?= smoke cmds epoch epoch_set iface_fe iface_time cmd_restart cmd_loss cmd_order event_order \
  notch_snap fe_core_reset epoch_commit epoch_strobe epoch_far
TOP_SMALL_DIR = $(BUILD)/top_small
TOP_SMALL_JOBS ?= 1
TOP_SMALL_TIMEOUT ?= 3600

.PHONY: top-small
top-small:
	@echo "build of the shared top-level bench at NEN_CFG_SMALL"
	@$(call small_bench,$(TOP_SMALL_DIR))
	@rm -f $(patsubst %,$(TOP_SMALL_DIR)/%.result,$(TOP_SMALL))
	@$(MAKE) --no-print-directory -k -j$(TOP_SMALL_JOBS) $(patsubst %,$(TOP_SMALL_DIR)/%.result,$(TOP_SMALL)) || true
	@status=0; for name in $(TOP_SMALL); do \
	  read -r outcome seconds < $(TOP_SMALL_DIR)/$$name.result 2>/dev/null || { outcome=MISSING; seconds=0; }; \
	  log=$(TOP_SMALL_DIR)/$$name.log; \
	  if test "$$outcome" = PASS; then detail=$$(grep -E '^[0-9]+ checks, [0-9]+ cycles' $$log | tail -n 1); \
	  else status=1; detail=$$(grep -m 1 -E 'Fatal|Error|FAILED|Assertion|no plusargs' $$log || tail -n 1 $$log); fi; \
	  printf '%-8s %-16s %6ss  %s\n' "$$outcome" "$$name" "$$seconds" "$$detail"; \
	done; exit $$status

$(TOP_SMALL_DIR)/%.result: FORCE
	@start=$$(date +%s); log=$(TOP_SMALL_DIR)/$*.log; \
	  if test -f dv/tb/top_$*/plusargs; then \
	    timeout $(TOP_SMALL_TIMEOUT) $(TOP_SMALL_DIR)/rtl/Vtb_top +verilator+rand+reset+2 +verilator+seed+1 \
	      $$(cat dv/tb/top_$*/plusargs) > $$log 2>&1; status=$$?; \
	  else echo "no plusargs file dv/tb/top_$*/plusargs" > $$log; status=10; fi; \
	  if test $$status -eq 0 && grep -qxE 'PASS[[:space:]]*' $$log; then outcome=PASS; \
	  elif test $$status -eq 124; then outcome=TIMEOUT; else outcome=FAIL; fi; \
	  echo "$$outcome $$(( $$(date +%s) - start ))" > $@

# LONG RUNS
# The 500 seeded acquisition trials against the float search. make test runs the first 10 of them (acq_trials).
ACQ_TRIALS ?= 500
ACQ_TRIAL_JOBS ?= 4

.PHONY: acq-trials
acq-trials:
	@ACQ_TRIALS=$(ACQ_TRIALS) ACQ_TRIAL_JOBS=$(ACQ_TRIAL_JOBS) python3 dv/tb/acq_trials/test.py

# Top-level runs far past the CI time aim. make test runs the same configurations over a short
# slice. The long runs build the bench again at -Os in LONG_DIR, from the build file of the test
# that names the shared build (dv/run_tests.sh name NAME gives it), so the top-level long runs share
# one build and Verilator finds it up to date after the first. top-50ms runs band 0 at +100 ppm with
# band 1 at -100 ppm and at +100 ppm side by side for LONG_MS milliseconds; top-r1 runs R1_MS
# milliseconds of the all-channel update latency measurement.
LONG_MS ?= 50
R1_MS ?= 20
LONG_DIR = $(BUILD)/long

long_name = $(shell dv/run_tests.sh name $(1))
long_build = OPT_FAST=-Os dv/run_tests.sh build $(call long_name,$(1)) dv/tb/$(call long_name,$(1))/tb.f \
  $(LONG_DIR)/$(call long_name,$(1)) > $(LONG_DIR)/$(call long_name,$(1)).build.log 2>&1 || \
  { tail -n 20 $(LONG_DIR)/$(call long_name,$(1)).build.log; exit 1; }
long_run = $(LONG_DIR)/$(call long_name,$(1))/V$(call long_name,$(1)) +verilator+rand+reset+2 +verilator+seed+1 \
  $(strip $(file < dv/tb/$(1)/plusargs))

.PHONY: top-50ms top-r1

top-50ms:
	@mkdir -p $(LONG_DIR)
	@$(call long_build,top_50ms)
	@$(call long_run,top_50ms) +run_ms=$(LONG_MS) > $(LONG_DIR)/top_50ms_slow.log 2>&1 & \
	  $(call long_run,top_50ms) +run_ms=$(LONG_MS) +both_fast > $(LONG_DIR)/top_50ms_fast.log 2>&1 & \
	  wait
	@status=0; for log in $(LONG_DIR)/top_50ms_slow.log $(LONG_DIR)/top_50ms_fast.log; do \
	  grep -E '^all-channel run' $$log; grep -qxE 'PASS[[:space:]]*' $$log || { tail -n 5 $$log; status=1; }; \
	done; exit $$status

top-r1:
	@mkdir -p $(LONG_DIR)
	@$(call long_build,top_r1)
	@$(call long_run,top_r1) +r1_ms=$(R1_MS) > $(LONG_DIR)/top_r1.log 2>&1; \
	  grep -E '^R1:' $(LONG_DIR)/top_r1.log; grep -qxE 'PASS[[:space:]]*' $(LONG_DIR)/top_r1.log || \
	  { tail -n 5 $(LONG_DIR)/top_r1.log; exit 1; }

.PHONY: top-acq
# The acquisition target job of top_acq: one C/A PRN, 41 bins 500 Hz apart from -10 kHz, 2,048 points
# and ten 1 ms non-coherent sums, with the search cycles against 2.0 million. make test searches bins
# 20 to 26 of the same grid.
top-acq:
	@mkdir -p $(LONG_DIR)
	@$(call long_build,top_acq)
	@$(call long_run,top_acq) +acq_target > $(LONG_DIR)/top_acq_target.log 2>&1; \
	  grep -E '^(acquisition target|job )' $(LONG_DIR)/top_acq_target.log; \
	  grep -qxE 'PASS[[:space:]]*' $(LONG_DIR)/top_acq_target.log || { tail -n 5 $(LONG_DIR)/top_acq_target.log; exit 1; }

.PHONY: top-lock-long
# Bit synchronization and data-bit extraction at the top level on 50 bit/s data (the data bits are
# 20 ms long and the top level simulates about 25 us per second, so this takes about an hour), and
# beside it the C/N0 of the model chain over windows of 4,096 dumps at 1 ms and 512 dumps at 20 ms.
# Every chain signal has its own sample stream, so the chain runs as five processes of one 1 ms and
# one 20 ms signal each with the same results as one process.
CHAIN_GROUPS = 021 042 084 108 210
top-lock-long:
	@mkdir -p $(LONG_DIR)
	@$(call long_build,top_lock)
	@$(call long_run,top_lock) +long > $(LONG_DIR)/top_lock_long.log 2>&1 & \
	  for group in $(CHAIN_GROUPS); do \
	    $(call long_run,top_lock) +cn0_model +chain_signals=$$group > $(LONG_DIR)/top_lock_cn0_$$group.log 2>&1 & \
	  done; wait
	@status=0; for log in $(LONG_DIR)/top_lock_long.log $(foreach g,$(CHAIN_GROUPS),$(LONG_DIR)/top_lock_cn0_$(g).log); do \
	  grep -E '^(channel|C/N0 chain [0-9]|[0-9]+ polls)' $$log; grep -qxE 'PASS[[:space:]]*' $$log || \
	  { tail -n 5 $$log; status=1; }; \
	done; exit $$status
