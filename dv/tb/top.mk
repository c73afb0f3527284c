VERILATOR ?= verilator
TOP_BUILD ?= build/top
TOP_FILELIST ?= rtl/fv_roc_sim.f
TOP_JOBS ?= 4
TOP_TESTS ?=
TOP_TIMEOUT ?= 900
TOP_OBJCACHE := $(shell command -v ccache 2> /dev/null)

TOP_BINARY := $(TOP_BUILD)/Vfv_roc_top
TOP_RESULT := $(TOP_BUILD)/suite.result
TOP_CPP := $(wildcard dv/tb/*.cpp) dv/common/i2c_master.cpp dv/common/upset_injector.cpp \
	dv/model/fv_model.cpp
TOP_DEPENDS := $(TOP_CPP) $(wildcard dv/tb/*.h dv/common/*.h dv/model/*.h) $(TOP_FILELIST) \
	$(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv)

# Verilator puts -CFLAGS after OPT_FAST for its own files and before it for the harness files,
# so the generated model builds with TOP_MODEL_OPT and the harness with -O2. At -O1 the model
# compiles in half the time of -O2 and runs as fast. Random initial state needs
# --x-initial unique; the harness seeds it per test. Upsets reach the public arrays through VPI.
TOP_MODEL_OPT ?= -O1
TOP_VFLAGS := --cc --exe --build --assert --no-timing --vpi \
	--top-module fv_roc_top -f $(TOP_FILELIST) \
	--x-assign unique --x-initial unique --threads 1 \
	--Mdir $(TOP_BUILD) -o Vfv_roc_top --build-jobs $(TOP_JOBS) \
	-CFLAGS "$(TOP_MODEL_OPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb \
	-I$(CURDIR)/dv/common" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1 OBJCACHE=$(TOP_OBJCACHE)"

# TARGETS
# Run from the repository root, alone (make -f dv/tb/top.mk top-test) or from the Makefile.
.PHONY: top-build top-test

top-build: $(TOP_BINARY)

$(TOP_BINARY): $(TOP_DEPENDS)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) $(abspath $(TOP_CPP))

# TOP_TESTS names tests or the word extended; empty runs the default suite.
top-test: $(TOP_BINARY)
	$(TOP_BINARY) -j $(TOP_JOBS) $(TOP_TESTS)

# Result line of the suite alone: PASS, FAIL, BUILD or TIMEOUT, as for the unit tests. make test
# runs the suite in its coverage build instead (dv/coverage/coverage.mk).
$(TOP_RESULT): $(TOP_DEPENDS) FORCE
	@mkdir -p $(@D)
	@if $(MAKE) -f dv/tb/top.mk top-build > $(@D)/build.log 2>&1; then \
	  status=0; timeout $(TOP_TIMEOUT) $(TOP_BINARY) -j $(TOP_JOBS) > $(@D)/run.log 2>&1 || \
	    status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS top-level suite" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TIMEOUT top-level suite (after $(TOP_TIMEOUT) s, see $(@D)/run.log)" > $@; \
	  else echo "FAIL top-level suite (exit $$status, see $(@D)/run.log)" > $@; fi; \
	  grep -E '^(known failures|[0-9]+ passed, [0-9]+ failed)' $(@D)/run.log | \
	    sed 's|^|  top-level: |' || true; \
	else \
	  echo "BUILD top-level suite (see $(@D)/build.log)" > $@; \
	fi


# SEED SWEEP
# Not part of make test. Every test of SOAK_TESTS runs once per seed of SOAK_SEEDS, then each
# of SOAK_EXTENDED once with its own seed. The logs stay in $(TOP_BUILD)/soak.
SOAK_SEEDS ?= 1-25
SOAK_TESTS ?= random_1pct random_2pct target overload reset_mid_traffic reset_traffic \
	l1a_burst_20 burst_absorbed upsets upsets_flop_ram tag_wrap overlap link_reset_corners
SOAK_EXTENDED ?= upsets_long
SOAK_JOBS ?= 3
.PHONY: soak
soak: $(TOP_BINARY)
	@mkdir -p $(TOP_BUILD)/soak
	@started=$$(date +%s); status=0; \
	$(TOP_BINARY) -j $(SOAK_JOBS) --seeds $(SOAK_SEEDS) $(SOAK_TESTS) \
	  > $(TOP_BUILD)/soak/sweep.log 2>&1 || status=1; \
	$(if $(SOAK_EXTENDED),$(TOP_BINARY) -j $(SOAK_JOBS) $(SOAK_EXTENDED) \
	  > $(TOP_BUILD)/soak/extended.log 2>&1 || status=1;) \
	grep -h -E '^(failed|known failures|[0-9]+ seeds|[0-9]+ passed)' $(TOP_BUILD)/soak/sweep.log \
	  $(if $(SOAK_EXTENDED),$(TOP_BUILD)/soak/extended.log); \
	echo "wall time $$(( $$(date +%s) - started )) s"; exit $$status

FORCE:
