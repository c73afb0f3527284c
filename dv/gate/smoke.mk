GATE_SMOKE_DIR ?= $(BUILD)/gate/smoke
GATE_SMOKE_TIMEOUT ?= 900
GATE_SMOKE_BINARY := $(GATE_SMOKE_DIR)/Vfv_roc_top
GATE_SMOKE_RESULT := $(GATE_SMOKE_DIR)/smoke.result

# OPTIONS
# These are the options of the RTL build without assertions, which the netlist does not carry.
# FUNCTIONAL selects the untimed SRAM macro models of the kit.
GATE_VFLAGS := --cc --exe --build --no-timing --vpi --top-module fv_roc_top \
  -DFUNCTIONAL --timescale 1ns/10ps --x-assign unique --x-initial unique --threads 1 \
  -o Vfv_roc_top --build-jobs $(TOP_JOBS) \
  -CFLAGS "$(TOP_MODEL_OPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb \
  -I$(CURDIR)/dv/common" \
  -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1 OBJCACHE=$(TOP_OBJCACHE)"

# BUILD AND RUN
$(GATE_SMOKE_BINARY): $(GATE_NETLIST) $(TOP_CPP) \
    $(wildcard dv/tb/*.h dv/common/*.h dv/model/*.h) dv/gate/smoke.mk tools/gate.mk
	@mkdir -p $(@D)
	@rm -f $@
	@started=$$(date +%s); \
	if ! $(call gate_build_command,$(GATE_NETLIST),$(@D),$(GATE_VFLAGS),$(abspath $(TOP_CPP))) \
	    > $(@D)/build.log 2>&1; then \
	  echo "gate-level build failed, see $(@D)/build.log"; exit 1; \
	fi; \
	echo "gate-level build: $$(( $$(date +%s) - started )) s" | tee $(@D)/build_time.txt

# The known-failure list of the RTL suite does not apply, so an empty one is given.
$(GATE_SMOKE_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -f $@
	@if $(MAKE) $(GATE_SMOKE_BINARY); then \
	  started=$$(date +%s); status=0; \
	  timeout $(GATE_SMOKE_TIMEOUT) $(GATE_SMOKE_BINARY) --known-failures /dev/null smoke \
	    > $(@D)/run.log 2>&1 || status=$$?; \
	  seconds=$$(( $$(date +%s) - started )); \
	  if [ $$status -eq 0 ] && grep -q '^PASS smoke,' $(@D)/run.log; then \
	    echo "PASS gate-level smoke ($$seconds s)" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TIMEOUT gate-level smoke (after $(GATE_SMOKE_TIMEOUT) s, see $(@D)/run.log)" > $@; \
	  else \
	    echo "FAIL gate-level smoke (exit $$status, see $(@D)/run.log)" > $@; \
	  fi; \
	  grep -E '^(PASS|FAIL) smoke' $(@D)/run.log | sed 's|^|  |' >> $@ || true; \
	else \
	  echo "BUILD gate-level smoke (see $(GATE_SMOKE_DIR)/build.log)" > $@; \
	fi
