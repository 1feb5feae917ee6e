# Sunfish-DSSS flow configuration

SNF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SNF_RTL  := $(SNF_ROOT)/rtl

# Select the design
export DESIGN          ?= snf_top
export PLATFORM         = asap7
export DESIGN_NAME      = $(DESIGN)
export DESIGN_NICKNAME  = $(DESIGN)

# Collect the sources
# The top takes the project file list. A unit takes the package, the RAM
# wrappers and its own file, and slang finds its submodules in rtl/ by name.
ifeq ($(DESIGN),snf_top)
export VERILOG_FILES = $(addprefix $(SNF_ROOT)/,\
  $(shell grep -v -E '^[[:space:]]*(//|#|$$)' $(SNF_RTL)/snf.f))
else
export VERILOG_FILES = $(SNF_RTL)/snf_pkg.sv $(SNF_RTL)/snf_ram_sp.sv \
  $(SNF_RTL)/snf_ram_1r1w.sv $(SNF_RTL)/$(DESIGN).sv
export SYNTH_SLANG_ARGS = -y $(SNF_RTL)
endif
export SDC_FILE = $(SNF_ROOT)/syn/constraints.sdc

# Keep the DC loop as its own hierarchy
# Flattened into the frontend, ABC maps part of its 28-bit add as a chain of
# majority cells and the loop misses the clock. The name is the one slang
# gives the instance.
ifeq ($(DESIGN),snf_top)
export SYNTH_KEEP_MODULES = snf_frontend_dc$$snf_top.u_frontend.u_dc
else ifeq ($(DESIGN),snf_frontend)
export SYNTH_KEEP_MODULES = snf_frontend_dc$$snf_frontend.u_dc
endif

# Set up synthesis
# Keep adders on the carry-lookahead map and skip Yosys's generic abc pass.
# The platform adder map places HAxp5 and FAx1 cells past DONT_USE, and after
# the generic pass it builds 32-bit adds as ripple chains.
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# Allow the flop arrays of the plan
# The matched-filter delay line (2,048 x 8) and the quarter-wave sine table
# (512 x 15) are planned as flops and logic, not RAM, so the limit is set just
# above the delay line. Every RAM still goes through the wrappers' macros.
export SYNTH_MEMORY_MAX_BITS = 16384

# Define the corners
# The macros have one characterization (0.7 V, 25 C), used at both corners.
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Add the RAM macros
SNF_MACROS = fakeram7_256x256 fakeregfile_128x64 fakeregfile_64x64
export ADDITIONAL_LEFS = $(foreach m,$(SNF_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(SNF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Size the floorplan
# The pins go on the die edge (M4 and M5, two tracks apart), so a unit with
# thousands of ports gets a lower utilization and a longer edge. At 40% the
# 2,157 ports of snf_regs and the 3,021 of snf_dwell took 72% of the pin slots,
# and detailed routing of snf_regs left twice the violations per net of the
# small-ported snf_farrow. The lower figures lengthen the edge by 41% and 26%.
SNF_UTILIZATION_snf_regs  = 20
SNF_UTILIZATION_snf_dwell = 25
export CORE_UTILIZATION ?= $(or $(SNF_UTILIZATION_$(DESIGN)),40)
export MACRO_PLACE_HALO  = 2 2
