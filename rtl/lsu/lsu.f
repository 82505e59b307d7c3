rtl/lsu/ib_lsu_pkg.sv
rtl/lsu/ib_lsu_decode.sv
rtl/lsu/ib_lsu_amo.sv
rtl/lsu/ib_store_buffer.sv
rtl/lsu/ib_lsu_port_sel.sv
rtl/lsu/ib_lsu_dc_sel.sv
rtl/lsu/ib_lsu_dc.sv
rtl/lsu/ib_lsu_pend.sv
rtl/lsu/ib_lsu_resv.sv
rtl/lsu/ib_lsu_io.sv
rtl/lsu/ib_lsu_side.sv
rtl/lsu/ib_lsu_fsm.sv
rtl/lsu/ib_lsu_rsp.sv
rtl/lsu/ib_lsu.sv
