// ib_lsu_resv: the LR reservation of the load-store unit, on one DTCM word.
//
// Set by an LR that answers without a fault; cleared by an SC (whatever its outcome), by a core
// store or AMO write to the reserved word, by an AXI-slave write to the word's 8-byte block
// (the DTCM's write snoop, its granule) and by a flush. The word register follows an LR's
// address from registers alone (not from its answer): the LR either answers and sets the
// reservation, or faults or is flushed, which clears it. An AXI write accepted in the cycle of
// the LR's word comes after the LR's read in the TCM's order, and so does one accepted in the
// cycle before its corrected answer: either leaves the reservation clear.
// Latency: the reservation changes at the clock edge after its event. Handshakes: none.
module ib_lsu_resv (
  // ---------------------------------------------------------------- clock and reset
  input  logic        clk_i,             // core clock
  input  logic        rst_ni,            // asynchronous reset, active low
  // ---------------------------------------------------------------- operation of the unit
  input  logic [31:2] word_i,            // word address of the operation
  input  logic        lr_state_i,        // an LR's word arrives or is answered now
  input  logic        lr_fix_i,          // the LR answers its corrected word now
  input  logic        lr_done_i,         // the LR answers without a fault now
  input  logic        clear_i,           // SC answers, store to the word, AMO write, flush
  // ---------------------------------------------------------------- DTCM write snoop
  input  logic        snoop_valid_i,     // an AXI-slave write to DTCM, granted now or last cycle
  input  logic [31:3] snoop_block_i,     // its 8-byte block
  // ---------------------------------------------------------------- state
  output logic        resv_ok_o,         // the reservation is on the operation's word
  output logic        snoop_hit_word_o   // the snoop hits the operation's block now
);
  logic        valid_q;
  logic        valid_d;
  logic [31:2] word_q;
  logic        snoop_hit_resv;
  logic        snoop_fix_q;             // the snoop hit in the cycle before a corrected answer

  assign resv_ok_o = valid_q && (word_q == word_i);
  assign snoop_hit_resv = snoop_valid_i && (snoop_block_i == word_q[31:3]);
  assign snoop_hit_word_o = snoop_valid_i && (snoop_block_i == word_i[31:3]);

  always_comb begin
    valid_d = valid_q;
    if (lr_done_i) begin
      valid_d = !snoop_hit_word_o && !(lr_fix_i && snoop_fix_q);
    end else if (clear_i || snoop_hit_resv) begin
      valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      snoop_fix_q <= 1'b0;
    end else begin
      valid_q <= valid_d;
      snoop_fix_q <= snoop_hit_word_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lr_state_i) begin
      word_q <= word_i;
    end
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The reservation is set only by an LR that answers, on that LR's word.
  a_resv_set_by_lr :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !valid_q ##1 valid_q |-> $past(
    lr_done_i
  ) && (word_q == $past(
    word_i
  )))
  else $error("ib_lsu_resv: reservation set without an LR");
  // A snoop of the reserved block always clears it.
  a_resv_snoop_clears :
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_hit_resv && !lr_done_i |=> !valid_q)
  else $error("ib_lsu_resv: a DMA write to the reserved block left the reservation");
`endif

endmodule
