// ib_csr_debug: debug-mode state of the core and the debug CSRs dcsr, dpc, dscratch0/1.
//
// Debug mode is entered when writeback takes a halt (enter_i with the cause and dpc) and left
// on a resume request taken while halted (resume_o, one cycle; writeback redirects to dpc_o
// and the CSR unit restores prv_o). A resume with dcsr.step set starts a single step
// (step_o) that lasts until the next entry; step_issued_o says that the stepped instruction
// has issued, or that a trap was taken instead, so that nothing else may issue.
// CSR reads combine the CSR unit's result (base_*) with the debug CSRs, which exist only in
// debug mode (else an illegal-instruction exception, as if absent). Writes take effect at the
// clock edge, from the writeback CSR port or the abstract-command path.
// Latency: halted_o one cycle after enter_i; resume_o in the cycle of resume_req_i.
// Handshakes: none.
module ib_csr_debug (
  // Clock and reset (core domain)
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // Run control from the debug module
  input  logic                      resume_req_i,     // one-cycle pulse
  // Debug-mode entry from writeback
  input  logic                      enter_i,
  input  ib_dbg_pkg::dbg_cause_e    enter_cause_i,
  input  logic [31:0]               enter_pc_i,       // dpc: oldest instruction not retired
  input  ib_riscv_pkg::priv_e       priv_i,           // privilege before the entry
  input  logic                      nmi_pending_i,
  // Issue and trap events, for single step
  input  logic                      issue0_i,         // an instruction issues in slot 0
  input  logic                      trap_i,           // trap or interrupt entry in writeback
  // CSR read port: the CSR unit's result in, the combined result out
  input  logic [11:0]               rd_addr_i,
  input  logic [31:0]               base_rdata_i,
  input  logic                      base_illegal_i,
  output logic [31:0]               rd_data_o,
  output logic                      rd_illegal_o,
  // CSR write port
  input  logic                      wr_en_i,
  input  logic [11:0]               wr_addr_i,
  input  logic [31:0]               wr_data_i,
  // Debug-mode state
  output logic                      halted_o,
  output logic                      running_o,        // out of reset and not halted
  output logic                      resume_o,         // resume taken this cycle
  output logic [31:0]               dpc_o,
  output ib_riscv_pkg::priv_e       prv_o,            // dcsr.prv
  output logic                      step_o,           // single step in progress
  output logic                      step_issued_o,
  output logic                      stepie_o,
  output logic                      ebreakm_o,
  output logic                      ebreaku_o,
  output logic                      stopcount_o,      // counters stopped (halted, stopcount)
  output logic                      stoptime_o        // timer stopped (halted, stoptime)
);
  import ib_riscv_pkg::*;
  import ib_dbg_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic        alive_q;           // set in the first cycle after reset
  logic        halted_q;
  logic        step_active_q;
  logic        step_issued_q;
  logic        ebreakm_q;
  logic        ebreaku_q;
  logic        stepie_q;
  logic        stopcount_q;
  logic        stoptime_q;
  dbg_cause_e  cause_q;
  logic        step_q;            // dcsr.step
  priv_e       prv_q;
  logic [31:1] dpc_q;
  logic [31:0] dscratch0_q;
  logic [31:0] dscratch1_q;

  // ---------------------------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------------------------
  logic [31:0] dcsr_val;
  logic        dbg_csr;

  always_comb begin
    dcsr_val = '0;
    dcsr_val[31:28] = DcsrDebugver;
    dcsr_val[DcsrEbreakm] = ebreakm_q;
    dcsr_val[DcsrEbreaku] = ebreaku_q;
    dcsr_val[DcsrStepie] = stepie_q;
    dcsr_val[DcsrStopcount] = stopcount_q;
    dcsr_val[DcsrStoptime] = stoptime_q;
    dcsr_val[DcsrCauseLsb+:3] = cause_q;
    dcsr_val[DcsrNmip] = nmi_pending_i;
    dcsr_val[DcsrStep] = step_q;
    dcsr_val[1:0] = prv_q;
  end

  assign dbg_csr = (rd_addr_i == CsrDcsr) || (rd_addr_i == CsrDpc) ||
                   (rd_addr_i == CsrDscratch0) || (rd_addr_i == CsrDscratch1);

  always_comb begin
    rd_data_o = base_rdata_i;
    rd_illegal_o = base_illegal_i;
    if (dbg_csr) begin
      rd_illegal_o = !halted_q;
      unique case (rd_addr_i)
        CsrDcsr: rd_data_o = dcsr_val;
        CsrDpc: rd_data_o = {dpc_q, 1'b0};
        CsrDscratch0: rd_data_o = dscratch0_q;
        default: rd_data_o = dscratch1_q;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Run-control state
  // ---------------------------------------------------------------------------------------------
  assign resume_o = resume_req_i && halted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alive_q <= 1'b0;
      halted_q <= 1'b0;
      step_active_q <= 1'b0;
      step_issued_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
      if (enter_i) begin
        halted_q <= 1'b1;
        step_active_q <= 1'b0;
        step_issued_q <= 1'b0;
      end else if (resume_o) begin
        halted_q <= 1'b0;
        step_active_q <= step_q;
        step_issued_q <= 1'b0;
      end else if (step_active_q && (issue0_i || trap_i)) begin
        step_issued_q <= 1'b1;
      end
    end
  end

  assign halted_o = halted_q;
  assign running_o = alive_q && !halted_q;
  assign step_o = step_active_q;
  assign step_issued_o = step_issued_q;

  // ---------------------------------------------------------------------------------------------
  // Debug CSRs
  // ---------------------------------------------------------------------------------------------
  logic wr_dcsr;
  logic wr_dpc;

  assign wr_dcsr = wr_en_i && (wr_addr_i == CsrDcsr);
  assign wr_dpc = wr_en_i && (wr_addr_i == CsrDpc);

  // dcsr: cause and prv are written by the entry, the other fields only by CSR writes.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ebreakm_q <= 1'b0;
      ebreaku_q <= 1'b0;
      stepie_q <= 1'b0;
      stopcount_q <= 1'b0;
      stoptime_q <= 1'b0;
      step_q <= 1'b0;
      cause_q <= dbg_cause_e'(3'd0);
      prv_q <= PRIV_M;
    end else if (enter_i) begin
      cause_q <= enter_cause_i;
      prv_q <= priv_i;
    end else if (wr_dcsr) begin
      ebreakm_q <= wr_data_i[DcsrEbreakm];
      ebreaku_q <= wr_data_i[DcsrEbreaku];
      stepie_q <= wr_data_i[DcsrStepie];
      stopcount_q <= wr_data_i[DcsrStopcount];
      stoptime_q <= wr_data_i[DcsrStoptime];
      step_q <= wr_data_i[DcsrStep];
      prv_q <= (wr_data_i[1:0] == PRIV_M) ? PRIV_M : PRIV_U;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dpc_q <= '0;
      dscratch0_q <= '0;
      dscratch1_q <= '0;
    end else begin
      if (enter_i) begin
        dpc_q <= enter_pc_i[31:1];
      end else if (wr_dpc) begin
        dpc_q <= wr_data_i[31:1];
      end
      if (wr_en_i && (wr_addr_i == CsrDscratch0)) begin
        dscratch0_q <= wr_data_i;
      end
      if (wr_en_i && (wr_addr_i == CsrDscratch1)) begin
        dscratch1_q <= wr_data_i;
      end
    end
  end

  assign dpc_o = {dpc_q, 1'b0};
  assign prv_o = prv_q;
  assign stepie_o = stepie_q;
  assign ebreakm_o = ebreakm_q;
  assign ebreaku_o = ebreaku_q;
  assign stopcount_o = halted_q && stopcount_q;
  assign stoptime_o = halted_q && stoptime_q;

  // dpc and the entry PC are halfword aligned.
  logic unused_pc_bits;
  assign unused_pc_bits = enter_pc_i[0];

`ifndef SYNTHESIS
  a_enter_not_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enter_i |-> !halted_q)
  else $error("ib_csr_debug: debug-mode entry while halted");
  a_enter_not_resume :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(enter_i && resume_o))
  else $error("ib_csr_debug: entry and resume in one cycle");
  a_no_issue_halted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_q |-> !issue0_i)
  else $error("ib_csr_debug: an instruction issued in debug mode");
  a_one_step_issue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (step_active_q && step_issued_q) |->
                   !issue0_i)
  else $error("ib_csr_debug: a second instruction issued during a single step");
`endif

endmodule
