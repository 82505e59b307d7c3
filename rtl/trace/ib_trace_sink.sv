// ib_trace_sink: the trace buffer, a RAM sink of the RISC-V trace control interface.
//
// Writes the packer's words into a one-port SRAM (ib_ram_1p, Bytes / 4 words of 32 bits)
// between the start and limit offsets: the write pointer advances by four bytes per word; at
// the limit it returns to the start and sets the wrap flag (circular mode), or, with
// stop_on_wrap, the sink takes no more words and its writer waits (the encoder then drops and
// counts packets). Software reads the buffer through the data register: a read returns the
// word at the read pointer and advances it (wrapping at the limit like the write pointer).
// Words wait in a two-entry FIFO (word_ready_o from its registers, so that no path runs from
// the register bus into the packer); a register read has priority over the FIFO's write in
// the same cycle, which then waits one cycle.
// Latency: a word is in the RAM two cycles after word_valid_i && word_ready_o at the
// earliest; read data in the cycle after rd_i. Handshakes: word_valid_i/word_ready_o.
module ib_trace_sink #(
  parameter int unsigned  Bytes = 4096,
  localparam int unsigned OffBits = $clog2(Bytes)  // byte offset in the buffer
) (
  // Clock and reset
  input  logic               clk_i,
  input  logic               rst_ni,
  // Words from the packer
  input  logic               word_valid_i,
  input  logic [31:0]        word_i,
  output logic               word_ready_o,
  // Control from the registers
  input  logic               enable_i,        // trRamActive && trRamEnable
  input  logic               stop_on_wrap_i,  // trRamStopOnWrap
  input  logic [OffBits-1:0] start_i,         // trRamStart, word aligned
  input  logic [OffBits:0]   limit_i,         // trRamLimit: the offset after the last word
  input  logic               wp_we_i,         // software writes trRamWPLow
  input  logic               rp_we_i,         // software writes trRamRPLow
  input  logic [31:0]        ptr_wdata_i,     // their write data: offset, wrap flag in bit 0
  input  logic               rd_i,            // software reads trRamData
  // Status and read data to the registers
  output logic [OffBits-1:0] wp_o,
  output logic               wrap_o,
  output logic [OffBits-1:0] rp_o,
  output logic               full_o,          // stopped at the limit (stop_on_wrap)
  output logic [31:0]        rdata_o          // the cycle after rd_i
);
  localparam int unsigned Words = Bytes / 4;

  logic [OffBits-1:0] wp_q;
  logic [OffBits-1:0] rp_q;
  logic               wrap_q;
  logic               full_q;
  logic               write;
  logic [OffBits:0]   wp_next;
  logic [OffBits:0]   rp_next;

  logic        fifo_valid;
  logic [31:0] fifo_word;

  ib_fifo #(
    .data_t(logic [31:0]),
    .Depth (2)
  ) u_word_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (word_valid_i),
    .in_ready_o (word_ready_o),
    .in_data_i  (word_i),
    .out_valid_o(fifo_valid),
    .out_ready_i(write),
    .out_data_o (fifo_word),
    .count_o    ()
  );

  assign write = fifo_valid && enable_i && !full_q && !rd_i;
  assign wp_next = {1'b0, wp_q} + (OffBits + 1)'(4);
  assign rp_next = {1'b0, rp_q} + (OffBits + 1)'(4);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wp_q <= '0;
      wrap_q <= 1'b0;
      full_q <= 1'b0;
    end else if (wp_we_i) begin
      wp_q <= {ptr_wdata_i[OffBits-1:2], 2'b00};
      wrap_q <= ptr_wdata_i[0];
      full_q <= 1'b0;
    end else if (write) begin
      if (wp_next >= limit_i) begin
        wp_q <= start_i;
        wrap_q <= 1'b1;
        full_q <= stop_on_wrap_i;
      end else begin
        wp_q <= wp_next[OffBits-1:0];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rp_q <= '0;
    end else if (rp_we_i) begin
      rp_q <= {ptr_wdata_i[OffBits-1:2], 2'b00};
    end else if (rd_i) begin
      rp_q <= (rp_next >= limit_i) ? start_i : rp_next[OffBits-1:0];
    end
  end

  ib_ram_1p #(
    .Depth(Words),
    .Width(32)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (write || rd_i),
    .we_i   (!rd_i),
    .addr_i (rd_i ? rp_q[OffBits-1:2] : wp_q[OffBits-1:2]),
    .wdata_i(fifo_word),
    .rdata_o(rdata_o)
  );

  assign wp_o = wp_q;
  assign wrap_o = wrap_q;
  assign rp_o = rp_q;
  assign full_o = full_q;

  // Pointer write data beyond the buffer's offsets (a whole-word register write).
  logic unused_wdata;
  assign unused_wdata = ^{ptr_wdata_i[31:OffBits], ptr_wdata_i[1]};

`ifndef SYNTHESIS
  a_wp_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) {1'b0, wp_q} < (OffBits + 1)'(Bytes))
  else $error("ib_trace_sink: write pointer outside the buffer");
  a_no_write_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) full_q |-> !write)
  else $error("ib_trace_sink: write past the limit in stop-on-wrap mode");
  a_word_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) write |-> !$isunknown(fifo_word))
  else $error("ib_trace_sink: unknown word written");
`endif

endmodule
