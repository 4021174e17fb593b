# OpenROAD flow configuration for the network tile on ASAP7

BN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Top module; synth.sh also reads bn_noc here with the tile as a black box
BN_TOP ?= bn_tile

export PLATFORM = asap7
export DESIGN_NAME = $(BN_TOP)
export DESIGN_NICKNAME = $(BN_TOP)

# Sources in file-list order, with nested -f lists expanded
export VERILOG_FILES := $(shell cd $(BN_ROOT) && expand() { \
  while read -r word name; do \
    if [ "$$word" = "-f" ]; then expand <"$$name"; elif [ -n "$$word" ]; then echo "$(BN_ROOT)/$$word"; fi; \
  done; }; expand <rtl/$(BN_TOP).f)
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export VERILOG_DEFINES = -D BN_ASAP7
export SDC_FILE = $(BN_ROOT)/syn/bn_tile.sdc

# Register-file macros behind bn_ram_1r1w
BN_MACROS = fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(BN_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(BN_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners, slow for setup and fast for hold
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export ADDER_MAP_FILE :=

# Floorplan
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2
