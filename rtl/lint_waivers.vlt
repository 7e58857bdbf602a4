`verilator_config
// Lint waivers for the shipped build. Every waiver gives its reason.

// Address-field helpers take the whole address and return one field.
lint_off -rule UNUSEDSIGNAL -file "*cou_pkg.sv" -match "Bits of function variable are not used*"

// Configuration and maintenance read data for the refresh engine, training
// engine and drift tracker, which are not in this release.
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'refresh_en'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'ref_cap'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'train_start'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'drift_period'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'drift_budget'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'maint_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'maint_data'*"

// MRS grant and the in-flight flags are for the training engine and drift
// tracker, which are not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'mrs_grant'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'rd_inflight'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'wr_inflight'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'ref_shadow'*"

// Refresh counter events for the register file, whose counter fields are
// not in this build yet.
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'ref_postpone_inc'*"
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'ref_forced_inc'*"

// The four-state VBA model is an observation output of the row generator.
// Refresh and admission take the pending and refreshing vectors instead.
lint_off -rule UNUSEDSIGNAL -file "*cou_hbmc.sv" -match "*'vba_state'*"
