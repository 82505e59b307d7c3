rtl/common/ib_secded_pkg.sv
rtl/common/ib_rst_sync.sv
rtl/common/ib_rst_sync_guard.sv
rtl/common/ib_sync_2ff.sv
rtl/common/ib_sync_pulse.sv
rtl/common/ib_sync_handshake.sv
rtl/common/ib_fifo_async.sv
rtl/common/ib_fifo.sv
rtl/common/ib_skid_buffer.sv
rtl/common/ib_arb_rr.sv
rtl/common/ib_arb_fixed.sv
rtl/common/ib_find_first.sv
rtl/common/ib_secded_enc.sv
rtl/common/ib_secded_dec.sv
rtl/common/ib_parity.sv
rtl/common/ib_ram_1p.sv
rtl/common/ib_ram_1r1w.sv
rtl/common/ib_clk_gate.sv
