// ib_csr_nmi: the resumable-NMI CSRs of Smrnmi: mnscratch, mnepc, mncause and mnstatus.
//
// mnstatus: NMIE (bit 3), MNPV (bit 7, reads zero: no hypervisor), MNPP (bits 12:11, M or U).
// NMIE resets to 0, so NMIs wait until software sets it; a CSR write can set NMIE but not
// clear it. NMI entry (writeback) saves the interrupted PC in mnepc, the cause in mncause and
// the privilege in MNPP, and clears NMIE; mnret sets NMIE again (the privilege, MPRV and the
// PC are restored by the caller from mnpp_o and mnepc_o). While NMIE is 0 the core takes no
// interrupt and a second NMI stays pending until mnret.
// Read port: rd_data_o is the value of the CSR at rd_addr_i (zero for other addresses).
// Write port: wr_en_i with a retiring CSR write; NMI entry and mnret never retire a CSR write
// in the same cycle. Every update is visible in the next cycle.
module ib_csr_nmi (
  // Clock and reset
  input  logic                clk_i,
  input  logic                rst_ni,
  // Read port (execute)
  input  logic [11:0]         rd_addr_i,
  output logic [31:0]         rd_data_o,
  // Write port (writeback)
  input  logic                wr_en_i,
  input  logic [11:0]         wr_addr_i,
  input  logic [31:0]         wr_data_i,
  // NMI entry and return (writeback)
  input  logic                nmi_entry_i,
  input  logic [31:0]         nmi_epc_i,
  input  logic [31:0]         nmi_cause_i,
  input  ib_riscv_pkg::priv_e nmi_priv_i,     // privilege of the interrupted instruction
  input  logic                mnret_i,
  // State
  output logic                nmie_o,
  output logic [31:0]         mnepc_o,
  output ib_riscv_pkg::priv_e mnpp_o
);
  import ib_riscv_pkg::*;

  localparam logic [11:0] CsrMnscratch = 12'h740;
  localparam logic [11:0] CsrMnepc = 12'h741;
  localparam logic [11:0] CsrMncause = 12'h742;
  localparam logic [11:0] CsrMnstatus = 12'h744;
  localparam int unsigned MnstatusNmieBit = 3;
  localparam int unsigned MnstatusMnppLsb = 11;
  localparam int unsigned MnstatusMnppMsb = 12;

  logic        nmie_q;
  priv_e       mnpp_q;
  logic [31:0] mnscratch_q;
  logic [31:1] mnepc_q;
  logic [31:0] mncause_q;

  // ---------------------------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_data_o = '0;
    unique case (rd_addr_i)
      CsrMnscratch: rd_data_o = mnscratch_q;
      CsrMnepc:     rd_data_o = {mnepc_q, 1'b0};
      CsrMncause:   rd_data_o = mncause_q;
      CsrMnstatus: begin
        rd_data_o[MnstatusNmieBit] = nmie_q;
        rd_data_o[MnstatusMnppMsb:MnstatusMnppLsb] = mnpp_q;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------------------------------------
  // Updates
  // ---------------------------------------------------------------------------------------------
  logic wr_mnscratch;
  logic wr_mnepc;
  logic wr_mncause;
  logic wr_mnstatus;

  assign wr_mnscratch = wr_en_i && (wr_addr_i == CsrMnscratch);
  assign wr_mnepc = wr_en_i && (wr_addr_i == CsrMnepc);
  assign wr_mncause = wr_en_i && (wr_addr_i == CsrMncause);
  assign wr_mnstatus = wr_en_i && (wr_addr_i == CsrMnstatus);

  // Enable and previous privilege
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nmie_q <= 1'b0;
      mnpp_q <= PRIV_U;
    end else if (nmi_entry_i) begin
      nmie_q <= 1'b0;
      mnpp_q <= nmi_priv_i;
    end else if (mnret_i) begin
      nmie_q <= 1'b1;
    end else if (wr_mnstatus) begin
      nmie_q <= nmie_q || wr_data_i[MnstatusNmieBit];
      mnpp_q <= (wr_data_i[MnstatusMnppMsb:MnstatusMnppLsb] == PRIV_M) ? PRIV_M : PRIV_U;
    end
  end

  // Saved PC and cause
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnepc_q <= '0;
      mncause_q <= '0;
    end else if (nmi_entry_i) begin
      mnepc_q <= nmi_epc_i[31:1];
      mncause_q <= nmi_cause_i;
    end else begin
      if (wr_mnepc) begin
        mnepc_q <= wr_data_i[31:1];
      end
      if (wr_mncause) begin
        mncause_q <= wr_data_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mnscratch_q <= '0;
    end else if (wr_mnscratch) begin
      mnscratch_q <= wr_data_i;
    end
  end

  assign nmie_o = nmie_q;
  assign mnepc_o = {mnepc_q, 1'b0};
  assign mnpp_o = mnpp_q;

  // The saved PC is halfword aligned.
  logic unused_epc_bit0;
  assign unused_epc_bit0 = nmi_epc_i[0];

`ifndef SYNTHESIS
  a_entry_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(nmi_entry_i && (mnret_i || wr_en_i)))
  else $error("ib_csr_nmi: NMI entry together with mnret or a CSR write");
  a_entry_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nmi_entry_i |-> nmie_q)
  else $error("ib_csr_nmi: NMI taken while NMIE is clear");
  a_mnpp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mnpp_q == PRIV_M) || (mnpp_q == PRIV_U))
  else $error("ib_csr_nmi: illegal MNPP");
`endif

endmodule
