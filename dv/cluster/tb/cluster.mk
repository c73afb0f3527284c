VERILATOR ?= verilator
BUILD ?= build
CLUSTER_BUILD ?= $(BUILD)/cluster
CLUSTER_FILELIST ?= rtl/fv_cluster_sim.f
CLUSTER_MODEL ?= dv/cluster/model
CLUSTER_JOBS ?= 4
CLUSTER_TESTS ?=
CLUSTER_TIMEOUT ?= 900
CLUSTER_OBJCACHE := $(shell command -v ccache 2> /dev/null)

CLUSTER_BINARY := $(CLUSTER_BUILD)/Vfv_cluster_top
CLUSTER_RESULT := $(CLUSTER_BUILD)/suite.result
CLUSTER_CPP := $(wildcard dv/cluster/tb/*.cpp) dv/common/i2c_master.cpp \
	dv/common/upset_injector.cpp $(CLUSTER_MODEL)/fv_cluster_model.cpp
CLUSTER_DEPENDS := $(CLUSTER_CPP) $(wildcard dv/cluster/tb/*.h dv/common/*.h $(CLUSTER_MODEL)/*.h) \
	$(CLUSTER_FILELIST) $(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv)

# As for the readout chip's harness: the generated model at -O1, the harness at -O2, random
# initial state seeded per test, and the test-access arrays reached through VPI.
CLUSTER_MODEL_OPT ?= -O1
CLUSTER_VFLAGS := --cc --exe --build --assert --no-timing --vpi \
	--top-module fv_cluster_top -f $(CLUSTER_FILELIST) \
	--x-assign unique --x-initial unique --threads 1 \
	--Mdir $(CLUSTER_BUILD) -o Vfv_cluster_top --build-jobs $(CLUSTER_JOBS) \
	-CFLAGS "$(CLUSTER_MODEL_OPT) -std=c++17 -I$(abspath $(CLUSTER_MODEL)) -I$(CURDIR)/dv/cluster/tb \
	-I$(CURDIR)/dv/common" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1 OBJCACHE=$(CLUSTER_OBJCACHE)"

# TARGETS
# Run from the repository root, alone (make -f dv/cluster/tb/cluster.mk cluster-test) or from the
# Makefile.
.PHONY: cluster-build cluster-test

cluster-build: $(CLUSTER_BINARY)

$(CLUSTER_BINARY): $(CLUSTER_DEPENDS)
	@mkdir -p $(CLUSTER_BUILD)
	$(VERILATOR) $(CLUSTER_VFLAGS) $(abspath $(CLUSTER_CPP))

# CLUSTER_TESTS names tests or the word extended; empty runs the default suite.
cluster-test: $(CLUSTER_BINARY)
	$(CLUSTER_BINARY) -j $(CLUSTER_JOBS) $(CLUSTER_TESTS)

# Result line of the suite alone: PASS, FAIL, BUILD or TIMEOUT. make test runs the suite in its
# coverage build instead (dv/coverage/coverage.mk).
$(CLUSTER_RESULT): $(CLUSTER_DEPENDS) FORCE
	@mkdir -p $(@D)
	@if $(MAKE) -f dv/cluster/tb/cluster.mk cluster-build CLUSTER_BUILD=$(CLUSTER_BUILD) \
	    > $(@D)/build.log 2>&1; then \
	  status=0; timeout $(CLUSTER_TIMEOUT) $(CLUSTER_BINARY) -j $(CLUSTER_JOBS) \
	    > $(@D)/run.log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS cluster engine suite" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TIMEOUT cluster engine suite (after $(CLUSTER_TIMEOUT) s, see $(@D)/run.log)" > $@; \
	  else echo "FAIL cluster engine suite (exit $$status, see $(@D)/run.log)" > $@; fi; \
	  grep -E '^(known failures|[0-9]+ passed, [0-9]+ failed)' $(@D)/run.log | \
	    sed 's|^|  cluster engine: |' || true; \
	else \
	  echo "BUILD cluster engine suite (see $(@D)/build.log)" > $@; \
	fi


# One test alone, as the mutant runs name it: $(CLUSTER_BUILD)/test/NAME.result
$(CLUSTER_BUILD)/test/%.result: $(CLUSTER_DEPENDS) FORCE
	@mkdir -p $(@D)
	@if $(MAKE) -f dv/cluster/tb/cluster.mk cluster-build CLUSTER_BUILD=$(CLUSTER_BUILD) \
	    > $(@D)/$*.build.log 2>&1; then \
	  status=0; timeout $(CLUSTER_TIMEOUT) $(CLUSTER_BINARY) $* > $(@D)/$*.log 2>&1 || \
	    status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS cluster/$*" > $@; \
	  elif [ $$status -eq 124 ]; then echo "TIMEOUT cluster/$* (see $(@D)/$*.log)" > $@; \
	  else echo "FAIL cluster/$* (exit $$status, see $(@D)/$*.log)" > $@; fi; \
	else \
	  echo "BUILD cluster/$* (see $(@D)/$*.build.log)" > $@; \
	fi

FORCE:
