`verilator_config

// every build uses a subset of the shared package constants
lint_off -rule UNUSEDPARAM -file "*/hmp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/hmp_coef_pkg.sv"
