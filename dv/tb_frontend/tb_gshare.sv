// tb_gshare: unit test of ib_gshare against a reference table of counters written from
// doc/frontend.rst ("F1: fetch PC and prediction", "Predictor tables"): counter index =
// {block, slot}[log2(GshareEntries)-1:0] XOR history, taken for a counter of 2 or 3, training
// up or down saturating and seen by the lookups from the cycle after it, every counter 1 after
// the initialization walk of GshareEntries / 16 cycles (/ 8 below 32 entries), no prediction
// and no training during the walk. Lookups (both next-cycle candidates, either chosen) and
// trainings (announced a cycle early on train_next_*, as ib_bpu does) are drawn from a few
// blocks and histories, so that trainings of one word in consecutive cycles, lookups of a word
// being trained and trainings at the walk's end are frequent. Configuration ftl
// (+define+TB_FRONTEND_CHANNEL: channel); with +define+IB_ASAP7 the RAMs are the macro models.
// Prints "PASS frontend_gshare[_channel|_asap7]" or "FAIL ..." last.
module tb_gshare;
  import ib_frontend_pkg::*;

`ifdef TB_FRONTEND_CHANNEL
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgChannel;
  localparam string TestName = "frontend_gshare_channel";
`elsif IB_ASAP7
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl;
  localparam string TestName = "frontend_gshare_asap7";
`else
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl;
  localparam string TestName = "frontend_gshare";
`endif
  localparam int unsigned Entries = Cfg.GshareEntries;
  localparam int unsigned HistLen = $clog2(Entries);
  localparam int unsigned WalkCycles = (Entries >= 32) ? Entries / 16 : Entries / 8;
  localparam int unsigned Cycles = 30000;
  localparam int unsigned MaxErrors = 10;

  typedef logic [HistLen-1:0] ghr_t;

  logic        clk;
  logic        rst_n;
  block_addr_t lookup_blk;
  ghr_t        lookup_ghr;
  logic        next_adv;
  block_addr_t adv_blk;
  ghr_t        adv_ghr;
  block_addr_t hold_blk;
  ghr_t        hold_ghr;
  slot_mask_t  slot_taken;
  logic        train_next_valid;
  half_addr_t  train_next_pc;
  ghr_t        train_next_ghr;
  logic        train_next_taken;
  logic        train_valid;
  half_addr_t  train_pc;
  ghr_t        train_ghr;
  logic        train_taken;
  logic        init_busy;

  ib_gshare #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i                 (clk),
    .rst_ni                (rst_n),
    .lookup_blk_i          (lookup_blk),
    .lookup_ghr_i          (lookup_ghr),
    .lookup_next_adv_i     (next_adv),
    .lookup_next_adv_blk_i (adv_blk),
    .lookup_next_adv_ghr_i (adv_ghr),
    .lookup_next_hold_blk_i(hold_blk),
    .lookup_next_hold_ghr_i(hold_ghr),
    .slot_taken_o          (slot_taken),
    .train_next_valid_i    (train_next_valid),
    .train_next_pc_i       (train_next_pc),
    .train_next_ghr_i      (train_next_ghr),
    .train_valid_i         (train_valid),
    .train_pc_i            (train_pc),
    .train_ghr_i           (train_ghr),
    .train_taken_i         (train_taken),
    .init_busy_o           (init_busy)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  logic [1:0]  ref_counter[Entries];
  int unsigned errors;
  int unsigned checks_taken;
  int unsigned same_index_trainings;  // consecutive trainings of one counter

  task automatic error(string what);
    errors++;
    if (errors <= MaxErrors) $display("[%0t] ERROR gshare: %s", $time, what);
  endtask

  // A few blocks and histories, and now and then any.
  function automatic block_addr_t pick_blk();
    if ($urandom % 8 == 0) return block_addr_t'($urandom);
    return block_addr_t'($urandom_range(0, 7)) | (block_addr_t'($urandom_range(0, 1)) << 8);
  endfunction

  function automatic ghr_t pick_ghr();
    if ($urandom % 8 == 0) return ghr_t'($urandom);
    return ghr_t'($urandom_range(0, 3)) << ($urandom_range(0, 1) * 4);
  endfunction

  // The counter index of halfword pc under history ghr; only pc's low HistLen bits enter (the
  // upper bits of the argument are unused by design).
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic int unsigned index_of(half_addr_t pc, ghr_t ghr);
    ghr_t pc_low;
    ghr_t index;
    pc_low = ghr_t'(pc);
    index = pc_low ^ ghr;
    return int'(index);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  initial begin : p_run
    block_addr_t next_blk;
    ghr_t        next_ghr;
    int unsigned last_index;
    bit          last_trained;
    int unsigned index;
    bit          taken_expected;
    errors = 0;
    checks_taken = 0;
    same_index_trainings = 0;
    foreach (ref_counter[i]) ref_counter[i] = 2'd1;
    rst_n = 1'b0;
    lookup_blk = '0;
    lookup_ghr = '0;
    next_adv = 1'b0;
    adv_blk = '0;
    adv_ghr = '0;
    hold_blk = '0;
    hold_ghr = '0;
    train_next_valid = 1'b0;
    train_next_pc = '0;
    train_next_ghr = '0;
    train_next_taken = 1'b0;
    train_valid = 1'b0;
    train_pc = '0;
    train_ghr = '0;
    train_taken = 1'b0;
    next_blk = '0;
    next_ghr = '0;
    last_index = 0;
    last_trained = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      // ---------------------------------------------------------------- this cycle's inputs
      lookup_blk = next_blk;
      lookup_ghr = next_ghr;
      adv_blk = pick_blk();
      adv_ghr = pick_ghr();
      hold_blk = pick_blk();
      hold_ghr = pick_ghr();
      next_adv = $urandom % 2 == 0;
      next_blk = next_adv ? adv_blk : hold_blk;
      next_ghr = next_adv ? adv_ghr : hold_ghr;
      train_valid = train_next_valid;
      train_pc = train_next_pc;
      train_ghr = train_next_ghr;
      train_taken = train_next_taken;
      train_next_valid = $urandom % 4 != 0;
      train_next_pc = {pick_blk(), slot_t'($urandom)};
      train_next_ghr = pick_ghr();
      train_next_taken = $urandom % 2 == 0;
      #3;
      // ---------------------------------------------------------------- outputs
      if (init_busy !== (cycle < WalkCycles)) begin
        error($sformatf("cycle %0d: init_busy_o %b", cycle, init_busy));
      end
      for (int unsigned s = 0; s < ib_pkg::FetchHalfwords; s++) begin
        index = index_of({lookup_blk, slot_t'(s)}, lookup_ghr);
        taken_expected = cycle >= WalkCycles && ref_counter[index][1];
        if (taken_expected) checks_taken++;
        if (slot_taken[s] !== taken_expected) begin
          error($sformatf(
                "cycle %0d: block %h history %h slot %0d: taken %b, expected %b",
                cycle,
                lookup_blk,
                lookup_ghr,
                s,
                slot_taken[s],
                taken_expected
                ));
        end
      end
      // ---------------------------------------------------------------- training at the edge
      if (train_valid && cycle >= WalkCycles) begin
        index = index_of(train_pc, train_ghr);
        if (last_trained && index == last_index) same_index_trainings++;
        if (train_taken && ref_counter[index] != 2'd3) ref_counter[index]++;
        if (!train_taken && ref_counter[index] != 2'd0) ref_counter[index]--;
        last_index = index;
      end
      last_trained = train_valid && cycle >= WalkCycles;
      @(posedge clk);
      #1;
    end
    $display("gshare: %0d cycles, %0d taken slots checked, %0d consecutive trainings of one %s",
             Cycles, checks_taken, same_index_trainings, "counter");
    if (checks_taken < Cycles / 4 || same_index_trainings < 100) begin
      error("too few taken predictions or consecutive trainings of one counter");
    end
    if (errors == 0) $display("PASS %s", TestName);
    else $display("FAIL %s (%0d errors)", TestName, errors);
    $finish;
  end

endmodule
