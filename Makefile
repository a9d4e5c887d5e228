# ============================================================================
# Makefile : lint, elaboration, tests, models and mutants
# ============================================================================

SHELL       := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

PYTHON         ?= /usr/bin/python3
VERILATOR      ?= verilator
SLANG          ?= slang
YOSYS          ?= yosys
RUMUR          ?= rumur
CC             ?= gcc
JOBS           ?= $(shell nproc)
VERILATOR_JOBS ?= 2
SEED           ?= 1
MODEL_TIMEOUT  ?= 300
MODEL_THREADS  ?= $(JOBS)
NAME           ?=

export PYTHON JOBS VERILATOR_JOBS PA_COVERAGE

# ============================================================================
# Shipped builds
# ============================================================================
# One entry per line: file list, top module, optional parameter overrides
# joined by '+' and optional defines joined by '+'. lint and elab both run
# over every entry. An entry with defines is read through a generated file
# list that sets them ahead of its own.
BUILDS := \
	rtl/pa_lsr_top.f:pa_lsr_top \
	rtl/pa_lsr_top.f:pa_lsr_top::PA_REDUCED \
	rtl/pa_lib.f:pa_sync_pulse \
	rtl/pa_lib.f:pa_gray_sync:WIDTH=10 \
	rtl/pa_lib.f:pa_sync_bus:WIDTH=30 \
	rtl/pa_lib.f:pa_async_fifo:DEPTH=512+WIDTH=122 \
	rtl/pa_lib.f:pa_fifo:DEPTH=8+WIDTH=32 \
	rtl/pa_lib.f:pa_fifo:DEPTH=64+WIDTH=200 \
	rtl/pa_lib.f:pa_ram_sp:DEPTH=512+WIDTH=160 \
	rtl/pa_lib.f:pa_ram_sp:DEPTH=48+WIDTH=2048 \
	rtl/pa_lib.f:pa_ram_1r1w:DEPTH=512+WIDTH=420 \
	rtl/pa_lib.f:pa_ram_dc:DEPTH=512+WIDTH=122

# Testbench builds stop only on errors, because warnings are the job of the
# lint target and testbench code is not held to -Wall.
# The generated models are compiled at -O1, because gcc takes many times
# longer at the default -Os on their large functions for little gain. Code
# that runs once is compiled at -O0, because the coverage point table of a
# large module takes gcc many minutes at -O1.
# Test models carry line, branch and cover-point coverage, so that make
# coverage reads the data of make test instead of simulating again.
# PA_COVERAGE=0 builds them without it.
PA_COVERAGE    ?= 1
COVERAGE_FLAGS := $(if $(filter 0,$(PA_COVERAGE)),,--coverage-line --coverage-user \
	dv/coverage/pa_coverage.vlt)
UNIT_FLAGS := --binary --timing --assert -Wno-fatal --timescale 1ps/1ps \
	--x-assign unique --x-initial unique -j $(VERILATOR_JOBS) --build-jobs $(VERILATOR_JOBS) \
	-MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0" $(COVERAGE_FLAGS)
UNIT_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all lint elab test regress coverage unit model occupancy content mutants synth gates formal pnr clean \
	print-builds

all: lint elab test

print-builds:
	@echo $(BUILDS)

# ============================================================================
# Lint
# ============================================================================
lint:
	@mkdir -p build/lint
	@for entry in $(BUILDS); do \
	  IFS=: read -r list top params defines <<< "$$entry"; \
	  if [ ! -f "$$list" ]; then echo "lint: file list $$list is missing"; exit 1; fi; \
	  vparams=""; sparams=""; \
	  for p in $${params//+/ }; do vparams+=" -G$$p"; sparams+=" -G $$p"; done; \
	  log=build/lint/$${top}$${params:+_$${params//[=+]/_}}$${defines:+_$${defines//[=+]/_}}; \
	  echo "lint: $$list $$top $$params $$defines"; \
	  if [ -n "$$defines" ]; then \
	    { for d in $${defines//+/ }; do echo "+define+$$d"; done; echo "-f $$list"; } > $$log.f; \
	    list=$$log.f; \
	  fi; \
	  $(VERILATOR) --lint-only -Wall -f $$list --top-module $$top $$vparams > $$log.verilator.log 2>&1 \
	    || { cat $$log.verilator.log; echo "lint: verilator failed on $$top"; exit 1; }; \
	  $(SLANG) -q -Wextra -Werror -f $$list --top $$top $$sparams > $$log.slang.log 2>&1 \
	    || { cat $$log.slang.log; echo "lint: slang failed on $$top"; exit 1; }; \
	done
	@echo "lint: passed"

# ============================================================================
# Elaboration
# ============================================================================
elab:
	@mkdir -p build/elab
	@for entry in $(BUILDS); do \
	  IFS=: read -r list top params defines <<< "$$entry"; \
	  if [ ! -f "$$list" ]; then echo "elab: file list $$list is missing"; exit 1; fi; \
	  work=build/elab/$${top}$${params:+_$${params//[=+]/_}}$${defines:+_$${defines//[=+]/_}}; \
	  mkdir -p $$work; \
	  echo "elab: $$list $$top $$params $$defines"; \
	  if [ -n "$$defines" ]; then \
	    { for d in $${defines//+/ }; do echo "+define+$$d"; done; echo "-f $$list"; } > $$work/files.f; \
	    list=$$work/files.f; \
	  fi; \
	  ELAB_FILELIST=$$list ELAB_TOP=$$top ELAB_PARAMS=$$params ELAB_WORKDIR=$$work \
	    $(YOSYS) -q -l $$work/yosys.log -c syn/elab.tcl > /dev/null 2>&1 \
	    || { grep -E "ERROR|Warning" $$work/yosys.log || tail -20 $$work/yosys.log; \
	         echo "elab: failed on $$top"; exit 1; }; \
	  grep -E "^ +[0-9]+ +[0-9.]+? *(fakeram|fakeregfile)" $$work/yosys.log | sed 's/^/  /' || true; \
	done
	@echo "elab: passed"

# ============================================================================
# Tests
# ============================================================================
# Every model links the same Verilator runtime, so compiles go through ccache
# when it is installed. The cache sits in this tree's build folder, where the
# mutant copies find it too.
OBJCACHE       ?= $(if $(shell command -v ccache),ccache)
CCACHE_DIR     ?= $(CURDIR)/build/ccache
CCACHE_BASEDIR ?= $(CURDIR)
export OBJCACHE CCACHE_DIR CCACHE_BASEDIR

test:
	@scripts/run_tests.sh dv/tests.list dv/known_failing.txt dv/regress.list

# Further random seeds and longer repeats of checks that make test already
# makes, run outside CI by the same runner and pass rules. Its top-level
# cases share the coverage model of make test in build/top, so that neither
# target rebuilds the other's model, and its results go to build/regress.
regress:
	@TEST_OUT=build/regress scripts/run_tests.sh dv/regress.list dv/known_failing.txt dv/tests.list

# Line and branch coverage of rtl/ and the cover points of the test plan,
# from the data files of the last make test, which must have run first.
coverage:
	@scripts/run_coverage.sh

# A unit test is dv/unit/NAME/tb.f with optional top.txt and args.txt. It
# passes only if the simulator exits 0 and prints PASS. Its coverage data go
# to PA_COVERAGE_FILE, which make test sets for each test. RUN names one of
# several runs of a testbench (at another SEED, for example) and gives it a
# build and log folder of its own, build/unit/NAME_RUN, so that the runs can
# go side by side. The simulator gets that folder as +unit_dir.
RUN      ?=
UNIT_DIR := build/unit/$(NAME)$(if $(RUN),_$(RUN))

unit:
	@if [ -z "$(NAME)" ]; then echo "unit: NAME is not set"; exit 1; fi
	@if [ ! -f dv/unit/$(NAME)/tb.f ]; then echo "unit: dv/unit/$(NAME)/tb.f is missing"; exit 1; fi
	@mkdir -p $(UNIT_DIR)
	@top=tb_$(NAME); \
	if [ -f dv/unit/$(NAME)/top.txt ]; then top=$$(tr -d ' \n' < dv/unit/$(NAME)/top.txt); fi; \
	args=""; \
	if [ -f dv/unit/$(NAME)/args.txt ]; then args=$$(tr '\n' ' ' < dv/unit/$(NAME)/args.txt); fi; \
	$(VERILATOR) $(UNIT_FLAGS) --Mdir $(UNIT_DIR) -o sim -f dv/unit/$(NAME)/tb.f \
	  --top-module $$top > $(UNIT_DIR)/build.log 2>&1 \
	  || { grep -E "%Error" $(UNIT_DIR)/build.log | head -20; \
	       echo "unit $(NAME): build failed"; exit 1; }; \
	coverage=$${PA_COVERAGE_FILE:-$(UNIT_DIR)/coverage.dat}; \
	rm -f $$coverage; \
	status=0; \
	$(UNIT_DIR)/sim $(UNIT_RUN_FLAGS) +verilator+coverage+file+$$coverage +unit_dir=$(UNIT_DIR) $$args \
	  > $(UNIT_DIR)/sim.log 2>&1 || status=$$?; \
	grep -vE "^- " $(UNIT_DIR)/sim.log | tail -40; \
	if [ $$status -ne 0 ]; then echo "unit $(NAME): simulator exited with $$status"; exit 1; fi; \
	if ! grep -q PASS $(UNIT_DIR)/sim.log; then echo "unit $(NAME): no PASS line"; exit 1; fi

# ============================================================================
# Models
# ============================================================================
model:
	@mkdir -p build/model
	@shopt -s nullglob; models=(dv/murphi/*.m); \
	if [ $${#models[@]} -eq 0 ]; then echo "model: no dv/murphi/*.m found"; exit 1; fi; \
	for m in "$${models[@]}"; do \
	  name=$$(basename $$m .m); \
	  echo "model: $$name"; \
	  $(RUMUR) --threads $(MODEL_THREADS) --output build/model/$$name.c $$m > build/model/$$name.rumur.log 2>&1 \
	    || { cat build/model/$$name.rumur.log; echo "model $$name: rumur failed"; exit 1; }; \
	  $(CC) -O2 -mcx16 -o build/model/$$name build/model/$$name.c -lpthread \
	    || { echo "model $$name: compile failed"; exit 1; }; \
	  status=0; \
	  timeout $(MODEL_TIMEOUT) build/model/$$name > build/model/$$name.log 2>&1 || status=$$?; \
	  tail -4 build/model/$$name.log; \
	  if [ $$status -eq 124 ]; then echo "model $$name: timed out after $(MODEL_TIMEOUT) s"; exit 1; fi; \
	  if [ $$status -ne 0 ]; then echo "model $$name: failed with $$status"; exit 1; fi; \
	done

occupancy:
	$(PYTHON) scripts/set_occupancy.py

# Test content from ffmpeg, regenerated into build/content. The top-level
# cases regenerate what they use on their own.
content:
	$(PYTHON) dv/model/pa_content.py --out build/content

# ============================================================================
# Release runs
# ============================================================================
# Full-size cases and a full-width band of 512 lines, run side by side outside
# CI. Each prints its result and one line of figures with the tree it was
# built from. Their model is built without coverage.
RELEASE_JOBS    ?= $(JOBS)
RELEASE_TIMEOUT ?= 43200

release:
	@mkdir -p build/release
	@cd dv/tests/cases && ls release_*.case | sed 's/\.case$$//' > ../../../build/release/cases.txt
	@status=0; \
	xargs -P $(RELEASE_JOBS) -I {} bash -c \
	  'PA_COVERAGE=0 PA_TOP_BUILD=build/release PA_TOP_BUILD_JOBS=$(VERILATOR_JOBS) PA_TOP_TIMEOUT=$(RELEASE_TIMEOUT) \
	   dv/top/run_case.sh {} > build/release/{}.log 2>&1; rc=$$?; grep "^top-" build/release/{}.log; exit $$rc' \
	  < build/release/cases.txt || status=1; \
	exit $$status

# ============================================================================
# Mutants
# ============================================================================
mutants:
	@scripts/mutant_run.sh dv/mutants.tsv

# ============================================================================
# Synthesis
# ============================================================================
# Runs the OpenROAD flow's synthesis step on ASAP7 and then the slow-corner
# timing report for each top in SYNTH_TOPS, the tops side by side. Not part of
# CI. One eye (pa_eye_flat) and the shared units (pa_shared_flat) are
# synthesized apart, because the two eyes are identical. Each run is held to
# SYNTH_MEM_LIMIT bytes and fails if the flow, the timing script or any report
# section fails.
SYNTH_TOPS      ?= pa_eye_flat pa_shared_flat
SYNTH_MEM_LIMIT ?= 8589934592
SYNTH_WORK      ?= $(CURDIR)/build/synth
SYNTH_SECTIONS  := "Cells and area per unit" "Worst slack per clock" "Worst paths" \
	"Worst failing path per unit pair" "Worst path detail" "End of report"

synth:
	@if [ -z "$${FLOW_HOME:-}" ] || [ ! -f "$${FLOW_HOME}/Makefile" ]; then \
	  echo "synth: FLOW_HOME does not name the OpenROAD flow folder"; exit 1; fi
	@mkdir -p $(SYNTH_WORK)
	@pids=""; \
	for top in $(SYNTH_TOPS); do \
	  ( flow="$(MAKE) --no-print-directory -C $$FLOW_HOME DESIGN_CONFIG=$(CURDIR)/syn/config.mk"; \
	    flow+=" WORK_HOME=$(SYNTH_WORK) PA_SYNTH_TOP=$$top NUM_CORES=2"; \
	    log=$(SYNTH_WORK)/$$top; \
	    rm -f $$log.time $$log.rpt; \
	    $$flow clean_synth > $$log.synth.log 2>&1; \
	    /usr/bin/time -o $$log.time -f "%e %M" prlimit --as=$(SYNTH_MEM_LIMIT) $$flow synth >> $$log.synth.log 2>&1 \
	      || { grep -E "ERROR|Error" $$log.synth.log | head -20; echo "synth: synthesis of $$top failed"; exit 1; }; \
	    $$flow run RUN_SCRIPT=$(CURDIR)/syn/timing.tcl RUN_LOG_NAME_STEM=timing > $$log.timing.log 2>&1 \
	      || { tail -20 $$log.timing.log; echo "synth: timing of $$top failed"; exit 1; }; \
	    sed -n '/^==== Cells and area per unit ====$$/,/^==== End of report ====$$/p' $$log.timing.log > $$log.rpt \
	  ) & \
	  pids+=" $$!"; \
	  echo "synth: $$top started"; \
	done; \
	failed=0; \
	for pid in $$pids; do wait $$pid || failed=1; done; \
	if [ $$failed -ne 0 ]; then echo "synth: failed"; exit 1; fi; \
	for top in $(SYNTH_TOPS); do \
	  log=$(SYNTH_WORK)/$$top; \
	  for section in $(SYNTH_SECTIONS); do \
	    grep -q "^==== $$section ====$$" $$log.rpt \
	      || { echo "synth: section '$$section' is missing from the $$top report"; exit 1; }; \
	  done; \
	  echo "synth: $$top"; \
	  sed '/^==== Worst path detail ====$$/,$$d' $$log.rpt; \
	  read seconds peak < $$log.time; \
	  echo "synth: $$top synthesized in $$seconds s with a peak of $$((peak / 1024)) MB"; \
	done

# ============================================================================
# Gate-level tests
# ============================================================================
# Synthesizes pa_lsr_top in the reduced configuration with the settings of
# make synth, then runs the reduced window case on the netlist in Verilator
# and the reset test from X in Icarus. Not part of CI. GATES_MEM_LIMIT holds
# the synthesis to that many bytes.
gates:
	@scripts/run_gates.sh

# ============================================================================
# Formal proofs
# ============================================================================
formal:
	@scripts/run_formal.sh

# ============================================================================
# Layout
# ============================================================================
# Runs the OpenROAD flow to detailed routing for each unit of syn/pnr and
# checks the flow's reports. Not part of CI.
pnr:
	@scripts/run_pnr.sh

clean:
	rm -rf build
