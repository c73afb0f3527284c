# Column readout and quadrant collector unit test under Verilator. An assertion that fails stops
# the run with a non-zero exit.
COLLECTOR_TB_DIR ?= build/tb_collector

.PHONY: test-collector
test-collector:
	verilator --binary --timing --assert -Wno-fatal -CFLAGS -O2 --top-module tb_collector \
	  -f dv/unit/collector/tb_collector.f -Mdir $(COLLECTOR_TB_DIR) -j 0
	$(COLLECTOR_TB_DIR)/Vtb_collector
