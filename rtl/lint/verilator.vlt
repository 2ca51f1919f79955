`verilator_config

// Packages carry whole message sets and register maps, and no single build
// uses every constant in them
lint_off -rule UNUSEDPARAM -file "*_pkg.sv"

// Assertions name the asynchronous reset in their disable iff clause, and
// the linter counts that as a synchronous use of the same net
lint_off -rule SYNCASYNCNET -file "*" -match "*'*rst*'"

// The synchronizer's last stage is the reset of every unit, so the same
// disable iff use makes it look synchronous too
lint_off -rule SYNCASYNCNET -file "*" -match "*'*u_reset_sync.sync_q'"
