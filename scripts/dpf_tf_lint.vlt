`verilator_config
// Track finder lint waivers

// X_W names the width of a fitted x (q/pT) in the package for the reference model and the tests, and the fit lane
// sizes its own x values from the fit widths.
lint_off -rule UNUSEDPARAM -file "*rtl/dpf_tf_pkg.sv" -match "*'X_W'*"
