# Cluster engine reference model and its self-test, built and run by make test. Include after
# TEST_RESULTS is set.
CLUSTER_MODEL_SOURCES := $(wildcard dv/cluster/model/*.cpp)
CLUSTER_MODEL_RESULT := $(BUILD)/cluster_model/test_cluster_model.result

$(CLUSTER_MODEL_RESULT): FORCE
	@mkdir -p $(@D)
	@if $(CXX) -O2 -std=c++17 -Wall -o $(@D)/test_cluster_model $(CLUSTER_MODEL_SOURCES) \
	    > $(@D)/build.log 2>&1; then \
	  $(call record_run,cluster_model/test_cluster_model,$(@D)/test_cluster_model,run); \
	else \
	  echo "BUILD cluster_model/test_cluster_model (see $(@D)/build.log)" > $@; \
	fi

TEST_RESULTS += $(CLUSTER_MODEL_RESULT)
