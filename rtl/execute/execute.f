rtl/execute/ib_alu_clz.sv
rtl/execute/ib_alu_bitmanip.sv
rtl/execute/ib_alu.sv
rtl/execute/ib_branch_unit.sv
rtl/execute/ib_iter_unit_sva.sv
rtl/execute/ib_mul.sv
rtl/execute/ib_mul_iter.sv
rtl/execute/ib_div.sv
rtl/execute/ib_ex_pipe.sv
rtl/execute/ib_ex_stage.sv
rtl/execute/ib_mem_stage.sv
rtl/execute/ib_wb_stage.sv
