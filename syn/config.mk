# Flow configuration of every block and unit, with TOP and SYN_FILES from the calling script
export PLATFORM = asap7
export DESIGN_NAME = $(TOP)
export DESIGN_NICKNAME = $(TOP)
export VERILOG_FILES = $(SYN_FILES)
export SDC_FILE = $(SYN_DIR)/constraints.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE =
export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.55

# Hold is repaired to 20 ps above zero in clock tree synthesis and global
# routing, because detailed-route parasitics took the receiver slice's
# routed BC hold to -1.3 ps when the repair aimed at zero
export HOLD_SLACK_MARGIN ?= 20
export CORNER = WC
export CORNERS = WC BC
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*
# The 64x256 macro holds the track trigger's fit constants
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeram7_128x64.lef $(PLATFORM_DIR)/lef/fakeram_256x64.lef \
  $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeram7_128x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeram_256x64.lib \
  $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
