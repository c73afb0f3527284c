# GATE-LEVEL SIMULATION
# Poppy's Verilator interface takes the kit's own cell models as they are, primitives and timing
# checks included.
GATE_CELL_MODELS := \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v

# $(call gate_build_command,NETLIST,OUTPUT_DIR,OPTIONS,SOURCES): OPTIONS are Verilator's and
# SOURCES the C++ harness
gate_build_command = $(POPPY) verilate $(3) --Mdir $(2) $(1) \
  $(addprefix -v ,$(GATE_CELL_MODELS) $(MACRO_MODELS)) $(4)
