SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c

JOBS ?= 2
TB ?=
TEST ?=
COVERAGE ?= 0
VERILATOR ?= verilator
BUILD_DIR ?= build
SLANG ?= slang
YOSYS ?= yosys

# BUILDS
# An entry is <list>[+<list>...]:<top>[:<parameter>=<value>,...], where each
# list is rtl/<list>.f. Lint adds rtl/<list>_sva.f where it exists.
LINT_TOPS ?= \
	kfec_common:kfec_ram_1p \
	kfec_common:kfec_ram_1p:DEPTH=6144,WIDTH=1 \
	kfec_common:kfec_ram_1p:DEPTH=24576,WIDTH=6 \
	kfec_common:kfec_ram_1p:DEPTH=64,WIDTH=110 \
	kfec_common:kfec_ram_2p \
	kfec_common:kfec_ram_2p:DEPTH=100,WIDTH=13 \
	kfec_common:kfec_ram_2p:DEPTH=3072,WIDTH=6 \
	kfec_common:kfec_ram_2p:DEPTH=1200,WIDTH=40 \
	kfec_common:kfec_clock_gate \
	kfec_common:kfec_sync \
	kfec_common:kfec_reset_sync \
	kfec_tx:kfec_tx_path \
	kfec_turbo_dec:kfec_turbo_dec \
	kfec_ldpc_dec:kfec_ldpc_dec \
	kfec_dma:kfec_dma_rd \
	kfec_dma:kfec_dma_wr \
	kfec_dma:kfec_desc_fetch \
	kfec_plat:kfec_csr \
	kfec_plat:kfec_queue_sched \
	kfec_plat:kfec_irq \
	kfec_viterbi:kfec_viterbi \
	kfec_rx:kfec_rx_path \
	kfec_power:kfec_power_ctrl \
	kfec_top:kfec_top \
	kfec_top:kfec_top:LDPC_LANES=16

# make elab and make synth take TOP, LISTS and PARAMS from the command line.
TOP ?= kfec_top
LISTS ?= $(if $(filter kfec_top,$(TOP)),kfec_top,kfec_common)
PARAMS ?=
ifeq ($(origin TOP),command line)
ELAB_TOPS = $(LISTS):$(TOP)$(if $(PARAMS),:$(PARAMS))
else
ELAB_TOPS ?= $(if $(wildcard rtl/kfec_top.f),kfec_top:kfec_top,$(LINT_TOPS))
endif

# SYNTHESIS
# SYNTH_FILES adds sources outside the file lists, such as a top for a trial run.
SYNTH_FILES ?=
SYNTH_WORK ?= /tmp/kfec_synth_$(TOP)
FLOW_MAKE = MAKEFLAGS= $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_WORK)
FLOW_ENV = KFEC_ROOT=$(CURDIR) KFEC_TOP=$(TOP) KFEC_TOP_PARAMS="$(subst =, ,$(subst $(comma), ,$(PARAMS)))" \
	KFEC_FILES="$$(grep -v '^+' $(SYNTH_WORK)/elab/files.f | tr '\n' ' ')" \
	KFEC_INCLUDE_DIRS="$$(sed -n 's/^+incdir+//p' $(SYNTH_WORK)/elab/files.f | tr '\n' ' ')" \
	KFEC_MACROS="$$(tr '\n' ' ' < $(SYNTH_WORK)/elab/macros.txt)"

.PHONY: all lint test elab formal synth synth-split sta-report pnr layout drc-masters gate gate-build power power-build coverage mutants mutants-equivalence float clean

all: lint test elab

# Verilator -Wall and slang on every build in LINT_TOPS. The checker files have a
# SYNCASYNCNET waiver, so a second Verilator pass without them keeps that check
# on the design.
lint:
	@failed=0; \
	for entry in $(LINT_TOPS); do \
	  IFS=: read -r lists top params <<< "$$entry"; \
	  work=$(BUILD_DIR)/lint/$${entry//[:,=+]/_}; \
	  mkdir -p $$work; \
	  files=(); \
	  design=(); \
	  for list in $${lists//+/ }; do \
	    files+=(rtl/$$list.f); \
	    design+=(rtl/$$list.f); \
	    if [[ -f rtl/$${list}_sva.f ]]; then files+=(rtl/$${list}_sva.f); fi; \
	  done; \
	  syn/filelist.sh "$${files[@]}" dv/models/models.f > $$work/files.f || { failed=1; continue; }; \
	  syn/filelist.sh "$${design[@]}" dv/models/models.f > $$work/design.f || { failed=1; continue; }; \
	  overrides=(); \
	  for parameter in $${params//,/ }; do overrides+=(-G$$parameter); done; \
	  if $(VERILATOR) --quiet --lint-only -Wall syn/lint_waivers.vlt -f $$work/files.f \
	       --top-module $$top "$${overrides[@]}" \
	     && $(VERILATOR) --quiet --lint-only -Wno-lint -Wno-style -Wwarn-SYNCASYNCNET \
	       -f $$work/design.f --top-module $$top "$${overrides[@]}" \
	     && $(SLANG) -q -Werror -f $$work/files.f --top $$top "$${overrides[@]}"; then \
	    echo "lint $$entry: clean"; \
	  else \
	    echo "lint $$entry: FAILED"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# Self-checking testbenches dv/tb_*/, see dv/run_tests.sh. COVERAGE=1 builds them with
# coverage in the folder of make coverage, which then reuses a whole run of the same tree.
# The tests that add no coverage (plain_tests of dv/run_tests.sh) still run from the plain
# build in $(BUILD_DIR)/test.
test:
	@COVERAGE=$(COVERAGE) JOBS=$(JOBS) BUILD_ROOT=$(BUILD_DIR)/$(if $(filter 1,$(COVERAGE)),coverage,test) \
	  PLAIN_ROOT=$(BUILD_DIR)/test dv/run_tests.sh $(TB) $(TEST)

# Yosys elaboration checks on every build in ELAB_TOPS
elab:
	@failed=0; \
	for entry in $(ELAB_TOPS); do \
	  IFS=: read -r lists top params <<< "$$entry"; \
	  work=$(BUILD_DIR)/elab/$${entry//[:,=+]/_}; \
	  mkdir -p $$work; \
	  syn/filelist.sh $$(for list in $${lists//+/ }; do echo rtl/$$list.f; done) \
	    > $$work/files.f || { failed=1; continue; }; \
	  if TMPDIR=/tmp KFEC_WORK=$$work KFEC_LIST=$$work/files.f KFEC_TOP=$$top \
	       KFEC_PARAMS="$${params//,/ }" $(YOSYS) -q -l $$work/elab.log -c syn/elab.tcl; then \
	    echo "elab $$entry: clean"; \
	  else \
	    echo "elab $$entry: FAILED, see $$work/elab.log"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# OpenROAD flow synthesis of TOP in SYNTH_WORK, then the slow-corner timing report
synth:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	mkdir -p $(SYNTH_WORK)/elab
	{ syn/filelist.sh $(foreach list,$(subst +, ,$(LISTS)),rtl/$(list).f); \
	  for file in $(SYNTH_FILES); do realpath $$file; done; } > $(SYNTH_WORK)/elab/files.f
	TMPDIR=/tmp KFEC_WORK=$(SYNTH_WORK)/elab KFEC_LIST=$(SYNTH_WORK)/elab/files.f KFEC_TOP=$(TOP) \
	  KFEC_PARAMS="$(subst $(comma), ,$(PARAMS))" $(YOSYS) -q -l $(SYNTH_WORK)/elab/elab.log -c syn/elab.tcl
	TMPDIR=/tmp $(FLOW_ENV) $(FLOW_MAKE) synth
	$(MAKE) --no-print-directory sta-report TOP=$(TOP) SYNTH_WORK=$(SYNTH_WORK)
	$(if $(filter kfec_ldpc_dec,$(TOP)),$(MAKE) --no-print-directory synth-split TOP=$(TOP) SYNTH_WORK=$(SYNTH_WORK))

sta-report:
	TMPDIR=/tmp $(FLOW_ENV) $(FLOW_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/sta_report.tcl \
	  RUN_LOG_NAME_STEM=kfec_sta_report | grep -v '^\[INFO'

# Cell area and flops of the LDPC decoder by part, on the netlist of make synth, alone or
# inside the top, with the parts of the power split in syn/power_units.py
synth-split:
	python3 syn/synth_split.py --prefix=$(if $(filter kfec_ldpc_dec,$(TOP)),,u_rx_path.u_ldpc_dec.) \
	  $(GATE_NETLIST) $(SYNTH_WORK)/reports/ihp-sg13g2/$(TOP)/base/synth_stat.txt $(POWER_LIBS)

# LAYOUT
# make pnr lays out each entry of PNR_UNITS (<list>:<top>[:<parameter>=<value>,...])
# in its own work folder under PNR_ROOT, every one from syn/config.mk and
# syn/constraint.sdc. The top is far past the specification's limit of 40,000 cells
# for a whole layout, and most of its logic does not shrink with the block sizes, so
# the units below it are laid out one by one. The turbo decoder alone has about
# 216,000 cells, so its engine, its memories and its four control units (iteration
# control, CRC check, interleaved fetch, tail) go separately. The
# engine itself, about 60,000 cells once placed, did not route whole, so it goes as its
# four sub-units (forward, backward, output, and the window LIFO with the engine's
# control and NII). Every signal between two of them leaves its sub-unit from a flop,
# so the port delays of the constraints stand for the wires between them. The LDPC
# cyclic shifter is combinational and goes alone at its full 96 lanes, with its ports
# timed for its share of the decoder's cycle (syn/config.mk). The LDPC decoder has about
# 386,000 cells at its 96 lanes, nearly all of them in the lanes and the word-wide
# memories, so it goes at 16 lanes with its table, scheduler and control at full size.
PNR_UNITS ?= \
	kfec_turbo_dec:kfec_siso_fwd \
	kfec_turbo_dec:kfec_siso_bwd \
	kfec_turbo_dec:kfec_siso_llr \
	kfec_turbo_dec:kfec_siso_win \
	kfec_turbo_dec:kfec_turbo_mem \
	kfec_turbo_dec:kfec_iter_ctrl \
	kfec_turbo_dec:kfec_turbo_crc_chk \
	kfec_turbo_dec:kfec_turbo_fetch \
	kfec_turbo_dec:kfec_turbo_tail \
	kfec_viterbi:kfec_viterbi \
	kfec_rx:kfec_rate_recovery \
	kfec_turbo_dec:kfec_llr_buf \
	kfec_rx:kfec_rx_output \
	kfec_tx:kfec_tx_path \
	kfec_plat:kfec_csr \
	kfec_plat:kfec_queue_sched \
	kfec_plat:kfec_irq \
	kfec_dma:kfec_desc_fetch \
	kfec_dma:kfec_dma_rd \
	kfec_dma:kfec_dma_wr \
	kfec_power:kfec_power_ctrl \
	kfec_ldpc_dec:kfec_ldpc_dec:MAX_Z=16 \
	kfec_ldpc_dec:kfec_ldpc_shift
PNR_ROOT ?= /tmp/kfec_pnr

pnr:
	@test -n "$(FLOW_HOME)" || { echo "FLOW_HOME is not set"; exit 1; }
	@failed=0; \
	for entry in $(PNR_UNITS); do \
	  IFS=: read -r lists top params <<< "$$entry"; \
	  work=$(PNR_ROOT)/$${entry//[:,=+]/_}; \
	  if $(MAKE) --no-print-directory synth TOP=$$top LISTS=$$lists PARAMS=$$params SYNTH_WORK=$$work \
	     && $(MAKE) --no-print-directory layout TOP=$$top LISTS=$$lists PARAMS=$$params SYNTH_WORK=$$work; then \
	    echo "pnr $$entry: passed"; \
	  else \
	    echo "pnr $$entry: FAILED, see $$work/logs"; \
	    failed=1; \
	  fi; \
	done; \
	exit $$failed

# Layout of a synthesized TOP in SYNTH_WORK, then its routed figures
layout:
	TMPDIR=/tmp $(FLOW_ENV) $(FLOW_MAKE) finish
	TMPDIR=/tmp $(FLOW_ENV) $(FLOW_MAKE) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl \
	  RUN_LOG_NAME_STEM=kfec_pnr_sta | grep -v '^\[INFO'
	python3 syn/pnr_report.py $(SYNTH_WORK) $(TOP)

# Detailed-route violations of one kind and layer by the cell masters and nets at them
DRC_ODB ?= $(firstword $(shell ls -t $(SYNTH_WORK)/results/ihp-sg13g2/$(TOP)/base/{5_1_grt,4_1_cts}.odb 2>/dev/null))
DRC_REPORT ?= $(firstword $(shell ls -t $(SYNTH_WORK)/reports/ihp-sg13g2/$(TOP)/base/5_route_drc.rpt* 2>/dev/null))
drc-masters:
	DRC_ODB=$(DRC_ODB) DRC_REPORT=$(DRC_REPORT) openroad -exit -no_splash -threads 1 syn/drc_masters.tcl

# GATE-LEVEL CHECK
# Three checks on the netlist that make synth left in SYNTH_WORK, each with one
# verdict line: tb_cells holds the flop, latch and clock-gate models of the Verilator
# build against the library's cells in Icarus, tb_gate starts the netlist from
# unknown flops in Icarus with the library's models, and GATE_TESTS of dv/tb_top run
# on it in Verilator. A check that cannot run fails.
GATE_NETLIST ?= $(SYNTH_WORK)/results/ihp-sg13g2/$(TOP)/base/1_2_yosys.v
GATE_TESTS ?= gate_jobs gate_ldpc smoke turbo_dec cc_dec
GATE_TIMEOUT ?= 3600
GATE_BUILD_TIMEOUT ?= 5400
GATE_WORK = $(BUILD_DIR)/gate
CELL_MODELS = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog
GATE_SOURCES = rtl/kfec_pkg.sv $(GATE_NETLIST) $(CELL_MODELS)/sg13g2_udp.v $(CELL_MODELS)/sg13g2_stdcell.v
GATE_OPT = OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
IVERILOG ?= iverilog

gate:
	@test -f $(GATE_NETLIST) || { echo "gate: FAILED, no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@failed=0; \
	sed 's/\bsg13g2_/kfec_model_sg13g2_/g; s/\bkfec_cell_set\b/kfec_model_cell_set/' \
	  dv/tb_gate/kfec_gate_cells.sv dv/tb_gate/kfec_cell_set.sv > $(GATE_WORK)/kfec_model_cells.sv; \
	if $(IVERILOG) -g2012 -gno-specify -s tb_cells -o $(GATE_WORK)/tb_cells.vvp \
	     $(CELL_MODELS)/sg13g2_udp.v $(CELL_MODELS)/sg13g2_stdcell.v dv/tb_gate/kfec_cell_set.sv \
	     $(GATE_WORK)/kfec_model_cells.sv dv/tb_gate/tb_cells.sv > $(GATE_WORK)/tb_cells_build.log 2>&1 \
	   && vvp -n $(GATE_WORK)/tb_cells.vvp > $(GATE_WORK)/tb_cells.log 2>&1 \
	   && grep -q '^TEST PASSED' $(GATE_WORK)/tb_cells.log; then \
	  echo "gate tb_cells, cell models against the library: passed"; \
	else \
	  echo "gate tb_cells, cell models against the library: FAILED, see $(GATE_WORK)/tb_cells.log"; \
	  failed=1; \
	fi; \
	if $(IVERILOG) -g2012 -gno-specify -s tb_gate -o $(GATE_WORK)/tb_gate.vvp $(GATE_SOURCES) \
	     -f dv/models/models.f dv/tb_gate/tb_gate.sv > $(GATE_WORK)/tb_gate_build.log 2>&1 \
	   && vvp -n $(GATE_WORK)/tb_gate.vvp > $(GATE_WORK)/tb_gate.log 2>&1 \
	   && grep -q '^TEST PASSED' $(GATE_WORK)/tb_gate.log; then \
	  echo "gate tb_gate from X: passed"; \
	else \
	  echo "gate tb_gate from X: FAILED, see $(GATE_WORK)/tb_gate.log"; \
	  failed=1; \
	fi; \
	if $(MAKE) --no-print-directory gate-build; then \
	  for test in $(GATE_TESTS); do \
	    read -r _ args < <(awk -v test=$$test '$$1 == test' dv/tb_top/tests.txt); \
	    seed=$$(sed -n 's/.*+seed=\([0-9]*\).*/\1/p' <<< "$$args"); \
	    start=$$SECONDS; \
	    timeout --kill-after=10 $(GATE_TIMEOUT) $(GATE_WORK)/tb_top/sim $$args +verilator+rand+reset+2 \
	      +verilator+seed+$${seed:-1} > $(GATE_WORK)/$$test.log 2>&1; \
	    status=$$?; \
	    if [[ -n $$args && $$status -eq 0 ]] && grep -q '^TEST PASSED' $(GATE_WORK)/$$test.log \
	       && ! grep -qE '^(TEST FAILED|%Error)' $(GATE_WORK)/$$test.log; then \
	      echo "gate tb_top/$$test: passed in $$((SECONDS - start)) s"; \
	    else \
	      echo "gate tb_top/$$test: FAILED with status $$status, see $(GATE_WORK)/$$test.log"; \
	      failed=1; \
	    fi; \
	  done; \
	else \
	  for test in $(GATE_TESTS); do echo "gate tb_top/$$test: FAILED, not run, the build failed"; done; \
	  failed=1; \
	fi; \
	exit $$failed

# Verilator takes hours over a flat netlist in which one cell module has many
# instances, and over the library's sequential UDPs. gate_netlist.py gives each group
# of instances its own copy of its cell module, and takes the flops, latches and clock
# gates from kfec_gate_cells.sv. No trace is built, and the C++ is compiled at GATE_OPT.
gate-build:
	@test -f $(GATE_NETLIST) || { echo "gate build: FAILED, no netlist at $(GATE_NETLIST)"; exit 1; }
	@mkdir -p $(GATE_WORK)
	@start=$$SECONDS; \
	python3 dv/tb_gate/gate_netlist.py $(GATE_NETLIST) $(CELL_MODELS)/sg13g2_stdcell.v \
	  dv/tb_gate/kfec_gate_cells.sv $(GATE_WORK)/netlist.v $(GATE_WORK)/cells.v > $(GATE_WORK)/build.log 2>&1 \
	&& { printf '%s\n' rtl/kfec_pkg.sv $(GATE_WORK)/netlist.v $(CELL_MODELS)/sg13g2_udp.v $(GATE_WORK)/cells.v \
	       dv/tb_gate/kfec_tb_cover.sv; \
	     grep -v -e '^-f rtl/' -e 'kfec_tb_cover.sv$$' dv/tb_top/tb.f; } > $(GATE_WORK)/tb_top.f \
	&& syn/filelist.sh $(GATE_WORK)/tb_top.f > $(GATE_WORK)/files.f \
	&& timeout --kill-after=10 $(GATE_BUILD_TIMEOUT) $(VERILATOR) --binary --timing --assert -Wno-fatal \
	  -Wno-lint -Wno-style --timescale 1ns/1ps --x-assign unique --x-initial unique -j $(JOBS) \
	  -MAKEFLAGS "$(GATE_OPT)" --top-module tb_top -f $(GATE_WORK)/files.f --Mdir $(GATE_WORK)/tb_top \
	  -o sim >> $(GATE_WORK)/build.log 2>&1 \
	&& echo "gate build: done in $$((SECONDS - start)) s" \
	|| { echo "gate build: FAILED, see $(GATE_WORK)/build.log"; exit 1; }

# POWER
# OpenSTA's power report at the typical corner on the netlist of make synth, with the
# activity of every pin taken from a zero-delay simulation of that netlist in Verilator.
# tb_top runs on the netlist as in make gate, with the test class of dv/power, and writes
# SAIF over a window of POWER_CYCLES cycles: busy in the steady state of fig_throughput
# (back-to-back K = 6,144 blocks at eight fixed iterations) in max-log mode, busy_logmap
# the same blocks in log-MAP mode with the reset table, and idle in power_idle with one
# queue enabled and empty. POWER_RUNS narrows the runs, and JOBS of them run at a time.
# OpenSTA propagates no activity: a pin that the SAIF leaves without activity fails the
# run unless it matches dv/power/constant_pins.txt, and the report must give the count of
# annotated pins. A counter bound to each clock-gate cell counts its enabled cycles in
# the window, and power_report.py fails unless OpenSTA carries two toggles per enabled
# cycle on every gated net and its clock pins, and unless each busy run held its own
# decoding mode. Each busy run gives its block interval, energy per block, busy power by
# unit and the energy per trellis step of each engine part.
POWER_WORK ?= $(BUILD_DIR)/power
POWER_CYCLES ?= 100000
POWER_BUSY_START ?= 150000
# Blocks of the busy run, enough that decoding goes on past the end of its window
POWER_BUSY_BLOCKS ?= 12
POWER_IDLE_START ?= 150000
POWER_RUNS ?= busy busy_logmap idle
POWER_TIMEOUT ?= 7200
POWER_RUN_busy = +test=fig_throughput +blocks=$(POWER_BUSY_BLOCKS) +dump_start=$(POWER_BUSY_START)
POWER_RUN_busy_logmap = $(POWER_RUN_busy) +logmap=1
POWER_RUN_idle = +test=power_idle +dump_start=$(POWER_IDLE_START)
# busy_ldpc decodes back-to-back code blocks of the budget code as the busy run of
# power-ldpc does. It needs a netlist with the decoder at 96 lanes, which a top built with
# LDPC_LANES=16 lacks, so it is not a default run.
# The netlist build of the whole top at 96 lanes takes about 19 GB, against 12.5 GB at 16.
POWER_LDPC_TOP_BLOCKS ?= 50
POWER_RUN_busy_ldpc = +test=power_ldpc +blocks=$(POWER_LDPC_TOP_BLOCKS) +dump_start=$(POWER_LDPC_BUSY_START)
POWER_LIBS = $(FLOW_HOME)/platforms/ihp-sg13g2/lib/sg13g2_stdcell_typ_1p20V_25C.lib \
	$(foreach macro,$(shell cat $(SYNTH_WORK)/elab/macros.txt 2>/dev/null),\
	$(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/lib/$(macro)_typ_1p20V_25C.lib)
POWER_ENV = KFEC_ROOT=$(CURDIR) KFEC_TOP=$(TOP) KFEC_NETLIST=$(GATE_NETLIST) KFEC_POWER_LIBS="$(POWER_LIBS)" \
	KFEC_SCOPE=tb_top/dut

POWER_SIM = $(POWER_WORK)/sim/sim
POWER_SOURCES = $(wildcard $(GATE_NETLIST) dv/tb_gate/gate_netlist.py dv/power/*.sv dv/power/tb.f dv/power/trace.vlt dv/tb_top/* dv/tb_gate/*.sv dv/models/* dv/ref/*)

power: $(POWER_SIM)
	@test -f $(GATE_NETLIST) || { echo "power: FAILED, no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(POWER_WORK)
	@rm -f $(POWER_WORK)/*.saif $(POWER_WORK)/*.pins $(POWER_WORK)/*.nets $(POWER_WORK)/power_*
	@export POWER_WORK=$(POWER_WORK) POWER_SIM=$(POWER_SIM) POWER_CYCLES=$(POWER_CYCLES) \
	  POWER_TIMEOUT=$(POWER_TIMEOUT) $(POWER_ENV); \
	printf '%s\n' $(foreach run,$(POWER_RUNS),"$(run) $(or $(POWER_RUN_$(run)),+test=none)") \
	  | xargs -P $(JOBS) -L 1 dv/power/power_run.sh
	@echo "make power on RTL commit $$(git rev-parse --short HEAD), netlist $(GATE_NETLIST)"
	@for run in $(filter busy%,$(POWER_RUNS)); do \
	  python3 syn/power_units.py --label=$$run --decoder=$$([[ $$run == *ldpc* ]] && echo ldpc || echo turbo) \
	    $(GATE_NETLIST) $(POWER_WORK)/$${run}_instances.txt \
	    $(POWER_WORK)/power_$$run.rpt $(POWER_WORK)/power_$${run}_sim.log $(POWER_LIBS) || exit 1; \
	done
	python3 syn/power_report.py --constant=dv/power/constant_pins.txt $(POWER_WORK) $(POWER_RUNS)

# The netlist build of make gate-build, with SAIF tracing and the counters of dv/power.
# It is made again only when the netlist or a testbench source changes.
power-build: $(POWER_SIM)

$(POWER_SIM): $(POWER_SOURCES)
	@test -f $(GATE_NETLIST) || { echo "power: FAILED, no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@test -f $(SYNTH_WORK)/elab/macros.txt || { echo "power: FAILED, no macro list in $(SYNTH_WORK)/elab"; exit 1; }
	@mkdir -p $(POWER_WORK)
	@start=$$SECONDS; \
	python3 dv/tb_gate/gate_netlist.py $(GATE_NETLIST) $(CELL_MODELS)/sg13g2_stdcell.v \
	  dv/tb_gate/kfec_gate_cells.sv $(POWER_WORK)/netlist.v $(POWER_WORK)/cells.v > $(POWER_WORK)/build.log 2>&1 \
	&& sed -n 's/^module \(sg13g2_lgcp_1__[0-9]*\).*/bind \1 kfec_power_gate_count u_power_gate_count (.clk_i(CLK), .enable_latched_i(enable));/p' \
	  $(POWER_WORK)/cells.v > $(POWER_WORK)/gate_binds.sv \
	&& { printf '%s\n' dv/power/trace.vlt rtl/kfec_pkg.sv $(POWER_WORK)/netlist.v $(CELL_MODELS)/sg13g2_udp.v \
	       $(POWER_WORK)/cells.v dv/tb_gate/kfec_tb_cover.sv; \
	     grep -v -e '^-f rtl/' -e 'kfec_tb_cover.sv$$' dv/tb_top/tb.f; \
	     cat dv/power/tb.f; echo $(POWER_WORK)/gate_binds.sv; } > $(POWER_WORK)/tb_top.f \
	&& syn/filelist.sh $(POWER_WORK)/tb_top.f > $(POWER_WORK)/files.f \
	&& timeout --kill-after=10 $(GATE_BUILD_TIMEOUT) $(VERILATOR) --binary --timing --assert -Wno-fatal \
	  -Wno-lint -Wno-style --timescale 1ns/1ps --x-assign unique --x-initial unique -j $(JOBS) \
	  --trace-saif --trace-underscore +define+KFEC_POWER_TESTS -MAKEFLAGS "$(GATE_OPT)" \
	  --top-module tb_top -f $(POWER_WORK)/files.f --Mdir $(POWER_WORK)/sim -o sim >> $(POWER_WORK)/build.log 2>&1 \
	&& echo "power build: done in $$((SECONDS - start)) s" \
	|| { echo "power build: FAILED, see $(POWER_WORK)/build.log"; rm -f $@; exit 1; }

# LDPC DECODER POWER
# The decoder's netlist runs alone in dv/power/tb_ldpc_replay.sv, driven cycle by cycle from a trace of
# its ports that kfec_power_ldpc_trace records, bound to the decoder, in an RTL simulation
# from reset on. The replay fails on any output other than recorded and writes SAIF over
# its window, and the checks, OpenSTA report and split of make power follow, with the
# decoder's parts in place of the units. POWER_LDPC_SOURCE=top records tb_top: busy in
# power_ldpc (back-to-back N = 2,304, rate 1/2, Z = 96 code blocks at eight fixed
# iterations, new data) and idle in power_idle. POWER_LDPC_SOURCE=ldpc records busy from
# tb_ldpc/back_to_back with the decoder at the lane count of the netlist, for a reduced
# decoder. make power-ldpc-rtl replays the traces into the RTL instead, without a netlist.
POWER_LDPC_WORK ?= $(BUILD_DIR)/power_ldpc
POWER_LDPC_SOURCE ?= top
POWER_LDPC_LANES ?= $(or $(patsubst MAX_Z=%,%,$(filter MAX_Z=%,$(subst $(comma), ,$(PARAMS)))),96)
# tb_ldpc runs the decoder's clock in every cycle, so it gives no idle run
POWER_LDPC_RUNS ?= $(if $(filter ldpc,$(POWER_LDPC_SOURCE)),busy,busy idle)
POWER_LDPC_CYCLES ?= 40000
POWER_LDPC_BUSY_START ?= 20000
# Code blocks of the busy run, enough that decoding goes on past the end of its window
POWER_LDPC_BLOCKS ?= $(if $(filter ldpc,$(POWER_LDPC_SOURCE)),60,30)
POWER_LDPC_IDLE_START ?= 20000
POWER_LDPC_Z ?= $(POWER_LDPC_LANES)
POWER_LDPC_top_busy = +test=power_ldpc +blocks=$(POWER_LDPC_BLOCKS) +dump_start=$(POWER_LDPC_BUSY_START)
POWER_LDPC_top_idle = +test=power_idle +dump_start=$(POWER_LDPC_IDLE_START)
POWER_LDPC_ldpc_busy = +test=back_to_back +z=$(POWER_LDPC_Z) +blocks=$(POWER_LDPC_BLOCKS)
POWER_LDPC_START_busy = $(POWER_LDPC_BUSY_START)
POWER_LDPC_START_idle = $(POWER_LDPC_IDLE_START)
LDPC_TRACE_SIM = $(POWER_LDPC_WORK)/rtl_$(POWER_LDPC_SOURCE)_$(POWER_LDPC_LANES)/sim
LDPC_TRACE_top = dv/tb_top/tb.f dv/power/tb.f
LDPC_TRACE_ldpc = dv/tb_ldpc/tb.f
LDPC_TRACE_FLAGS_top = +define+KFEC_POWER_TESTS --top-module tb_top
LDPC_TRACE_FLAGS_ldpc = +define+KFEC_POWER_CLOCK=tb_ldpc.clk -GMAX_Z=$(POWER_LDPC_LANES) --top-module tb_ldpc
LDPC_REPLAY_FILES = dv/power/kfec_power_ldpc_pkg.sv dv/power/tb_ldpc_replay.sv
LDPC_REPLAY_SIM = $(POWER_LDPC_WORK)/replay/sim
LDPC_REPLAY_RTL_SIM = $(POWER_LDPC_WORK)/replay_rtl_$(POWER_LDPC_LANES)/sim
RTL_BUILD = $(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style --timescale 1ns/1ps \
	--x-assign unique --x-initial unique -j $(JOBS)

.PHONY: power-ldpc power-ldpc-rtl power-ldpc-trace

power-ldpc: power-ldpc-trace $(LDPC_REPLAY_SIM)
	@rm -f $(POWER_LDPC_WORK)/*.saif $(POWER_LDPC_WORK)/*.pins $(POWER_LDPC_WORK)/*.nets $(POWER_LDPC_WORK)/power_*
	@export POWER_WORK=$(POWER_LDPC_WORK) POWER_SIM=$(LDPC_REPLAY_SIM) POWER_CYCLES=$(POWER_LDPC_CYCLES) \
	  POWER_TIMEOUT=$(POWER_TIMEOUT) KFEC_GATED_CLOCK=1 $(POWER_ENV) KFEC_SCOPE=tb_ldpc_replay/dut; \
	printf '%s\n' $(foreach run,$(POWER_LDPC_RUNS),"$(run) +trace=$(POWER_LDPC_WORK)/$(run).trace \
	  +dump_start=$(POWER_LDPC_START_$(run))") | xargs -P $(JOBS) -L 1 dv/power/power_run.sh
	@echo "make power-ldpc on RTL commit $$(git rev-parse --short HEAD), netlist $(GATE_NETLIST), traces from $(POWER_LDPC_SOURCE)"
	@for run in $(filter busy%,$(POWER_LDPC_RUNS)); do \
	  python3 syn/power_units.py --label=$$run --top=kfec_ldpc_dec --decoder=ldpc $(GATE_NETLIST) \
	    $(POWER_LDPC_WORK)/$${run}_instances.txt $(POWER_LDPC_WORK)/power_$$run.rpt \
	    $(POWER_LDPC_WORK)/power_$${run}_sim.log $(POWER_LIBS) || exit 1; \
	done
	python3 syn/power_report.py --decoder=ldpc --constant=dv/power/constant_pins.txt $(POWER_LDPC_WORK) \
	  $(POWER_LDPC_RUNS)

# Each run of the RTL with the recorder, from reset to the end of its window
power-ldpc-trace: $(LDPC_TRACE_SIM)
	@failed=0; \
	while read -r run args; do \
	  if [[ -z $$args ]]; then echo "power-ldpc trace $$run: FAILED, no $$run run from $(POWER_LDPC_SOURCE)"; failed=1; continue; fi; \
	  log=$(POWER_LDPC_WORK)/$${run}_rtl.log; \
	  start=$$SECONDS; \
	  if timeout --kill-after=10 $(POWER_TIMEOUT) $(LDPC_TRACE_SIM) $$args +seed=301 +dump=none \
	       +dump_cycles=$(POWER_LDPC_CYCLES) +ldpc_trace=$(POWER_LDPC_WORK)/$$run.trace \
	       +out_dir=$(POWER_LDPC_WORK) +verilator+rand+reset+2 +verilator+seed+301 > $$log 2>&1 \
	     && grep -q '^LDPC port trace: ' $$log && ! grep -qE '^(TEST FAILED|%Error)' $$log; then \
	    echo "power-ldpc trace $$run: $$(sed -n 's/^LDPC port trace: //p' $$log), in $$((SECONDS - start)) s"; \
	  else \
	    echo "power-ldpc trace $$run: FAILED, see $$log"; failed=1; \
	  fi; \
	done < <(printf '%s\n' $(foreach run,$(POWER_LDPC_RUNS),"$(run) $(POWER_LDPC_$(POWER_LDPC_SOURCE)_$(run))")); \
	exit $$failed

$(LDPC_TRACE_SIM): $(wildcard rtl/* dv/power/* dv/tb_top/* dv/tb_ldpc/* dv/models/* dv/ref/*)
	@mkdir -p $(POWER_LDPC_WORK)
	@syn/filelist.sh $(LDPC_TRACE_$(POWER_LDPC_SOURCE)) > $(POWER_LDPC_WORK)/rtl_$(POWER_LDPC_SOURCE)_$(POWER_LDPC_LANES).f \
	&& printf '%s\n' $(abspath dv/power/kfec_power_ldpc_pkg.sv dv/power/kfec_power_ldpc_trace.sv \
	     dv/power/kfec_power_ldpc_bind.sv) >> $(POWER_LDPC_WORK)/rtl_$(POWER_LDPC_SOURCE)_$(POWER_LDPC_LANES).f \
	&& start=$$SECONDS \
	&& $(RTL_BUILD) $(LDPC_TRACE_FLAGS_$(POWER_LDPC_SOURCE)) -f $(POWER_LDPC_WORK)/rtl_$(POWER_LDPC_SOURCE)_$(POWER_LDPC_LANES).f \
	  --Mdir $(dir $@) -o sim > $(POWER_LDPC_WORK)/rtl_$(POWER_LDPC_SOURCE)_$(POWER_LDPC_LANES)_build.log 2>&1 \
	&& echo "power-ldpc RTL build of $(POWER_LDPC_SOURCE) with the recorder: done in $$((SECONDS - start)) s" \
	|| { echo "power-ldpc RTL build: FAILED, see $(POWER_LDPC_WORK)/rtl_$(POWER_LDPC_SOURCE)_$(POWER_LDPC_LANES)_build.log"; exit 1; }

# The replay on the netlist, with the clock-gate counters of make power-build
$(LDPC_REPLAY_SIM): $(wildcard $(GATE_NETLIST) dv/tb_gate/gate_netlist.py dv/tb_gate/*.sv dv/power/* dv/models/*)
	@test "$(TOP)" = kfec_ldpc_dec || { echo "power-ldpc: FAILED, it takes the netlist of TOP=kfec_ldpc_dec"; exit 1; }
	@test -f $(GATE_NETLIST) || { echo "power-ldpc: FAILED, no netlist at $(GATE_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(POWER_LDPC_WORK)
	@start=$$SECONDS; \
	python3 dv/tb_gate/gate_netlist.py $(GATE_NETLIST) $(CELL_MODELS)/sg13g2_stdcell.v \
	  dv/tb_gate/kfec_gate_cells.sv $(POWER_LDPC_WORK)/netlist.v $(POWER_LDPC_WORK)/cells.v \
	  > $(POWER_LDPC_WORK)/replay_build.log 2>&1 \
	&& sed -n 's/^module \(sg13g2_lgcp_1__[0-9]*\).*/bind \1 kfec_power_gate_count u_power_gate_count (.clk_i(CLK), .enable_latched_i(enable));/p' \
	  $(POWER_LDPC_WORK)/cells.v > $(POWER_LDPC_WORK)/gate_binds.sv \
	&& { printf '%s\n' dv/power/trace.vlt rtl/kfec_pkg.sv $(POWER_LDPC_WORK)/netlist.v $(CELL_MODELS)/sg13g2_udp.v \
	       $(POWER_LDPC_WORK)/cells.v dv/power/kfec_power_gate_count.sv $(LDPC_REPLAY_FILES) \
	       $(POWER_LDPC_WORK)/gate_binds.sv; echo "-f dv/models/models.f"; } > $(POWER_LDPC_WORK)/replay.f \
	&& syn/filelist.sh $(POWER_LDPC_WORK)/replay.f > $(POWER_LDPC_WORK)/replay_files.f \
	&& timeout --kill-after=10 $(GATE_BUILD_TIMEOUT) $(RTL_BUILD) --trace-saif --trace-underscore \
	  +define+KFEC_GATE_NETLIST +define+KFEC_REPLAY_LANES=$(POWER_LDPC_LANES) \
	  +define+KFEC_POWER_WINDOW=tb_ldpc_replay.window_open -MAKEFLAGS "$(GATE_OPT)" \
	  --top-module tb_ldpc_replay -f $(POWER_LDPC_WORK)/replay_files.f --Mdir $(dir $@) -o sim \
	  >> $(POWER_LDPC_WORK)/replay_build.log 2>&1 \
	&& echo "power-ldpc replay build on the netlist: done in $$((SECONDS - start)) s" \
	|| { echo "power-ldpc replay build: FAILED, see $(POWER_LDPC_WORK)/replay_build.log"; rm -f $@; exit 1; }

# The traces replayed into the RTL decoder, a check of the recorder and the replay
power-ldpc-rtl: power-ldpc-trace $(LDPC_REPLAY_RTL_SIM)
	@failed=0; \
	while read -r run start; do \
	  log=$(POWER_LDPC_WORK)/$${run}_replay_rtl.log; \
	  if $(LDPC_REPLAY_RTL_SIM) +trace=$(POWER_LDPC_WORK)/$$run.trace +dump=none +dump_start=$$start \
	       +dump_cycles=$(POWER_LDPC_CYCLES) +verilator+rand+reset+2 +verilator+seed+302 > $$log 2>&1 \
	     && grep -q '^TEST PASSED' $$log; then \
	    echo "power-ldpc replay of $$run into the RTL: $$(sed -n 's/^replay: //p' $$log)"; \
	  else \
	    echo "power-ldpc replay of $$run into the RTL: FAILED, see $$log"; failed=1; \
	  fi; \
	done < <(printf '%s\n' $(foreach run,$(POWER_LDPC_RUNS),"$(run) $(POWER_LDPC_START_$(run))")); \
	exit $$failed

$(LDPC_REPLAY_RTL_SIM): $(wildcard rtl/* dv/power/* dv/models/*)
	@mkdir -p $(POWER_LDPC_WORK)
	@{ syn/filelist.sh rtl/kfec_ldpc_dec.f rtl/kfec_ldpc_dec_sva.f dv/models/models.f; \
	   printf '%s\n' $(abspath $(LDPC_REPLAY_FILES)); } > $(POWER_LDPC_WORK)/replay_rtl.f \
	&& $(RTL_BUILD) +define+KFEC_REPLAY_LANES=$(POWER_LDPC_LANES) --top-module tb_ldpc_replay \
	  -f $(POWER_LDPC_WORK)/replay_rtl.f --Mdir $(dir $@) -o sim > $(POWER_LDPC_WORK)/replay_rtl_build.log 2>&1 \
	|| { echo "power-ldpc RTL replay build: FAILED, see $(POWER_LDPC_WORK)/replay_rtl_build.log"; exit 1; }

# Line and branch coverage of the RTL over every test but those of the plain build, with
# the test plan's cover points. The data and verdicts of make test COVERAGE=1 are taken when
# its whole run was made from the same sources and flags, and otherwise the suite runs here.
coverage:
	@COVERAGE=1 REUSE=1 TEST_TIMEOUT=$${TEST_TIMEOUT:-3600} JOBS=$(JOBS) BUILD_ROOT=$(BUILD_DIR)/coverage \
	  PLAIN_ROOT=$(BUILD_DIR)/test dv/run_tests.sh; \
	tests=$$?; python3 dv/coverage/report.py $(BUILD_DIR)/coverage && exit $$tests

# SymbiYosys proofs of dv/formal/*/, JOBS tasks at a time; PROOF=<folder> or <folder>/<task> narrows them
PROOF ?=

formal:
	@JOBS=$(JOBS) BUILD_ROOT=$(BUILD_DIR)/formal dv/formal/run_formal.sh $(PROOF)

# Mutants from dv/mutants/mutants.tsv, each in a copy of the tree under build/mutants/
mutants:
	JOBS=$(JOBS) python3 dv/mutants/mutants.py run

# eqy proofs of the survivors listed as equivalent, about seven minutes each
mutants-equivalence:
	@failed=0; \
	for id in $$(awk '!/^#/ && NF {print $$1}' dv/mutants/equivalent.txt); do \
	  dv/mutants/eqy/prove.sh $$id || failed=1; \
	done; \
	exit $$failed

# The floating-point 1 % frame error points that the channel figures are placed against,
# max-log and log-MAP, from the NumPy decoder of dv/perf. The LDPC points are those of the
# rate-1/2 Z = 96 test code, at its 1 % point taken as 2.135 dB, + 0.25 dB and + 1 dB.
float:
	python3 dv/perf/float_turbo.py --seed 2024 threshold
	python3 dv/perf/float_turbo.py --seed 2024 --log-map threshold
	python3 dv/tests/cases/ldpc_codes.py --check
	python3 dv/perf/float_ldpc.py --seed 2024 self-check
	python3 dv/perf/float_ldpc.py --seed 2024 threshold
	python3 dv/perf/float_ldpc.py --seed 2024 point --ebn0 2.385 --model float fixed --stop off
	python3 dv/perf/float_ldpc.py --seed 2024 point --ebn0 3.135 --model float fixed --stop crc syndrome

clean:
	rm -rf build/lint build/test build/elab build/mutants

comma := ,
