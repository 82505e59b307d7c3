// ib_lsu_rsp: the load-store unit's answer to the backend: load data, exception and the access
// as performed.
//
// The load word is the peripheral or system-register answer, the youngest buffered store that
// covers the load, the D-cache's word or the TCM's word as read (the corrected TCM word comes
// from the unit's answer register in MEM_LOAD_FIX); it is byte- or halfword-selected and sign-
// or zero-extended. Exceptions: a double-bit TCM error, a peripheral or system-register err, a
// D-cache bus or double-bit error (unless a buffered store covers the load), a fault known in
// execute (MEM_RESPOND), a PMP or trigger denial (deny_i, late in the cycle: it reaches only
// these data fields, never the answer's valid). be and wdata report the access for the retire
// record: a store's lanes, an SC's word, an AMO's new word (a DTCM AMO's from its register, a
// D-cache AMO's formed from the old word in its response cycle).
// Latency: combinational. Handshakes: none (the unit's state machine gives the valid).
module ib_lsu_rsp #(
  parameter type lsu_rsp_t = ib_if_pkg::ib_lsu_rsp_t
) (
  // ---------------------------------------------------------------- state of the operation
  input  logic                      load_rsp_i,      // MEM_LOAD_RSP: the TCM word arrives
  input  logic                      load_fix_i,      // MEM_LOAD_FIX: the corrected word
  input  logic                      io_rsp_i,        // MEM_IO_RSP: the port's answer
  input  logic                      dc_rsp_i,        // MEM_DC_RSP: the D-cache's answer
  input  logic                      respond_i,       // MEM_RESPOND: answer from registers
  input  logic                      deny_i,          // denied now: an access fault
  // ---------------------------------------------------------------- operation registers
  input  ib_if_pkg::ib_lsu_op_e     op_i,
  input  logic [31:0]               addr_i,
  input  ib_if_pkg::ib_size_e       size_i,
  input  logic                      unsigned_i,
  input  logic [3:0]                be_i,
  input  logic [31:0]               lane_data_i,     // lane-replicated store data
  input  logic [31:0]               operand_i,       // SC data
  input  logic [31:0]               result_i,        // answer register (corrected word, SC)
  input  logic                      exc_i,           // its exception
  input  ib_riscv_pkg::exc_cause_e  cause_i,
  input  logic [31:0]               amo_new_i,       // AMO arithmetic on the D-cache's word
  input  logic [31:0]               amo_new_q_i,     // new word of a DTCM AMO (register)
  // ---------------------------------------------------------------- data sources
  input  logic [31:0]               io_rdata_i,
  input  logic                      io_err_i,
  input  logic                      fwd_full_i,      // a buffered store covers the load
  input  logic [31:0]               fwd_data_i,
  input  logic [31:0]               dc_rdata_i,
  input  logic                      dc_err_i,        // D-cache bus or double-bit error
  input  logic [31:0]               tcm_rdata_i,     // TCM word as read
  // ---------------------------------------------------------------- answer
  output lsu_rsp_t                  rsp_o
);
  import ib_if_pkg::*;
  import ib_riscv_pkg::*;

  function automatic logic [31:0] load_extend(logic [31:0] word, logic [1:0] offset, ib_size_e size,
                                              logic zero_extend);
    logic [7:0]  byte_value;
    logic [15:0] half_value;
    byte_value = word[8*offset+:8];
    half_value = offset[1] ? word[31:16] : word[15:0];
    unique case (size)
      SIZE_BYTE: return {{24{!zero_extend && byte_value[7]}}, byte_value};
      SIZE_HALF: return {{16{!zero_extend && half_value[15]}}, half_value};
      default:   return word;
    endcase
  endfunction

  logic        load_like;
  logic [31:0] load_word;
  logic [31:0] rsp_wdata;

  assign load_like = (op_i == LSU_LOAD) || (op_i == LSU_LR);

  always_comb begin
    if (io_rsp_i) begin
      load_word = io_rdata_i;
    end else if (fwd_full_i) begin
      load_word = fwd_data_i;
    end else if (dc_rsp_i) begin
      load_word = dc_rdata_i;
    end else begin
      load_word = tcm_rdata_i;
    end
  end

  always_comb begin
    unique case (op_i)
      LSU_STORE: begin
        rsp_wdata = lane_data_i & {{8{be_i[3]}}, {8{be_i[2]}}, {8{be_i[1]}}, {8{be_i[0]}}};
      end
      LSU_SC:  rsp_wdata = operand_i;
      LSU_AMO: rsp_wdata = dc_rsp_i ? amo_new_i : amo_new_q_i;
      default: rsp_wdata = '0;
    endcase
  end

  always_comb begin
    rsp_o = '0;
    rsp_o.exc_tval = addr_i;
    if (load_rsp_i) begin
      // Answered only without an error in the word or with a buffered store covering it.
      rsp_o.rdata = load_extend(load_word, addr_i[1:0], size_i, unsigned_i);
      rsp_o.exc = 1'b0;
      rsp_o.exc_cause = EXC_LOAD_ACCESS;
    end else if (load_fix_i) begin
      // A double-bit error faults: the load uses the TCM word.
      rsp_o.rdata = load_extend(result_i, addr_i[1:0], size_i, unsigned_i);
      rsp_o.exc = exc_i;
      rsp_o.exc_cause = EXC_LOAD_ACCESS;
    end else if (io_rsp_i) begin
      rsp_o.rdata = (op_i == LSU_STORE) ? '0 :
                    load_extend(load_word, addr_i[1:0], size_i, unsigned_i);
      rsp_o.exc = io_err_i;
      rsp_o.exc_cause = (op_i == LSU_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    end else if (dc_rsp_i) begin
      // A bus or double-bit error faults unless the load takes a buffered store's bytes.
      rsp_o.rdata = load_like ? load_extend(load_word, addr_i[1:0], size_i, unsigned_i) :
                    dc_rdata_i;
      rsp_o.exc = dc_err_i && !(load_like && fwd_full_i);
      rsp_o.exc_cause = load_like ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    end else begin
      rsp_o.rdata = result_i;
      rsp_o.exc = exc_i && respond_i;
      rsp_o.exc_cause = cause_i;
    end
    if (deny_i) begin
      rsp_o.rdata = '0;
      rsp_o.exc = 1'b1;
      rsp_o.exc_cause = load_like ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    end
    rsp_o.be = be_i;
    rsp_o.wdata = rsp_wdata;
  end

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // At most one answering state at a time.
  a_rsp_one_state :
  assert final ($onehot0({load_rsp_i, load_fix_i, io_rsp_i, dc_rsp_i, respond_i}))
  else $error("ib_lsu_rsp: two answering states");
  // A denied answer is an access fault of the operation's kind.
  a_rsp_deny_fault :
  assert final (!deny_i || (rsp_o.exc && ((rsp_o.exc_cause == EXC_LOAD_ACCESS) ||
                                          (rsp_o.exc_cause == EXC_STORE_ACCESS))))
  else $error("ib_lsu_rsp: a denial without its access fault");
`endif

endmodule
