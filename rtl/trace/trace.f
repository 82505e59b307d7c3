rtl/trace/ib_trace_pkg.sv
rtl/trace/ib_trace_ingress.sv
rtl/trace/ib_trace_encoder.sv
rtl/trace/ib_trace_packer.sv
rtl/trace/ib_trace_sink.sv
rtl/trace/ib_trace_regs.sv
rtl/trace/ib_trace.sv
