`verilator_config

// Packages hold the widths, record layouts and register offsets of every unit and both builds,
// so a build need not use each constant.
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
