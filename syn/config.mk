# OpenROAD flow configuration for ipk_demod on ASAP7

export PLATFORM = asap7

# Lay out one unit or sub-module of the large build when IPK_UNIT names it
export IPK_UNIT ?=
ifeq ($(IPK_UNIT),)
export DESIGN_NAME = ipk_demod
export DESIGN_NICKNAME = ipk_demod_$(IPK_BUILD)
else
export DESIGN_NAME = ipk_$(IPK_UNIT)
export DESIGN_NICKNAME = ipk_$(IPK_UNIT)
endif

export IPK_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
export IPK_BUILD ?= large

export VERILOG_FILES = $(shell sed -n 's|^\(rtl/.*\.v\)$$|$(IPK_ROOT)/\1|p' $(IPK_ROOT)/rtl/ipk.f $(IPK_ROOT)/rtl/*/*.f)
export VERILOG_INCLUDE_DIRS = $(IPK_ROOT)/rtl $(IPK_ROOT)/rtl/decim
export SDC_FILE = $(IPK_ROOT)/syn/constraint.sdc

# Parameters of the units and sub-modules as the large build sets them
IPK_PARAMS_control = NUM_CH 64 MAX_SPS 32 NUM_HB 3
IPK_PARAMS_ingress = NUM_CH 64 NUM_HB 3
IPK_PARAMS_decimator = NUM_CH 64 NUM_HB 3
IPK_PARAMS_timing_front = NUM_CH 64 NUM_HB 3
IPK_PARAMS_carrier_front = NUM_CH 64
IPK_PARAMS_matched_filter = NUM_CH 64
IPK_PARAMS_rrc_filter = NUM_CH 64
IPK_PARAMS_rrc_fold = NUM_CH 64
IPK_PARAMS_rrc_rail =
IPK_PARAMS_timing_back = NUM_CH 64 NUM_HB 3
IPK_PARAMS_carrier_back = NUM_CH 64
IPK_PARAMS_frame_sync = NUM_CH 64
IPK_PARAMS_frame_sync_core = NUM_CH 64
IPK_PARAMS_frame_sync_pairs =
IPK_PARAMS_frame_sync_eval =
IPK_PARAMS_demapper = NUM_CH 64
IPK_PARAMS_output = NUM_CH 64
IPK_PARAMS_symbol_gain = NUM_CH 64 SUM_W 34 PART_NUM 3 PART_W 32 LAST_W 29

ifneq ($(IPK_UNIT),)
ifeq ($(origin IPK_PARAMS_$(IPK_UNIT)),undefined)
$(error IPK_UNIT $(IPK_UNIT) has no parameter list in syn/config.mk)
endif
export VERILOG_TOP_PARAMS = $(IPK_PARAMS_$(IPK_UNIT))
else ifeq ($(IPK_BUILD),small)
export VERILOG_TOP_PARAMS = NUM_CH 8 MAX_SPS 16
else
export VERILOG_TOP_PARAMS = NUM_CH 64 MAX_SPS 32
endif

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Keep the top-level units as modules so that the netlist can be counted per unit.
# The front end names each instance's module after its path, and constants
# still cross the unit ports through the hierarchical optimization.
IPK_UNITS = control ingress decimator timing_front carrier_front matched_filter \
  timing_back carrier_back frame_sync demapper output
ifeq ($(IPK_UNIT),)
export SYNTH_KEEP_MODULES = $(foreach unit,$(IPK_UNITS),ipk_$(unit)$$ipk_demod.u_$(unit))
export SYNTH_OPT_HIER = 1
endif
# Constant tables such as the demapper's 512 x 15 rotation ROM are inferred as
# memories and mapped to logic, and every RAM over 1,024 bits is a macro already
export SYNTH_MEMORY_MAX_BITS = 8192

# Register-file macros behind ipk_ram_1r1w
export ADDITIONAL_LEFS = $(PLATFORM_DIR)/lef/fakeregfile_64x64.lef $(PLATFORM_DIR)/lef/fakeregfile_128x64.lef
export ADDITIONAL_LIBS = $(PLATFORM_DIR)/lib/NLDM/fakeregfile_64x64.lib $(PLATFORM_DIR)/lib/NLDM/fakeregfile_128x64.lib
# Keep 5 um around the tiles of the decimator (21) and the control (19), where
# with 2 um clock buffers found no legal site after clock tree synthesis. The
# output unit's macro placement finds no tiling with 5 um, so the other units
# keep 2 um.
ifneq ($(filter decimator control,$(IPK_UNIT)),)
export MACRO_PLACE_HALO = 5 5
else
export MACRO_PLACE_HALO = 2 2
endif
export GDS_ALLOW_EMPTY = fake.*
export ADDER_MAP_FILE :=

export CORNERS = WC BC
export CORNER = WC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Spread the symbol gain over a larger core. Its wide ports congest the core
# edges in global routing at 40% (GRT-0116).
ifeq ($(IPK_UNIT),symbol_gain)
export CORE_UTILIZATION = 25
else
export CORE_UTILIZATION = 40
endif
export PLACE_DENSITY = 0.55

# Repair hold to 20 ps above the constraint, and to 30 ps in the symbol gain.
# The repair works on estimated wires, and the extracted wires of the final
# report can leave a path some ps short of the hold constraint at the fast
# corner (8.6 ps in the symbol gain with 20 ps). With 50 ps the symbol gain's
# repair runs out of buffers in clock tree synthesis.
ifeq ($(IPK_UNIT),symbol_gain)
export HOLD_SLACK_MARGIN = 30
else
export HOLD_SLACK_MARGIN = 20
endif

# Raise the buffer budget of the timing repair after clock tree and global route
export PRE_CTS_TCL = $(IPK_ROOT)/syn/pnr_repair.tcl
export PRE_GLOBAL_ROUTE_TCL = $(IPK_ROOT)/syn/pnr_repair.tcl

# Write setup and hold slack per corner and the unrouted nets after the final report
export POST_FINAL_REPORT_TCL = $(IPK_ROOT)/syn/pnr_corners.tcl
