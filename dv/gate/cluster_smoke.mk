GATE_CLUSTER_SMOKE_DIR ?= $(BUILD)/gate/cluster_smoke
GATE_CLUSTER_SMOKE_TIMEOUT ?= 900
GATE_CLUSTER_SMOKE_BINARY := $(GATE_CLUSTER_SMOKE_DIR)/Vfv_cluster_top
GATE_CLUSTER_SMOKE_RESULT := $(GATE_CLUSTER_SMOKE_DIR)/smoke.result

# OPTIONS
# These are the options of the engine's RTL build without assertions, which the netlist does not
# carry. CTB_NETLIST leaves out the harness's search for the test-access arrays.
GATE_CLUSTER_VFLAGS := --cc --exe --build --no-timing --vpi --top-module fv_cluster_top \
  -DFUNCTIONAL --timescale 1ns/10ps --x-assign unique --x-initial unique --threads 1 \
  -o Vfv_cluster_top --build-jobs $(CLUSTER_JOBS) \
  -CFLAGS "$(CLUSTER_MODEL_OPT) -std=c++17 -DCTB_NETLIST -I$(abspath $(CLUSTER_MODEL)) \
  -I$(CURDIR)/dv/cluster/tb -I$(CURDIR)/dv/common" \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1 OBJCACHE=$(CLUSTER_OBJCACHE)"

# BUILD AND RUN
$(GATE_CLUSTER_SMOKE_BINARY): $(GATE_CLUSTER_NETLIST) $(CLUSTER_CPP) \
    $(wildcard dv/cluster/tb/*.h dv/common/*.h $(CLUSTER_MODEL)/*.h) dv/gate/cluster_smoke.mk \
    tools/gate.mk
	@mkdir -p $(@D)
	@rm -f $@
	@started=$$(date +%s); \
	if ! $(call gate_build_command,$(GATE_CLUSTER_NETLIST),$(@D),$(GATE_CLUSTER_VFLAGS),$(abspath $(CLUSTER_CPP))) \
	    > $(@D)/build.log 2>&1; then \
	  echo "gate-level build failed, see $(@D)/build.log"; exit 1; \
	fi; \
	echo "gate-level build: $$(( $$(date +%s) - started )) s" | tee $(@D)/build_time.txt

# The known-failure list of the RTL suite does not apply, so an empty one is given.
$(GATE_CLUSTER_SMOKE_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(MAKE) $(GATE_CLUSTER_SMOKE_BINARY); then \
	  started=$$(date +%s); status=0; \
	  timeout $(GATE_CLUSTER_SMOKE_TIMEOUT) $(GATE_CLUSTER_SMOKE_BINARY) --known-failures /dev/null \
	    smoke > $(@D)/run.log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - started )); \
	  if [ $$status -eq 0 ] && grep -q '^PASS smoke,' $(@D)/run.log; then \
	    echo "PASS cluster engine gate-level smoke ($$seconds s)" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TIMEOUT cluster engine gate-level smoke (after $(GATE_CLUSTER_SMOKE_TIMEOUT) s, see $(@D)/run.log)" > $@; \
	  else \
	    echo "FAIL cluster engine gate-level smoke (exit $$status, see $(@D)/run.log)" > $@; \
	  fi; \
	  grep -E '^(PASS|FAIL) smoke' $(@D)/run.log | sed 's|^|  |' >> $@ || true; \
	else \
	  echo "BUILD cluster engine gate-level smoke (see $(GATE_CLUSTER_SMOKE_DIR)/build.log)" > $@; \
	fi
