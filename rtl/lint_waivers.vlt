`verilator_config
// Lint waivers for the shipped build. Every waiver gives its reason.

// Address-field helpers take the whole address and return one field.
lint_off -rule UNUSEDSIGNAL -file "*cou_pkg.sv" -match "Bits of function variable are not used*"

// The four-state VBA model is an observation output of the row generator.
// Refresh and admission take the pending and refreshing vectors instead.
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc_pc.sv" -match "*'vba_state'*"

// The ports' return-space flags are for the row generators, which do not
// take them yet; a RD_row starts at its admission until they do.
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'port_rsv_ok'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'port_promote'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'port_parked'*"
