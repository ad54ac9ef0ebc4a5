export PLATFORM = asap7

# DESIGN
# The build top is chosen on the command line (DESIGN_NAME=gl_l1d_small). A
# unit can be synthesized alone by also giving GL_FILE_LIST.
GL_ROOT := $(realpath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export DESIGN_NAME     ?= gl_l1d_large
export DESIGN_NICKNAME  = $(DESIGN_NAME)
GL_FILE_LIST           ?= $(GL_ROOT)/rtl/$(DESIGN_NAME).f

export VERILOG_FILES = $(addprefix $(GL_ROOT)/,$(shell grep -v '^\s*\(#\|//\|$$\)' $(GL_FILE_LIST)))
export SDC_FILE      = $(GL_ROOT)/syn/gl_l1d.sdc

# SYNTHESIS
export SYNTH_HDL_FRONTEND = slang

# FSM extraction is skipped because Yosys did not finish extracting the lock
# index registers of gl_mshr in ten minutes. The state registers keep the
# encoding written in the RTL.
export SYNTH_ARGS = -noabc -nofsm

# The build tops are synthesized with their hierarchy kept, so that ABC maps
# each module on its own. Flat, the large build reaches ABC as one netlist of
# about 330,000 gates, and a unit alone of 107,000 (gl_mshr) did not map in an
# hour. Modules under the platform's SYNTH_MINIMUM_KEEP_SIZE are still
# flattened into their parents.
ifneq ($(filter gl_l1d_large gl_l1d_small,$(DESIGN_NAME)),)
export SYNTH_HIERARCHICAL = 1
endif

# Left empty so that adders go through ABC with the rest of the logic rather
# than onto the platform's full-adder cells.
export ADDER_MAP_FILE =

# CORNERS AND MACROS
export CORNER  = WC
export CORNERS = WC BC

GL_MACROS = fakeram_256x64 fakeram7_128x64 fakeram7_64x256

export ADDITIONAL_LIBS = $(foreach macro,$(GL_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(GL_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)

export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.55

# Macros go 8 um apart. The platform cuts placement rows 2 um short of every
# macro, so at 4 um apart a channel has no rows, and a leaf clock buffer that
# lands there is legalized far away. In gl_data_arr one was moved 78.5 um,
# which put 232 ps of wire (BC) on the clock of four bank macros.
export MACRO_PLACE_HALO = 4 4

# CLOCK TREE
export PRE_CTS_TCL = $(GL_ROOT)/syn/pre_cts.tcl
export POST_CTS_TCL = $(GL_ROOT)/syn/post_cts.tcl

# The fakeram macros have no layout of their own.
export GDS_ALLOW_EMPTY = fake.*

# Pins go one track apart rather than the placer's default of two, because
# gl_coh alone has 4,582 ports, more than the two-track positions of its die
# at 40% utilization (4,328).
export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
