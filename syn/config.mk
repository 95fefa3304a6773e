SX_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
SX_BUILD ?= client
SX_TOP ?= sx_nvme
SX_LIST := $(SX_ROOT)/rtl/sx_nvme_$(SX_BUILD).f

# DESIGN
export PLATFORM = asap7
export DESIGN_NAME = $(SX_TOP)
export DESIGN_NICKNAME = $(SX_TOP)_$(SX_BUILD)
export VERILOG_FILES = $(addprefix $(SX_ROOT)/,$(shell grep -v -e '^+' -e '^//' $(SX_LIST)))
export VERILOG_DEFINES = $(patsubst +define+%,-D %,$(shell grep '^+define+' $(SX_LIST)))
export SDC_FILE = $(SX_ROOT)/syn/constraint.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc
export SYNTH_MEMORY_MAX_BITS = 4096

# The units stay modules of their own for the per-unit cell count. Constants
# and unused outputs are still optimized across their boundaries.
export SYNTH_CANONICALIZE_TCL = $(SX_ROOT)/syn/keep_units.tcl
export SYNTH_OPT_HIER = 1

# Adders go through the generic mapping, not the platform full-adder cells
export ADDER_MAP_FILE :=

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# MACROS
# Every shape that rtl/common/sx_ram_1p.sv and sx_ram_1r1w.sv can pick.
SX_MACROS = fakeram7_256x256 fakeram7_64x256 fakeram_256x128 fakeram_256x64 \
  fakeram7_256x34 fakeram7_256x32 fakeram7_128x64 fakeram7_2048x39 fakeram_512x8 \
  fakeram7_64x28 fakeram_32x46 fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
export ADDITIONAL_LEFS = $(foreach macro,$(SX_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(SX_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export GDS_ALLOW_EMPTY = fake.*

# CLOCK TREE
# The stock arguments, with macro clock pins clustered within 20 um. With the
# default clustering, one leaf buffer drove the clock pins of both
# fakeram7_256x256 of sx_buf (client) over a long wire, so their clock came
# about 90 ps after the flops' and hold repair put some 1,600 buffers in
# front of the macro inputs.
export CTS_ARGS = -sink_clustering_enable -repair_clock_nets -macro_clustering_max_diameter 20

# HOLD REPAIR
# Hold is repaired after clock-tree synthesis and after global route, on
# estimated wires. On boot sx_cmd that repair stopped at +0.1 ps at the field
# RAM data inputs, and the extracted wires of detailed route took another
# 4.9 ps, leaving -4.8 ps at the fast corner. The repair aims at 20 ps (the
# library time unit is 1 ps) so that the routed wires keep the slack above 0.
export HOLD_SLACK_MARGIN = 20

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export PLACE_DENSITY = 0.60
export MACRO_PLACE_HALO = 2 2

# Rows stop 5 um from a macro, 3 um past the halo of the macro power grid,
# so a narrow row strip between close macros is dropped instead of being
# left without core straps above it. With the platform's 2 um, the power grid
# of sx_buf on the client build stopped with unrepairable channels (PDN-0179).
export MACRO_ROWS_HALO_X = 5
export MACRO_ROWS_HALO_Y = 5
