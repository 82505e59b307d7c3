// tb_common.vlt: Verilator waivers of the common-cell benches (dv/tb_common, with
// lint/verilator.vlt for the design), each with its reason.
`verilator_config

// rtl/common/common.f brings the SECDED package to every cell bench; its table sizes are used
// by the SECDED cells only.
lint_off -rule UNUSEDPARAM -file "*rtl/common/ib_secded_pkg.sv"
// The expected macro of a RAM check (ExpectMacro) applies to the IB_ASAP7 build only; the
// behavioral build of the same check has no macro to compare. The waiver names the file only:
// with a -match on this rule Verilator 5.052 stops with an internal fault.
lint_off -rule UNUSEDPARAM -file "*dv/tb_common/tb_ram_check.sv"
