SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := all
MAKEFLAGS += --no-print-directory

BUILD := build
JOBS ?= $(shell nproc)

include tools/flow.mk

# DESIGN
TOP ?= fv_roc_top
TOPS ?= fv_roc_top fv_cluster_top
SYNTH_LIST := rtl/fv_roc.f
SIM_LIST := rtl/fv_roc_sim.f

# File lists of each top, for lint and elaboration
SYNTH_LIST_fv_roc_top := rtl/fv_roc.f
SIM_LIST_fv_roc_top := rtl/fv_roc_sim.f
SYNTH_LIST_fv_cluster_top := rtl/fv_cluster.f
SIM_LIST_fv_cluster_top := rtl/fv_cluster_sim.f
SDC := syn/fv_roc.sdc
LINT_WAIVERS := rtl/lint_waivers.vlt

VERILATOR ?= verilator
SLANG ?= slang
RUMUR ?= rumur
CXX ?= g++

# C++ parts of testbenches may include the register header.
TB_INCLUDE_DIRS := $(CURDIR)/sw

# Models compile at -O1 (TB_OPT), which halves the build of the large testbenches, and the runtime
# at -O2.
# Never add -march=native, which miscompiles on some hosts. The runtime objects are the same in
# every test, so a compiler cache builds them once.
OBJCACHE := $(shell command -v ccache 2> /dev/null)
export CCACHE_DIR ?= $(CURDIR)/$(BUILD)/ccache
export CCACHE_NOHASHDIR := 1
export CCACHE_SLOPPINESS := pch_defines,time_macros,include_file_mtime,include_file_ctime
TB_OPT ?= -O1
VERILATOR_TB_FLAGS = --binary --timing --assert -Wno-fatal --build-jobs $(JOBS) \
  -MAKEFLAGS "OPT_FAST=$(TB_OPT) OPT_SLOW=$(TB_OPT) OPT_GLOBAL=-O2 OBJCACHE=$(OBJCACHE)" \
  $(addprefix -CFLAGS -I,$(TB_INCLUDE_DIRS))
TEST_TIMEOUT ?= 600
SIM4_SEED ?= 1

.PHONY: all lint test elab synth equiv model mutants coverage formal tools-present clean FORCE
all: lint test elab

tools-present:
	@for tool in $(VERILATOR) $(SLANG) $(FLOW_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "missing tool: $$tool"; exit 1; }; \
	done
	@test -n "$${PDK_ROOT:-}" -a -d "$${PDK_ROOT:-/nonexistent}/ihp-sg13g2" || \
	  { echo "PDK_ROOT does not hold ihp-sg13g2"; exit 1; }

# LINT
# Both builds are linted: simulation with the SRAM models, synthesis with the macros.
lint: tools-present
	@status=0; \
	$(foreach top,$(TOPS),$(call lint_top,$(top),$(SYNTH_LIST_$(top)),$(SIM_LIST_$(top)))) \
	if [ $$status -ne 0 ]; then echo "lint failed: $(TOPS)"; exit 1; fi; \
	echo "lint clean: $(TOPS)"

# $(call lint_top,TOP,SYNTH_LIST,SIM_LIST): shell text that sets status on a finding
define lint_top
echo "lint $(1): simulation build"; \
if [ -z "$(3)" ]; then echo "no file list for $(1)"; status=1; fi; \
$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) -f $(3) --top-module $(1) || status=1; \
$(SLANG) -q -f $(3) --top $(1) || status=1; \
echo "lint $(1): synthesis build"; \
$(VERILATOR) --lint-only -Wall -DSYNTHESIS -DFUNCTIONAL $(LINT_WAIVERS) \
  -f $(2) $(addprefix -v ,$(MACRO_MODELS)) --top-module $(1) || status=1; \
$(SLANG) -q -DSYNTHESIS -f $(2) $(addprefix -v ,$(MACRO_MODELS)) --top $(1) || status=1;
endef

# ELABORATION
elab: tools-present
	@status=0; \
	$(foreach top,$(TOPS),echo "elab $(top)"; \
	  $(call elab_command,$(top),$(SYNTH_LIST_$(top))) || status=1;) \
	if [ $$status -ne 0 ]; then echo "elab failed: $(TOPS)"; exit 1; fi; \
	echo "elab clean: $(TOPS)"

# SYNTHESIS
# Full-size synthesis at the slow corner. It fails on a negative worst setup slack at the
# constraints' period, and if a copy of a triplicated register was joined.
synth: tools-present
	$(call synth_command,$(TOP),$(SYNTH_LIST),$(SDC),$(BUILD)/synth)

# The cluster engine is synthesized alone, with the same script and checks.
CLUSTER_TOP := fv_cluster_top
CLUSTER_SDC := syn/fv_cluster.sdc
.PHONY: synth-cluster
synth-cluster: tools-present
	$(call synth_command,$(CLUSTER_TOP),$(SYNTH_LIST_$(CLUSTER_TOP)),$(CLUSTER_SDC),$(BUILD)/synth_cluster)

# The engine's equivalence check and gate-level runs take this netlist, synthesized again when it
# is missing or older than the RTL, the constraints or the synthesis script.
CLUSTER_NETLIST := $(BUILD)/synth_cluster/$(CLUSTER_TOP).v
$(CLUSTER_NETLIST): $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv) $(CLUSTER_SDC) tools/synth.tcl
	$(MAKE) synth-cluster

# The synthesized netlist is proved equal to the RTL.
equiv: synth
	$(call equiv_command,$(TOP),$(SYNTH_LIST),$(BUILD)/synth,$(BUILD)/equiv)

.PHONY: equiv-cluster
equiv-cluster: tools-present $(CLUSTER_NETLIST)
	$(call equiv_command,$(CLUSTER_TOP),$(SYNTH_LIST_$(CLUSTER_TOP)),$(BUILD)/synth_cluster,$(BUILD)/equiv_cluster)

# LAYOUT
# Each unit is synthesized alone and laid out from the shared settings in syn/layout. The column
# readout is laid out whole. The check fails on an unrouted net, a router DRC violation, negative
# slack at either corner, an unproved routed netlist or a missing report.
include tools/pnr.mk
PNR_UNITS ?= fv_timing fv_config fv_ring_manager fv_quadrant_collector fv_event_builder \
  fv_trigger_matcher fv_column_readout

.PHONY: pnr
pnr: tools-present
	@for unit in $(PNR_UNITS); do \
	  $(call pnr_command,$$unit,$(SYNTH_LIST),syn/layout,$(BUILD)/pnr/$$unit) || true; \
	done
	syn/layout/check_layout.py $(addprefix $(BUILD)/pnr/,$(PNR_UNITS))

# The cluster engine's units take the same settings, from the engine's file list. The clusterer
# is laid out with fewer CAM entries per bank (syn/layout/unit_parameters.txt).
PNR_CLUSTER_UNITS ?= fv_clusterer fv_cam_bank fv_event_store fv_walk_corrector fv_cluster_config \
  fv_coefficient_table fv_cluster_receiver fv_cluster_framer

.PHONY: pnr-cluster
pnr-cluster: tools-present
	@for unit in $(PNR_CLUSTER_UNITS); do \
	  $(call pnr_command,$$unit,$(SYNTH_LIST_$(CLUSTER_TOP)),syn/layout,$(BUILD)/pnr/$$unit) || true; \
	done
	syn/layout/check_layout.py $(addprefix $(BUILD)/pnr/,$(PNR_CLUSTER_UNITS))

# TESTS
# A unit test is dv/unit/UNIT/tb_NAME.f, the file list of its sources, testbench last, with top
# module tb_NAME. It runs under Verilator and again under the four-state simulator. Every run
# leaves a result line, and a run that fails to build or times out counts as failed.
#
# The Verilator builds of the unit tests and of the two top-level suites are also the coverage
# builds (dv/coverage/coverage.mk), so make test leaves the data that make coverage merges. make
# test runs every test again (RERUN=FORCE). make coverage sets RERUN empty and runs only the tests
# whose sources changed since their last result, so make test followed by make coverage runs each
# test once. UNIT_COVERAGE= builds the unit tests without coverage, as the mutant runs do.
RERUN ?= FORCE
UNIT_COVERAGE ?= 1
UNIT_TESTS := $(patsubst dv/unit/%.f,%,$(sort $(wildcard dv/unit/*/tb_*.f)))
UNIT_RESULTS := $(UNIT_TESTS:%=$(BUILD)/unit/%/verilator.result)
TEST_RESULTS := \
  $(UNIT_RESULTS) \
  $(UNIT_TESTS:%=$(BUILD)/unit/%/sim4.result) \
  $(BUILD)/model/test_model.result

# The top-level testbench adds the result of its default suite.
include dv/tb/top.mk
include dv/cluster/model/model.mk
include dv/cluster/tb/cluster.mk
include dv/cluster/chain/chain.mk
include dv/coverage/coverage.mk

# Result words: PASS, FAIL (the test failed), BUILD (it did not build), TIMEOUT.
define record_run
status=0; timeout $(TEST_TIMEOUT) $(2) > $(@D)/$(3).log 2>&1 || status=$$?; \
if [ $$status -eq 0 ]; then \
  echo "PASS $(1)" > $@; \
elif [ $$status -eq 124 ]; then \
  echo "TIMEOUT $(1) (after $(TEST_TIMEOUT) s, see $(@D)/$(3).log)" > $@; \
else \
  echo "FAIL $(1) (exit $$status, see $(@D)/$(3).log)" > $@; \
fi; \
grep -E '^[0-9]+ passed, [0-9]+ failed' $(@D)/$(3).log | tail -1 | sed 's|^|  $(1): |' || true
endef

# Any change to the RTL, the unit testbenches, the register headers or the cover points makes every
# unit result stale.
UNIT_DEPENDS := $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv dv/unit/*/* sw/*.h) $(COVERAGE_SOURCES)
UNIT_COVERAGE_FLAGS = $(if $(UNIT_COVERAGE),$(COVERAGE_FLAGS) -f $(COVERAGE_LIST))

$(BUILD)/unit/%/verilator.result: $(RERUN) $(UNIT_DEPENDS)
	@mkdir -p $(@D)
	@rm -f $(@D)/coverage.dat
	@if $(VERILATOR) $(VERILATOR_TB_FLAGS) --Mdir $(@D)/verilator -f dv/unit/$*.f \
	    $(UNIT_COVERAGE_FLAGS) --top-module $(notdir $*) -o $(notdir $*) \
	    > $(@D)/verilator_build.log 2>&1; then \
	  $(call record_run,$* verilator,$(@D)/verilator/$(notdir $*) \
	    $(if $(UNIT_COVERAGE),+verilator+coverage+file+$(@D)/coverage.dat),verilator_run); \
	else \
	  echo "BUILD $* verilator (see $(@D)/verilator_build.log)" > $@; \
	fi

$(BUILD)/unit/%/sim4.result: FORCE
	@mkdir -p $(@D)
	@$(call record_run,$* four-state,$(call sim4_command,dv/unit/$*.f,$(notdir $*),$(SIM4_SEED)),sim4_run)

$(BUILD)/model/test_model.result: FORCE
	@mkdir -p $(@D)
	@if $(CXX) -O2 -std=c++17 -Wall -o $(@D)/test_model dv/model/*.cpp \
	    > $(@D)/build.log 2>&1; then \
	  $(call record_run,model/test_model,$(@D)/test_model,run); \
	else \
	  echo "BUILD model/test_model (see $(@D)/build.log)" > $@; \
	fi

test: tools-present
	@rm -f $(TEST_RESULTS) $(BUILD)/test_summary.txt
	@$(MAKE) -j $(JOBS) $(TEST_RESULTS)
	@cat $(TEST_RESULTS) | grep -v '^PASS' || true
	@passed=$$(cat $(TEST_RESULTS) | grep -c '^PASS' || true); \
	failed=$$(cat $(TEST_RESULTS) | grep -c -v '^PASS' || true); \
	echo "$$passed passed, $$failed failed" | tee $(BUILD)/test_summary.txt; \
	test "$$failed" -eq 0

# PROTOCOL MODELS
# Each Murphi model in dv/protocol is compiled to a checker and run to completion. A state with
# no rule enabled is a deadlock, so a model that ends keeps an empty rule enabled in its final
# state. MODEL_THREADS of 0 gives the checker one thread per hardware thread.
MODELS := $(basename $(notdir $(wildcard dv/protocol/*.m)))
MODEL_THREADS ?= 0

$(BUILD)/protocol/%.result: dv/protocol/%.m FORCE
	@mkdir -p $(@D)
	@if $(RUMUR) --threads $(MODEL_THREADS) --deadlock-detection stuck --output $(@D)/$*.c $< > $(@D)/$*.rumur.log 2>&1 && \
	    cc -O2 -mcx16 -o $(@D)/$* $(@D)/$*.c -lpthread > $(@D)/$*.cc.log 2>&1; then \
	  if timeout 900 $(@D)/$* > $(@D)/$*.log 2>&1; then \
	    echo "PASS $*" > $@; \
	  else \
	    echo "FAIL $* (see $(@D)/$*.log)" > $@; \
	  fi; \
	else \
	  echo "FAIL $* (build)" > $@; \
	fi; \
	grep -E 'No error found|error\(s\) found|[0-9]+ states, ' $(@D)/$*.log | sed 's|^[[:space:]]*|  $*: |' || true

model:
	@command -v $(RUMUR) > /dev/null || { echo "missing tool: $(RUMUR)"; exit 1; }
	@rm -f $(MODELS:%=$(BUILD)/protocol/%.result)
	@$(MAKE) $(MODELS:%=$(BUILD)/protocol/%.result)
	@cat $(MODELS:%=$(BUILD)/protocol/%.result)
	@passed=$$(cat $(MODELS:%=$(BUILD)/protocol/%.result) | grep -c '^PASS' || true); \
	failed=$$(cat $(MODELS:%=$(BUILD)/protocol/%.result) | grep -c '^FAIL' || true); \
	echo "$$passed passed, $$failed failed"; \
	test "$$failed" -eq 0 -a "$$passed" -gt 0

include dv/formal/formal.mk

# GATE-LEVEL RESET
# The synthesized netlist and the RTL start from X and must leave reset with every control output
# known, first with the I2C bus idle and then while every register is read back. A run passes
# only with exit status 0 and the testbench's own pass line.
include tools/gate.mk
GATE_RESET := $(BUILD)/gate/reset
GATE_RESET_RESULTS := $(addprefix $(GATE_RESET)/,netlist.result rtl.result \
  netlist_read.result rtl_read.result)
GATE_NETLIST := $(BUILD)/synth/$(TOP).v
GATE_TB := dv/gate/tb_gate_reset.f
GATE_TB_TOP := tb_gate_reset
GATE_TIMEOUT ?= 3600
GATE_READ := +read_registers
GATE_NETLIST_RUN = \
  $(call gate_sim_command,$(GATE_NETLIST),$(GATE_TB),$(GATE_TB_TOP),$(SIM4_SEED),$(1))
GATE_RTL_RUN = $(call rtl_x_sim_command,$(SIM_LIST),$(GATE_TB),$(GATE_TB_TOP),$(SIM4_SEED),$(1))

# Both gate-level checks take this netlist. A missing one, or one older than the RTL, the
# constraints or the synthesis script, is synthesized again.
$(BUILD)/synth/$(TOP).v: $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv) $(SDC) tools/synth.tcl
	$(MAKE) synth

define gate_reset_run
status=0; timeout $(GATE_TIMEOUT) $(2) > $(@D)/$(3).log 2>&1 || status=$$?; \
if [ $$status -eq 124 ]; then echo "TIMEOUT $(1) (after $(GATE_TIMEOUT) s, see $(@D)/$(3).log)"; \
elif [ $$status -ne 0 ]; then echo "FAIL $(1) (exit $$status, see $(@D)/$(3).log)"; \
elif ! grep -q '^PASS reset from X' $(@D)/$(3).log; then echo "FAIL $(1) (no pass line)"; \
else echo "PASS $(1)"; fi > $@; \
grep -E '^(PASS reset from X|registers after reset|[0-9]+ passed, [0-9]+ failed)' $(@D)/$(3).log | \
  sed 's|^|  $(1): |' || true
endef

.PHONY: gate-reset
gate-reset: tools-present $(GATE_NETLIST)
	@rm -f $(GATE_RESET_RESULTS)
	@$(MAKE) $(GATE_RESET_RESULTS)
	@cat $(GATE_RESET_RESULTS)
	@failed=$$(cat $(GATE_RESET_RESULTS) | grep -c -v '^PASS' || true); \
	echo "gate reset: $$(( $(words $(GATE_RESET_RESULTS)) - failed )) passed, $$failed failed"; \
	test "$$failed" -eq 0

$(GATE_RESET)/netlist.result: FORCE
	@mkdir -p $(@D)
	@$(call gate_reset_run,netlist from X,$(call GATE_NETLIST_RUN,),netlist)

$(GATE_RESET)/rtl.result: FORCE
	@mkdir -p $(@D)
	@$(call gate_reset_run,RTL from X,$(call GATE_RTL_RUN,),rtl)

$(GATE_RESET)/netlist_read.result: FORCE
	@mkdir -p $(@D)
	@$(call gate_reset_run,netlist with reads,$(call GATE_NETLIST_RUN,$(GATE_READ)),netlist_read)

$(GATE_RESET)/rtl_read.result: FORCE
	@mkdir -p $(@D)
	@$(call gate_reset_run,RTL with reads,$(call GATE_RTL_RUN,$(GATE_READ)),rtl_read)

# GATE-LEVEL SMOKE TEST
# The synthesized netlist runs the top-level test smoke in the C++ harness, outside make test.
include dv/gate/smoke.mk

.PHONY: gate-smoke
gate-smoke: tools-present
	@$(MAKE) $(GATE_SMOKE_RESULT)
	@cat $(GATE_SMOKE_RESULT)
	@grep -q '^PASS' $(GATE_SMOKE_RESULT)

# CLUSTER ENGINE AT GATE LEVEL
# The same two checks for the engine's netlist: its harness's test smoke, and reset from X with
# every engine register read back.
GATE_CLUSTER_NETLIST := $(CLUSTER_NETLIST)
include dv/gate/cluster_smoke.mk

.PHONY: gate-cluster-smoke
gate-cluster-smoke: tools-present
	@$(MAKE) $(GATE_CLUSTER_SMOKE_RESULT)
	@cat $(GATE_CLUSTER_SMOKE_RESULT)
	@grep -q '^PASS' $(GATE_CLUSTER_SMOKE_RESULT)

GATE_CLUSTER_RESET := $(BUILD)/gate/cluster_reset
GATE_CLUSTER_RESET_RESULTS := $(addprefix $(GATE_CLUSTER_RESET)/,netlist.result rtl.result \
  netlist_read.result rtl_read.result)
GATE_CLUSTER_TB := dv/gate/tb_gate_reset_cluster.f
GATE_CLUSTER_TB_TOP := tb_gate_reset_cluster
GATE_CLUSTER_NETLIST_RUN = $(call gate_sim_command,$(GATE_CLUSTER_NETLIST),$(GATE_CLUSTER_TB), \
  $(GATE_CLUSTER_TB_TOP),$(SIM4_SEED),$(1))
GATE_CLUSTER_RTL_RUN = $(call rtl_x_sim_command,$(SIM_LIST_$(CLUSTER_TOP)),$(GATE_CLUSTER_TB), \
  $(GATE_CLUSTER_TB_TOP),$(SIM4_SEED),$(1))

.PHONY: gate-cluster-reset
gate-cluster-reset: tools-present $(GATE_CLUSTER_NETLIST)
	@rm -f $(GATE_CLUSTER_RESET_RESULTS)
	@$(MAKE) $(GATE_CLUSTER_RESET_RESULTS)
	@cat $(GATE_CLUSTER_RESET_RESULTS)
	@failed=$$(cat $(GATE_CLUSTER_RESET_RESULTS) | grep -c -v '^PASS' || true); \
	echo "cluster engine gate reset: $$(( $(words $(GATE_CLUSTER_RESET_RESULTS)) - failed )) passed, $$failed failed"; \
	test "$$failed" -eq 0

$(GATE_CLUSTER_RESET)/netlist.result: FORCE
	@mkdir -p $(@D)
	@$(call gate_reset_run,engine netlist from X,$(call GATE_CLUSTER_NETLIST_RUN,),netlist)

$(GATE_CLUSTER_RESET)/rtl.result: FORCE
	@mkdir -p $(@D)
	@$(call gate_reset_run,engine RTL from X,$(call GATE_CLUSTER_RTL_RUN,),rtl)

$(GATE_CLUSTER_RESET)/netlist_read.result: FORCE
	@mkdir -p $(@D)
	@$(call gate_reset_run,engine netlist with reads,$(call GATE_CLUSTER_NETLIST_RUN,$(GATE_READ)),netlist_read)

$(GATE_CLUSTER_RESET)/rtl_read.result: FORCE
	@mkdir -p $(@D)
	@$(call gate_reset_run,engine RTL with reads,$(call GATE_CLUSTER_RTL_RUN,$(GATE_READ)),rtl_read)

.PHONY: gate-cluster
gate-cluster: gate-cluster-smoke gate-cluster-reset

# Both tops, each check run even when another fails
.PHONY: gate
gate:
	@status=0; \
	for check in gate-smoke gate-reset gate-cluster-smoke gate-cluster-reset; do \
	  $(MAKE) $$check || { echo "$$check failed"; status=1; }; \
	done; \
	exit $$status

# MUTANTS
mutants:
	dv/mutants/run.sh all

clean:
	rm -rf $(BUILD)

FORCE:
