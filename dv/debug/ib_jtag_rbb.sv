// ib_jtag_rbb: the JTAG pins of the test bench's TAP (ib_jtag_dtm), driven by a debugger
// through OpenOCD's remote_bitbang protocol (dv/debug/ib_rbb_server.cc, DPI-C).
//
// While enable_i is 1, every edge of clk_i (the debug clock) serves the queued TDO reads from
// tdo_i and applies at most one pin write, so TCK runs at most at the debug clock's rate. The
// server is opened by the test (ib_rbb_open); until a client connects, and after the session
// has ended, the pins keep their values. TRST follows the protocol's reset
// commands; SRST is not connected (OpenOCD runs with reset_config none).
// Latency: a pin write reaches the TAP within one debug clock half period.
module ib_jtag_rbb (
  input  logic clk_i,
  input  logic enable_i,
  input  logic tdo_i,
  output logic tck_o,
  output logic tms_o,
  output logic tdi_o,
  output logic trst_no
);
  import "DPI-C" function int ib_rbb_step(
    input bit tdo,
    output bit tck,
    output bit tms,
    output bit tdi,
    output bit trst_n,
    output bit srst_n
  );

  bit tck;
  bit tms;
  bit tdi;
  bit trst_n;
  bit srst_n;
  bit done;

  initial begin
    tck = 1'b0;
    tms = 1'b1;
    tdi = 1'b0;
    trst_n = 1'b1;
    srst_n = 1'b1;
    done = 1'b0;
    forever begin
      @(clk_i);
      if (enable_i && !done) begin
        if (ib_rbb_step(tdo_i, tck, tms, tdi, trst_n, srst_n) < 0) done = 1'b1;
      end
    end
  end

  assign tck_o = tck;
  assign tms_o = tms;
  assign tdi_o = tdi;
  assign trst_no = trst_n;

  logic unused_srst;
  assign unused_srst = srst_n;
endmodule
