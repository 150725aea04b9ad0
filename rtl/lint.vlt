`verilator_config

// the package defines the whole register map and every format; each build uses a subset
lint_off -rule UNUSEDPARAM -file "*rtl/bza_pkg.sv"
