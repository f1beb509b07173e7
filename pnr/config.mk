PROJECT_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

export PLATFORM = asap7
export DESIGN_NAME ?= fbp_top
export DESIGN_NICKNAME ?= $(DESIGN_NAME)

# the netlist comes from the project's own synthesis step
export VERILOG_FILES ?= $(SYNTH_NETLIST_FILES)
export SDC_FILE = $(PROJECT_ROOT)/syn/fbp_top.sdc

# slow corner for optimisation, both corners for sign-off
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# RAM macros behind the wrappers
export ADDITIONAL_LEFS ?=
export ADDITIONAL_LIBS ?=
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION ?= 40
export PLACE_DENSITY ?= 0.60
