// ib_csr: machine-mode CSRs, privilege level, counters and interrupt pending state.
//
// Read port (execute): combinational data and access check of one CSR. An access is illegal
// when the CSR does not exist, when it writes a read-only CSR (address bits [11:10] = 11),
// when the current privilege is below the CSR's (address bits [9:8]), and in U-mode when
// mcounteren does not enable the user counter. Read as zero, writes ignored:
// mhpmcounter3..31[h], mhpmevent3..31, menvcfgh, mseccfg[h]. PMP CSRs: ib_csr_pmp; Smrnmi
// CSRs: ib_csr_nmi. Field list, reset values and U-mode access: doc/registers.rst.
// Write port (writeback): performed when the CSR instruction retires; the write replaces the
// counter increment of that cycle.
// Trap entry and mret (writeback): mepc, mcause, mtval, mstatus.MPIE/MIE/MPP and the privilege.
// NMI entry and mnret: mnepc, mncause, mnstatus (ib_csr_nmi) and the privilege; mstatus keeps
// its value except MPRV, which mnret clears when it returns below M. The NMI is taken once per
// rising edge of nmi_i: the edge sets a pending bit that NMI entry clears; it is offered
// (nmi_pending_o) only while mnstatus.NMIE is set.
// Interrupts (only while mnstatus.NMIE is set): mip.MTIP/MSIP are the registered timer and
// software inputs, mip.MEIP the controller's registered offer used live (the entry
// acknowledges its own cycle's offer); timer and software wait while the controller's stack is
// not empty. A controller entry sets mstatus.MIE; a popping mret restores mepc, mcause, MPIE
// and MPP (doc/irq.rst).
// Counters: mcycle counts every cycle, minstret the instructions retired in both slots; each
// stops while its mcountinhibit bit is set. Field list and reset values: doc/registers.rst.
// Debug mode (ib_csr_debug): entry sets the privilege to M, a resume restores dcsr.prv; both
// counters stop while dbg_stopcount_i is high.
// Latency: reads combinational, writes and trap updates visible in the next cycle.
module ib_csr #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
) (
  // Clock and reset
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // Identity
  input  logic [31:0]          hart_id_i,
  // Machine timer (time and timeh)
  input  logic [63:0]          mtime_i,
  // Interrupt requests (levels, core domain) and NMI
  input  logic                 irq_m_ext_i,
  input  logic                 irq_m_timer_i,
  input  logic                 irq_m_soft_i,
  input  logic                 nmi_i,           // NMI pin
  input  logic                 fault_nmi_i,     // fault collector's NMI
  // Interrupt controller nesting (doc/irq.rst)
  input  logic                 irq_nested_i,    // the nesting stack is not empty
  input  ib_if_pkg::ib_irq_ctx_t irq_ctx_top_i, // its top entry, restored by a popping mret
  output ib_if_pkg::ib_irq_ctx_t irq_ctx_o,     // mepc, mcause, MPIE, MPP now: pushed on entry
  output logic                 mret_pop_o,      // an mret now returns from a controller handler
  // Read port (execute)
  input  logic [11:0]          rd_addr_i,
  input  logic                 rd_write_i,      // the instruction also writes the CSR
  output logic [31:0]          rd_data_o,
  output logic                 rd_illegal_o,
  // Write port (writeback)
  input  logic                 wr_en_i,
  input  logic [11:0]          wr_addr_i,
  input  logic [31:0]          wr_data_i,
  // Trap entry, return and retirement (writeback)
  input  logic                 trap_i,
  input  logic                 trap_irq_ctrl_i, // the trap is an entry through the controller
  input  logic [31:0]          trap_cause_i,
  input  logic [31:0]          trap_epc_i,
  input  logic [31:0]          trap_tval_i,
  input  logic                 mret_i,
  input  logic                 nmi_taken_i,     // NMI entry: trap_epc_i and trap_cause_i
  input  logic                 mnret_i,
  input  logic [1:0]           retire_count_i,
  // State towards the pipeline
  output ib_riscv_pkg::priv_e  priv_o,
  output logic                 tw_o,            // mstatus.TW: wfi is illegal in U-mode
  output logic [31:0]          mtvec_o,
  output logic [31:0]          mepc_o,
  output logic [31:0]          mnepc_o,
  output logic                 data_machine_o,  // data accesses in M-mode (MPRV applied)
  output ib_if_pkg::ib_pmp_region_t [ib_pkg::PmpMaxRegions-1:0] pmp_regions_o,
  // menvcfg towards the cache-block operations of the load-store unit
  output logic [1:0]           menvcfg_cbie_o,
  output logic                 menvcfg_cbcfe_o,
  // The same fields applied to the current privilege, for decode (Zicbom: M-mode is not gated)
  output logic                 cbo_cf_illegal_o,     // U-mode, CBCFE = 0: cbo.clean/flush
  output logic                 cbo_inval_illegal_o,  // U-mode, CBIE = 00: cbo.inval
  output logic                 cbo_inval_flush_o,    // U-mode, CBIE = 01: cbo.inval flushes
  output logic                 irq_enabled_o,   // an interrupt is pending, enabled, allowed
  output logic [4:0]           irq_cause_o,
  output logic                 irq_wake_o,      // mip & mie != 0 (wfi wake-up)
  output logic                 nmi_pending_o,   // NMI pending and mnstatus.NMIE set
  // Debug mode
  input  logic                 dbg_enter_i,
  input  logic                 dbg_resume_i,
  input  ib_riscv_pkg::priv_e  dbg_resume_priv_i,
  input  logic                 dbg_stopcount_i
);
  import ib_riscv_pkg::*;

  if (Cfg.IrqSources < 1) begin : g_bad_irq_sources
    $fatal(1, "ib_csr: at least one interrupt source, IrqSources is %0d", Cfg.IrqSources);
  end

  // Address ranges of the hardwired-zero performance counters and events (index 3..31). The
  // user shadows hpmcounter3..31[h] do not exist: the ISA has Zicntr but not Zihpm.
  localparam logic [6:0] HpmCounterBlock = 7'h58;  // 0xB00..0xB1F
  localparam logic [6:0] HpmCounterHBlock = 7'h5C;  // 0xB80..0xB9F
  localparam logic [6:0] HpmEventBlock = 7'h19;  // 0x320..0x33F
  localparam logic [4:0] FirstHpm = 5'd3;
  // Environment configuration: CBIE (5:4) and CBCFE (6) for the cache-block operations;
  // the other fields (S-mode, Zicboz, pointer masking) do not apply and read zero.
  localparam logic [11:0] CsrMenvcfg = 12'h30A;
  localparam logic [11:0] CsrMenvcfgh = 12'h31A;
  localparam int unsigned MenvcfgCbieLsb = 4;
  localparam int unsigned MenvcfgCbieMsb = 5;
  localparam int unsigned MenvcfgCbcfeBit = 6;
  // CBIE encodings (Zicbom): below M-mode cbo.inval is illegal, a flush, or an invalidate
  localparam logic [1:0] MenvcfgCbieIllegal = 2'b00;
  localparam logic [1:0] MenvcfgCbieFlush = 2'b01;
  localparam logic [1:0] MenvcfgCbieReserved = 2'b10;
  // Machine security configuration: present, reads zero (no enhanced PMP).
  localparam logic [11:0] CsrMseccfg = 12'h747;
  localparam logic [11:0] CsrMseccfgh = 12'h757;
  // Smrnmi CSRs: mnscratch, mnepc, mncause (0x740..0x742) and mnstatus (0x744).
  localparam logic [11:0] CsrMnscratch = 12'h740;
  localparam logic [11:0] CsrMnepc = 12'h741;
  localparam logic [11:0] CsrMncause = 12'h742;
  localparam logic [11:0] CsrMnstatus = 12'h744;
  // User timer shadows
  localparam logic [11:0] CsrTime = 12'hC01;
  localparam logic [11:0] CsrTimeh = 12'hC81;
  // PMP CSRs: pmpcfg0..15 (0x3A0..0x3AF) and pmpaddr0..63 (0x3B0..0x3EF), by address bits
  // [11:4]; ib_csr_pmp holds them.
  localparam logic [7:0] PmpCfgBlock = 8'h3A;
  localparam logic [7:0] PmpAddrFirstBlock = 8'h3B;
  localparam logic [7:0] PmpAddrLastBlock = 8'h3E;
  // Counter enable and inhibit bits (mcountinhibit has no TM bit)
  localparam int unsigned CntCy = 0;
  localparam int unsigned CntTm = 1;
  localparam int unsigned CntIr = 2;
  // mcause of an entry through the interrupt controller: machine external interrupt
  localparam logic [31:0] IrqCtrlCause = 32'h8000_000B;
  localparam int unsigned MstatusTwBit = 21;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  priv_e       priv_q;
  logic        mstatus_mie_q;
  logic        mstatus_mpie_q;
  priv_e       mstatus_mpp_q;
  logic        mstatus_mprv_q;
  logic        mstatus_tw_q;
  logic        mie_ext_q;
  logic        mie_timer_q;
  logic        mie_soft_q;
  logic        mip_timer_q;
  logic        mip_soft_q;
  logic [31:2] mtvec_base_q;
  logic        mtvec_mode_q;      // mtvec[0]: vectored; mtvec[1] reads zero
  logic [31:0] mscratch_q;
  logic [31:1] mepc_q;
  logic [31:0] mcause_q;
  logic [31:0] mtval_q;
  logic        mcounteren_cy_q;
  logic        mcounteren_tm_q;
  logic        mcounteren_ir_q;
  logic        inhibit_cy_q;
  logic        inhibit_ir_q;
  logic [63:0] mcycle_q;
  logic [63:0] minstret_q;
  logic        nmi_q;
  logic        nmi_pending_q;
  logic [1:0]  menvcfg_cbie_q;
  logic        menvcfg_cbcfe_q;

  // ---------------------------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------------------------
  logic [31:0] mstatus_val;
  logic [31:0] mie_val;
  logic [31:0] mip_val;
  logic        hpm_index;
  logic        pmp_csr;
  logic [31:0] pmp_rdata;
  logic [31:0] nmi_rdata;
  logic        rd_known;
  logic        rd_counter_ok;

  always_comb begin
    mstatus_val = '0;
    mstatus_val[MSTATUS_MIE_BIT] = mstatus_mie_q;
    mstatus_val[MSTATUS_MPIE_BIT] = mstatus_mpie_q;
    mstatus_val[MSTATUS_MPP_MSB:MSTATUS_MPP_LSB] = mstatus_mpp_q;
    mstatus_val[MSTATUS_MPRV_BIT] = mstatus_mprv_q;
    mstatus_val[MstatusTwBit] = mstatus_tw_q;
    mie_val = '0;
    mie_val[IRQ_M_EXT_BIT] = mie_ext_q;
    mie_val[IRQ_M_TIMER_BIT] = mie_timer_q;
    mie_val[IRQ_M_SOFT_BIT] = mie_soft_q;
    mip_val = '0;
    mip_val[IRQ_M_EXT_BIT] = irq_m_ext_i;
    mip_val[IRQ_M_TIMER_BIT] = mip_timer_q;
    mip_val[IRQ_M_SOFT_BIT] = mip_soft_q;
  end

  assign hpm_index = (rd_addr_i[4:0] >= FirstHpm);
  assign pmp_csr = (rd_addr_i[11:4] == PmpCfgBlock) ||
                   ((rd_addr_i[11:4] >= PmpAddrFirstBlock) &&
                    (rd_addr_i[11:4] <= PmpAddrLastBlock));

  always_comb begin
    rd_known = 1'b1;
    rd_counter_ok = 1'b1;
    rd_data_o = '0;
    unique case (rd_addr_i)
      CSR_MVENDORID, CSR_MARCHID, CSR_MIMPID, CSR_MCONFIGPTR: rd_data_o = '0;
      CSR_MHARTID: rd_data_o = hart_id_i;
      CSR_MSTATUS: rd_data_o = mstatus_val;
      CSR_MSTATUSH: rd_data_o = '0;
      CSR_MISA: rd_data_o = MISA_VALUE;
      CSR_MIE: rd_data_o = mie_val;
      CSR_MTVEC: rd_data_o = {mtvec_base_q, 1'b0, mtvec_mode_q};
      CSR_MCOUNTEREN: begin
        rd_data_o[CntCy] = mcounteren_cy_q;
        rd_data_o[CntTm] = mcounteren_tm_q;
        rd_data_o[CntIr] = mcounteren_ir_q;
      end
      CSR_MCOUNTINHIBIT: begin
        rd_data_o[CntCy] = inhibit_cy_q;
        rd_data_o[CntIr] = inhibit_ir_q;
      end
      CSR_MSCRATCH: rd_data_o = mscratch_q;
      CSR_MEPC: rd_data_o = {mepc_q, 1'b0};
      CSR_MCAUSE: rd_data_o = mcause_q;
      CSR_MTVAL: rd_data_o = mtval_q;
      CSR_MIP: rd_data_o = mip_val;
      CSR_MCYCLE: rd_data_o = mcycle_q[31:0];
      CSR_MCYCLEH: rd_data_o = mcycle_q[63:32];
      CSR_MINSTRET: rd_data_o = minstret_q[31:0];
      CSR_MINSTRETH: rd_data_o = minstret_q[63:32];
      CSR_CYCLE: begin
        rd_data_o = mcycle_q[31:0];
        rd_counter_ok = mcounteren_cy_q;
      end
      CSR_CYCLEH: begin
        rd_data_o = mcycle_q[63:32];
        rd_counter_ok = mcounteren_cy_q;
      end
      CSR_INSTRET: begin
        rd_data_o = minstret_q[31:0];
        rd_counter_ok = mcounteren_ir_q;
      end
      CSR_INSTRETH: begin
        rd_data_o = minstret_q[63:32];
        rd_counter_ok = mcounteren_ir_q;
      end
      CsrTime: begin
        rd_data_o = mtime_i[31:0];
        rd_counter_ok = mcounteren_tm_q;
      end
      CsrTimeh: begin
        rd_data_o = mtime_i[63:32];
        rd_counter_ok = mcounteren_tm_q;
      end
      CsrMenvcfg: begin
        rd_data_o[MenvcfgCbieMsb:MenvcfgCbieLsb] = menvcfg_cbie_q;
        rd_data_o[MenvcfgCbcfeBit] = menvcfg_cbcfe_q;
      end
      CsrMenvcfgh, CsrMseccfg, CsrMseccfgh: rd_data_o = '0;
      CsrMnscratch, CsrMnepc, CsrMncause, CsrMnstatus: rd_data_o = nmi_rdata;
      default: begin
        // CSRs found by address range: the PMP CSRs, and the hardwired-zero performance
        // counters 3..31 and their events.
        rd_known = pmp_csr;
        rd_data_o = pmp_rdata;
        unique case (rd_addr_i[11:5])
          HpmCounterBlock, HpmCounterHBlock, HpmEventBlock: rd_known = hpm_index;
          default: ;
        endcase
      end
    endcase
  end

  assign rd_illegal_o = !rd_known ||
                        (rd_write_i && (rd_addr_i[11:10] == 2'b11)) ||
                        ((priv_q == PRIV_U) && ((rd_addr_i[9:8] != 2'b00) || !rd_counter_ok));

  // ---------------------------------------------------------------------------------------------
  // Interrupt pending state
  // ---------------------------------------------------------------------------------------------
  logic  nmie;
  priv_e mnpp;
  logic  pend_ext;
  logic pend_timer;
  logic pend_soft;

  assign pend_ext = irq_m_ext_i && mie_ext_q;
  assign pend_timer = mip_timer_q && mie_timer_q && !irq_nested_i;
  assign pend_soft = mip_soft_q && mie_soft_q && !irq_nested_i;
  assign irq_wake_o = pend_ext || (mip_timer_q && mie_timer_q) || (mip_soft_q && mie_soft_q);
  assign irq_enabled_o = (pend_ext || pend_timer || pend_soft) &&
                         ((priv_q == PRIV_U) || mstatus_mie_q) && nmie;
  // Priority of the privileged specification: external, software, timer.
  assign irq_cause_o = pend_ext ? IRQ_CAUSE_M_EXT :
                       (pend_soft ? IRQ_CAUSE_M_SOFT : IRQ_CAUSE_M_TIMER);
  assign nmi_pending_o = nmi_pending_q && nmie;
  // Smrnmi: while mnstatus.NMIE is clear the hart behaves as though mstatus.MPRV were clear.
  assign data_machine_o = (mstatus_mprv_q && nmie) ? (mstatus_mpp_q == PRIV_M) :
                          (priv_q == PRIV_M);
  assign menvcfg_cbie_o = menvcfg_cbie_q;
  assign menvcfg_cbcfe_o = menvcfg_cbcfe_q;
  // From registers only: the privilege changes at a trap, mret or mnret and menvcfg only by an
  // M-mode CSR write, so in U-mode both are stable, and every change of privilege flushes
  // the instructions decoded before it.
  assign cbo_cf_illegal_o = (priv_q == PRIV_U) && !menvcfg_cbcfe_q;
  assign cbo_inval_illegal_o = (priv_q == PRIV_U) && (menvcfg_cbie_q == MenvcfgCbieIllegal);
  assign cbo_inval_flush_o = (priv_q == PRIV_U) && (menvcfg_cbie_q == MenvcfgCbieFlush);

  assign priv_o = priv_q;
  assign tw_o = mstatus_tw_q;
  assign mtvec_o = {mtvec_base_q, 1'b0, mtvec_mode_q};
  assign mepc_o = {mepc_q, 1'b0};

  // Nesting: the context an entry pushes, and whether an mret now pops it.
  assign irq_ctx_o.mepc = {mepc_q, 1'b0};
  assign irq_ctx_o.mcause = mcause_q;
  assign irq_ctx_o.mpie = mstatus_mpie_q;
  assign irq_ctx_o.mpp = mstatus_mpp_q;
  assign mret_pop_o = irq_nested_i && (mcause_q == IrqCtrlCause);

  // ---------------------------------------------------------------------------------------------
  // Trap, return and CSR writes
  // ---------------------------------------------------------------------------------------------
  function automatic priv_e legal_priv(logic [1:0] value);
    return (value == PRIV_M) ? PRIV_M : PRIV_U;
  endfunction

  logic wr_mstatus;
  logic wr_mie;
  logic wr_mtvec;
  logic wr_mscratch;
  logic wr_mepc;
  logic wr_mcause;
  logic wr_mtval;
  logic wr_mcounteren;
  logic wr_menvcfg;
  logic wr_inhibit;
  logic wr_mcycle;
  logic wr_mcycleh;
  logic wr_minstret;
  logic wr_minstreth;

  assign wr_mstatus = wr_en_i && (wr_addr_i == CSR_MSTATUS);
  assign wr_mie = wr_en_i && (wr_addr_i == CSR_MIE);
  assign wr_mtvec = wr_en_i && (wr_addr_i == CSR_MTVEC);
  assign wr_mscratch = wr_en_i && (wr_addr_i == CSR_MSCRATCH);
  assign wr_mepc = wr_en_i && (wr_addr_i == CSR_MEPC);
  assign wr_mcause = wr_en_i && (wr_addr_i == CSR_MCAUSE);
  assign wr_mtval = wr_en_i && (wr_addr_i == CSR_MTVAL);
  assign wr_mcounteren = wr_en_i && (wr_addr_i == CSR_MCOUNTEREN);
  assign wr_menvcfg = wr_en_i && (wr_addr_i == CsrMenvcfg);
  assign wr_inhibit = wr_en_i && (wr_addr_i == CSR_MCOUNTINHIBIT);
  assign wr_mcycle = wr_en_i && (wr_addr_i == CSR_MCYCLE);
  assign wr_mcycleh = wr_en_i && (wr_addr_i == CSR_MCYCLEH);
  assign wr_minstret = wr_en_i && (wr_addr_i == CSR_MINSTRET);
  assign wr_minstreth = wr_en_i && (wr_addr_i == CSR_MINSTRETH);

  // Privilege. A debug-mode entry sets M and a resume restores dcsr.prv; neither ever comes
  // in the cycle of a trap, mret, NMI entry or mnret.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priv_q <= PRIV_M;
    end else if (dbg_enter_i) begin
      priv_q <= PRIV_M;
    end else if (dbg_resume_i) begin
      priv_q <= dbg_resume_priv_i;
    end else if (trap_i || nmi_taken_i) begin
      priv_q <= PRIV_M;
    end else if (mret_i) begin
      priv_q <= mstatus_mpp_q;
    end else if (mnret_i) begin
      priv_q <= mnpp;
    end
  end

  // mstatus (an NMI entry leaves it alone). A CSR instruction that retires in the cycle of a
  // debug-mode entry (a single step, or a halt request taken after it) still writes it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mstatus_mie_q <= 1'b0;
      mstatus_mpie_q <= 1'b0;
      mstatus_mpp_q <= PRIV_U;
      mstatus_mprv_q <= 1'b0;
      mstatus_tw_q <= 1'b0;
    end else if (trap_i) begin
      mstatus_mpie_q <= mstatus_mie_q;
      mstatus_mie_q <= trap_irq_ctrl_i;
      mstatus_mpp_q <= priv_q;
    end else if (mret_i) begin
      mstatus_mie_q <= mstatus_mpie_q;
      mstatus_mpie_q <= mret_pop_o ? irq_ctx_top_i.mpie : 1'b1;
      mstatus_mpp_q <= mret_pop_o ? legal_priv(irq_ctx_top_i.mpp) : PRIV_U;
      if (mstatus_mpp_q != PRIV_M) begin
        mstatus_mprv_q <= 1'b0;
      end
    end else if (mnret_i) begin
      if (mnpp != PRIV_M) begin
        mstatus_mprv_q <= 1'b0;
      end
    end else if (wr_mstatus && !nmi_taken_i) begin
      mstatus_mie_q <= wr_data_i[MSTATUS_MIE_BIT];
      mstatus_mpie_q <= wr_data_i[MSTATUS_MPIE_BIT];
      mstatus_mpp_q <= legal_priv(wr_data_i[MSTATUS_MPP_MSB:MSTATUS_MPP_LSB]);
      mstatus_mprv_q <= wr_data_i[MSTATUS_MPRV_BIT];
      mstatus_tw_q <= wr_data_i[MstatusTwBit];
    end
  end

  // Trap registers: trap entry has priority over a CSR write (never in the same cycle).
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mepc_q <= '0;
      mcause_q <= '0;
      mtval_q <= '0;
    end else if (trap_i) begin
      mepc_q <= trap_epc_i[31:1];
      mcause_q <= trap_cause_i;
      mtval_q <= trap_tval_i;
    end else if (mret_i && mret_pop_o) begin
      mepc_q <= irq_ctx_top_i.mepc[31:1];
      mcause_q <= irq_ctx_top_i.mcause;
    end else begin
      if (wr_mepc) begin
        mepc_q <= wr_data_i[31:1];
      end
      if (wr_mcause) begin
        mcause_q <= wr_data_i;
      end
      if (wr_mtval) begin
        mtval_q <= wr_data_i;
      end
    end
  end

  // Setup registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mie_ext_q <= 1'b0;
      mie_timer_q <= 1'b0;
      mie_soft_q <= 1'b0;
      mtvec_base_q <= '0;
      mtvec_mode_q <= 1'b0;
      mscratch_q <= '0;
      mcounteren_cy_q <= 1'b0;
      mcounteren_tm_q <= 1'b0;
      mcounteren_ir_q <= 1'b0;
      menvcfg_cbie_q <= '0;
      menvcfg_cbcfe_q <= 1'b0;
      inhibit_cy_q <= 1'b0;
      inhibit_ir_q <= 1'b0;
    end else begin
      if (wr_mie) begin
        mie_ext_q <= wr_data_i[IRQ_M_EXT_BIT];
        mie_timer_q <= wr_data_i[IRQ_M_TIMER_BIT];
        mie_soft_q <= wr_data_i[IRQ_M_SOFT_BIT];
      end
      if (wr_mtvec) begin
        mtvec_base_q <= wr_data_i[31:2];
        mtvec_mode_q <= wr_data_i[0];
      end
      if (wr_mscratch) begin
        mscratch_q <= wr_data_i;
      end
      if (wr_mcounteren) begin
        mcounteren_cy_q <= wr_data_i[CntCy];
        mcounteren_tm_q <= wr_data_i[CntTm];
        mcounteren_ir_q <= wr_data_i[CntIr];
      end
      if (wr_menvcfg) begin
        // WARL: the reserved encoding 10 is written as 00.
        menvcfg_cbie_q <= (wr_data_i[MenvcfgCbieMsb:MenvcfgCbieLsb] == MenvcfgCbieReserved) ?
                          MenvcfgCbieIllegal : wr_data_i[MenvcfgCbieMsb:MenvcfgCbieLsb];
        menvcfg_cbcfe_q <= wr_data_i[MenvcfgCbcfeBit];
      end
      if (wr_inhibit) begin
        inhibit_cy_q <= wr_data_i[CntCy];
        inhibit_ir_q <= wr_data_i[CntIr];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Counters
  // ---------------------------------------------------------------------------------------------
  // Each 64-bit counter is two 32-bit halves with a carry select: the high half's increment
  // is formed beside the low half's add and chosen by its carry, so no carry chain is longer
  // than 32 bits (the minstret increment starts late, from the retire decision of writeback).
  localparam int unsigned HalfBits = 32;

  logic [HalfBits:0]   mcycle_lo_sum;     // {carry, low half + increment}
  logic [HalfBits-1:0] mcycle_hi_inc;
  logic [HalfBits:0]   minstret_lo_sum;
  logic [HalfBits-1:0] minstret_hi_inc;
  logic [63:0]         mcycle_next;
  logic [63:0]         minstret_next;
  logic [63:0]         mcycle_d;
  logic [63:0]         minstret_d;

  assign mcycle_lo_sum = {1'b0, mcycle_q[HalfBits-1:0]} + (HalfBits + 1)'(!inhibit_cy_q && !dbg_stopcount_i);
  assign mcycle_hi_inc = mcycle_q[63:HalfBits] + HalfBits'(1);
  assign mcycle_next = {(mcycle_lo_sum[HalfBits] ? mcycle_hi_inc : mcycle_q[63:HalfBits]),
                        mcycle_lo_sum[HalfBits-1:0]};
  assign minstret_lo_sum = {1'b0, minstret_q[HalfBits-1:0]} +
                           ((inhibit_ir_q || dbg_stopcount_i) ? '0 :
                            (HalfBits + 1)'(retire_count_i));
  assign minstret_hi_inc = minstret_q[63:HalfBits] + HalfBits'(1);
  assign minstret_next = {(minstret_lo_sum[HalfBits] ? minstret_hi_inc :
                           minstret_q[63:HalfBits]), minstret_lo_sum[HalfBits-1:0]};

  always_comb begin
    mcycle_d = mcycle_next;
    if (wr_mcycle) begin
      mcycle_d = {mcycle_q[63:32], wr_data_i};
    end else if (wr_mcycleh) begin
      mcycle_d = {wr_data_i, mcycle_q[31:0]};
    end
    minstret_d = minstret_next;
    if (wr_minstret) begin
      minstret_d = {minstret_q[63:32], wr_data_i};
    end else if (wr_minstreth) begin
      minstret_d = {wr_data_i, minstret_q[31:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mcycle_q <= '0;
      minstret_q <= '0;
    end else begin
      mcycle_q <= mcycle_d;
      minstret_q <= minstret_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Interrupt inputs and NMI edge
  // ---------------------------------------------------------------------------------------------
  // The pin and the fault collector's NMI share one edge detector.
  logic nmi_in;
  assign nmi_in = nmi_i || fault_nmi_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mip_timer_q <= 1'b0;
      mip_soft_q <= 1'b0;
      nmi_q <= 1'b0;
      nmi_pending_q <= 1'b0;
    end else begin
      mip_timer_q <= irq_m_timer_i;
      mip_soft_q <= irq_m_soft_i;
      nmi_q <= nmi_in;
      if (nmi_in && !nmi_q) begin
        nmi_pending_q <= 1'b1;
      end else if (nmi_taken_i) begin
        nmi_pending_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // PMP and Smrnmi CSR groups
  // ---------------------------------------------------------------------------------------------
  ib_csr_pmp #(
    .Cfg(Cfg)
  ) u_csr_pmp (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(pmp_rdata),
    .wr_en_i  (wr_en_i),
    .wr_addr_i(wr_addr_i),
    .wr_data_i(wr_data_i),
    .regions_o(pmp_regions_o)
  );

  ib_csr_nmi u_csr_nmi (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rd_addr_i  (rd_addr_i),
    .rd_data_o  (nmi_rdata),
    .wr_en_i    (wr_en_i),
    .wr_addr_i  (wr_addr_i),
    .wr_data_i  (wr_data_i),
    .nmi_entry_i(nmi_taken_i),
    .nmi_epc_i  (trap_epc_i),
    .nmi_cause_i(trap_cause_i),
    .nmi_priv_i (priv_q),
    .mnret_i    (mnret_i),
    .nmie_o     (nmie),
    .mnepc_o    (mnepc_o),
    .mnpp_o     (mnpp)
  );

  // mepc holds a halfword-aligned address: bit 0 of the trap PC is always zero.
  logic unused_epc_bit0;
  assign unused_epc_bit0 = trap_epc_i[0] ^ irq_ctx_top_i.mepc[0];

`ifndef SYNTHESIS
  a_trap_not_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(trap_i && (wr_en_i || mret_i || mnret_i || nmi_taken_i)))
  else $error("ib_csr: trap entry together with a CSR write, mret, mnret or NMI entry");
  a_priv_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (priv_q == PRIV_M) || (priv_q == PRIV_U))
  else $error("ib_csr: illegal privilege level");
  a_mpp_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mstatus_mpp_q == PRIV_M) || (mstatus_mpp_q == PRIV_U))
  else $error("ib_csr: illegal mstatus.MPP");
  a_ctrl_entry_is_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) trap_irq_ctrl_i |-> trap_i)
  else $error("ib_csr: controller entry outside a trap entry");
  a_nmi_taken_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) nmi_taken_i |-> nmi_pending_q)
  else $error("ib_csr: NMI taken while none pending");
`endif

endmodule
