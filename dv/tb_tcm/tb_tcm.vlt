// tb_tcm.vlt: Verilator waivers of the TCM bench (dv/tb_tcm, with lint/verilator.vlt for the
// design), each with its reason.
`verilator_config

// The agents drive the interfaces' request and backdoor signals through virtual interfaces,
// and the transaction objects' fields are set through handles in other classes; the driver
// analysis of Verilator follows neither.
lint_off -rule UNDRIVEN -file "*dv/tb_tcm/tb_tcm_*_if.sv"
lint_off -rule UNDRIVEN -file "*dv/tb_tcm/tcm_*.sv"
// Each interface carries its port's whole protocol, read by the monitors through virtual
// interfaces; the configuration and transaction objects' members are read through handles in
// other classes, and int arguments carry a TCM select of which bit 0 is used. Verilator counts
// none of these as uses.
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_tcm/tb_tcm_*_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*dv/tb_tcm/tcm_*.sv"
// Constructors name their arguments after the members they set (this.x = x).
lint_off -rule VARHIDDEN -file "*dv/tb_tcm/tcm_*.sv"

// The clock gets its value at its declaration and toggles in an always block.
lint_off -rule PROCASSINIT -file "*dv/tb_tcm/tb_tcm_top.sv" -match "*'clk'*"
// A random draw ($urandom_range, 32 bits) used as a condition.
lint_off -rule WIDTHTRUNC -file "*dv/tb_tcm/tcm_core_agent.sv" -match "*URANDOMRANGE*"
