# COVERAGE BUILDS
# The Verilator builds of make test carry the coverage counters and the bind modules with the
# cover points, so the runs of make test give the data (see TESTS in the Makefile).
COVERAGE_BUILD := $(BUILD)/coverage
COVERAGE_FLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt
COVERAGE_LIST := dv/coverage/cover.f
COVERAGE_SOURCES := $(COVERAGE_LIST) dv/coverage/coverage.vlt \
  $(shell cat $(COVERAGE_LIST) 2> /dev/null)
COVERAGE_EXCLUSIONS := dv/coverage/exclusions.txt
COVERAGE_TARGET ?= 90
VERILATOR_COVERAGE ?= verilator_coverage
PYTHON ?= python3

# TOP-LEVEL SUITES
# One coverage build per top runs that top's default suite for make test. The runner ends each
# test in a child process with _exit(), so a bind module writes the coverage of each test from
# its final block, one file per test. Each suite names its Verilator options, harness sources,
# dependencies, extra files (the writer and the top's own cover points), and the title and
# label of its result lines.
SUITES := top cluster
SUITE_TIMEOUT ?= 3600

SUITE_VFLAGS_top = $(TOP_VFLAGS)
SUITE_CPP_top = $(TOP_CPP)
SUITE_DEPENDS_top = $(TOP_DEPENDS)
SUITE_FILES_top := dv/coverage/fv_roc_top_writer.sv
SUITE_TITLE_top := top-level suite
SUITE_LABEL_top := top-level

SUITE_VFLAGS_cluster = $(CLUSTER_VFLAGS)
SUITE_CPP_cluster = $(CLUSTER_CPP)
SUITE_DEPENDS_cluster = $(CLUSTER_DEPENDS)
SUITE_FILES_cluster := dv/coverage/fv_cluster_top_writer.sv
SUITE_TITLE_cluster := cluster engine suite
SUITE_LABEL_cluster := cluster engine

SUITE_RESULTS := $(SUITES:%=$(COVERAGE_BUILD)/%/result)
TEST_RESULTS += $(SUITE_RESULTS)

.SECONDEXPANSION:
$(COVERAGE_BUILD)/%/Vsuite: $$(SUITE_DEPENDS_$$*) $$(SUITE_FILES_$$*) $(COVERAGE_SOURCES) \
    dv/coverage/fv_coverage_writer.cpp
	@mkdir -p $(@D)
	@$(VERILATOR) $(SUITE_VFLAGS_$*) $(COVERAGE_FLAGS) -f $(COVERAGE_LIST) $(SUITE_FILES_$*) \
	  --Mdir $(@D) -o Vsuite --build-jobs $(JOBS) \
	  $(abspath $(SUITE_CPP_$*) dv/coverage/fv_coverage_writer.cpp) > $(@D)/build.log 2>&1

$(COVERAGE_BUILD)/%/result: $(RERUN) $$(SUITE_DEPENDS_$$*) $$(SUITE_FILES_$$*) $(COVERAGE_SOURCES)
	@mkdir -p $(@D)
	@rm -rf $(@D)/data && mkdir -p $(@D)/data
	@if $(MAKE) $(@D)/Vsuite; then \
	  status=0; FV_COVERAGE_DIR=$(@D)/data timeout $(SUITE_TIMEOUT) $(@D)/Vsuite -j $(JOBS) \
	    > $(@D)/run.log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS $(SUITE_TITLE_$*)" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TIMEOUT $(SUITE_TITLE_$*) (after $(SUITE_TIMEOUT) s, see $(@D)/run.log)" > $@; \
	  else echo "FAIL $(SUITE_TITLE_$*) (exit $$status, see $(@D)/run.log)" > $@; fi; \
	  grep -E '^(known failures|[0-9]+ passed, [0-9]+ failed)' $(@D)/run.log | \
	    sed 's|^|  $(SUITE_LABEL_$*): |' || true; \
	else \
	  echo "BUILD $(SUITE_TITLE_$*) (see $(@D)/build.log)" > $@; \
	fi

# MERGE AND REPORT
# Every run is merged, then the report keeps the files of the synthesis lists, one figure per
# top, and applies the exclusions. A run that left no result line, or a passing run that left no
# data, is reported as missing.
coverage: tools-present
	@command -v $(VERILATOR_COVERAGE) > /dev/null || \
	  { echo "missing tool: $(VERILATOR_COVERAGE)"; exit 1; }
	@rm -f $(COVERAGE_BUILD)/merged.dat $(COVERAGE_BUILD)/merged.info $(COVERAGE_BUILD)/report.txt
	@started=$$(date +%s); \
	$(MAKE) -j $(JOBS) RERUN= UNIT_COVERAGE=1 $(SUITE_RESULTS) $(UNIT_RESULTS) || true; \
	for result in $(UNIT_RESULTS); do \
	  if [ ! -f $$result ]; then echo "MISSING $$result"; \
	  elif grep -q '^PASS' $$result && [ ! -f $$(dirname $$result)/coverage.dat ]; then \
	    echo "MISSING data of $$result"; \
	  else cat $$result; fi; \
	done > $(COVERAGE_BUILD)/runs.txt; \
	for result in $(SUITE_RESULTS); do \
	  if [ ! -f $$result ]; then echo "MISSING $$result"; \
	  elif grep -q '^PASS' $$result && ! ls $$(dirname $$result)/data/*.dat > /dev/null 2>&1; then \
	    echo "MISSING data of $$result"; \
	  else head -1 $$result; fi; \
	done >> $(COVERAGE_BUILD)/runs.txt; \
	data=$$(ls $(UNIT_RESULTS:%/verilator.result=%/coverage.dat) \
	  $(SUITE_RESULTS:%/result=%/data/*.dat) 2> /dev/null || true); \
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
