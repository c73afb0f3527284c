# LAYOUT
LAYPNR ?= laypnr
PNR_CORES ?= 3

# $(call pnr_command,UNIT,FILE_LIST,LAYOUT_DIR,OUTPUT_DIR): synthesis of the unit alone, then the
# stock flow with laypnr in place of openroad
pnr_command = GATESYN=$(GATESYN) LAYPNR=$(LAYPNR) PNR_CORES=$(PNR_CORES) \
  tools/pnr.sh $(1) $(2) $(3) $(4)
