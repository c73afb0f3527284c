# CLUSTER ENGINE RUN
# The engine's default suite in a coverage model of its own. As in the readout chip's run, each
# test ends in a child process, so a bind module writes its data from the final block. The run
# leaves one result line (PASS, FAIL, BUILD or TIMEOUT) and its data files in one folder.
COVERAGE_CLUSTER_DIR := $(COVERAGE_BUILD)/cluster
COVERAGE_CLUSTER_BINARY := $(COVERAGE_CLUSTER_DIR)/Vfv_cluster_top
COVERAGE_CLUSTER_DATA := $(COVERAGE_CLUSTER_DIR)/data
COVERAGE_CLUSTER_RESULT := $(COVERAGE_CLUSTER_DIR)/result
COVERAGE_CLUSTER_WRITER := dv/coverage/fv_cluster_top_writer.sv

$(COVERAGE_CLUSTER_BINARY): $(CLUSTER_DEPENDS) $(COVERAGE_SOURCES) $(COVERAGE_CLUSTER_WRITER) \
    dv/coverage/fv_coverage_writer.cpp
	@mkdir -p $(COVERAGE_CLUSTER_DIR)
	@echo "build cluster engine coverage model"
	@$(VERILATOR) $(CLUSTER_VFLAGS) $(COVERAGE_FLAGS) -f $(COVERAGE_LIST) $(COVERAGE_CLUSTER_WRITER) \
	  --Mdir $(COVERAGE_CLUSTER_DIR) --build-jobs $(JOBS) \
	  $(abspath $(CLUSTER_CPP) dv/coverage/fv_coverage_writer.cpp) \
	  > $(COVERAGE_CLUSTER_DIR)/build.log 2>&1

$(COVERAGE_CLUSTER_RESULT): FORCE
	@mkdir -p $(@D)
	@rm -rf $(COVERAGE_CLUSTER_DATA) && mkdir -p $(COVERAGE_CLUSTER_DATA)
	@if $(MAKE) $(COVERAGE_CLUSTER_BINARY); then \
	  status=0; FV_COVERAGE_DIR=$(COVERAGE_CLUSTER_DATA) timeout $(CLUSTER_TIMEOUT) \
	    $(COVERAGE_CLUSTER_BINARY) -j $(JOBS) > $(@D)/run.log 2>&1 || status=$$?; \
	  if [ $$status -eq 0 ]; then echo "PASS cluster engine suite coverage" > $@; \
	  elif [ $$status -eq 124 ]; then \
	    echo "TIMEOUT cluster engine suite coverage (see $(@D)/run.log)" > $@; \
	  else echo "FAIL cluster engine suite coverage (exit $$status, see $(@D)/run.log)" > $@; fi; \
	else \
	  echo "BUILD cluster engine suite coverage (see $(@D)/build.log)" > $@; \
	fi

COVERAGE_TOP_RESULTS += $(COVERAGE_CLUSTER_RESULT)
COVERAGE_TOP_DATA_DIRS += $(COVERAGE_CLUSTER_DATA)
