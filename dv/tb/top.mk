# Top-level C++ testbench, run from the repository root:
#   make -f dv/tb/top.mk            build build/top/Vfv_roc_top
#   make -f dv/tb/top.mk top-test   build and run the default suite

VERILATOR ?= verilator
TOP_BUILD ?= build/top
TOP_FILELIST ?= rtl/fv_roc_sim.f
TOP_JOBS ?= 2

TOP_BINARY := $(TOP_BUILD)/Vfv_roc_top
TOP_CPP := $(wildcard dv/tb/*.cpp) dv/model/fv_model.cpp
TOP_DEPENDS := $(TOP_CPP) $(wildcard dv/tb/*.h dv/model/*.h) $(TOP_FILELIST) \
	$(wildcard rtl/*.f rtl/*.sv rtl/*/*.sv)

# Verilator puts -CFLAGS after OPT_FAST for its own files and before it for the harness files,
# so the generated model builds with TOP_MODEL_OPT and the harness with -O2. At -O1 the model
# compiles in half the time of -O2 and runs as fast. Random initial state needs
# --x-initial unique; the harness seeds it per test.
TOP_MODEL_OPT ?= -O1
TOP_VFLAGS := --cc --exe --build --assert --no-timing \
	--top-module fv_roc_top -f $(TOP_FILELIST) \
	--x-assign unique --x-initial unique --threads 1 \
	--Mdir $(TOP_BUILD) -o Vfv_roc_top --build-jobs $(TOP_JOBS) \
	-CFLAGS "$(TOP_MODEL_OPT) -std=c++17 -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb" \
	-MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1 OPT_GLOBAL=-O1"

.PHONY: top-build top-test

top-build: $(TOP_BINARY)

$(TOP_BINARY): $(TOP_DEPENDS)
	@mkdir -p $(TOP_BUILD)
	$(VERILATOR) $(TOP_VFLAGS) $(abspath $(TOP_CPP))

top-test: $(TOP_BINARY)
	$(TOP_BINARY)
