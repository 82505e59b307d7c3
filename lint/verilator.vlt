`verilator_config
// Waivers for `verilator --lint-only -Wall`. Each names its reason.

// Assertions use `disable iff (!rst_ni)`: the reset is used both as the asynchronous reset of
// the flops and as the assertion disable, which Verilator reports as SYNCASYNCNET. The waiver
// matches the reset nets only (rst_ni and the synchronized *_rst_n); any other net flopped
// both ways is still reported.
lint_off -rule SYNCASYNCNET -file "*" -match "*rst_n*"
// The reset synchronizer's last register is the reset of its domain, so it is the same net.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ib_rst_sync.sv" -match "*sync_q*"
// The guarded synchronizer's last register is the reset of its domain and also, through its
// data input, releases the guard one edge later (same clock, a timed path).
lint_off -rule SYNCASYNCNET -file "*rtl/common/ib_rst_sync_guard.sv" -match "*rst_q*"

// Packages hold the whole project's constants and address-map helpers; a given unit uses a
// few of them, so unused package parameters and unused configuration fields are expected.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/ib_pkg.sv"

// Outputs that a parent does not need (FIFO fill levels, free-space counts, the response of
// the fetch port that the I-cache will serve) are connected by name with an empty reference on
// purpose, so that the open pin is visible at the instance.
lint_off -rule PINCONNECTEMPTY


// The fault collector's package holds its whole register map and encodings; each module of
// rtl/fault uses a few of them.
lint_off -rule UNUSEDPARAM -file "*rtl/fault/ib_fault_pkg.sv"

// The debug package holds the whole debug register map and CSR numbers; each debug module uses
// a few of them (and the trigger CSRs are used once the trigger unit is built).
lint_off -rule UNUSEDPARAM -file "*rtl/debug/ib_dbg_pkg.sv"
