// ib_realign: eight-halfword realignment buffer; delivers the two oldest instructions.
//
// A shift register of Cfg.RealignHalfwords halfwords, oldest at position 0. Write (F2): the
// used slots of a fetch response (first_slot..last_slot) are appended behind the halfwords
// that remain after this cycle's consumption. Read (same cycle as the instruction queue and
// decode): instruction 0 starts at position 0, instruction 1 right after it; each is 16 or
// 32 bits by its first halfword, and complete when all its halfwords are present, the
// second half of a 32-bit instruction possibly from the next fetch block. Both carry PC, raw
// bits, fault (a faulting first halfword is taken as a 16-bit instruction, so that the fault
// reaches decode at once) and prediction metadata. The queue takes push_cnt_o of them (all
// when it has room) and consumption frees their halfwords. fetch_room_o tells F1 whether the
// block it offers fits when it arrives, counting every block still outstanding and the
// halfwords certain to leave in the next cycle. A 32-bit instruction whose first half ends a
// predicted-taken block (a BTB entry of the wrong length) is never delivered: at position 0
// it raises refetch_valid_o, which flushes the buffer and refetches from its address without
// prediction. Flushed by flush_i (backend redirect) and by its own refetch.
module ib_realign #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  localparam int unsigned IqCountBits = $clog2(Cfg.IqDepth + 1)
) (
  // Clock, reset and flush (backend redirect)
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic                             flush_i,
  // Write: one fetch response (F2)
  input  logic                             wr_valid_i,
  input  ib_frontend_pkg::ib_fetch_block_t wr_block_i,
  input  logic [63:0]                      wr_data_i,
  input  ib_frontend_pkg::slot_mask_t      wr_fault_i,
  output logic                             wr_fits_o,    // wr_block_i fits after this cycle
  // Room for the block F1 offers
  input  ib_frontend_pkg::hw_count_t       fetch_hw_i,   // halfwords it brings at most
  input  ib_frontend_pkg::resv_count_t     resv_hw_i,    // halfwords of outstanding fetches
  input  ib_frontend_pkg::hw_count_t       arrive_hw_i,  // of those, certain to arrive now
  output logic                             fetch_room_o,
  // Two oldest instructions (instr = raw bits, expansion outside)
  output ib_if_pkg::ib_fe_instr_t [1:0]    instr_o,
  output logic [1:0]                       push_cnt_o,   // instructions leaving the buffer
  input  logic [IqCountBits-1:0]           iq_count_i,   // instruction-queue occupancy
  // Refetch after a wrongly predicted length
  output logic                             refetch_valid_o,
  output ib_frontend_pkg::half_addr_t      refetch_pc_o,
  output ib_if_pkg::ib_bp_ck_t             refetch_ck_o   // predictor state before it
);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_frontend_pkg::*;

  localparam int unsigned Hw = Cfg.RealignHalfwords;
  localparam int unsigned OccBits = $clog2(Hw + 1);
  localparam int unsigned Slots = FetchHalfwords;
  localparam int unsigned IqDepth = Cfg.IqDepth;

  if (Hw != 8) begin : g_bad_hw
    $fatal(1, "ib_realign: RealignHalfwords must be 8, is %0d", Hw);
  end
  if (IqDepth < 2 || IqDepth > 7) begin : g_bad_iq
    $fatal(1, "ib_realign: IqDepth must be 2..7, is %0d", IqDepth);
  end

  typedef logic [OccBits-1:0] occ_t;

  ib_halfword_t      hw_q[Hw];
  ib_halfword_ctrl_t ctrl_q[Hw];
  occ_t              occ_q;
  ib_halfword_t      hw_d[Hw];
  ib_halfword_ctrl_t ctrl_d[Hw];
  occ_t              occ_d;

  // A halfword that starts a 32-bit instruction. A faulting halfword is taken as 16 bits.
  function automatic logic is_long(logic long_start, logic fault);
    return long_start && !fault;
  endfunction

  // Instruction record from its first halfword a and, for 32 bits, its second halfword b.
  function automatic ib_fe_instr_t make_instr(ib_halfword_t a, ib_halfword_ctrl_t ca,
                                              logic [15:0] b_data, half_addr_t b_pc,
                                              half_addr_t b_target, logic b_taken, logic b_fault);
    ib_fe_instr_t r;
    logic long_instr;
    long_instr = is_long(ca.long_start, ca.fault);
    r.pc = {a.pc, 1'b0};
    r.raw = long_instr ? {b_data, a.data} : {16'b0, a.data};
    r.instr = r.raw;
    r.rvc = !long_instr;
    r.rvc_illegal = 1'b0;
    r.fault = (ca.fault || (long_instr && b_fault)) ? FE_FAULT_ACCESS : FE_FAULT_NONE;
    r.fault_tval = ca.fault ? {a.pc, 1'b0} : {b_pc, 1'b0};
    r.bp.taken = long_instr ? b_taken : ca.taken;
    r.bp.target = long_instr ? {b_target, 1'b0} : {a.target, 1'b0};
    r.bp.btb_hit = a.btb_hit;
    r.bp.ghr = a.ghr;
    r.bp.cond_before = a.cond_before;
    r.bp.ras_ptr = a.ras_ptr;
    r.bp.ras_top = a.ras_top;
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // The two oldest instructions
  // ---------------------------------------------------------------------------------------------
  logic       long0;
  logic       long1;
  logic       have0;
  logic       complete0;
  logic       complete1;
  logic       wrong_len0;     // 32-bit instruction whose first half ends a taken block
  logic       wrong_len1;
  logic       ok0;
  logic       ok1;
  logic [2:0] start1;         // position of instruction 1: 1 or 2
  logic [2:0] end1;           // position after instruction 1: 2..4
  ib_halfword_t      hw1a;
  ib_halfword_t      hw1b;
  ib_halfword_ctrl_t ctrl1a;
  ib_halfword_ctrl_t ctrl1b;

  assign long0 = is_long(ctrl_q[0].long_start, ctrl_q[0].fault);
  assign have0 = occ_q != '0;
  assign complete0 = (occ_q >= occ_t'(2)) || (have0 && !long0);
  assign wrong_len0 = have0 && long0 && ctrl_q[0].taken;
  assign ok0 = complete0 && !wrong_len0;

  assign start1 = long0 ? 3'd2 : 3'd1;
  assign hw1a = long0 ? hw_q[2] : hw_q[1];
  assign ctrl1a = long0 ? ctrl_q[2] : ctrl_q[1];
  assign hw1b = long0 ? hw_q[3] : hw_q[2];
  assign ctrl1b = long0 ? ctrl_q[3] : ctrl_q[2];
  assign long1 = is_long(ctrl1a.long_start, ctrl1a.fault);
  assign end1 = start1 + (long1 ? 3'd2 : 3'd1);
  assign complete1 = occ_q >= occ_t'(end1);
  assign wrong_len1 = long1 && ctrl1a.taken;
  assign ok1 = ok0 && complete1 && !wrong_len1;

  assign instr_o[0] = make_instr(hw_q[0], ctrl_q[0], hw_q[1].data, hw_q[1].pc, hw_q[1].target,
                                ctrl_q[1].taken, ctrl_q[1].fault);
  assign instr_o[1] = make_instr(hw1a, ctrl1a, hw1b.data, hw1b.pc, hw1b.target, ctrl1b.taken,
                                ctrl1b.fault);

  // Instructions leaving the buffer: all available ones that the queue can hold.
  logic [2:0] iq_free;
  logic [2:0] consumed;       // halfwords leaving, 0..4

  assign iq_free = 3'(IqDepth) - 3'(iq_count_i);

  always_comb begin
    push_cnt_o = 2'd0;
    if (ok1 && iq_free >= 3'd2) begin
      push_cnt_o = 2'd2;
    end else if (ok0 && iq_free != 3'd0) begin
      push_cnt_o = 2'd1;
    end
  end

  always_comb begin
    unique case (push_cnt_o)
      2'd1: consumed = start1;
      2'd2: consumed = end1;
      default: consumed = 3'd0;
    endcase
  end

  // Refetch: the oldest halfword ends a taken block but starts a 32-bit instruction.
  assign refetch_valid_o = wrong_len0;
  assign refetch_pc_o = hw_q[0].pc;
  // The state before the refetched instruction: its block's history, with the not-taken bit
  // of an earlier BTB-hit branch of the block, and the block's return-stack checkpoint.
  always_comb begin
    refetch_ck_o.ghr = hw_q[0].ghr;
    if (hw_q[0].cond_before) begin
      refetch_ck_o.ghr = {hw_q[0].ghr[GhrMaxBits-2:0], 1'b0};
    end
    refetch_ck_o.ras_ptr = hw_q[0].ras_ptr;
    refetch_ck_o.ras_top = hw_q[0].ras_top;
    refetch_ck_o.top_valid = 1'b1;
  end

  // ---------------------------------------------------------------------------------------------
  // Write of the arriving block behind the remaining halfwords
  // ---------------------------------------------------------------------------------------------
  occ_t              remain;          // halfwords kept, now at positions 0..remain-1
  logic [2:0]        wr_count;        // used slots of the arriving block
  ib_halfword_t      wr_hw[Slots];    // arriving halfwords, packed from first_slot on
  ib_halfword_ctrl_t wr_ctrl[Slots];
  logic              flush;

  assign remain = occ_q - occ_t'(consumed);
  assign wr_count = 3'(wr_block_i.last_slot) - 3'(wr_block_i.first_slot) + 3'd1;
  assign flush = flush_i || refetch_valid_o;

  always_comb begin
    for (int unsigned k = 0; k < Slots; k++) begin
      wr_hw[k] = '0;
      wr_ctrl[k] = '0;
      for (int unsigned s = k; s < Slots; s++) begin
        if (32'(wr_block_i.first_slot) + k == s) begin
          wr_hw[k].data = wr_data_i[16*s+:16];
          wr_hw[k].pc = {wr_block_i.blk, slot_t'(s)};
          wr_hw[k].btb_hit = wr_block_i.btb_hit[s];
          wr_hw[k].target = wr_block_i.target;
          wr_hw[k].cond_before = wr_block_i.cond_before[s];
          wr_hw[k].ghr = wr_block_i.ghr;
          wr_hw[k].ras_ptr = wr_block_i.ras_ptr;
          wr_hw[k].ras_top = wr_block_i.ras_top;
          wr_ctrl[k].long_start = wr_data_i[16*s+:2] == 2'b11;
          wr_ctrl[k].taken = wr_block_i.taken && wr_block_i.last_slot == slot_t'(s);
          wr_ctrl[k].fault = wr_fault_i[s];
        end
      end
    end
  end

  // Position i takes the halfword consumed+i, or arriving halfword i-remain, or holds.
  always_comb begin
    for (int unsigned i = 0; i < Hw; i++) begin
      hw_d[i] = hw_q[i];
      ctrl_d[i] = ctrl_q[i];
      if (occ_t'(i) < remain) begin
        for (int unsigned c = 0; c <= Slots; c++) begin
          if (32'(consumed) == c && i + c < Hw) begin
            hw_d[i] = hw_q[i+c];
            ctrl_d[i] = ctrl_q[i+c];
          end
        end
      end else if (wr_valid_i) begin
        for (int unsigned k = 0; k < Slots; k++) begin
          if (k <= i && 32'(remain) == i - k && 3'(k) < wr_count) begin
            hw_d[i] = wr_hw[k];
            ctrl_d[i] = wr_ctrl[k];
          end
        end
      end
    end
  end

  assign occ_d = flush ? '0 : remain + (wr_valid_i ? occ_t'(wr_count) : '0);
  // For a block without reserved space (I-cache port): it may be written now.
  assign wr_fits_o = 32'(remain) + 32'(wr_count) <= Hw;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      occ_q <= '0;
      for (int unsigned i = 0; i < Hw; i++) begin
        ctrl_q[i] <= '0;
      end
    end else begin
      occ_q <= occ_d;
      for (int unsigned i = 0; i < Hw; i++) begin
        ctrl_q[i] <= ctrl_d[i];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < Hw; i++) begin
      hw_q[i] <= hw_d[i];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Room for the offered block
  // ---------------------------------------------------------------------------------------------
  // The offered block arrives in the next cycle at the earliest, after that cycle's
  // consumption. Safe: remain + outstanding + offered - (halfwords certain to leave next
  // cycle) <= Hw. Certain to leave: the next cycle's instruction 0 when it is complete and the
  // queue has an entry free whatever decode takes, and instruction 1 as well when its length
  // and position are known from halfwords already here, it is complete, and the queue has two
  // entries free. Lengths not yet known count as 16 bits. A wrongly predicted length at the
  // next cycle's position 0 refetches and drops the arriving block, which is safe too.
  // The condition is evaluated in parallel for each possible consumption of this cycle
  // (instructions pushed, halfwords consumed), from registers only, and the case that occurs
  // is selected at the end: the decision feeds the fetch request and must be early.
  localparam int unsigned Cases = 6;
  localparam int unsigned CasePush[Cases] = '{0, 1, 1, 2, 2, 2};
  localparam int unsigned CaseCons[Cases] = '{0, 1, 2, 2, 3, 4};

  logic [4:0]       demand_total;   // occupancy + outstanding + offered halfwords
  logic [3:0]       present_total;  // occupancy + halfwords certain to arrive this cycle
  logic [Cases-1:0] case_room;
  logic [Cases-1:0] case_taken;     // the case that occurs this cycle

  assign demand_total = 5'(occ_q) + 5'(resv_hw_i) + 5'(fetch_hw_i);
  assign present_total = 4'(occ_q) + 4'(arrive_hw_i);

  for (genvar g = 0; g < Cases; g++) begin : g_room
    localparam int unsigned Push = CasePush[g];
    localparam int unsigned Cons = CaseCons[g];
    // Next cycle's instructions 0 and 1, from the halfwords at Cons and after.
    ib_halfword_ctrl_t ctrl0;
    ib_halfword_ctrl_t ctrl1;
    logic known0;
    logic known1;
    logic long0_next;
    logic long1_next;
    logic wrong_len1_next;
    logic free1;                    // the queue has an entry free next cycle, at least
    logic free2;
    logic take0;
    logic take1;
    logic [2:0] len0_next;
    logic [2:0] len1_next;
    logic [4:0] leave;

    assign ctrl0 = ctrl_q[Cons];
    assign known0 = occ_q > occ_t'(Cons);
    assign long0_next = known0 && is_long(ctrl0.long_start, ctrl0.fault);
    assign len0_next = long0_next ? 3'd2 : 3'd1;
    assign ctrl1 = long0_next ? ctrl_q[Cons+2] : ctrl_q[Cons+1];
    assign known1 = long0_next ? (occ_q > occ_t'(Cons + 2)) : (occ_q > occ_t'(Cons + 1));
    assign long1_next = known0 && known1 && is_long(ctrl1.long_start, ctrl1.fault);
    assign wrong_len1_next = long1_next && ctrl1.taken;
    assign len1_next = long1_next ? 3'd2 : 3'd1;

    assign free1 = 32'(iq_count_i) + Push + 1 <= IqDepth;
    assign free2 = 32'(iq_count_i) + Push + 2 <= IqDepth;
    assign take0 = free1 && ((present_total >= 4'(Cons + 2)) ||
                             (present_total >= 4'(Cons + 1) && known0 && !long0_next));
    assign take1 = take0 && free2 && known0 && known1 && !wrong_len1_next &&
                   (present_total >= 4'(Cons) + 4'(len0_next) + 4'(len1_next));
    assign leave = (take0 ? 5'(len0_next) : 5'd0) + (take1 ? 5'(len1_next) : 5'd0);

    // A wrong length at the next cycle's position 0 refetches, which needs no room.
    logic unused_taken0;
    assign unused_taken0 = ctrl0.taken;

    assign case_room[g] = demand_total <= 5'(Hw + Cons) + leave;
    assign case_taken[g] = (32'(push_cnt_o) == Push) && (32'(consumed) == Cons);
  end

  assign fetch_room_o = |(case_room & case_taken);

  // The port a block came from does not matter here.
  // Neither does the metadata of a second halfword, nor the end mark of the next cycle's
  // first halfword (a wrong length there refetches, which needs no room).
  logic unused_fields;
  assign unused_fields = ^{wr_block_i.icache, hw1b.btb_hit, hw1b.ghr, hw1b.ras_ptr,
                           hw1b.cond_before, hw1b.ras_top,
                           ctrl1b.long_start};

`ifndef SYNTHESIS
  // The buffer never overflows: every arriving block finds room.
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   wr_valid_i && !flush |-> 32'(remain) + 32'(wr_count) <= Hw);
  a_occ_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) occ_q <= occ_t'(Hw));
  a_arrive_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ResvBits'(arrive_hw_i) <= resv_hw_i);
  a_push_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ok1 |-> ok0);
  a_first_before_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         wr_valid_i |-> wr_block_i.first_slot
                                                        <= wr_block_i.last_slot);
`endif

endmodule
