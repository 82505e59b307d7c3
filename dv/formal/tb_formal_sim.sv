// tb_formal_sim: the proof harnesses of dv/formal run in Verilator with random inputs.
//
// Instantiates every configuration that the .sby files prove (ib_fifo_formal with and without
// fall-through, ib_arb_rr_formal with N = 16, 8, 4 and 3, ib_tcm_bank_arb_formal with 4 and 2
// banks, ib_store_buffer_formal with 4 and 2 entries, ib_find_first_formal with 256, 64 and 2
// bits) and drives their free inputs with
// $urandom draws after each rising edge, with a reset now and then. The harnesses' properties
// run as concurrent SVA (their `ifndef SYNTHESIS part), beside the cells' own; a failed
// assertion stops the run with an error. The harnesses keep their inputs legal themselves
// (held core requests, commits only of buffered stores), so every draw is free. The vectors of
// the find-first harnesses are drawn sparse as often as dense (empty, one bit, or random bits
// above a random position), so that the lowest set bit falls anywhere, not only near bit 0.
// Prints PASS tb_formal_sim after Cycles cycles.
module tb_formal_sim #(
  parameter int unsigned Cycles = 200000
);
  logic       clk;
  logic       rst_n;
  logic [1:0] fifo_flush;
  logic [1:0] fifo_valid;
  logic [3:0] fifo_data;
  logic [1:0] fifo_ready;
  logic [3:0] arb4_req;
  logic [2:0] arb3_req;
  logic [1:0] arb_advance;
  logic [15:0] arb16_req;
  logic [7:0]  arb8_req;
  logic [1:0]  arb_wide_advance;
  logic [55:0] tarb4_in;     // free inputs of the 4-bank TCM arbiter harness
  logic [29:0] tarb2_in;     // and of the 2-bank one
  logic [1:0]  tarb_enable;
  logic [27:0] sb4_in;       // free inputs of the 4-entry store buffer harness
  logic [27:0] sb2_in;       // and of the 2-entry one
  logic [255:0] ff256_vec;   // vectors of the find-first harnesses
  logic [63:0]  ff64_vec;
  logic [1:0]   ff2_vec;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  ib_fifo_formal #(
    .FallThrough(1'b0)
  ) u_fifo (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (fifo_flush[0]),
    .in_valid_i (fifo_valid[0]),
    .in_data_i  (fifo_data[1:0]),
    .out_ready_i(fifo_ready[0])
  );

  ib_fifo_formal #(
    .FallThrough(1'b1)
  ) u_fifo_ft (
    .clk_i      (clk),
    .rst_ni     (rst_n),
    .flush_i    (fifo_flush[1]),
    .in_valid_i (fifo_valid[1]),
    .in_data_i  (fifo_data[3:2]),
    .out_ready_i(fifo_ready[1])
  );

  ib_arb_rr_formal #(
    .N(4)
  ) u_arb4 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb4_req),
    .advance_i(arb_advance[0])
  );

  ib_arb_rr_formal #(
    .N(3)
  ) u_arb3 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb3_req),
    .advance_i(arb_advance[1])
  );

  ib_arb_rr_formal #(
    .N(16)
  ) u_arb16 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb16_req),
    .advance_i(arb_wide_advance[0])
  );

  ib_arb_rr_formal #(
    .N(8)
  ) u_arb8 (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .req_i    (arb8_req),
    .advance_i(arb_wide_advance[1])
  );

  ib_tcm_bank_arb_formal #(
    .Banks      (4),
    .StarveLimit(3)
  ) u_tarb4 (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .enable_i        (tarb_enable[0]),
    .fetch_valid_i   (tarb4_in[0] || tarb4_in[15]),
    .fetch_mask_i    (tarb4_in[7:4]),
    .core_new_valid_i(tarb4_in[1]),
    .core_new_bank_i (tarb4_in[11:8]),
    .core_urgent_i   (tarb4_in[2] && tarb4_in[3] && tarb4_in[14]),
    .axi_valid_i     (tarb4_in[12]),
    .axi_mask_i      (tarb4_in[19:16]),
    .scrub_valid_i   (tarb4_in[13]),
    .scrub_bank_i    (tarb4_in[23:20]),
    .lock_i          (tarb4_in[27:24] & tarb4_in[31:28]),
    .rmw_i           (tarb4_in[35:32]),
    .plain_i         (tarb4_in[39:36]),
    .single_i        (tarb4_in[43:40] & tarb4_in[47:44]),
    .drop_i          (tarb4_in[51:48] & tarb4_in[55:52])
  );

  ib_tcm_bank_arb_formal #(
    .Banks      (2),
    .StarveLimit(3)
  ) u_tarb2 (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .enable_i        (tarb_enable[1]),
    .fetch_valid_i   (tarb2_in[0]),
    .fetch_mask_i    (tarb2_in[5:4]),
    .core_new_valid_i(tarb2_in[1]),
    .core_new_bank_i (tarb2_in[7:6]),
    .core_urgent_i   (tarb2_in[2] && tarb2_in[3]),
    .axi_valid_i     (tarb2_in[8]),
    .axi_mask_i      (tarb2_in[11:10]),
    .scrub_valid_i   (tarb2_in[9]),
    .scrub_bank_i    (tarb2_in[13:12]),
    .lock_i          (tarb2_in[15:14] & tarb2_in[17:16]),
    .rmw_i           (tarb2_in[19:18]),
    .plain_i         (tarb2_in[21:20]),
    .single_i        (tarb2_in[23:22] & tarb2_in[25:24]),
    .drop_i          (tarb2_in[27:26] & tarb2_in[29:28])
  );

  ib_store_buffer_formal #(
    .Depth(4)
  ) u_sb4 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .enq_valid_i  (sb4_in[0]),
    .enq_itcm_i   (sb4_in[1]),
    .enq_dcache_i (sb4_in[2]),
    .enq_user_i   (sb4_in[3]),
    .enq_word_i   (sb4_in[6:4]),
    .enq_be_i     (sb4_in[10:7]),
    .enq_data_i   (sb4_in[14:11]),
    .commit_req_i (sb4_in[15]),
    .flush_i      (sb4_in[16] && sb4_in[17] && sb4_in[18]),
    .drain_ready_i(sb4_in[19]),
    .lookup_en_i  (sb4_in[20]),
    .lookup_word_i(sb4_in[23:21]),
    .fwd_be_i     (sb4_in[27:24])
  );

  ib_store_buffer_formal #(
    .Depth(2)
  ) u_sb2 (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .enq_valid_i  (sb2_in[0]),
    .enq_itcm_i   (sb2_in[1]),
    .enq_dcache_i (sb2_in[2]),
    .enq_user_i   (sb2_in[3]),
    .enq_word_i   (sb2_in[6:4]),
    .enq_be_i     (sb2_in[10:7]),
    .enq_data_i   (sb2_in[14:11]),
    .commit_req_i (sb2_in[15]),
    .flush_i      (sb2_in[16] && sb2_in[17] && sb2_in[18]),
    .drain_ready_i(sb2_in[19]),
    .lookup_en_i  (sb2_in[20]),
    .lookup_word_i(sb2_in[23:21]),
    .fwd_be_i     (sb2_in[27:24])
  );

  ib_find_first_formal #(
    .Width(256)
  ) u_ff256 (
    .clk_i(clk),
    .vec_i(ff256_vec)
  );

  ib_find_first_formal #(
    .Width(64)
  ) u_ff64 (
    .clk_i(clk),
    .vec_i(ff64_vec)
  );

  ib_find_first_formal #(
    .Width(2)
  ) u_ff2 (
    .clk_i(clk),
    .vec_i(ff2_vec)
  );

  // A vector of Bits (at most 256) low bits: empty, one bit, random bits above a random
  // position, or dense random bits, each a quarter of the draws.
  function automatic logic [255:0] draw_vec(int unsigned bits);
    logic [255:0] dense;
    logic [255:0] above;
    int unsigned pos;
    int unsigned kind;
    for (int w = 0; w < 8; w++) begin
      dense[32*w+:32] = $urandom;
    end
    pos = $urandom_range(0, bits - 1);
    above = ~((256'(1) << pos) - 256'(1));
    kind = $urandom_range(0, 3);
    case (kind)
      0: draw_vec = '0;
      1: draw_vec = 256'(1) << pos;
      2: draw_vec = (dense & above & (dense >> 7)) | (256'(1) << pos);
      default: draw_vec = dense;
    endcase
  endfunction

  task automatic draw();
    fifo_flush = {$urandom_range(0, 31) == 0, $urandom_range(0, 31) == 0};
    fifo_valid = 2'($urandom);
    fifo_data = 4'($urandom);
    fifo_ready = 2'($urandom);
    arb4_req = 4'($urandom);
    arb3_req = 3'($urandom);
    arb_advance = 2'($urandom);
    arb16_req = 16'($urandom);
    arb8_req = 8'($urandom);
    arb_wide_advance = 2'($urandom);
    tarb4_in = 56'({$urandom, $urandom});
    tarb2_in = 30'($urandom);
    // The initializer's done: low for a while after each reset, then high.
    tarb_enable = {$urandom_range(0, 15) == 0, $urandom_range(0, 15) == 0};
    sb4_in = 28'($urandom);
    sb2_in = 28'($urandom);
    ff256_vec = draw_vec(256);
    ff64_vec = 64'(draw_vec(64));
    ff2_vec = 2'(draw_vec(2));
  endtask

  initial begin
    rst_n = 1'b0;
    draw();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned c = 0; c < Cycles; c++) begin
      @(posedge clk);
      #0.5;
      if ($urandom_range(0, 1023) == 0) begin
        rst_n = 1'b0;
        @(posedge clk);
        #0.5;
        rst_n = 1'b1;
      end
      draw();
    end
    $display("PASS tb_formal_sim");
    $finish;
  end
endmodule
