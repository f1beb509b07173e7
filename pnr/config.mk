PROJECT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= fbp_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# the netlist comes from the project's own synthesis step
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PROJECT_ROOT)/syn/fbp_top.sdc

# every step sources this before loading the design, and it needs override because the
# platform's config is read after this one and sets its own
override export PLATFORM_TCL = $(PROJECT_ROOT)/pnr/timing_checks.tcl

# slow corner for optimisation, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers; the macros have one timing view, which serves both corners
MACRO_DIR = $(FLOW_HOME)/platforms/asap7
REGFILE_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
SRAM_MACROS = fakeram7_128x64 fakeram7_256x32 fakeram7_2048x39 fakeram_256x64 fakeram_256x128

# the register files' power stripes touch their signal pins, so the layout reads
# copies with the stripes pulled back (pnr/trim_macro_power.py)
TRIMMED_LEF_DIR = $(WORK_HOME)/trimmed_lef
TRIMMED_LEFS := $(shell python3 $(PROJECT_ROOT)/pnr/trim_macro_power.py $(TRIMMED_LEF_DIR) \
  $(foreach macro,$(REGFILE_MACROS),$(MACRO_DIR)/lef/$(macro).lef) >/dev/null && \
  echo $(foreach macro,$(REGFILE_MACROS),$(TRIMMED_LEF_DIR)/$(macro).lef))
ifneq ($(words $(TRIMMED_LEFS)),$(words $(REGFILE_MACROS)))
  $(error the trimmed register-file LEFs could not be written to $(TRIMMED_LEF_DIR))
endif

export ADDITIONAL_LEFS = $(TRIMMED_LEFS) $(foreach macro,$(SRAM_MACROS),$(MACRO_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(REGFILE_MACROS) $(SRAM_MACROS),$(MACRO_DIR)/lib/NLDM/$(macro).lib)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export NUM_CORES ?= 2

# hold is last repaired on the global routes, and detailed routing has taken up
# to 1.6 ps from it at the BC corner, so the repair keeps 10 ps in hand
export HOLD_SLACK_MARGIN ?= 10

# the stock repair stops adding hold buffers at a fifth of the instance count,
# which left the result network 9.7 ps short at BC, so a second hold pass on the
# global routes may add up to half the instance count
export HOLD_BUFFER_PERCENT ?= 50
export POST_GLOBAL_ROUTE_TCL = $(PROJECT_ROOT)/pnr/hold_repair.tcl

# The detector former's latest paths run from round_beat_i, and the hold cells that its port
# paths need against the register tree lie on them as well. Without a setup margin the repairs
# after the tree and on the global routes left 2 and 66 ps, and detailed routing took about
# 45 ps more, so for this unit they aim for 100 ps.
ifeq ($(DESIGN_NAME),fbp_det_former)
  export SETUP_SLACK_MARGIN ?= 100
endif

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60

# the engine's units have thousands of ports on a small core, so their pins take every
# track of the pin layers rather than every second one
PIN_DENSE_UNITS = fbp_conv_ctrl fbp_bp_bank fbp_bp_check_tree fbp_bp_engine_small fbp_graph_walker_small
ifneq ($(filter $(DESIGN_NAME),$(PIN_DENSE_UNITS)),)
  export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
endif
