`verilator_config

// Shared constants: every unit imports the package and uses only part of it
lint_off -rule UNUSEDPARAM -file "*/dln_pkg.sv"

// Solver flip strobe: read by the solver, which is not yet instantiated in the top level
lint_off -rule UNUSEDSIGNAL -file "*/dln_top.sv" -match "*canc_qrd_flip*"
