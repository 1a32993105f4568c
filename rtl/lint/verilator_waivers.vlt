`verilator_config

// The reorder buffer takes the whole completion record but stores only the
// result and its slot. The other fields serve the key buffer and the scheduler.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pac_result_rob.sv" -match "*'bm_complete_rb0'*"

// Pipeline depths that only the bound checkers and the testbenches read. The
// lint builds hold no checker, so these have no reader there.
lint_off -rule UNUSEDPARAM -file "*rtl/pac_pkg.sv" -match "*'GrantToKs0'*"
lint_off -rule UNUSEDPARAM -file "*rtl/pac_pkg.sv" -match "*'Ks0ToIx0'*"
lint_off -rule UNUSEDPARAM -file "*rtl/pac_pkg.sv" -match "*'Ix0ToBk0'*"
lint_off -rule UNUSEDPARAM -file "*rtl/pac_pkg.sv" -match "*'Bk0ToRb0'*"
lint_off -rule UNUSEDPARAM -file "*rtl/pac_pkg.sv" -match "*'SpillLatency'*"
lint_off -rule UNUSEDPARAM -file "*rtl/conntrack/pac_ct_pkg.sv" -match "*'HashLatency'*"

// The synchronized reset clears every flop asynchronously and also gates the
// ready outputs of the register and update ports, so that no transfer is
// accepted in reset. It is released on a clock edge, so the synchronous use is
// safe. Verilator sees both uses on the synchronizer's stage vector.
lint_off -rule SYNCASYNCNET -file "*rtl/common/pac_reset_sync.sv" -match "*stage_q*"

// Bound checkers use the synchronized reset in their disable condition, which
// the linter reports as a mixed synchronous and asynchronous use.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
