`verilator_config
// Waivers for `verilator --lint-only -Wall` on the frontend test bench (with lint/verilator.vlt
// for the design). Each names its reason.

// The classes drive the interface's inputs through the virtual interface; Verilator does not
// count writes from class methods as drivers of interface signals.
lint_off -rule UNDRIVEN -file "*dv/tb_frontend/fe_if.sv"

// Constructors take arguments named after the members they set (this.vif = vif).
lint_off -rule VARHIDDEN -file "*dv/tb_frontend/fe_*.svh"

// Class members read only by other classes or by the report, encoder arguments of which only
// the fields of an encoding are used (immediates without their implied low bit, block and
// word addresses without their offset bits), and instruction records of which a check reads a
// few fields.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_frontend/fe_*.svh"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_frontend/fe_if.sv"

// rtl/common/common.f brings the SECDED package, whose table sizes the frontend does not use.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ib_secded_pkg.sv"
