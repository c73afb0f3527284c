# TOOLS
GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
FLOW_TOOLS := $(GATESYN) $(POPPY)

SRAM_MODELS := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram/verilog
MACRO_MODELS := \
  $(SRAM_MODELS)/RM_IHPSG13_1P_512x64_c2_bm_bist.v \
  $(SRAM_MODELS)/RM_IHPSG13_1P_1024x16_c2_bm_bist.v \
  $(SRAM_MODELS)/RM_IHPSG13_1P_1024x64_c2_bm_bist.v \
  $(SRAM_MODELS)/RM_IHPSG13_1P_256x64_c2_bm_bist.v \
  $(SRAM_MODELS)/RM_IHPSG13_1P_core_behavioral_bm_bist.v

# ELABORATION
# $(call elab_command,TOP,FILE_LIST): refuses latches, loops, undriven and multiply driven nets.
# The macro models are trusted and not judged by the rules.
elab_command = $(GATESYN) lint --top $(1) --rules chip --no-latches \
  $(addprefix --ours ,$(MACRO_MODELS)) -f $(2)

# SYNTHESIS
# $(call synth_command,TOP,FILE_LIST,SDC,OUTPUT_DIR): fails on negative setup slack, whatever the
# environment says
synth_command = SYNTH_THREADS=$(JOBS) SYNTH_SLACK_CHECK=fail $(GATESYN) tools/synth.tcl $(1) $(2) \
  $(3) $(4)

# FOUR-STATE SIMULATION
# $(call sim4_command,FILE_LIST,TOP,SEED), with the C include folders of TB_INCLUDE_DIRS
sim4_command = $(POPPY) sim -f $(1) --top $(2) --seed $(3) $(addprefix --c-include ,$(TB_INCLUDE_DIRS))

# EQUIVALENCE
# $(call equiv_command,TOP,FILE_LIST,SYNTH_DIR,OUTPUT_DIR): the synthesized netlist against the RTL
equiv_command = GATESYN=$(GATESYN) EQCHECK=$(EQCHECK) tools/equiv.sh $(1) $(2) $(3) $(4)
