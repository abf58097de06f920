# Run from the repository root: eqy -f -j 1 -d build/formal/dpf_mutant_M57 formal/dpf_mutant_M57.eqy

# Reduced lane of 2 tracks, 2 hadronic clusters, 1 EM cluster and 1 muon. With eqy's default partitioning the
# lane splits into about 5,500 one-bit partitions even at 4 tracks.
[gold]
read_slang --no-implicit-memories --top dpf_puppi_lane -G N_TRK=2 -G N_HAD=2 -G N_EM=1 -G N_MU=1 rtl/dpf_base_pkg.sv rtl/dpf_tables_pkg.sv rtl/dpf_pkg.sv rtl/dpf_puppi_term.sv rtl/dpf_puppi_sum.sv rtl/dpf_puppi_weight.sv rtl/dpf_puppi_lane.sv
hierarchy -top dpf_puppi_lane
proc

[gate]
! rm -rf build/mutant_gates/M57 && mkdir -p build/mutant_gates/M57/rtl && cp rtl/dpf_puppi_lane.sv build/mutant_gates/M57/rtl/
! python3 scripts/apply_mutant.py apply mutants/table.csv M57 build/mutant_gates/M57
read_slang --no-implicit-memories --top dpf_puppi_lane -G N_TRK=2 -G N_HAD=2 -G N_EM=1 -G N_MU=1 rtl/dpf_base_pkg.sv rtl/dpf_tables_pkg.sv rtl/dpf_pkg.sv rtl/dpf_puppi_term.sv rtl/dpf_puppi_sum.sv rtl/dpf_puppi_weight.sv build/mutant_gates/M57/rtl/dpf_puppi_lane.sv
hierarchy -top dpf_puppi_lane
proc

# One partition per signal, except for the delay lines and the scan counter. Merged, each of those would hold its
# own stages in gold and gate, and abc pdr does not settle that within minutes.
[partition *]
merge /(?!hold_|token_|scan_|record_delay)(.*)/ \1

# SAT settles the small partitions in a fraction of a second each
[strategy sat]
use sat
depth 1
timeout 2

# Distance cuts and weight stage, which SAT takes 10 to 20 s to set up. ABC's structural hashing merges the
# identical cones of gold and gate at once.
[strategy abc]
use sby
engine abc pdr
pin dpf_puppi_lane.cone_pu
pin dpf_puppi_lane.dr2_min
pin dpf_puppi_lane.dz_cut
pin dpf_puppi_lane.gen_neutral.0.u_weight.alpha_floor
pin dpf_puppi_lane.gen_neutral.0.u_weight.inv_rms
pin dpf_puppi_lane.gen_neutral.0.u_weight.median
pin dpf_puppi_lane.gen_neutral.0.u_weight.min_wpt
pin dpf_puppi_lane.gen_neutral.0.u_weight.weight
