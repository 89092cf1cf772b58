`verilator_config

// a unit linted on its own uses only part of each package
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"
