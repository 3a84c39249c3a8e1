`verilator_config

// every build uses a subset of the shared package constants
lint_off -rule UNUSEDPARAM -file "*/hmp_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/hmp_coef_pkg.sv"

// interface clock and reset serve the bound checkers through the monitor modports
lint_off -rule UNUSEDSIGNAL -file "*/hmp_*_if.sv" -match "*: 'clk'"
lint_off -rule UNUSEDSIGNAL -file "*/hmp_*_if.sv" -match "*: 'rst_n'"

// abort is the name of the phase handshake signal; only the generated C++ renames it
lint_off -rule SYMRSVDWORD -file "*/hmp_*_if.sv" -match "*: 'abort'"
