# OpenROAD flow configuration for the network tile on ASAP7

BN_ROOT := $(abspath $(dir $(DESIGN_CONFIG))/..)

# Top: a top with its own file list (bn_tile, bn_noc), or a tile unit from units.txt
BN_TOP ?= bn_tile
BN_UNIT := $(shell awk -v unit=$(BN_TOP) '$$1 == unit' $(BN_ROOT)/syn/units.txt)
BN_MODULE := $(if $(BN_UNIT),$(word 2,$(BN_UNIT)),$(BN_TOP))
BN_FILELIST := $(if $(wildcard $(BN_ROOT)/rtl/$(BN_TOP).f),rtl/$(BN_TOP).f,rtl/bn_tier.f)

export PLATFORM = asap7
export DESIGN_NAME = $(BN_MODULE)
export DESIGN_NICKNAME = $(BN_TOP)
export VERILOG_TOP_PARAMS = $(wordlist 3,$(words $(BN_UNIT)),$(BN_UNIT))

# Sources in file-list order, with nested -f lists expanded, and the flat-port unit wrappers
export VERILOG_FILES := $(shell cd $(BN_ROOT) && expand() { \
  while read -r word name; do \
    if [ "$$word" = "-f" ]; then expand <"$$name"; elif [ -n "$$word" ]; then echo "$(BN_ROOT)/$$word"; fi; \
  done; }; expand <$(BN_FILELIST)) $(if $(BN_UNIT),$(wildcard $(BN_ROOT)/syn/flat/*.sv))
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
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# Repair hold to 5 ps at clock tree synthesis and global routing
# Most unit inputs arrive 43 or 44 ps after the clock, inside the 50 ps uncertainty, so each flop
# or macro pin loaded straight from a port needs hold buffers. Repairing them to 20 ps stopped
# bn_vlink, bn_ni_tgt and bn_inport_local at the flow's buffer limit.
export HOLD_SLACK_MARGIN = 5

# Let timing repair add buffers up to half the cell count
# The flow stops the step with an error at 20 %, which units whose ports load wide buffers reach.
export BN_REPAIR_BUFFER_PERCENT = 50
export PRE_CTS_TCL = $(BN_ROOT)/syn/repair_limit.tcl
export PRE_GLOBAL_ROUTE_TCL = $(BN_ROOT)/syn/repair_limit.tcl

# Allow one hold buffer per instance in the input buffers, with the 20 ps margin
# A horizontal input writes its 291 link data bits into the register-file macros straight from
# the port, 43 ps after the clock edge. A vertical input's link flit also settles as late as
# 2,338 ps, which leaves the repair no setup slack to add hold delay at a macro pin, so that input
# lands the flit in flops and writes the macros from them, and the repair delays both.
ifneq ($(filter bn_inport bn_inport_vert,$(BN_TOP)),)
export HOLD_SLACK_MARGIN = 20
export BN_REPAIR_BUFFER_PERCENT = 100
endif

# Repair hold in the target NI to 15 ps
# At 5 ps its routed macro write pins missed hold at BC by 1.4 ps after extraction.
ifeq ($(BN_TOP),bn_ni_tgt)
export HOLD_SLACK_MARGIN = 15
endif

# Leave the outputs of the power controller and the input ports unbuffered
# Their outputs leave flops that must settle 200 ps after the clock. The port buffer that
# placement adds slows the flop more than it speeds the port, so an isolation copy settled 0.4 ps
# late with it and 11.2 ps early without it, and a credit flop of bn_inport 0.2 ps late with it and
# 9.6 ps early without it.
ifneq ($(filter $(BN_TOP),bn_pwr bn_inport bn_inport_vert),)
export BUFFER_PORTS_ARGS = -inputs
endif
