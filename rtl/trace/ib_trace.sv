// ib_trace: instruction trace encoder (RISC-V Efficient Trace, branch trace) and trace buffer.
//
// ib_trace_ingress takes the core's retire port (both slots a cycle), ib_trace_encoder runs
// the branch trace algorithm and queues te_inst packets, ib_trace_packer frames them as
// encapsulation packets into 32-bit words and ib_trace_sink writes them into the trace buffer
// (Cfg.TraceBufBytes of SRAM). ib_trace_regs holds the trace control interface registers on
// the system-register bus (doc/trace.rst, doc/registers.rst). The core never waits for trace:
// packets that find the encoder's FIFO full are dropped and counted.
// Latency: a retirement reaches the FIFO two cycles later; a packet reaches the buffer three
// cycles after it leaves the FIFO. Handshakes: the bus target answers in the next cycle.
module ib_trace #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type retire_t = ib_if_pkg::ib_retire_t,
  parameter type sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t
) (
  // Clock and reset
  input  logic          clk_i,
  input  logic          rst_ni,
  // Retire port of the core and the machine timer
  input  retire_t [1:0] retire_i,
  input  logic [63:0]   mtime_i,
  // System-register bus target (trace block)
  input  logic          sysreg_req_valid_i,
  input  sysreg_req_t   sysreg_req_i,
  output sysreg_rsp_t   sysreg_rsp_o
);
  import ib_trace_pkg::*;

  localparam int unsigned Bytes = Cfg.TraceBufBytes;
  localparam int unsigned OffBits = $clog2(Bytes);
  localparam int unsigned FifoDepth = 8;

  logic               tracing;
  logic [1:0]         sync_mode;
  logic [3:0]         sync_max;
  logic               flt_enable;
  logic               flt_priv_en;
  logic [3:0]         flt_priv_mask;
  logic               flt_addr_en;
  logic [31:0]        flt_addr_lo;
  logic [31:0]        flt_addr_hi;
  trace_elem_t [1:0]  elem;
  logic               desc_valid;
  te_desc_t           desc;
  logic               desc_ready;
  logic               enc_idle;
  logic [1:0]         drop;
  logic               word_valid;
  logic [31:0]        word;
  logic               word_ready;
  logic               pack_idle;
  logic               ram_enable;
  logic               ram_stop_on_wrap;
  logic [OffBits-1:0] ram_start;
  logic [OffBits:0]   ram_limit;
  logic               ram_wp_we;
  logic               ram_rp_we;
  logic [31:0]        ram_wdata;
  logic               ram_rd;
  logic [OffBits-1:0] ram_wp;
  logic               ram_wrap;
  logic [OffBits-1:0] ram_rp;
  logic [31:0]        ram_rdata;

  ib_trace_ingress #(
    .retire_t(retire_t)
  ) u_ingress (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .retire_i       (retire_i),
    .tracing_i      (tracing),
    .flt_enable_i   (flt_enable),
    .flt_priv_en_i  (flt_priv_en),
    .flt_priv_mask_i(flt_priv_mask),
    .flt_addr_en_i  (flt_addr_en),
    .flt_addr_lo_i  (flt_addr_lo),
    .flt_addr_hi_i  (flt_addr_hi),
    .elem_o         (elem)
  );

  ib_trace_encoder #(
    .Depth(FifoDepth)
  ) u_encoder (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .elem_i      (elem),
    .time_i      (mtime_i),
    .tracing_i   (tracing),
    .sync_mode_i (sync_mode),
    .sync_max_i  (sync_max),
    .desc_valid_o(desc_valid),
    .desc_o      (desc),
    .desc_ready_i(desc_ready),
    .idle_o      (enc_idle),
    .drop_o      (drop)
  );

  ib_trace_packer u_packer (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .desc_valid_i(desc_valid),
    .desc_i      (desc),
    .desc_ready_o(desc_ready),
    .flush_i     (!tracing && enc_idle),
    .word_valid_o(word_valid),
    .word_o      (word),
    .word_ready_i(word_ready),
    .idle_o      (pack_idle)
  );

  ib_trace_sink #(
    .Bytes(Bytes)
  ) u_sink (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .word_valid_i  (word_valid),
    .word_i        (word),
    .word_ready_o  (word_ready),
    .enable_i      (ram_enable),
    .stop_on_wrap_i(ram_stop_on_wrap),
    .start_i       (ram_start),
    .limit_i       (ram_limit),
    .wp_we_i       (ram_wp_we),
    .rp_we_i       (ram_rp_we),
    .ptr_wdata_i   (ram_wdata),
    .rd_i          (ram_rd),
    .wp_o          (ram_wp),
    .wrap_o        (ram_wrap),
    .rp_o          (ram_rp),
    .full_o        (),
    .rdata_o       (ram_rdata)
  );

  ib_trace_regs #(
    .Bytes       (Bytes),
    .sysreg_req_t(sysreg_req_t),
    .sysreg_rsp_t(sysreg_rsp_t)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .req_valid_i       (sysreg_req_valid_i),
    .req_i             (sysreg_req_i),
    .rsp_o             (sysreg_rsp_o),
    .tracing_o         (tracing),
    .sync_mode_o       (sync_mode),
    .sync_max_o        (sync_max),
    .enc_empty_i       (enc_idle && pack_idle),
    .drop_i            (drop),
    .flt_enable_o      (flt_enable),
    .flt_priv_en_o     (flt_priv_en),
    .flt_priv_mask_o   (flt_priv_mask),
    .flt_addr_en_o     (flt_addr_en),
    .flt_addr_lo_o     (flt_addr_lo),
    .flt_addr_hi_o     (flt_addr_hi),
    .ram_enable_o      (ram_enable),
    .ram_stop_on_wrap_o(ram_stop_on_wrap),
    .ram_start_o       (ram_start),
    .ram_limit_o       (ram_limit),
    .ram_wp_we_o       (ram_wp_we),
    .ram_rp_we_o       (ram_rp_we),
    .ram_wdata_o       (ram_wdata),
    .ram_rd_o          (ram_rd),
    .ram_wp_i          (ram_wp),
    .ram_wrap_i        (ram_wrap),
    .ram_rp_i          (ram_rp),
    .ram_rdata_i       (ram_rdata)
  );

`ifndef SYNTHESIS
  // A register read is a request of the trace block (one at a time, never two in a row).
  a_read_is_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ram_rd |-> sysreg_req_valid_i)
  else $error("ib_trace: buffer read without a register request");
`endif

endmodule
