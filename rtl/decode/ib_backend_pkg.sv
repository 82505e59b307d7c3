// ib_backend_pkg: records passed between the backend stages (decode, issue, execute, memory,
// writeback) and the operand-forwarding helpers they share.
//
// Forwarding: every execute-stage operand is a one-hot select over five sources, the operand
// register (register file read in issue, or the value captured while execute held) and the
// results of the memory and writeback stages of both pipes. The select is computed one cycle
// ahead, from the instructions that will be in memory and writeback in the next cycle, and
// registered with the operand (doc/backend.rst, "Forwarding").
package ib_backend_pkg;

  import ib_if_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Operand sources of the execute stage (bit positions of the one-hot select)
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned FwdSrcs = 5;
  localparam int unsigned FwdReg = 0;  // operand register
  localparam int unsigned FwdMem0 = 1;  // memory stage, slot 0
  localparam int unsigned FwdMem1 = 2;  // memory stage, slot 1
  localparam int unsigned FwdWb0 = 3;  // writeback stage, slot 0
  localparam int unsigned FwdWb1 = 4;  // writeback stage, slot 1

  typedef logic [FwdSrcs-1:0] ib_fwd_sel_t;

  // ---------------------------------------------------------------------------------------------
  // Decoded instruction in the decode-stage register (input of issue)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] pc;
    logic [31:0] raw;           // instruction bits as fetched (16-bit in [15:0] for RVC)
    logic        rvc;
    ib_uop_t     uop;           // register enables cleared when exc is set
    ib_bp_meta_t bp;
    logic        exc;           // fetch fault or illegal encoding, known at decode
    logic [4:0]  exc_cause;
    logic [31:0] exc_tval;
    logic        serial;        // issues alone in slot 0 into a drained pipeline
    logic        solo;          // issues in slot 0 without a partner (BTB alias, CSR read)
    logic        is_mem;        // uses the memory slot (FU_LSU, no exception)
    logic        is_muldiv;     // uses the multiplier or the divider
    logic        is_cfi;        // resolved in execute: FU_BRANCH or predicted taken
    logic        late;          // result known at the end of memory (load, LR, SC, AMO, mul)
  } ib_dec_t;

  // Issued instruction: decode record plus the values issue computes beside the register read.
  typedef struct packed {
    ib_dec_t     dec;
    logic [31:0] br_target;     // pc + imm (branch and jal target)
    logic [31:0] link;          // pc + 2 or pc + 4
    logic        target_miss;   // br_target differs from the predicted target
  } ib_is_slot_t;

  // ---------------------------------------------------------------------------------------------
  // Destination of an instruction in execute, memory or writeback (scoreboard and forwarding)
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic       rd_we;
    logic [4:0] rd;
  } ib_prod_t;

  // ---------------------------------------------------------------------------------------------
  // Instruction record of the memory and writeback stages, one per slot
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] pc;
    logic [31:0] raw;
    logic        rvc;
    logic        rd_we;
    logic [4:0]  rd;
    logic [31:0] result;        // execute result; in writeback the final register value
    logic [31:0] npc;           // architectural next PC after this instruction
    logic        exc;
    logic [4:0]  exc_cause;
    logic [31:0] exc_tval;
    logic        is_lsu;        // sent to the load-store unit
    logic        is_mul;
    logic        late;
    logic        serial;
    logic        csr_we;        // CSR instruction that writes its CSR at retirement
    logic        mret;
    logic        wfi;
    logic        fence_i;
    ib_bp_ck_t   bp_after;      // predictor state after this instruction (restored on a trap)
  } ib_pipe_slot_t;

  // Memory operation of a pair (at most one) in memory: for the triggers and the retire port.
  typedef struct packed {
    ib_lsu_op_e  op;
    ib_size_e    size;
    logic [31:0] addr;
    logic [31:0] wdata;         // store data or AMO operand, in the low bits
  } ib_mem_rec_t;

  // The same operation in writeback, for the retire port: byte enables and written data as the
  // load-store unit formed them (ib_lsu_rsp_t).
  typedef struct packed {
    ib_lsu_op_e  op;
    logic [31:0] addr;
    logic [3:0]  be;            // byte enables of the access, in its lanes
    logic [31:0] wdata;         // written data in its lanes, zero outside be
  } ib_wb_mem_t;

  // CSR write of a CSR instruction (always slot 0): performed at retirement.
  typedef struct packed {
    logic [11:0] addr;
    logic [31:0] wdata;
  } ib_csr_rec_t;

  // ---------------------------------------------------------------------------------------------
  // Forwarding helpers
  // ---------------------------------------------------------------------------------------------
  function automatic logic prod_match(ib_prod_t prod, logic [4:0] rs);
    return prod.valid && prod.rd_we && (prod.rd == rs);
  endfunction

  // Youngest older producer of rs among the next cycle's memory and writeback contents.
  // Slot 1 is younger than slot 0; memory is younger than writeback.
  function automatic ib_fwd_sel_t fwd_select(logic re, logic [4:0] rs, ib_prod_t [1:0] mem,
                                             ib_prod_t [1:0] wb);
    ib_fwd_sel_t sel;
    sel = '0;
    if (!re || (rs == 5'd0)) begin
      sel[FwdReg] = 1'b1;
    end else if (prod_match(mem[1], rs)) begin
      sel[FwdMem1] = 1'b1;
    end else if (prod_match(mem[0], rs)) begin
      sel[FwdMem0] = 1'b1;
    end else if (prod_match(wb[1], rs)) begin
      sel[FwdWb1] = 1'b1;
    end else if (prod_match(wb[0], rs)) begin
      sel[FwdWb0] = 1'b1;
    end else begin
      sel[FwdReg] = 1'b1;
    end
    return sel;
  endfunction

  // One-hot AND-OR operand multiplexer.
  function automatic logic [31:0] fwd_mux(ib_fwd_sel_t sel, logic [31:0] reg_val,
                                          logic [1:0][31:0] mem_val, logic [1:0][31:0] wb_val);
    return ({32{sel[FwdReg]}} & reg_val) |
           ({32{sel[FwdMem0]}} & mem_val[0]) |
           ({32{sel[FwdMem1]}} & mem_val[1]) |
           ({32{sel[FwdWb0]}} & wb_val[0]) |
           ({32{sel[FwdWb1]}} & wb_val[1]);
  endfunction

endpackage
