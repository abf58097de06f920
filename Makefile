# Dahlia-PF build, lint and test entry points
SHELL := /bin/bash
export TMPDIR ?= /tmp
export LC_ALL := C

BUILD ?= build
export JOBS ?= $(shell nproc)
PYTHON ?= python3

# Shipped builds: name:regions:tracks
BUILDS := default:6:24 r4:4:24 r5:5:24 r7:7:24 r8:8:24 r9:9:24 t16:6:16 t32:6:32

# Track finder builds: tf_name:n_qpt:n_phi:n_stubs
TF_BUILDS := tf_default:16:32:64 tf_q8:8:32:64 tf_q32:32:32:64 tf_p16:16:16:64 tf_p64:16:64:64 tf_s16:16:32:16

# Calorimeter trigger builds: calo_name:n_eta:n_core:n_jets:out_delay
CALO_BUILDS := calo_default:32:8:12:199 calo_e16:16:8:12:199 calo_c4:32:4:12:199 calo_dmin:32:8:12:142 \
  calo_j4:32:8:4:199

.PHONY: all lint test elab tables unit top weight regs model-test coverage formal mutants synth pnr gl clean

all: lint test elab

tables:
	$(PYTHON) scripts/gen_tables.py rtl/dpf_tables_pkg.sv
	$(PYTHON) scripts/gen_tf_tables.py rtl/dpf_tf_tables_pkg.sv
	$(PYTHON) scripts/gen_calo_tables.py rtl/dpf_calo_tables_pkg.sv
	git diff --exit-code rtl/dpf_tables_pkg.sv rtl/dpf_tf_tables_pkg.sv rtl/dpf_calo_tables_pkg.sv

lint:
	scripts/lint.sh $(BUILD)/results/lint $(BUILDS) $(TF_BUILDS) $(CALO_BUILDS)

elab:
	scripts/elab.sh $(BUILD)/elab
	scripts/elab.sh $(BUILD)/elab_tf dpf_tf_top rtl/dpf_tf.f
	scripts/elab.sh $(BUILD)/elab_calo dpf_calo_top rtl/dpf_calo.f

regs:
	dv/tests/regs/run.sh

model-test:
	$(PYTHON) -m unittest discover -s dv/model -p 'test_*.py'

unit:
	scripts/run_tests.sh $(BUILD) unit

coverage:
	scripts/run_coverage.sh $(BUILD)/coverage

formal:
	scripts/run_formal.sh $(BUILD)/formal

top:
	scripts/run_tests.sh $(BUILD) top

weight:
	$(PYTHON) dv/model/weight_accuracy.py

test:
	scripts/run_tests.sh $(BUILD)

# Dahlia-PF's table, then the track finder's and the calorimeter trigger's; each runs even when one before
# fails. The baselines run in the test build folder, whose builds they share.
mutants:
	status=0; \
	MUTANT_PROVED=mutants/proved.txt MUTANT_BASE_BUILD=$(BUILD) scripts/run_mutants.sh $(BUILD)/mutants || status=1; \
	MUTANT_TABLE=mutants/tf_table.csv MUTANT_WAIVERS=mutants/tf_waivers.csv MUTANT_PROVED=mutants/tf_proved.txt \
	  MUTANT_BASE_BUILD=$(BUILD) scripts/run_mutants.sh $(BUILD)/mutants_tf || status=1; \
	MUTANT_TABLE=mutants/calo_table.csv MUTANT_WAIVERS=mutants/calo_waivers.csv MUTANT_PROVED=mutants/calo_proved.txt \
	  MUTANT_BASE_BUILD=$(BUILD) scripts/run_mutants.sh $(BUILD)/mutants_calo || status=1; \
	exit $$status

# Full default build, or one unit of syn/config.mk with UNIT=name
synth:
	UNIT=$(UNIT) syn/run_synth.sh $(BUILD)/synth

# Units laid out by make pnr, one at a time (names from syn/config.mk): Dahlia-PF's, then the track finder's
PNR_UNITS ?= crc32 deskew_fifo region_sorter region_route vertex timing link_rx linker_dist puppi_term puppi_sum \
  puppi_weight output event_builder commit_engine apb_regs_w16 linker_resolve_small sort_merge_small sort_rank_small \
  linker_lane_small puppi_lane_small tf_hough_count tf_hough_stub tf_hough_column tf_format tf_stub_store_layer \
  tf_output tf_status tf_readout_2col tf_fit_residual tf_fit_weights tf_fit_sums tf_fit_chi2

pnr:
	syn/pnr.sh $(BUILD)/pnr $(PNR_UNITS)

# Gate-level checks of the netlist from make synth, Dahlia-PF's or with BLOCK=tf the track finder's (UNIT=tf_top)
BLOCK ?= dpf
gl_design_dpf = dpf_top
gl_design_tf = tf_top
gl_work_dpf = $(BUILD)/gl
gl_work_tf = $(BUILD)/gl_tf
GL_NETLIST ?= $(BUILD)/synth/results/asap7/$(gl_design_$(BLOCK))/base/1_2_yosys.v

gl:
	@test -n "$(gl_work_$(BLOCK))" || { echo "ERROR: BLOCK must be dpf or tf"; exit 2; }
	BLOCK=$(BLOCK) dv/gl/run_gl.sh $(GL_NETLIST) $(gl_work_$(BLOCK))

clean:
	rm -rf $(BUILD)
