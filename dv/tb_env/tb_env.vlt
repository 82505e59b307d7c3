// tb_env.vlt: Verilator waivers of the unit benches of dv/tb_env, each with its reason.
`verilator_config

// The agents under test drive the interface through a virtual interface, which the driver
// analysis of Verilator does not follow.
lint_off -rule UNDRIVEN -file "*dv/tb/ib_axi_if.sv"
