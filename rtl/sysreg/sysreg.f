rtl/sysreg/ib_sysreg_err_target.sv
rtl/sysreg/ib_sysreg_bus.sv
