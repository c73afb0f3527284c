VERILATOR ?= verilator
BUILD ?= build
CHAIN_BUILD ?= $(BUILD)/chain
CHAIN_RESULT_DIR ?= $(BUILD)/cluster_chain
CHAIN_JOBS ?= 4
CHAIN_SEEDS ?= 1,2,3
CHAIN_THREADS ?= 2
CHAIN_TIMEOUT ?= 600
CHAIN_OBJCACHE := $(shell command -v ccache 2> /dev/null)

CHAIN_BINARY := $(CHAIN_BUILD)/Vfv_chain_top
CHAIN_RESULT := $(CHAIN_RESULT_DIR)/suite.result

# Both tops share the common files, which the readout chip's list already holds.
CHAIN_ROC_LIST := rtl/fv_roc_sim.f
CHAIN_ENGINE_RTL := $(filter-out $(shell cat rtl/fv_roc.f),$(shell cat rtl/fv_cluster.f))
CHAIN_RTL := dv/cluster/chain/fv_chain_top.sv
CHAIN_CPP := $(wildcard dv/cluster/chain/*.cpp) dv/tb/agents.cpp dv/tb/link_parser.cpp \
	dv/tb/checker.cpp dv/common/i2c_master.cpp dv/model/fv_model.cpp \
	dv/cluster/model/fv_cluster_model.cpp
CHAIN_DEPENDS := $(CHAIN_CPP) $(CHAIN_RTL) $(wildcard dv/cluster/chain/*.h dv/tb/*.h \
	dv/common/*.h dv/model/*.h dv/cluster/model/*.h) sw/fv_cluster_regs.h \
	$(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv)

# As in the readout chip's harness, the generated model builds at -O1 and the harness at -O2.
CHAIN_VFLAGS := --cc --exe --build --assert --no-timing \
	--top-module fv_chain_top -f $(CHAIN_ROC_LIST) $(CHAIN_ENGINE_RTL) $(CHAIN_RTL) \
	--x-assign unique --x-initial unique --threads 1 \
	--Mdir $(CHAIN_BUILD) -o Vfv_chain_top --build-jobs $(CHAIN_JOBS) \
	-CFLAGS "-O1 -std=c++17 -I$(CURDIR)/dv/cluster/chain -I$(CURDIR)/dv/tb \
	-I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/cluster/model -I$(CURDIR)/sw" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1 OBJCACHE=$(CHAIN_OBJCACHE)"

# TARGETS
# Run from the repository root, alone (make -f dv/cluster/chain/chain.mk chain-test) or from the
# Makefile.
.PHONY: chain-build chain-test

chain-build: $(CHAIN_BINARY)

$(CHAIN_BINARY): $(CHAIN_DEPENDS)
	@mkdir -p $(CHAIN_BUILD)
	$(VERILATOR) $(CHAIN_VFLAGS) $(abspath $(CHAIN_CPP))

# CHAIN_SEEDS lists seeds and ranges (1,2,3 or 1-8); two runs per seed share CHAIN_THREADS threads.
chain-test: $(CHAIN_BINARY)
	$(CHAIN_BINARY) --seeds $(CHAIN_SEEDS) -j $(CHAIN_THREADS)

# Result line for make test: PASS, FAIL, BUILD or TIMEOUT, as for the unit tests.
$(CHAIN_RESULT): $(CHAIN_DEPENDS) FORCE
	@mkdir -p $(@D)
	@if $(MAKE) -f dv/cluster/chain/chain.mk chain-build CHAIN_BUILD=$(CHAIN_BUILD) \
	    > $(@D)/build.log 2>&1; then \
	  status=0; timeout $(CHAIN_TIMEOUT) $(CHAIN_BINARY) --seeds $(CHAIN_SEEDS) \
	    -j $(CHAIN_THREADS) > $(@D)/run.log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS chained test (seeds $(CHAIN_SEEDS))" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TIMEOUT chained test (after $(CHAIN_TIMEOUT) s, see $(@D)/run.log)" > $@; \
	  else echo "FAIL chained test (exit $$status, see $(@D)/run.log)" > $@; fi; \
	  grep -E '^[0-9]+ passed, [0-9]+ failed' $(@D)/run.log | sed 's|^|  chained: |' || true; \
	else \
	  echo "BUILD chained test (see $(@D)/build.log)" > $@; \
	fi

TEST_RESULTS += $(CHAIN_RESULT)

FORCE:
