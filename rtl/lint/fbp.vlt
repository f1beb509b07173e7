`verilator_config

// the package's constants serve every unit, and a unit linted alone reads only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/fbp_pkg.sv"
