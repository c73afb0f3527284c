# LAYOUT
LAYPNR ?= laypnr
PNR_CORES ?= 3

# $(call pnr_command,UNIT,FILE_LIST,LAYOUT_DIR,OUTPUT_DIR): synthesis of the unit alone, the stock
# flow with laypnr in place of openroad, and the routed netlist against the RTL
pnr_command = GATESYN=$(GATESYN) LAYPNR=$(LAYPNR) EQCHECK=$(EQCHECK) PNR_CORES=$(PNR_CORES) \
  tools/pnr.sh $(1) $(2) $(3) $(4)
