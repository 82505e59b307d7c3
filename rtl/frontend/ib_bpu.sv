// ib_bpu: branch prediction of one fetch block per cycle in F1, speculative history and
// return-stack update, repair and training.
//
// Lookup (F1, combinational, no handshake): BTB set and gshare row of the fetch block, whose
// one-hot selects are registered from the next block and the next global history (GHR),
// decoded for both outcomes of fetch_advance_i, which selects last. A slot at or after the
// fetch PC's slot predicts taken when the BTB hits there and the entry is a jump, call or
// return, or a branch whose counter says taken. The first such slot ends the block;
// next_pc_o is its target (the return-stack top for a return), else the next block. A taken
// 32-bit transfer in slot 3 spans into the next block, fetched for its slot 0 only, then the
// target. When the block is sent (fetch_fire_i), and nothing redirects fetch in that cycle,
// the GHR shifts in one bit if a BTB-hit branch lay in the used slots (1 when the block ends
// with a taken branch), a call pushes its return address, a return pops and a coroutine swap
// does both. block_o carries the GHR, return-stack pointer and top entry from before that
// update as the block's checkpoint, and per slot whether a BTB-hit branch precedes it.
// Repair: every backend redirect (mispredict, decode redirect, trap, mret, fence.i) restores
// the GHR, pointer and top entry from redirect_ck_i; a frontend refetch restores them from the
// refetched halfword's checkpoint and predicts nothing in the next block sent. Training uses
// the update registered one cycle: counters of conditional branches, BTB rewrite or allocation.
module ib_bpu #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
) (
  // Clock and reset
  input  logic                            clk_i,
  input  logic                            rst_ni,
  // F1: fetch PC, its sequential next block, and the send strobe
  input  ib_frontend_pkg::half_addr_t     fetch_pc_i,
  input  ib_frontend_pkg::block_addr_t    fetch_next_blk_i,   // fetch block + 1
  input  logic                            fetch_fire_i,
  input  logic                            fetch_advance_i,    // sent, no redirect or refetch
  input  ib_frontend_pkg::block_addr_t    fetch_blk_hold_i,   // next block unless advancing
  // Prediction of the block at fetch_pc_i
  output ib_frontend_pkg::ib_fetch_block_t block_o,
  output ib_frontend_pkg::half_addr_t     next_pc_o,          // fetch PC after this block
  // Redirects of this cycle
  input  logic                            redirect_valid_i,   // from the backend
  input  logic                            redirect_fence_i,   // a fence.i: implies the valid
  input  ib_if_pkg::ib_bp_ck_t            redirect_ck_i,      // state of the correct path
  input  logic                            refetch_valid_i,    // frontend refetch
  input  ib_if_pkg::ib_bp_ck_t            refetch_ck_i,
  input  ib_frontend_pkg::half_addr_t     refetch_pc_i,       // its 32-bit instruction
  // Resolved control transfers
  input  logic                            bp_update_valid_i,
  input  ib_if_pkg::ib_bp_update_t        bp_update_i
);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_frontend_pkg::*;

  localparam int unsigned HistLen = $clog2(Cfg.GshareEntries);
  localparam int unsigned RasPtrBits = (Cfg.RasDepth > 1) ? $clog2(Cfg.RasDepth) : 1;
  localparam int unsigned Slots = FetchHalfwords;
  localparam slot_t LastSlot = slot_t'(Slots - 1);

  if (HistLen > GhrMaxBits || HistLen < 4) begin : g_bad_hist
    $fatal(1, "ib_bpu: log2(GshareEntries) must be 4..%0d, is %0d", GhrMaxBits, HistLen);
  end

  typedef logic [HistLen-1:0] ghr_t;
  typedef logic [RasPtrBits-1:0] ras_ptr_t;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  ghr_t       ghr_q;
  ghr_t       ghr_d;
  ghr_t       ghr_adv;            // next GHR when the block advances fetch
  ghr_t       ghr_hold;           // next GHR otherwise
  logic       span_q;             // the next block ends a transfer started in this one
  half_addr_t span_target_q;
  ghr_t       span_ghr_q;
  ras_ptr_t   span_ras_ptr_q;
  half_addr_t span_ras_top_q;
  logic       no_predict_q;       // predict nothing in the next block sent (after a refetch)
  logic       upd_valid_q;        // registered update for training
  ib_bp_update_t upd_q;
  logic       rm_valid_q;         // remove the BTB entry at rm_pc_q
  half_addr_t rm_pc_q;

  // ---------------------------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------------------------
  block_addr_t blk;
  slot_t       first_slot;
  logic [Slots-1:0] btb_hit;
  logic [Slots-1:0] btb_rvc;
  ib_btb_kind_e [Slots-1:0] btb_kind;
  half_addr_t [Slots-1:0] btb_target;
  logic [Slots-1:0] counter_taken;
  half_addr_t  ras_top;
  ras_ptr_t    ras_ptr;

  logic         btb_train_valid;
  logic         gshare_train_valid;
  logic         gshare_init_busy;   // counters not yet initialized: predict nothing
  ib_btb_kind_e btb_train_kind;

  assign blk = fetch_pc_i[HalfBits-1:SlotBits];
  assign first_slot = fetch_pc_i[SlotBits-1:0];

  ib_btb #(
    .Cfg(Cfg)
  ) u_btb (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .lookup_blk_i  (blk),
    .lookup_next_adv_i(fetch_advance_i),
    .lookup_next_adv_blk_i(next_pc_o[HalfBits-1:SlotBits]),
    .lookup_next_hold_blk_i(fetch_blk_hold_i),
    .slot_hit_o    (btb_hit),
    .slot_rvc_o    (btb_rvc),
    .slot_kind_o   (btb_kind),
    .slot_target_o (btb_target),
    .train_valid_i (btb_train_valid),
    .train_pc_i    (upd_q.pc[31:1]),
    .train_rvc_i   (upd_q.rvc),
    .train_kind_i  (btb_train_kind),
    .train_taken_i (upd_q.taken),
    .train_target_i(upd_q.target[31:1]),
    .remove_valid_i(rm_valid_q),
    .remove_pc_i   (rm_pc_q),
    .flush_i       (redirect_fence_i)
  );

  ib_gshare #(
    .Cfg(Cfg)
  ) u_gshare (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lookup_blk_i (blk),
    .lookup_ghr_i (ghr_q),
    .lookup_next_adv_i(fetch_advance_i),
    .lookup_next_adv_blk_i(next_pc_o[HalfBits-1:SlotBits]),
    .lookup_next_adv_ghr_i(ghr_adv),
    .lookup_next_hold_blk_i(fetch_blk_hold_i),
    .lookup_next_hold_ghr_i(ghr_hold),
    .slot_taken_o (counter_taken),
    .train_next_valid_i(bp_update_valid_i && bp_update_i.kind == CFI_BRANCH),
    .train_next_pc_i(bp_update_i.pc[31:1]),
    .train_next_ghr_i(bp_update_i.bp.ghr[HistLen-1:0]),
    .train_valid_i(gshare_train_valid),
    .train_pc_i   (upd_q.pc[31:1]),
    .train_ghr_i  (upd_q.bp.ghr[HistLen-1:0]),
    .train_taken_i(upd_q.taken),
    .init_busy_o  (gshare_init_busy)
  );

  // Per slot: candidate (BTB hit at or after the fetch slot), taken, and the first taken slot.
  logic [Slots-1:0] candidate;
  logic [Slots-1:0] slot_taken;
  logic [Slots-1:0] before_first;  // slot is not after the first taken slot
  slot_mask_t       cond_before;   // a candidate branch lies in an earlier slot
  logic [Slots-1:0] first_taken;   // one-hot: the first taken slot
  half_addr_t [Slots-1:0] slot_next;  // per slot: target if this slot is the first taken
  logic             found;
  slot_t            taken_slot;
  logic             cond_seen;
  logic             taken_rvc;
  ib_btb_kind_e     taken_kind;
  logic             spans;

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      candidate[s] = !no_predict_q && !gshare_init_busy && btb_hit[s] &&
                     slot_t'(s) >= first_slot;
      slot_taken[s] = candidate[s] && (btb_kind[s] != BTB_BRANCH || counter_taken[s]);
    end
  end

  always_comb begin
    found = 1'b0;
    taken_slot = LastSlot;
    for (int s = Slots - 1; s >= 0; s--) begin
      if (slot_taken[s]) begin
        found = 1'b1;
        taken_slot = slot_t'(s);
      end
    end
  end

  always_comb begin
    logic taken_seen;
    taken_seen = 1'b0;
    for (int unsigned s = 0; s < Slots; s++) begin
      before_first[s] = !taken_seen;
      first_taken[s] = slot_taken[s] && !taken_seen;
      taken_seen |= slot_taken[s];
    end
    cond_seen = 1'b0;
    for (int unsigned s = 0; s < Slots; s++) begin
      cond_before[s] = cond_seen;
      cond_seen |= candidate[s] && btb_kind[s] == BTB_BRANCH && before_first[s];
    end
  end

  assign taken_rvc = btb_rvc[taken_slot];
  assign taken_kind = btb_kind[taken_slot];
  assign spans = first_taken[LastSlot] && !btb_rvc[LastSlot];

  // Target: the return-stack top for a return, else the BTB target. The return-stack choice
  // is made per slot, beside the direction lookup, so that only the one-hot AND-OR by the
  // first taken slot follows the priority.
  half_addr_t taken_target;

  always_comb begin
    taken_target = '0;
    for (int unsigned s = 0; s < Slots; s++) begin
      slot_next[s] = (btb_kind[s] == BTB_RET || btb_kind[s] == BTB_COROUTINE) ? ras_top
                                                                               : btb_target[s];
      taken_target |= first_taken[s] ? slot_next[s] : '0;
    end
  end

  // Return address of a call: the halfword after it, in this block or the next one.
  logic [SlotBits:0] after_call;    // slot index past the call, 1..5
  half_addr_t        return_addr;

  assign after_call = {1'b0, taken_slot} + (taken_rvc ? 3'd1 : 3'd2);
  assign return_addr = after_call[SlotBits] ? {fetch_next_blk_i, after_call[SlotBits-1:0]} :
                                              {blk, after_call[SlotBits-1:0]};

  // ---------------------------------------------------------------------------------------------
  // Block summary and next fetch
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    block_o.blk = blk;
    block_o.first_slot = first_slot;
    block_o.icache = 1'b0;   // filled in by ib_fetch_pc
    if (span_q) begin
      // Slot 0 completes the 32-bit transfer started in the previous block.
      block_o.last_slot = '0;
      block_o.taken = 1'b1;
      block_o.target = span_target_q;
      block_o.btb_hit = '0;
      block_o.cond_before = '0;
      block_o.ghr = GhrMaxBits'(span_ghr_q);
      block_o.ras_ptr = RasPtrMaxBits'(span_ras_ptr_q);
      block_o.ras_top = span_ras_top_q;
      next_pc_o = span_target_q;
    end else begin
      block_o.last_slot = !found ? LastSlot :
                          (taken_rvc || spans) ? taken_slot : taken_slot + slot_t'(1);
      block_o.taken = found && !spans;
      block_o.target = taken_target;
      block_o.btb_hit = btb_hit;
      block_o.cond_before = cond_before;
      block_o.ghr = GhrMaxBits'(ghr_q);
      block_o.ras_ptr = RasPtrMaxBits'(ras_ptr);
      block_o.ras_top = ras_top;
      next_pc_o = (found && !spans) ? taken_target : {fetch_next_blk_i, SlotBits'(0)};
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Speculative update, repair and refetch restore. A block that advances fetch (sent, no
  // redirect, no refetch) never meets a restore: the GHR is computed for both outcomes and
  // the late send decision selects last. The checkpoint of a redirect is complete (the
  // backend has applied the instruction's own effect), so a restore is a plain load.
  // ---------------------------------------------------------------------------------------------
  logic speculate;  // the block is sent and nothing redirects fetch this cycle

  assign speculate = fetch_advance_i;

  always_comb begin
    ghr_adv = ghr_q;
    if (!span_q && cond_seen) begin
      ghr_adv = {ghr_q[HistLen-2:0], found && taken_kind == BTB_BRANCH};
    end
  end

  always_comb begin
    ghr_hold = ghr_q;
    if (redirect_valid_i) begin
      ghr_hold = redirect_ck_i.ghr[HistLen-1:0];
    end else if (refetch_valid_i) begin
      ghr_hold = refetch_ck_i.ghr[HistLen-1:0];
    end
  end

  assign ghr_d = speculate ? ghr_adv : ghr_hold;

  // Return stack operations.
  ib_bp_ck_t  restore_ck;
  logic       ras_push;
  logic       ras_pop;

  assign restore_ck = redirect_valid_i ? redirect_ck_i : refetch_ck_i;

  always_comb begin
    ras_push = 1'b0;
    ras_pop = 1'b0;
    if (speculate && !span_q && found) begin
      ras_push = taken_kind == BTB_CALL || taken_kind == BTB_COROUTINE;
      ras_pop = taken_kind == BTB_RET || taken_kind == BTB_COROUTINE;
    end
  end

  ib_ras #(
    .Cfg(Cfg)
  ) u_ras (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .top_o        (ras_top),
    .ptr_o        (ras_ptr),
    .restore_i    (redirect_valid_i || refetch_valid_i),
    .restore_ptr_i(restore_ck.ras_ptr[RasPtrBits-1:0]),
    .restore_top_valid_i(restore_ck.top_valid),
    .restore_top_i(restore_ck.ras_top),
    .push_i       (ras_push),
    .push_addr_i  (return_addr),
    .pop_i        (ras_pop)
  );

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic kill;
  assign kill = redirect_valid_i || refetch_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ghr_q <= '0;
      span_q <= 1'b0;
      no_predict_q <= 1'b0;
      upd_valid_q <= 1'b0;
      rm_valid_q <= 1'b0;
    end else begin
      // Removal of a BTB entry that predicted a transfer where there is none: a mispredict of
      // an instruction that is no control transfer, or a length refetch (one a cycle; the
      // other one recurs if its entry stays).
      rm_valid_q <= (bp_update_valid_i && bp_update_i.kind == CFI_NONE &&
                     bp_update_i.mispredict) || refetch_valid_i;
      ghr_q <= ghr_d;
      upd_valid_q <= bp_update_valid_i && bp_update_i.kind != CFI_NONE;
      if (kill) begin
        span_q <= 1'b0;
        no_predict_q <= refetch_valid_i && !redirect_valid_i;
      end else if (fetch_fire_i) begin
        span_q <= !span_q && spans;
        no_predict_q <= 1'b0;
      end
    end
  end

  // Checkpoint and target of a spanning transfer; the update for training.
  always_ff @(posedge clk_i) begin
    if (fetch_fire_i && !span_q) begin
      span_target_q <= taken_target;
      span_ghr_q <= ghr_q;
      span_ras_ptr_q <= ras_ptr;
      span_ras_top_q <= ras_top;
    end
    if (bp_update_valid_i) begin
      upd_q <= bp_update_i;
    end
    if (bp_update_valid_i && bp_update_i.kind == CFI_NONE && bp_update_i.mispredict) begin
      rm_pc_q <= bp_update_i.pc[31:1];
    end else if (refetch_valid_i) begin
      rm_pc_q <= refetch_pc_i;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Training
  // ---------------------------------------------------------------------------------------------
  assign btb_train_valid = upd_valid_q;
  assign gshare_train_valid = upd_valid_q && upd_q.kind == CFI_BRANCH;

  always_comb begin
    unique case (upd_q.kind)
      CFI_BRANCH: btb_train_kind = BTB_BRANCH;
      CFI_CALL: btb_train_kind = BTB_CALL;
      CFI_RET: btb_train_kind = BTB_RET;
      CFI_COROUTINE: btb_train_kind = BTB_COROUTINE;
      default: btb_train_kind = BTB_JUMP;
    endcase
  end

  // Fields of the registered update that training does not use.
  logic unused_upd;
  assign unused_upd = ^{upd_q.pc[0], upd_q.target[0], upd_q.mispredict, upd_q.bp.taken,
                        upd_q.bp.target, upd_q.bp.btb_hit, upd_q.bp.ras_ptr, upd_q.bp.ghr,
                        upd_q.bp.cond_before, upd_q.bp.ras_top, bp_update_i.pc[0],
                        restore_ck.ghr, restore_ck.ras_ptr};

`ifndef SYNTHESIS
  // The BTB flush of a fence.i comes with its redirect (it is set only on writeback
  // redirects), so it needs no gate by the late redirect valid.
  a_fence_redirects :
  assert property (@(posedge clk_i) disable iff (!rst_ni) redirect_fence_i |-> redirect_valid_i);
  // Fetch advances only when the block is sent and nothing redirects it.
  a_advance_is_fire :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_advance_i == (fetch_fire_i && !redirect_valid_i && !refetch_valid_i));
  a_first_taken_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(first_taken));
  // A spanning transfer is followed by the block that holds its second half.
  a_span_sequential :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       span_q && fetch_fire_i && !kill |-> first_slot == '0);
`endif

endmodule
