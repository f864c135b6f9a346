BUILD ?= large
SEED ?= 1
TEST ?=
UNIT ?=
UNIT_PARAMS ?=
BUILD_DIR ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1800

ifeq ($(filter $(BUILD),large small),)
$(error BUILD must be large or small, not '$(BUILD)')
endif

ROOT := $(abspath .)
OUT := $(abspath $(BUILD_DIR))/$(BUILD)
RTL_F := rtl/umt_$(BUILD).f
TOP := umt_top
WAIVERS := syn/lint_waivers.vlt
BUILD_DEFINES := $(if $(filter small,$(BUILD)),UMT_BUILD_SMALL)

MACRO_MODELS := $(wildcard rtl/lib/macros/fake*.sv)
MACROS := $(basename $(notdir $(MACRO_MODELS)))
SYNTH_FILES := $(addprefix $(ROOT)/,$(filter-out rtl/lib/macros/%,$(shell grep -E '^[^+-].*\.s?v$$' rtl/umt_large.f)))

VENV := $(abspath $(BUILD_DIR))/venv
ifneq ($(wildcard $(VENV)/bin/python),)
export PATH := $(VENV)/bin:$(PATH)
endif
export TMPDIR := /tmp

# the generated model is compiled at SIM_OPT; -O2 on the model simulates about a quarter
# faster but triples its compile time, so it pays only for the long accuracy runs. The
# top-level testbench also compiles the Verilator runtime at -O2, which the short unit
# runs would not repay. Unit testbenches on rtl build their model at UNIT_OPT, -O0,
# because their runs are far shorter than their builds.
SIM_OPT ?= -O1
UNIT_OPT ?= $(if $(GATE_NETLIST),$(SIM_OPT),-O0)
VERILATOR_BASE := verilator --binary --timing --assert -Wno-fatal -x-assign unique -x-initial unique \
  -j $(JOBS) --build-jobs $(JOBS)
VERILATOR_OPTIONS := $(VERILATOR_BASE) -MAKEFLAGS OPT_FAST=$(SIM_OPT)
VERILATOR_SIM := $(VERILATOR_OPTIONS) --timescale 1ns/1ps -Irtl
VERILATOR_UNIT := $(VERILATOR_BASE) -MAKEFLAGS OPT_FAST=$(UNIT_OPT) --timescale 1ns/1ps -Irtl
VERILATOR_TB := $(VERILATOR_OPTIONS) -MAKEFLAGS OPT_GLOBAL=-O2 --timescale 1ns/1ps -Irtl \
  -CFLAGS -I$(ROOT)/sw

# coverage build: its own folder, line and branch points in the rtl, and the test plan's
# cover points bound into the testbench
COVERAGE ?= 0
COV_OUT := $(abspath $(BUILD_DIR))/$(BUILD)/cov
TB_EXTRA :=
COV_FLAGS := --coverage-line --coverage-user +define+UMT_COVERAGE dv/coverage/coverage.vlt
ifeq ($(COVERAGE),1)
OUT := $(COV_OUT)
VERILATOR_SIM += $(COV_FLAGS)
VERILATOR_UNIT += $(COV_FLAGS)
VERILATOR_TB += $(COV_FLAGS)
TB_EXTRA := dv/tb/umt_coverage.svh dv/coverage/umt_coverage_exit.cpp
endif

ORFS_FLOW = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(ROOT)/syn/config_$(BUILD).mk \
  FLOW_HOME=$(FLOW_HOME) UMT_ROOT=$(ROOT) UMT_BUILD=$(BUILD) \
  UMT_VERILOG_FILES="$(SYNTH_FILES)" UMT_DEFINES="$(addprefix -D ,$(BUILD_DEFINES))"
ORFS = $(ORFS_FLOW) WORK_HOME=$(ORFS_WORK)

.PHONY: all lint lint-lib check-header elab test test-full unit tb-build unit-build synth synth-report synth-unit \
  synth-steps synth-link pnr pnr-run pnr-report gate-reset gate-test gate-lockstep clean check-top check-flow formal \
  formal-ci mutants coverage

all: check-header lint elab test

# lint
check-top:
	@grep -qx 'rtl/umt_top.sv' rtl/umt_large.f || \
	  { echo "lint: umt_top is missing, rtl/umt_top.sv is not in rtl/umt_large.f"; exit 1; }

# slang waivers: a width cast that one build needs is an identity in the other, so
# useless-cast is off
SLANG_WAIVERS := -Wno-useless-cast

# the layout entries with parameters of their own are linted as tops at those values. A
# module alone leaves some package parameters unread, so UNUSEDPARAM is off for them.
lint: check-top
	verilator --lint-only -Wall -j $(JOBS) $(WAIVERS) -f $(RTL_F) --top-module $(TOP)
	slang -q -Wextra -Werror $(SLANG_WAIVERS) -f $(RTL_F) --top $(TOP)
	@set -e; awk '!/^#/ && NF && $$5 != "-" { print $$2, $$5 }' $(PNR_LIST) | \
	  while read module params; do \
	    set -- $$(echo $$params | tr , ' '); \
	    echo "lint $$module $$*"; \
	    verilator --lint-only -Wall -Wno-UNUSEDPARAM -j $(JOBS) $(WAIVERS) -f $(RTL_F) \
	      --top-module $$module $$(for p in $$*; do echo -G$$p; done); \
	    slang -q -Wextra -Werror $(SLANG_WAIVERS) -f $(RTL_F) --top $$module \
	      $$(for p in $$*; do echo -G $$p; done); \
	  done
	@echo "lint $(BUILD): clean"

# the register header against the field tables of the interface specification
check-header:
	python3 dv/scripts/check_header.py --spec doc/interface.rst --header sw/umt_regs.h

LIB_LINT := \
  "umt_fifo rtl/lib/umt_fifo.sv" \
  "umt_fifo rtl/lib/umt_fifo.sv DEPTH=1" \
  "umt_fifo rtl/lib/umt_fifo.sv DEPTH=5 WIDTH=3" \
  "umt_arb_rr rtl/lib/umt_arb_rr.sv" \
  "umt_arb_rr rtl/lib/umt_arb_rr.sv N=1" \
  "umt_arb_rr rtl/lib/umt_arb_rr.sv N=5" \
  "umt_ram_1p rtl/lib/umt_ram_1p.sv" \
  "umt_ram_1p rtl/lib/umt_ram_1p.sv WIDTH=144 DEPTH=1536" \
  "umt_ram_1p rtl/lib/umt_ram_1p.sv WIDTH=200 DEPTH=64" \
  "umt_ram_1p rtl/lib/umt_ram_1p.sv WIDTH=1 DEPTH=1" \
  "umt_ram_1r1w rtl/lib/umt_ram_1r1w.sv" \
  "umt_ram_1r1w rtl/lib/umt_ram_1r1w.sv WIDTH=10 DEPTH=512" \
  "umt_ram_1r1w rtl/lib/umt_ram_1r1w.sv WIDTH=100 DEPTH=100"
RAM_DEPS := rtl/lib/umt_ram_pkg.sv rtl/lib/umt_ram_macro_1p.sv rtl/lib/umt_ram_macro_2p.sv $(wildcard rtl/lib/macros/*.sv)

lint-lib:
	@set -e; for entry in $(LIB_LINT); do \
	  set -- $$entry; top=$$1; file=$$2; shift 2; \
	  deps=""; case $$top in umt_ram_*) deps="$(RAM_DEPS)";; esac; \
	  echo "lint $$top $$*"; \
	  verilator --lint-only -Wall $(WAIVERS) -Irtl $$deps $$file --top-module $$top \
	    $$(for p in $$*; do echo -G$$p; done); \
	  slang -q -Wextra -Werror -Irtl $$deps $$file --top $$top \
	    $$(for p in $$*; do echo -G $$p; done); \
	done
	@echo "lint-lib: clean"

# elaboration checks
elab: check-top
	@mkdir -p $(OUT)/elab
	@echo "elab: checking for never assigned variables, which read_slang would tie to x"
	slang -q -DSYNTHESIS -Wnone -Wunassigned-variable -Werror -f $(RTL_F) --top $(TOP)
	UMT_TOP=$(TOP) UMT_FILELIST=$(RTL_F) UMT_DEFINES="" UMT_MACROS="$(MACROS)" \
	  UMT_ELAB_STAT=$(OUT)/elab/stat.json \
	  yosys -q -l $(OUT)/elab/yosys.log -c syn/elab.tcl
	python3 syn/elab_summary.py $(OUT)/elab/stat.json $(TOP)

# simulation
TB_BIN := $(OUT)/tb/Vumt_tb

# GATE_NETLIST=<files> builds and runs the top-level testbench on a synthesized netlist of
# umt_top, one file per synthesis part, with the platform's combinational cell models and
# the project's sequential ones, in a folder of its own
GATE_NETLIST ?=
ASAP7_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GATE_CELL_MODELS = $(filter-out $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*_SEQ_*.v), \
  $(ASAP7_CELL_MODELS)) dv/gate/umt_gate_cells.sv
GATE_MACRO_MODELS = $(MACRO_MODELS) $(wildcard rtl/lib/macros/umt_fake*_model.sv)
TB_DUT := -f $(RTL_F)
UNIT_DUT = -f dv/unit/$(UNIT)/unit.f

# the modules in GATE_LIBS, lowest first, are each verilated alone into a library, and the
# modules above read its wrapper. They are the synthesis parts below the top and the SCL
# core, which is cut out of the engine's netlist, because Verilator takes about 30 kB a
# cell and the SCL core testbench alone took 5.5 GB. A part with several instances is
# verilated once.
GATE_LIBS ?= umt_psum_group umt_psum umt_scl_pe_path umt_scl_pe umt_scl_core umt_engine
GATE_LIB_OPT ?= -O1
# GATE_MODULE=<module> takes that module of the netlist alone, for a unit testbench
GATE_MODULE ?=
ifneq ($(GATE_NETLIST),)
OUT := $(OUT)/gate
GATE_SPLIT := $(OUT)/netlist
GATE_LIB_OUT := $(OUT)/parts
GATE_DUT_NETLIST = $(if $(GATE_MODULE),$(GATE_SPLIT)/$(GATE_MODULE).v,$(filter-out \
  $(foreach part,$(GATE_LIBS),$(GATE_SPLIT)/$(part).v),$(addprefix $(GATE_SPLIT)/,$(notdir $(GATE_NETLIST)))))
GATE_DUT = rtl/umt_pkg.sv $(GATE_DUT_NETLIST) \
  $(foreach part,$(GATE_LIBS),$(GATE_LIB_OUT)/$(part)/$(part).sv) \
  $(foreach part,$(call reverse,$(GATE_LIBS)),$(GATE_LIB_OUT)/$(part)/lib$(part).a) \
  $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) -Wno-SPECIFYIGN -Wno-TIMESCALEMOD
TB_DUT = $(addprefix +define+,$(BUILD_DEFINES)) $(GATE_DUT) dv/gate/umt_gate_probe.sv
UNIT_DUT = $(GATE_DUT) $(shell grep -v '^rtl/' dv/unit/$(UNIT)/unit.f)
endif

# a library is kept while its netlist and every library below it are unchanged, attribute
# lines aside, because they only name the source lines of the synthesis run. A library is
# compiled while the next one is verilated, which needs only its wrapper.
define gate_libs
	python3 dv/scripts/gate_split.py --out $(GATE_SPLIT) $(addprefix --cut ,$(GATE_LIBS) $(GATE_MODULE)) \
	  $(GATE_NETLIST)
	@set -e; key=""; wrappers=""; compiling=""; \
	  finish() { test -z "$$compiling" || wait $$compiling || \
	    { tail -20 $(GATE_LIB_OUT)/$$compiled/compile.log; echo "gate: library $$compiled failed"; exit 1; }; \
	    test -z "$$compiling" || grep '^gate: library' $(GATE_LIB_OUT)/$$compiled/compile.log; compiling=""; }; \
	  for part in $(GATE_LIBS); do \
	    netlist=$(GATE_SPLIT)/$$part.v; dir=$(GATE_LIB_OUT)/$$part; \
	    test -f $$netlist || { echo "gate: GATE_NETLIST has no file $$part.v"; exit 1; }; \
	    key="$$key $$(grep -v '^ *(\*.*\*)$$' $$netlist | cksum)"; \
	    if test -f $$dir/lib$$part.a && test "$$(cat $$dir/key 2>/dev/null)" = "$$key"; then \
	      echo "gate: library $$part is up to date"; \
	    else \
	      rm -rf $$dir; mkdir -p $$dir; echo "gate: library $$part started at $$(date +%T)"; \
	      /usr/bin/time -f "gate: library $$part verilated in %e s, %M kB" \
	        verilator --cc -Wno-fatal -x-assign unique -x-initial unique -j $(JOBS) \
	        --output-split 20000 --output-split-cfuncs 20000 --timescale 1ns/1ps \
	        -Wno-SPECIFYIGN -Wno-TIMESCALEMOD --lib-create $$part --top-module $$part \
	        $$netlist $$wrappers $(GATE_CELL_MODELS) $(GATE_MACRO_MODELS) --Mdir $$dir \
	        > $$dir/build.log 2>&1 || { tail -20 $$dir/build.log; echo "gate: library $$part failed"; exit 1; }; \
	      grep '^gate: library' $$dir/build.log; finish; \
	      jobs=1; test $$part != $(lastword $(GATE_LIBS)) || jobs=$(JOBS); \
	      { /usr/bin/time -f "gate: library $$part compiled in %e s, %M kB" \
	          $(MAKE) --no-print-directory -C $$dir -f V$$part.mk -j $$jobs lib$$part.a \
	          OPT_FAST=$(GATE_LIB_OPT) OPT_SLOW=-O0 > $$dir/compile.log 2>&1 && \
	        echo "$$key" > $$dir/key; } & \
	      compiling=$$!; compiled=$$part; \
	    fi; \
	    wrappers="$$wrappers $$dir/$$part.sv"; \
	  done; \
	  finish
endef

# GATE_UNITS=<modules> keeps the rest of the block in rtl and takes those units from their
# layout runs, the routed netlist where the run finished and else the synthesized one
GATE_UNITS ?=
GATE_UNIT_NETLISTS ?= $(foreach unit,$(GATE_UNITS),$(firstword $(wildcard \
  $(abspath $(BUILD_DIR))/$(BUILD)/pnr/$(unit)/results/asap7/$(unit)_$(BUILD)/base/6_final.v \
  $(abspath $(BUILD_DIR))/$(BUILD)/pnr/$(unit)/results/asap7/$(unit)_$(BUILD)/base/1_2_yosys.v)))
ifneq ($(GATE_UNITS),)
OUT := $(OUT)/gate_units
TB_DUT := $(addprefix +define+,$(BUILD_DEFINES)) +incdir+rtl \
  $(filter-out $(addprefix rtl/,$(addsuffix .sv,$(GATE_UNITS))),$(shell grep -E '^[^+-].*\.s?v$$' rtl/umt_large.f)) \
  $(GATE_UNIT_NETLISTS) $(GATE_CELL_MODELS) -Wno-SPECIFYIGN -Wno-TIMESCALEMOD
endif

tb-build:
	@test -f dv/tb/umt_tb.f || { echo "test: dv/tb/umt_tb.f is missing"; exit 1; }
	@mkdir -p $(OUT)/tb
	$(if $(GATE_NETLIST),$(gate_libs))
	$(VERILATOR_TB) $(TB_DUT) -f dv/tb/umt_tb.f $(TB_EXTRA) --top-module umt_tb --Mdir $(OUT)/tb -o Vumt_tb

unit-build:
	@test -n "$(UNIT)" || { echo "unit: set UNIT"; exit 1; }
	@test -f dv/unit/$(UNIT)/unit.f || { echo "unit: dv/unit/$(UNIT)/unit.f is missing"; exit 1; }
	@mkdir -p $(OUT)/unit/$(UNIT)
	$(if $(GATE_NETLIST),$(gate_libs))
	$(VERILATOR_UNIT) $(addprefix +define+,$(BUILD_DEFINES)) $(UNIT_DUT) \
	  --top-module umt_$(UNIT)_tb --Mdir $(OUT)/unit/$(UNIT) -o Vumt_$(UNIT)_tb

# frames of the accuracy and noise tests, rebuilt from their committed summaries; the
# PBCH frames are written for the build
FRAME_SCRIPTS := dv/scripts/gen_vectors.py dv/scripts/gen_tables.py
frames = python3 dv/scripts/gen_vectors.py $(1) --frames-only --frames-dir $(2)
BLER_FRAMES := $(OUT)/bler_frames
BLER_SHORT_ESN0 := -1 -3 -4.5
PBCH_FRAMES := $(OUT)/pbch_frames

# long tests: time-out and frames. SHARDS splits a full-length accuracy run over that many
# processes, and the time-out holds for each of them.
SHARDS ?= 1
ifneq ($(filter bler_awgn bler_pbch,$(TEST)),)
TEST_TIMEOUT := 64800
endif
ifneq ($(filter noise_only pbch_noise,$(TEST)),)
TEST_TIMEOUT := 14400
endif
TEST_FRAMES_bler_awgn := $(BLER_FRAMES)/.done
TEST_FRAMES_bler_pbch := $(PBCH_FRAMES)/.bler_done
TEST_FRAMES_pbch_noise := $(PBCH_FRAMES)/.noise_done
test: $(TEST_FRAMES_$(TEST))

# the short accuracy run is in the suites of the large build, and can run alone
ifneq ($(filter large,$(BUILD))$(filter bler_awgn_short,$(TEST)),)
test: $(if $(filter-out bler_awgn_short,$(TEST)),,$(BLER_FRAMES)/.short_done)
test-full: $(BLER_FRAMES)/.short_done
endif

$(BLER_FRAMES)/.done: $(FRAME_SCRIPTS) $(wildcard dv/tests/cases/bler_esn0_*.ref)
	$(call frames,bler,$(BLER_FRAMES))
	touch $@

# the short run's frames, in the build folder of make test or of make coverage
%/bler_frames/.short_done: $(FRAME_SCRIPTS) $(wildcard dv/tests/cases/bler_esn0_*.ref)
	$(call frames,bler,$*/bler_frames) --esn0 $(BLER_SHORT_ESN0)
	touch $@

$(PBCH_FRAMES)/.bler_done: $(FRAME_SCRIPTS) $(wildcard dv/tests/cases/pbch_bler_esn0_*.ref)
	$(call frames,pbch-bler,$(PBCH_FRAMES)) --build $(BUILD)
	touch $@

$(PBCH_FRAMES)/.noise_done: $(FRAME_SCRIPTS) dv/tests/cases/pbch_noise.ref
	$(call frames,pbch-noise,$(PBCH_FRAMES)) --build $(BUILD)
	touch $@

# the test runner with its build folder
run_tests = BUILD=$(BUILD) OUT=$(1) JOBS=$(JOBS) TEST_TIMEOUT=$(TEST_TIMEOUT) MAKE="$(MAKE)" \
  BUILD_DIR=$(BUILD_DIR) SHARDS=$(SHARDS) dv/scripts/run_tests.sh

test:
	$(call run_tests,$(OUT))$(if $(TEST), test $(TEST) $(SEED))

# the CI suite and the tests that were moved out of it for time
test-full:
	FULL=1 $(call run_tests,$(OUT))

unit:
	@test -n "$(UNIT)" || { echo "unit: set UNIT"; exit 1; }
	$(call run_tests,$(OUT)) unit $(UNIT) $(SEED)

# the ci suite and the unit testbenches on the instrumented build, judged as make test
# judges them, then the coverage of those runs; either failing fails the target. The
# large build also runs its full list, as make test-full does, because some points of
# the test plan are reached only by tests outside its CI suite.
COV_FULL := $(if $(filter large,$(BUILD)),1,0)
ifneq ($(filter large,$(BUILD)),)
coverage: $(COV_OUT)/bler_frames/.short_done
endif

coverage:
	@rm -rf $(COV_OUT)/data
	@mkdir -p $(COV_OUT)/data
	@status=0; \
	  COVERAGE=1 COV_DIR=$(COV_OUT)/data FULL=$(COV_FULL) $(call run_tests,$(COV_OUT)) || status=1; \
	  python3 dv/scripts/coverage.py --build $(BUILD) --data $(COV_OUT)/data --out $(COV_OUT) \
	    $(if $(filter 1,$(COV_FULL)),--full) || status=1; \
	  exit $$status

# planted faults, each on its own copy of the RTL, at most MUTANT_JOBS at a time;
# MUTANT_SET=unit keeps the rows that a unit testbench judges, ci the first killed one per unit
MUTANTS ?=
MUTANT_JOBS ?= 2
MUTANT_BUILD_JOBS ?= 1
MUTANT_SET ?= all

mutants:
	@test "$(MUTANT_SET)" = all -o "$(MUTANT_SET)" = unit -o "$(MUTANT_SET)" = ci || \
	  { echo "mutants: MUTANT_SET must be all, unit or ci, not '$(MUTANT_SET)'"; exit 1; }
	python3 dv/scripts/mutants.py --build-dir $(BUILD_DIR) run --jobs $(MUTANT_JOBS) --build-jobs $(MUTANT_BUILD_JOBS) \
	  $(if $(filter unit,$(MUTANT_SET)),--unit-benches) \
	  $(if $(filter ci,$(MUTANT_SET)),--one-per-unit) $(MUTANTS)

# synthesis and layout
check-flow:
	@test -n "$(FLOW_HOME)" -a -f "$(FLOW_HOME)/Makefile" || \
	  { echo "synth: FLOW_HOME does not point at the OpenROAD flow"; exit 1; }

# the build's synthesis parts, its timing models and the part parameters that may differ
include syn/parts.mk

# the timing logs list this many worst endpoints for the path tables
STA_PATHS ?= 20000
# part runs at a time
SYNTH_JOBS ?= 3

SYNTH_OUT := $(OUT)/synth
UNIT_OUT := $(OUT)/synth_unit
PART_NETLIST = $(SYNTH_WORK)/results/asap7/$(1)_$(BUILD)/base/1_2_yosys.v
parts_before = $(if $(filter $(1),$(firstword $(2))),,$(firstword $(2)) \
  $(call parts_before,$(1),$(wordlist 2,$(words $(2)),$(2))))
reverse = $(if $(1),$(call reverse,$(wordlist 2,$(words $(1)),$(1))) $(firstword $(1)))

define synth_report
	python3 syn/synth_summary.py --work $(1) --build $(BUILD) --top $(2) --parts $(3) \
	  --models $(filter $(UMT_SYNTH_MODELS),$(3)) --target "$(4)"
endef

# every part is synthesized in parallel, then linked, then timed bottom-up
define synth_flow
	@rm -rf $(1) && mkdir -p $(1)
	@echo "synth: parts $(3), $(SYNTH_JOBS) at a time, in $(1)"
	@start=$$(date +%s); \
	  /usr/bin/time -f %M -o $(1)/peak_kb $(MAKE) --no-print-directory -j$(SYNTH_JOBS) synth-steps \
	    BUILD=$(BUILD) SYNTH_WORK=$(1) SYNTH_TOP=$(2) SYNTH_PARTS="$(3)" SYNTH_TOP_PARAMS="$(5)"; \
	  status=$$?; echo $$(( $$(date +%s) - start )) > $(1)/wall_s; \
	  test $$status = 0 || { echo "synth: failed after $$(( $$(date +%s) - start )) s, logs in $(1)"; exit 1; }
	$(call synth_report,$(1),$(2),$(3),$(4))
endef

synth: check-flow check-top
	$(call synth_flow,$(SYNTH_OUT),$(TOP),$(UMT_SYNTH_PARTS_$(BUILD)),make synth BUILD=$(BUILD),)

# figures of the last synth run, from its reports, without running it again
synth-report:
	$(call synth_report,$(SYNTH_OUT),$(TOP),$(UMT_SYNTH_PARTS_$(BUILD)),make synth BUILD=$(BUILD))

# one module with the same settings; UNIT_PARTS names modules below it to synthesize as parts
UNIT_PARTS ?=
synth-unit: check-flow
	@test -n "$(UNIT)" || { echo "synth-unit: set UNIT to a module name"; exit 1; }
	$(call synth_flow,$(UNIT_OUT),$(UNIT),$(UNIT_PARTS) $(UNIT),make synth-unit UNIT=$(UNIT)$(if \
	  $(UNIT_PARTS), UNIT_PARTS='$(UNIT_PARTS)') BUILD=$(BUILD),$(UNIT_PARAMS))

# steps of one synthesis flow, run by synth_flow
ORFS_WORK = $(SYNTH_WORK)

synth-steps: $(foreach part,$(SYNTH_PARTS),synth-sta-$(part))

$(SYNTH_WORK)/synth_%.done:
	@echo "synth: part $* started at $$(date +%T)"
	@$(ORFS) DESIGN_NAME=$* SYNTH_BLACKBOXES="$(filter-out $*,$(SYNTH_PARTS))" \
	  UMT_TOP_PARAMS="$(if $(filter $*,$(SYNTH_TOP)),$(SYNTH_TOP_PARAMS))" \
	  $(call PART_NETLIST,$*) > $(SYNTH_WORK)/synth_$*.log 2>&1 || \
	  { tail -20 $(SYNTH_WORK)/synth_$*.log; echo "synth: part $* failed, log $(SYNTH_WORK)/synth_$*.log"; exit 1; }
	@echo "synth: part $* done at $$(date +%T)"
	@touch $@

# the higher parts are usually the larger, so they start first. The probe elaborates one
# black-boxed instance of each part with the part's own parameters. slang still elaborates
# the inside of a black box, so the probe reads the RAM macro models as black boxes too.
synth-link: $(foreach part,$(call reverse,$(SYNTH_PARTS)),$(SYNTH_WORK)/synth_$(part).done)
	@{ echo "module umt_synth_probe;"; \
	  for part in $(filter-out $(SYNTH_TOP),$(SYNTH_PARTS)); do echo "  $$part u_$$part ();"; done; \
	  echo "endmodule"; } > $(SYNTH_WORK)/probe.sv
	@yosys -q -l $(SYNTH_WORK)/probe.log -p "read_slang -D SYNTHESIS --compat=vcs --ignore-assertions \
	  -I$(ROOT)/rtl $(addprefix -D ,$(BUILD_DEFINES)) $(SYNTH_FILES) \
	  $(addprefix $(ROOT)/,$(wildcard rtl/lib/macros/*.sv)) $(SYNTH_WORK)/probe.sv \
	  --top umt_synth_probe $(addprefix --blackboxed-module ,$(SYNTH_PARTS) $(MACROS)); \
	  write_verilog -noattr -nohex -nodec $(SYNTH_WORK)/probe.v" > /dev/null || \
	  { echo "synth: the parameter probe failed, log $(SYNTH_WORK)/probe.log"; exit 1; }
	python3 syn/synth_link.py --work $(SYNTH_WORK) --build $(BUILD) --top $(SYNTH_TOP) \
	  --parts $(SYNTH_PARTS) --models $(filter $(UMT_SYNTH_MODELS),$(SYNTH_PARTS)) \
	  --free-params $(UMT_SYNTH_FREE_PARAMS) --probe $(SYNTH_WORK)/probe.v
	@for corner in WC BC; do \
	  $(ORFS) -s DESIGN_NAME=$(SYNTH_TOP) print-$${corner}_LIB_FILES | sed "s/^$${corner}_LIB_FILES: *//" \
	    > $(SYNTH_WORK)/libs_$$corner.txt; \
	  test -s $(SYNTH_WORK)/libs_$$corner.txt || { echo "synth: no $$corner libraries"; exit 1; }; \
	done

# a part is timed after the models of the parts listed before it
define sta_order
synth-sta-$(1): synth-link $(foreach model,$(filter $(UMT_SYNTH_MODELS),$(call \
  parts_before,$(1),$(SYNTH_PARTS))),synth-sta-$(model))
endef
$(foreach part,$(SYNTH_PARTS),$(eval $(call sta_order,$(part))))

synth-sta-%:
	@echo "synth: timing $* started at $$(date +%T)"
	@UMT_ROOT=$(ROOT) UMT_STA_TOP=$* UMT_STA_LINK=$(SYNTH_WORK)/link/$*.txt \
	  UMT_STA_LIBS_WC="$$(cat $(SYNTH_WORK)/libs_WC.txt)" \
	  UMT_STA_LIBS_BC="$$(cat $(SYNTH_WORK)/libs_BC.txt)" UMT_STA_PATHS=$(STA_PATHS) \
	  UMT_STA_PORTS=$(if $(filter $*,$(SYNTH_TOP)),1,0) \
	  UMT_STA_MODEL=$(if $(filter $*,$(UMT_SYNTH_MODELS)),$(SYNTH_WORK)/model_$*) \
	  /usr/bin/time -f "UMT_STA_RUN %e s %M KB" sta -no_init -no_splash -exit syn/sta.tcl \
	  > $(SYNTH_WORK)/sta_$*.log 2>&1 || \
	  { tail -20 $(SYNTH_WORK)/sta_$*.log; echo "synth: timing of $* failed"; exit 1; }
	@! grep -E '^Warning (19[89]|20[01]):' $(SYNTH_WORK)/sta_$*.log || \
	  { echo "synth: $* links an instance without its part or with other ports"; exit 1; }
	@echo "synth: timing $* done at $$(date +%T)"

# layout, one run of the flow per entry of syn/pnr_units.txt, each in its own work folder;
# a failed run does not stop the others, and the summary judges them all at the end
PNR_LIST := syn/pnr_units.txt
PNR_OUT := $(OUT)/pnr
PNR_UNITS = $(if $(UNIT),$(UNIT),$(shell awk '!/^\#/ && NF { print $$1 }' $(PNR_LIST)))
NUM_CORES ?= 3

ORFS_PNR = $(ORFS_FLOW) NUM_CORES=$(NUM_CORES)

pnr: check-flow check-top
	@mkdir -p $(PNR_OUT)
	@status=0; for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-run BUILD=$(BUILD) PNR_UNIT=$$unit PNR_RESUME=$(PNR_RESUME) || status=1; \
	done; \
	python3 syn/pnr_summary.py --list $(PNR_LIST) --build $(BUILD) --out $(PNR_OUT) $(PNR_UNITS) || status=1; \
	exit $$status

# one entry: module, black-boxed units of a glue run, units placed as hard macros,
# parameters, utilization, placement density, macro placement, pin distance and M2/M3
# adjustment; PNR_RESUME=1 continues the run from its last finished step, and PNR_STAGE=grt
# stops it after global route
PNR_STAGE ?= finish
pnr_field = awk -v unit=$(1) '!/^\#/ && $$1 == unit { print $$$(2) }' $(PNR_LIST)
# an entry that another entry names as a macro unit is laid out as a block
PNR_BLOCK = awk '!/^\#/ && NF { print $$4 }' $(PNR_LIST) | tr , '\n' | grep -qx $(PNR_UNIT) && echo 1
pnr_abstract = $(PNR_OUT)/$(1)/results/asap7/$(1)_$(BUILD)/base/$$($(call pnr_field,$(1),2))
# reset level of an entry, by the same rule as the check of the summary
PNR_RESET_LEVEL = python3 syn/pnr_summary.py --list $(PNR_LIST) --level $(PNR_UNIT)

pnr-run:
	@test -n "$$($(call pnr_field,$(PNR_UNIT),1))" || { echo "pnr: $(PNR_UNIT) is not in $(PNR_LIST)"; exit 1; }
	@units=$$($(call pnr_field,$(PNR_UNIT),4) | tr , ' ' | grep -vx -- -); \
	  shared=$$(for unit in $$units; do $(call pnr_field,$$unit,2); done | sort | uniq -d); \
	  test -z "$$shared" || { echo "pnr $(PNR_UNIT): two macro units share the module $$shared," \
	    "and a macro is named after its module"; exit 1; }; \
	  for unit in $$units; do \
	    test -n "$$($(call pnr_field,$$unit,1))" || { echo "pnr $(PNR_UNIT): macro unit $$unit is not in $(PNR_LIST)"; exit 1; }; \
	    test -z "$$($(PNR_BLOCK))" -o "$$($(call pnr_field,$$unit,4))" = - || \
	      { echo "pnr $(PNR_UNIT): a block holds only blocks of standard cells, and $$unit has macro units"; exit 1; }; \
	    stem=$(call pnr_abstract,$${unit}); \
	    for file in $$stem.lef $${stem}_WC.lib $${stem}_BC.lib $$(dirname $$stem)/6_final.gds; do \
	      test -f $$file || { echo "pnr $(PNR_UNIT): no abstract of $$unit ($$(basename $$file))," \
	        "run make pnr BUILD=$(BUILD) UNIT=$$unit first"; exit 1; }; \
	    done; \
	  done
	$(if $(filter 1,$(PNR_RESUME)),,rm -rf $(PNR_OUT)/$(PNR_UNIT))
	@mkdir -p $(PNR_OUT)/$(PNR_UNIT)
	@set -- $$(awk -v unit=$(PNR_UNIT) '$$1 == unit { print $$2, $$3, $$4, $$5, $$6, $$7, $$8, $$9, $$10 }' $(PNR_LIST)); \
	  module=$$1; \
	  blackboxes=$$(test "$$2" = - || echo $$2 | tr , ' '); \
	  units=$$(test "$$3" = - || echo $$3 | tr , ' '); \
	  params=$$(test "$$4" = - || echo $$4 | tr ,= '  '); \
	  utilization=$$(test "$$5" = - || echo $$5); \
	  density=$$(test "$$6" = - || echo $$6); \
	  macros=$$(test "$$7" = - || echo $$7); \
	  pin_tracks=$$(test "$$8" = - || echo $$8); \
	  low_layers=$$(test "$$9" = - || echo $$9); \
	  abstracts=$$(for unit in $$units; do echo $(call pnr_abstract,$${unit}); done); \
	  block=$$($(PNR_BLOCK)); \
	  reset_level=$$($(PNR_RESET_LEVEL)) || exit 1; \
	  test -z "$$macros" -o -f syn/pnr_macro_$$macros.tcl || \
	    { echo "pnr $(PNR_UNIT): syn/pnr_macro_$$macros.tcl is missing"; exit 1; }; \
	  echo "pnr $(PNR_UNIT): module $$module, black boxes '$$blackboxes', macro units '$$units'," \
	    "parameters '$$params', utilization '$$utilization', density '$$density', macros '$$macros'," \
	    "pin tracks '$$pin_tracks', M2 and M3 adjustment '$$low_layers', reset level $$reset_level$${block:+, laid out as a macro}"; \
	  settings="WORK_HOME=$(PNR_OUT)/$(PNR_UNIT) DESIGN_NAME=$$module DESIGN_NICKNAME=$(PNR_UNIT)_$(BUILD)"; \
	  goals="$(PNR_STAGE)$$(test -z "$$block" -o $(PNR_STAGE) != finish || echo ' generate_abstract')"; \
	  $(ORFS_PNR) $$settings UMT_BLACKBOXES="$$blackboxes" UMT_TOP_PARAMS="$$params" \
	    UMT_BLOCK="$$block" UMT_ABSTRACTS="$$(echo $$abstracts)" \
	    UMT_UTILIZATION="$$utilization" UMT_PLACE_DENSITY="$$density" UMT_MACRO_PLACEMENT="$$macros" \
	    UMT_PIN_TRACKS="$$pin_tracks" UMT_LOW_LAYER_ADJUSTMENT="$$low_layers" UMT_RESET_LEVEL=$$reset_level \
	    $$goals > $(PNR_OUT)/$(PNR_UNIT)/flow.log 2>&1 || \
	    { tail -20 $(PNR_OUT)/$(PNR_UNIT)/flow.log; echo "pnr $(PNR_UNIT): flow failed"; exit 1; }

# figures of the last runs, from their reports, without running them again
pnr-report:
	python3 syn/pnr_summary.py --list $(PNR_LIST) --build $(BUILD) --out $(PNR_OUT) $(PNR_UNITS)

# gate-level checks of the netlist of make synth, outside CI: from unknown state in Icarus
# every control output is known in reset and after it, and one top-level test passes in
# Verilator with the same scoreboard
# the netlist of the whole block is the linked netlists of every part of make synth, or
# the files given in GATE_NETLIST
SYNTH_NETLIST = $(sort $(wildcard $(SYNTH_OUT)/link/*.v))
GATE_FILES = $(abspath $(if $(GATE_NETLIST),$(GATE_NETLIST),$(SYNTH_NETLIST)))
GATE_OUT := $(abspath $(BUILD_DIR))/$(BUILD)/gate
GATE_TEST ?= merge_sizes
GATE_SEED ?= 1
GATE_TIMEOUT ?= 14400
# GATE_BENCH=<unit> runs that unit testbench on its module of the netlist instead, with the
# parts below the SCL core as libraries
GATE_BENCH ?=
GATE_BENCH_LIBS ?= umt_psum_group umt_psum umt_scl_pe_path umt_scl_pe

gate-reset:
	@test -n "$(GATE_FILES)" || { echo "gate-reset: no netlist, run make synth BUILD=$(BUILD)"; exit 1; }
	@mkdir -p $(GATE_OUT)
	iverilog -g2012 -o $(GATE_OUT)/reset.vvp -s umt_gate_reset_tb dv/gate/umt_gate_reset_tb.sv \
	  $(GATE_FILES) $(ASAP7_CELL_MODELS) $(GATE_MACRO_MODELS) > $(GATE_OUT)/reset_build.log 2>&1 || \
	  { grep -v sorry $(GATE_OUT)/reset_build.log | tail -20; exit 1; }
	vvp -n $(GATE_OUT)/reset.vvp > $(GATE_OUT)/reset.log 2>&1; tail -25 $(GATE_OUT)/reset.log
	@grep -q '^TEST gate_reset PASSED' $(GATE_OUT)/reset.log

gate-test:
ifeq ($(GATE_UNITS),)
	@test -n "$(GATE_FILES)" || { echo "gate-test: no netlist, run make synth BUILD=$(BUILD)"; exit 1; }
ifeq ($(GATE_BENCH),)
	$(MAKE) --no-print-directory test BUILD=$(BUILD) TEST=$(GATE_TEST) SEED=$(GATE_SEED) \
	  TEST_TIMEOUT=$(GATE_TIMEOUT) GATE_NETLIST="$(GATE_FILES)"
else
	$(MAKE) --no-print-directory unit BUILD=$(BUILD) UNIT=$(GATE_BENCH) SEED=$(GATE_SEED) \
	  TEST_TIMEOUT=$(GATE_TIMEOUT) GATE_NETLIST="$(GATE_FILES)" GATE_MODULE=umt_$(GATE_BENCH) \
	  GATE_LIBS="$(GATE_BENCH_LIBS)"
endif
else
	@test $(words $(GATE_UNITS)) -eq $(words $(GATE_UNIT_NETLISTS)) || \
	  { echo "gate-test: a unit of '$(GATE_UNITS)' has no netlist of make pnr"; exit 1; }
	@echo "gate-test: units from $(GATE_UNIT_NETLISTS)"
	$(MAKE) --no-print-directory test BUILD=$(BUILD) TEST=$(GATE_TEST) SEED=$(GATE_SEED) \
	  TEST_TIMEOUT=$(GATE_TIMEOUT) GATE_UNITS="$(GATE_UNITS)" GATE_UNIT_NETLISTS="$(GATE_UNIT_NETLISTS)"
endif

# a unit's rtl and its netlist of make synth-unit run side by side on the same random jobs,
# every output compared in every cycle (dv/gate/<unit>_lockstep_tb.sv)
LOCKSTEP_OUT = $(OUT)/gate_lockstep/$(UNIT)
LOCKSTEP_NETLIST = $(sort $(wildcard $(UNIT_OUT)/link/*.v))
GATE_LOCKSTEP_JOBS ?= 20000

gate-lockstep:
	@test -n "$(UNIT)" || { echo "gate-lockstep: set UNIT to a module name"; exit 1; }
	@test -f dv/gate/$(UNIT)_lockstep_tb.sv || { echo "gate-lockstep: dv/gate/$(UNIT)_lockstep_tb.sv is missing"; exit 1; }
	@test -f $(UNIT_OUT)/link/$(UNIT).v || \
	  { echo "gate-lockstep: no netlist, run make synth-unit UNIT=$(UNIT) BUILD=$(BUILD)"; exit 1; }
	@mkdir -p $(LOCKSTEP_OUT)
	sed 's/^module $(UNIT)(/module $(UNIT)_gate(/' $(LOCKSTEP_NETLIST) > $(LOCKSTEP_OUT)/netlist.v
	$(VERILATOR_SIM) $(addprefix +define+,$(BUILD_DEFINES)) -f $(RTL_F) $(LOCKSTEP_OUT)/netlist.v \
	  $(GATE_CELL_MODELS) dv/gate/$(UNIT)_lockstep_tb.sv -Wno-SPECIFYIGN -Wno-TIMESCALEMOD \
	  --top-module $(UNIT)_lockstep_tb --Mdir $(LOCKSTEP_OUT) -o Vlockstep > $(LOCKSTEP_OUT)/build.log 2>&1 || \
	  { tail -20 $(LOCKSTEP_OUT)/build.log; exit 1; }
	$(LOCKSTEP_OUT)/Vlockstep +UMT_JOBS=$(GATE_LOCKSTEP_JOBS) +UMT_SEED=$(GATE_SEED) +verilator+seed+$(GATE_SEED) \
	  +verilator+rand+reset+2 > $(LOCKSTEP_OUT)/run.log 2>&1; tail -25 $(LOCKSTEP_OUT)/run.log
	@grep -q '^TEST $(patsubst umt_%,%,$(UNIT))_lockstep PASSED' $(LOCKSTEP_OUT)/run.log

# formal, small build; simulations and tasks run FORMAL_JOBS at a time, in list order
FORMAL_OUT := $(abspath $(BUILD_DIR))/formal
FORMAL_JOBS ?= $(JOBS)
FORMAL_SORT_TASKS := umt_pm_sort:list4 umt_pm_sort:list2 umt_pm_sort:cover
FORMAL_SORT_SIMS := pm_sort pm_sort_list4 pm_sort_list2
FORMAL_SCHED_TASKS := umt_sched:progress umt_sched:merge umt_sched:cover \
  umt_sched:slot_cover umt_sched:merge_stage umt_sched:safety_prove umt_sched:merge_cover \
  umt_sched:merge_stage_cover umt_sched:hold_prove umt_sched:hold_cover umt_sched:stall_cover
FORMAL_SCHED_SIMS := sched sched_merge sched_merge_stage
FORMAL_TASKS ?= umt_sched:safety $(FORMAL_SORT_TASKS) $(FORMAL_SCHED_TASKS)
FORMAL_SIMS ?= $(FORMAL_SORT_SIMS) $(FORMAL_SCHED_SIMS)
FORMAL_SORT_FILES := rtl/umt_pkg.sv $(shell grep -E '^rtl/umt_pm_sort.*\.sv$$' rtl/umt_large.f) \
  formal/umt_pm_sort_fv.sv formal/umt_pm_sort_fv_tb.sv
FORMAL_SIM_pm_sort := --top-module umt_pm_sort_fv_tb $(FORMAL_SORT_FILES)
FORMAL_SIM_pm_sort_list4 := -GPATH_COUNT=4 -GMETRIC_BITS=6 $(FORMAL_SIM_pm_sort)
FORMAL_SIM_pm_sort_list2 := -GPATH_COUNT=2 -GMETRIC_BITS=6 $(FORMAL_SIM_pm_sort)
# the sorter at list 4 with the metrics of its earlier layout run, outside make formal
FORMAL_SIM_pm_sort_layout := -GPATH_COUNT=4 $(FORMAL_SIM_pm_sort)
# subset for ci, a few minutes on two cores
FORMAL_SCHED_CI_TASKS := umt_sched:merge_stage umt_sched:safety_prove umt_sched:merge_stage_cover
FORMAL_SCHED_CI_SIMS := sched_merge_stage
FORMAL_CI_TASKS ?= umt_pm_sort:list2 umt_pm_sort:cover $(FORMAL_SCHED_CI_TASKS)
FORMAL_CI_SIMS ?= pm_sort_list2 $(FORMAL_SCHED_CI_SIMS)
FORMAL_SIM_sched := --top-module umt_sched_fv_tb -f rtl/umt_small.f formal/umt_fv_pkg.sv \
  formal/umt_fv_merge_ref.sv formal/umt_sched_fv.sv formal/umt_sched_fv_tb.sv
FORMAL_SIM_sched_merge := +define+UMT_FV_MERGE $(FORMAL_SIM_sched)
FORMAL_SIM_sched_merge_stage := --top-module umt_sched_merge_fv_tb -f rtl/umt_small.f \
  formal/umt_fv_pkg.sv formal/umt_fv_merge_ref.sv formal/umt_sched_merge_fv.sv \
  formal/umt_sched_merge_fv_tb.sv

# every run reports into its own file and leaves a mark when it fails, so all runs still
# take place and the summary comes out in list order
formal-sim-%:
	@mkdir -p $(FORMAL_OUT)/sim_$*
	@{ $(VERILATOR_SIM) -Iformal +define+UMT_BUILD_SMALL $(FORMAL_SIM_$*) --Mdir $(FORMAL_OUT)/sim_$* \
	  -o Vsim > $(FORMAL_OUT)/sim_$*_build.log 2>&1 || echo "formal sim $*: build failed"; } \
	  > $(FORMAL_OUT)/result_sim_$*
	@test ! -x $(FORMAL_OUT)/sim_$*/Vsim || { \
	  start=$$(date +%s); \
	  if $(FORMAL_OUT)/sim_$*/Vsim > $(FORMAL_OUT)/sim_$*.log 2>&1; then \
	    echo "formal sim $*: PASS in $$(( $$(date +%s) - start )) s"; \
	  else \
	    echo "formal sim $*: FAIL"; grep -m3 '%Error' $(FORMAL_OUT)/sim_$*.log; \
	  fi; } >> $(FORMAL_OUT)/result_sim_$*
	@grep -q ': PASS' $(FORMAL_OUT)/result_sim_$* || touch $(FORMAL_OUT)/failed
	@cat $(FORMAL_OUT)/result_sim_$*

# a task whose sby options expect FAIL, a cover that must stay unreached, passes with that
# result
formal-task-%:
	@entry=$*; unit=$${entry%%.*}; task=$${entry#*.}; log=$(FORMAL_OUT)/$${unit}_$$task.log; \
	  (cd formal && sby -f -d $(FORMAL_OUT)/$${unit}_$$task $$unit.sby $$task) > $$log 2>&1; status=$$?; \
	  result=$$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' $$log | tail -1); \
	  seconds=$$(sed -n 's/.*Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$log | tail -1); \
	  expected=; test "$$result" != FAIL || test $$status != 0 || expected=" as expected"; \
	  { echo "formal $$unit $$task: $${result:-ERROR}$$expected in $${seconds:-?} s"; \
	    grep -E 'failed assertion|unreached cover|reached cover|Status: passed|Induction step proven' $$log | \
	      sed 's/^.*summary: */  /; s/^SBY [0-9:]* \[[^]]*\] /  /'; } > $(FORMAL_OUT)/result_task_$$entry; \
	  test "$$result" = PASS || test -n "$$expected" || touch $(FORMAL_OUT)/failed; \
	  cat $(FORMAL_OUT)/result_task_$$entry

formal:
	@mkdir -p $(FORMAL_OUT)
	@rm -f $(FORMAL_OUT)/failed $(FORMAL_OUT)/result_* $(FORMAL_OUT)/sim_*/Vsim
	@start=$$(date +%s); \
	  $(MAKE) --no-print-directory -j$(FORMAL_JOBS) $(addprefix formal-task-,$(subst :,.,$(FORMAL_TASKS))) \
	    $(addprefix formal-sim-,$(FORMAL_SIMS)) > /dev/null; \
	  echo "formal summary, $(FORMAL_JOBS) at a time, $$(( $$(date +%s) - start )) s wall time:"
	@for entry in $(subst :,.,$(FORMAL_TASKS)); do \
	  cat $(FORMAL_OUT)/result_task_$$entry 2>/dev/null || \
	    { echo "formal $$entry: no result"; touch $(FORMAL_OUT)/failed; }; done
	@for sim in $(FORMAL_SIMS); do \
	  cat $(FORMAL_OUT)/result_sim_$$sim 2>/dev/null || \
	    { echo "formal sim $$sim: no result"; touch $(FORMAL_OUT)/failed; }; done
	@test ! -e $(FORMAL_OUT)/failed || { echo "formal: failed"; exit 1; }
	@echo "formal: every task passed"

formal-ci:
	@$(MAKE) --no-print-directory formal FORMAL_TASKS="$(FORMAL_CI_TASKS)" FORMAL_SIMS="$(FORMAL_CI_SIMS)"

clean:
	rm -rf $(BUILD_DIR)/large $(BUILD_DIR)/small
