# ASAP7 synthesis and layout configuration for dpf_top
export PLATFORM = asap7
export DESIGN_NAME = dpf_top
export DESIGN_NICKNAME ?= dpf_top

SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export SYNTH_HDL_FRONTEND = slang
export VERILOG_FILES = $(addprefix $(abspath $(SYN_DIR)..)/,$(shell $(SYN_DIR)../scripts/filelist.sh))
export SDC_FILE = $(SYN_DIR)/constraint.sdc
export SYNTH_ARGS = -noabc
# Every module is synthesized once and kept, so the identical units of the lanes are not optimized one by one
export SYNTH_HIERARCHICAL = 1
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

# Layout
# UNIT selects one flat-ported unit for make pnr, given as its module and then its parameters. A unit past
# 40,000 cells is laid out at a reduced size or by its parts (make synth reports the cells of every module),
# and the lanes, which carry both configuration banks on more than 10,000 ports, through wrappers.
UNIT ?=
unit_crc32 = dpf_crc32
unit_deskew_fifo = dpf_deskew_fifo WIDTH 71 DEPTH 17
unit_region_sorter = dpf_region_sorter DEPTH 24 INSERTS 2
# Both blocks' commit engine and register file are the same modules at 256 and 512 words, with more ports than
# any die edge takes, so they are laid out at 16 words; the per-word logic is the same at every size.
unit_commit_engine = dpf_commit_engine WORDS 16
unit_apb_regs_w16 = dpf_apb_regs ADDR_W 8 WORDS 16 N_COUNTERS 16 INC_W 10
unit_sort_rank = dpf_sort_rank N_CAND 56
unit_sort_merge = dpf_sort_merge SLOT_W 6
# The ranking network and the merge at reduced sizes (258,264 and 112,161 cells at the default): 14 candidates
# ranked to 8, and a list of 16 merged with 8, each with the default's register placement
unit_sort_rank_small = dpf_sort_rank N_CAND 14 N_KEEP 8 LATENCY 5
unit_sort_merge_small = dpf_sort_merge SLOT_W 4 N_LIST 16 N_IN 8
unit_linker_lane = dpf_linker_lane N_TRK 24 N_HAD 16 N_EM 12 N_MU 4
unit_puppi_lane = dpf_puppi_lane N_TRK 24 N_HAD 16 N_EM 12 N_MU 4
unit_linker_dist = dpf_linker_dist
unit_puppi_term = dpf_puppi_term ACC_W 54
unit_puppi_sum = dpf_puppi_sum N 24 ACC_W 54
unit_puppi_weight = dpf_puppi_weight ACC_W 54
unit_linker_resolve = dpf_linker_resolve N_TRK 24 N_HAD 16 N_EM 12 N_MU 4
# The resolve stage at a reduced region (98,800 cells at the default); the resolution tables keep their 4,096 ports
unit_linker_resolve_small = dpf_linker_resolve N_TRK 8 N_HAD 6 N_EM 4 N_MU 2
utilization_linker_resolve_small = 25
# The lanes at a smaller region still (4 tracks, 4 hadronic and 2 EM clusters, 1 muon; 74,548 and 70,475 cells
# with the resolve stage's 8, 6, 4 and 2), through wrappers that bring out only the configuration fields they read
unit_linker_lane_small = dpf_linker_lane_flat N_TRK 4 N_HAD 4 N_EM 2 N_MU 1
wrap_linker_lane_small = syn/wrap/dpf_linker_lane_flat.sv
utilization_linker_lane_small = 25
unit_puppi_lane_small = dpf_puppi_lane_flat N_TRK 4 N_HAD 4 N_EM 2 N_MU 1
wrap_puppi_lane_small = syn/wrap/dpf_puppi_lane_flat.sv
# Its 6,714 pins need a die perimeter of 645 um, more than 25% utilization gives (632 um)
utilization_puppi_lane_small = 22

# The weight table, the output frame and the register file's shadow bank take about 2,400, 4,500 and 8,600 pins,
# which at 50% utilization is more than the die edge takes. The register file needs a perimeter of 822 um.
utilization_puppi_weight = 25
utilization_output = 25
utilization_apb_regs = 12

# The event builder's deskew FIFOs and ID vote left 447 routing violations at 50% utilization and a density of 0.60
utilization_event_builder = 35
density_event_builder = 0.45

# Units with interface ports
# These are laid out through a flat-ported wrapper under syn/wrap, named by wrap_<unit> and read after the RTL
unit_link_rx = dpf_link_rx_flat
wrap_link_rx = syn/wrap/dpf_link_rx_flat.sv
unit_output = dpf_output_flat
wrap_output = syn/wrap/dpf_output_flat.sv
unit_vertex = dpf_vertex_flat
wrap_vertex = syn/wrap/dpf_vertex_flat.sv
unit_timing = dpf_timing_flat ORBIT_BX 3564
wrap_timing = syn/wrap/dpf_timing_flat.sv
unit_event_builder = dpf_event_builder_flat
wrap_event_builder = syn/wrap/dpf_event_builder_flat.sv
unit_region_route = dpf_region_route_flat N_REGIONS 6
wrap_region_route = syn/wrap/dpf_region_route_flat.sv
unit_apb_regs = dpf_apb_regs_flat N_REGIONS 6 N_TRK 24 N_HAD 16 N_EM 12 N_MU 4 ORBIT_BX 3564
wrap_apb_regs = syn/wrap/dpf_apb_regs_flat.sv

# Track finder units, read from the track finder's file list
unit_tf_hough_column = dpf_tf_hough_column N_PHI 32
list_tf_hough_column = rtl/dpf_tf.f
unit_tf_hough_stub = dpf_tf_hough_stub N_QPT 16 N_PHI 32
list_tf_hough_stub = rtl/dpf_tf.f
unit_tf_hough_count = dpf_tf_hough_count WIDTH 256 COUNT_W 11 TAG_W 2
list_tf_hough_count = rtl/dpf_tf.f
unit_tf_fit_lane = dpf_tf_fit_lane_flat N_QPT 16 N_PHI 32
list_tf_fit_lane = rtl/dpf_tf.f
wrap_tf_fit_lane = syn/wrap/dpf_tf_fit_lane_flat.sv
unit_tf_readout = dpf_tf_readout_flat N_COLUMNS 8 N_PHI 32 FIRST_COLUMN 7 DESCENDING 1
list_tf_readout = rtl/dpf_tf.f
wrap_tf_readout = syn/wrap/dpf_tf_readout_flat.sv
# The readout lane reads the cells of its 8 columns on 21,896 ports, about ten times what the edge of a die of its
# size can place, so make pnr lays it out with 2 columns; the walk over 32 rows and the candidate path are unchanged
unit_tf_readout_2col = dpf_tf_readout_flat N_COLUMNS 2 N_PHI 32 FIRST_COLUMN 1 DESCENDING 1
list_tf_readout_2col = rtl/dpf_tf.f
wrap_tf_readout_2col = syn/wrap/dpf_tf_readout_flat.sv
utilization_tf_readout_2col = 3
unit_tf_stub_store = dpf_tf_stub_store_flat N_STUBS 64
list_tf_stub_store = rtl/dpf_tf.f
wrap_tf_stub_store = syn/wrap/dpf_tf_stub_store_flat.sv
unit_tf_output = dpf_tf_output_flat
list_tf_output = rtl/dpf_tf.f
wrap_tf_output = syn/wrap/dpf_tf_output_flat.sv
# The output FIFO becomes the platform's 128 x 64 register file, which the flow would refuse as an 8,192-bit memory
macros_tf_output = fakeregfile_128x64
# The register file macro is 33.6 um tall, more than the side of a core at 50% utilization
utilization_tf_output = 20
unit_tf_status = dpf_tf_status_flat
list_tf_status = rtl/dpf_tf.f
wrap_tf_status = syn/wrap/dpf_tf_status_flat.sv
# The whole track finder at its default build, with both output FIFOs as register file macros
unit_tf_top = dpf_tf_top N_QPT 16 N_PHI 32 N_STUBS 64 ORBIT_BX 3564
list_tf_top = rtl/dpf_tf.f
macros_tf_top = fakeregfile_128x64
unit_tf_config = dpf_tf_config_flat N_QPT 16 N_PHI 32 N_STUBS 64 ORBIT_BX 3564
list_tf_config = rtl/dpf_tf.f
wrap_tf_config = syn/wrap/dpf_tf_config_flat.sv

# The whole calorimeter trigger at its default build, with the three output FIFOs as register file macros
unit_calo_top = dpf_calo_top N_ETA 32 N_CORE 8 N_JETS 12 OUT_DELAY 199 ORBIT_BX 3564
list_calo_top = rtl/dpf_calo.f
macros_calo_top = fakeregfile_128x64

# Track finder units for layout
# The whole stub store is past 40,000 cells even at 16 stubs, so one layer stands for the six identical ones. Its
# wrapper ties the other layers off, which synthesis removes only with the hierarchy flattened.
unit_tf_stub_store_layer = dpf_tf_stub_store_layer_flat N_STUBS 16
list_tf_stub_store_layer = rtl/dpf_tf.f
wrap_tf_stub_store_layer = syn/wrap/dpf_tf_stub_store_layer_flat.sv
hierarchical_tf_stub_store_layer = 0
# The fit lane by its stages and the configuration's register file and commit engine at the track finder's
# parameters. The residual and chi-squared stages are laid out whole, the solve stage in its two parts, and the
# register file and commit engine at 16 words as the shared units above.
unit_tf_fit_residual = dpf_tf_fit_residual_flat N_QPT 16 N_PHI 32
list_tf_fit_residual = rtl/dpf_tf.f
wrap_tf_fit_residual = syn/wrap/dpf_tf_fit_residual_flat.sv
unit_tf_fit_solve = dpf_tf_fit_solve_flat N_QPT 16 N_PHI 32
list_tf_fit_solve = rtl/dpf_tf.f
wrap_tf_fit_solve = syn/wrap/dpf_tf_fit_solve_flat.sv
# The solve stage in its two parts, split at the weight register
unit_tf_fit_weights = dpf_tf_fit_weights_flat N_QPT 16 N_PHI 32
list_tf_fit_weights = rtl/dpf_tf.f
wrap_tf_fit_weights = syn/wrap/dpf_tf_fit_weights_flat.sv
# Both banks' weight tables come in on 16,896 ports for 3,256 um^2 of cells. With the platform's two pin layers
# that needed a die of 467 um a side at 1.5% utilization, whose clock tree of 8 to 9 buffers left 583 input
# paths short of hold by up to 535 ps after the hold repair's buffer limit. Pins on M4, M5, M6 and M7 one track apart
# fit the ports on a die of 167 um a side.
utilization_tf_fit_weights = 12
pin_layers_tf_fit_weights = M4 M5 M6 M7
unit_tf_fit_sums = dpf_tf_fit_sums_flat
list_tf_fit_sums = rtl/dpf_tf.f
wrap_tf_fit_sums = syn/wrap/dpf_tf_fit_sums_flat.sv
unit_tf_fit_chi2 = dpf_tf_fit_chi2_flat N_QPT 16 N_PHI 32
list_tf_fit_chi2 = rtl/dpf_tf.f
wrap_tf_fit_chi2 = syn/wrap/dpf_tf_fit_chi2_flat.sv
unit_tf_format = dpf_tf_format_flat QC_STAGE 10
list_tf_format = rtl/dpf_tf.f
wrap_tf_format = syn/wrap/dpf_tf_format_flat.sv
unit_tf_apb_regs = dpf_tf_apb_regs_flat N_QPT 16 N_PHI 32 N_STUBS 64 ORBIT_BX 3564
list_tf_apb_regs = rtl/dpf_tf.f
wrap_tf_apb_regs = syn/wrap/dpf_tf_apb_regs_flat.sv
unit_tf_commit_engine = dpf_tf_commit_engine_flat N_QPT 16
list_tf_commit_engine = rtl/dpf_tf.f
wrap_tf_commit_engine = syn/wrap/dpf_tf_commit_engine_flat.sv

ifneq ($(UNIT),)
  ifeq ($(unit_$(UNIT)),)
    $(error unknown UNIT $(UNIT))
  endif
  export DESIGN_NAME = $(firstword $(unit_$(UNIT)))
  export DESIGN_NICKNAME = $(UNIT)
  export VERILOG_TOP_PARAMS = $(wordlist 2,$(words $(unit_$(UNIT))),$(unit_$(UNIT)))
  ifneq ($(list_$(UNIT)),)
    export VERILOG_FILES = $(addprefix $(abspath $(SYN_DIR)..)/,$(shell $(SYN_DIR)../scripts/filelist.sh $(list_$(UNIT))))
  endif
  export VERILOG_FILES += $(addprefix $(abspath $(SYN_DIR)..)/,$(wrap_$(UNIT)))
  # A unit with many ports and few cells needs a larger die to place its pins
  ifneq ($(utilization_$(UNIT)),)
    export CORE_UTILIZATION = $(utilization_$(UNIT))
  endif
  ifneq ($(density_$(UNIT)),)
    export PLACE_DENSITY = $(density_$(UNIT))
  endif
  # Pin layers and spacing for a unit whose ports would otherwise need a die far larger than its cells
  ifneq ($(pin_layers_$(UNIT)),)
    export IO_PLACER_H = $(word 1,$(pin_layers_$(UNIT))) $(word 3,$(pin_layers_$(UNIT)))
    export IO_PLACER_V = $(word 2,$(pin_layers_$(UNIT))) $(word 4,$(pin_layers_$(UNIT)))
    export PLACE_PINS_ARGS = -min_distance 1 -min_distance_in_tracks
  endif
  ifneq ($(hierarchical_$(UNIT)),)
    export SYNTH_HIERARCHICAL = $(hierarchical_$(UNIT))
  endif
  ifneq ($(macros_$(UNIT)),)
    export SYNTH_SLANG_ARGS = -D DPF_ASAP7_MACROS
    export ADDITIONAL_LEFS = $(foreach macro,$(macros_$(UNIT)),$(PLATFORM_DIR)/lef/$(macro).lef)
    export ADDITIONAL_LIBS = $(foreach macro,$(macros_$(UNIT)),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
  endif
endif
