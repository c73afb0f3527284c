# GATE-LEVEL SIMULATION
# Poppy takes the kit's own cell models as they are, primitives and timing checks included. The
# SRAM macros take the PDK's behavioural models (FUNCTIONAL), whose arrays start at X.
GATE_CELL_MODELS := \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_stdcell.v \
  $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/verilog/sg13g2_udp.v
GATE_SIM_THREADS ?= 2

# $(call gate_build_command,NETLIST,OUTPUT_DIR,OPTIONS,SOURCES): the netlist under a C++ harness,
# with Verilator's OPTIONS and the harness SOURCES
gate_build_command = $(POPPY) verilate $(3) --Mdir $(2) $(1) \
  $(addprefix -v ,$(GATE_CELL_MODELS) $(MACRO_MODELS)) $(4)

# FROM X
# Every register and SRAM word starts at X unless told otherwise, so no start option is given.
# The cell models run with timing off (-nospecify), which also ties their delayed inputs to the
# pins.

# $(call gate_sim_command,NETLIST,FILE_LIST,TOP,SEED,PLUSARGS): the netlist with a testbench
gate_sim_command = $(POPPY) sim -nospecify -DFUNCTIONAL --timescale 1ns/10ps \
  --threads $(GATE_SIM_THREADS) $(addprefix -v ,$(GATE_CELL_MODELS) $(MACRO_MODELS)) $(1) \
  -f $(2) --top $(3) --seed $(4) $(5)

# $(call rtl_x_sim_command,RTL_LIST,FILE_LIST,TOP,SEED,PLUSARGS): the RTL with the same testbench
rtl_x_sim_command = $(POPPY) sim --threads $(GATE_SIM_THREADS) -f $(1) -f $(2) --top $(3) \
  --seed $(4) $(5)
