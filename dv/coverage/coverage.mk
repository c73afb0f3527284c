# COVERAGE BUILDS
# Each run has a build of its own below build/coverage, so the builds of make test are left
# alone. The bind modules with the cover points are compiled into these builds only.
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
COVERAGE_LIST := dv/coverage/cover.f
COVERAGE_SOURCES := $(COVERAGE_LIST) dv/coverage/coverage.vlt \
  $(shell cat $(COVERAGE_LIST) 2> /dev/null)
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TARGET ?= 90
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

COVERAGE_UNIT_RESULTS := $(UNIT_TESTS:%=$(COVERAGE_BUILD)/unit/%/result)
COVERAGE_TOP_DIR := $(COVERAGE_BUILD)/top
COVERAGE_TOP_BINARY := $(COVERAGE_TOP_DIR)/Vfv_roc_top
COVERAGE_TOP_DATA := $(COVERAGE_TOP_DIR)/data

# Top-level runs and the folders of their data files. Each top adds its own.
COVERAGE_TOP_RESULTS := $(COVERAGE_TOP_DIR)/result
COVERAGE_TOP_DATA_DIRS := $(COVERAGE_TOP_DATA)

# UNIT RUNS
# Built and run as make test does, with the coverage options and the bind modules added. A run
# that stops on an error writes no data. The unit builds run at a lower priority, because the
# top-level build and its suite take longest and decide the wall time.
$(COVERAGE_BUILD)/unit/%/result: $(COVERAGE_SOURCES) FORCE
	@mkdir -p $(@D)
	@rm -f $(@D)/coverage.dat
	@if nice -n 10 $(VERILATOR) $(VERILATOR_TB_FLAGS) $(COVERAGE_FLAGS) --Mdir $(@D)/verilator \
	    -f dv/unit/$*.f -f $(COVERAGE_LIST) --top-module $(notdir $*) -o $(notdir $*) \
	    > $(@D)/build.log 2>&1; then \
	  $(call record_run,$* coverage,$(@D)/verilator/$(notdir $*) \
	    +verilator+coverage+file+$(@D)/coverage.dat,run); \
	else \
	  echo "BUILD $* coverage (see $(@D)/build.log)" > $@; \
	fi

# TOP-LEVEL RUN
# The runner ends each test in a child process with _exit(), so a bind module writes the
# coverage of each test from its final block, one file per test.
$(COVERAGE_TOP_BINARY): $(TOP_DEPENDS) $(COVERAGE_SOURCES) dv/coverage/fv_coverage_writer.cpp
	@mkdir -p $(COVERAGE_TOP_DIR)
	@echo "build top-level coverage model"
	@$(VERILATOR) $(TOP_VFLAGS) $(COVERAGE_FLAGS) -f $(COVERAGE_LIST) \
	  dv/coverage/fv_roc_top_writer.sv --Mdir $(COVERAGE_TOP_DIR) --build-jobs $(JOBS) \
	  $(abspath $(TOP_CPP) dv/coverage/fv_coverage_writer.cpp) > $(COVERAGE_TOP_DIR)/build.log 2>&1

$(COVERAGE_TOP_DIR)/result: FORCE
	@mkdir -p $(@D)
	@rm -rf $(COVERAGE_TOP_DATA) && mkdir -p $(COVERAGE_TOP_DATA)
	@if $(MAKE) $(COVERAGE_TOP_BINARY); then \
	  status=0; FV_COVERAGE_DIR=$(COVERAGE_TOP_DATA) timeout $(TOP_TIMEOUT) \
	    $(COVERAGE_TOP_BINARY) -j $(JOBS) > $(@D)/run.log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS top-level suite coverage" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TIMEOUT top-level suite coverage (see $(@D)/run.log)" > $@; \
	  else echo "FAIL top-level suite coverage (exit $$status, see $(@D)/run.log)" > $@; fi; \
	else \
	  echo "BUILD top-level suite coverage (see $(@D)/build.log)" > $@; \
	fi

include dv/coverage/cluster_coverage.mk

# MERGE AND REPORT
# Every run is merged, then the report keeps the files of the synthesis lists, one figure per
# top, and applies the exclusions. A run that left no result line is reported as missing.
coverage: tools-present
	@command -v $(VERILATOR_COVERAGE) > /dev/null || \
	  { echo "missing tool: $(VERILATOR_COVERAGE)"; exit 1; }
	@rm -f $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/report.txt
	@started=$$(date +%s); \
	$(MAKE) -j $(JOBS) $(COVERAGE_TOP_RESULTS) $(COVERAGE_UNIT_RESULTS) || true; \
	for result in $(COVERAGE_UNIT_RESULTS) $(COVERAGE_TOP_RESULTS); do \
	  cat $$result 2> /dev/null || echo "MISSING $$result"; \
	done > $(COVERAGE_BUILD)/runs.txt; \
	data=$$(ls $(COVERAGE_UNIT_RESULTS:%/result=%/coverage.dat) \
	  $(addsuffix /*.dat,$(COVERAGE_TOP_DATA_DIRS)) 2> /dev/null || true); \
	if [ -n "$$data" ]; then \
	  $(VERILATOR_COVERAGE) --write $(COVERAGE_BUILD)/merged.dat $$data > /dev/null; \
	  $(VERILATOR_COVERAGE) --write-info $(COVERAGE_BUILD)/merged.info \
	    $(COVERAGE_BUILD)/merged.dat > /dev/null; \
	fi; \
	status=0; \
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_BUILD)/merged.dat \
	  --info $(COVERAGE_BUILD)/merged.info --exclusions $(COVERAGE_EXCLUSIONS) \
	  --sources fv_roc_top=rtl/fv_roc.f --sources fv_cluster_top=rtl/fv_cluster.f \
	  --covers $(COVERAGE_LIST) --runs $(COVERAGE_BUILD)/runs.txt --target $(COVERAGE_TARGET) \
	  --seconds $$(( $$(date +%s) - started )) > $(COVERAGE_BUILD)/report.txt || status=$$?; \
	cat $(COVERAGE_BUILD)/report.txt; \
	exit $$status
