# ASAP7 synthesis and layout configuration for dpf_top
export PLATFORM = asap7
export DESIGN_NAME = dpf_top
export DESIGN_NICKNAME ?= dpf_top

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
RTL_DIR := $(abspath $(SYN_DIR)/../rtl)

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(RTL_DIR)/,$(shell grep -v '^//' $(RTL_DIR)/dpf.f | grep -v '^$$' | sed 's,^rtl/,,'))
export SDC_FILE = $(SYN_DIR)/constraint.sdc
export SYNTH_ARGS = -noabc
export ADDER_MAP_FILE :=

# Reduced sizes for layout are chosen with these parameters
N_REGIONS ?= 6
N_TRK ?= 24
export VERILOG_TOP_PARAMS = N_REGIONS $(N_REGIONS) N_TRK $(N_TRK) ORBIT_BX 3564

export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY = fake.*

export CORE_UTILIZATION = 50
export PLACE_DENSITY = 0.60
