`verilator_config

// Shared constants: every unit imports the packages and uses only part of them
lint_off -rule UNUSEDPARAM -file "*/dln_*pkg.sv"

// Slot of a subband: the slot depends on the low four bits only, the lane on the top bit
lint_off -rule UNUSEDSIGNAL -file "*/dln_pkg.sv" -match "*subband*"

// Reset synchronizer: the last stage drives the asynchronous resets, the chain itself is data
lint_off -rule SYNCASYNCNET -file "*/dln_rst_sync.sv"
