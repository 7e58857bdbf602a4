`verilator_config
// Lint waivers for the shipped build. Every waiver gives its reason.

// Address-field helpers take the whole address and return one field.
lint_off -rule UNUSEDSIGNAL -file "*cou_pkg.sv" -match "Bits of function variable are not used*"

