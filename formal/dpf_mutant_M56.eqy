# Run from the repository root: eqy -f -j 1 -d build/formal/dpf_mutant_M56 formal/dpf_mutant_M56.eqy

# The EM flags of the resolve stage have no reset, so both copies power up with every flop at zero
[gold]
read_slang --no-implicit-memories --top dpf_linker_resolve rtl/dpf_base_pkg.sv rtl/dpf_tables_pkg.sv rtl/dpf_pkg.sv rtl/dpf_linker_resolve.sv
hierarchy -top dpf_linker_resolve
proc
setundef -zero -init

[gate]
! rm -rf build/mutant_gates/M56 && mkdir -p build/mutant_gates/M56/rtl && cp rtl/dpf_linker_resolve.sv build/mutant_gates/M56/rtl/
! python3 scripts/apply_mutant.py apply mutants/table.csv M56 build/mutant_gates/M56
read_slang --no-implicit-memories --top dpf_linker_resolve rtl/dpf_base_pkg.sv rtl/dpf_tables_pkg.sv rtl/dpf_pkg.sv build/mutant_gates/M56/rtl/dpf_linker_resolve.sv
hierarchy -top dpf_linker_resolve
proc
setundef -zero -init

# We keep trk_em_won and trk_em_home unmatched so that both flag sets sit in the partitions of the decisions they
# feed. A matched trk_em_won would be a free input there, high over a stale home flag, and the proof would fail.
[match *]
gold-nomatch trk_em_won
gold-nomatch trk_em_home
gate-nomatch trk_em_won
gate-nomatch trk_em_home

# One partition per signal instead of per bit, about 50 in all
[partition *]
merge /(.*)/ \1

[strategy abc]
use sby
engine abc pdr
