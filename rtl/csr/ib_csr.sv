// ib_csr: machine-mode CSRs, privilege level, counters and interrupt pending state.
//
// Read port (execute): combinational data and access check of one CSR: illegal when the CSR
// does not exist, when it writes a read-only CSR (address bits [11:10] = 11), below the CSR's
// privilege (bits [9:8]), and in U-mode for a counter mcounteren does not enable. Read as
// zero: mhpmcounter3..31[h], mhpmevent3..31, menvcfgh, mseccfg[h]. PMP CSRs: ib_csr_pmp; Smrnmi
// CSRs: ib_csr_nmi. Fields, reset values and U-mode access: doc/registers.rst.
// Write port (writeback): when the CSR instruction retires; it replaces the counter increment
// of that cycle, and a write of mcountinhibit already applies to that cycle.
// Traps (writeback): mepc, mcause, mtval, mstatus, privilege; an exception in M-mode while
// mnstatus.NMIE is 0 goes to mnevec (Smrnmi). The NMI is pending from a rising edge of nmi_i
// or fault_nmi_i and while fault_nmi_i is high. Interrupts (doc/irq.rst): the offer, the
// timer and the software interrupt are ranked by level; each entry sets mstatus.MIE and is
// acknowledged to the controller (kind, context, open exceptions); the mret that ends it (no
// exception entered since still open) pops. Nothing is taken in the cycle after an entry or
// a pop, nor after an entry from U-mode until the handler has retired UGUARD instructions.
// Counters stop while their mcountinhibit bit is set or the debug module stops them. Debug
// mode: entry sets M and MPRV does not apply; a resume to U clears MPRV.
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
  // Interrupt controller levels and nesting (doc/irq.rst)
  input  logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_ext_level_i,   // level of the offer
  input  logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_level_i,       // current level
  input  logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_timer_level_i,
  input  logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_soft_level_i,
  input  logic [3:0]           irq_uguard_i,    // instructions before nesting after U-mode
  input  logic                 irq_nested_i,    // the nesting stack is not empty
  input  ib_if_pkg::ib_irq_ctx_t irq_ctx_top_i, // its top entry, restored by a popping mret
  input  logic [2:0]           irq_ctx_top_exc_i,
  output ib_if_pkg::ib_irq_ctx_t irq_ctx_o,     // mepc, mcause, MPIE, MPP now: pushed on entry
  output logic                 irq_ack_o,       // prioritized interrupt entry now
  output logic [1:0]           irq_ack_kind_o,  // 0 controller source, 1 timer, 2 software
  output logic [2:0]           irq_ack_exc_o,   // exceptions open now: pushed on entry
  output logic                 irq_pop_o,       // a popping mret retires now
  output logic                 mret_pop_o,      // an mret now returns from a pushed handler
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
  // RNMI exception trap handler address (Smrnmi), custom machine read/write CSR
  localparam logic [11:0] CsrMnevec = 12'h7C8;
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
  localparam int unsigned MstatusTwBit = 21;
  // Entry kinds towards the controller
  localparam logic [1:0] KindSource = 2'd0;
  localparam logic [1:0] KindTimer = 2'd1;
  localparam logic [1:0] KindSoft = 2'd2;
  localparam int unsigned ExcW = 3;
  localparam logic [ExcW-1:0] ExcMax = '1;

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
  logic [31:2] mnevec_q;
  logic        fault_nmi_q;
  logic        halted_q;          // debug mode
  logic        irq_hold_q;        // an entry or a pop was applied in this cycle's predecessor
  logic [3:0]  uguard_q;          // handler instructions still to retire before nesting
  logic [ExcW-1:0] exc_open_q;    // exceptions entered and not returned at the current level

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
      CsrMnevec: rd_data_o = {mnevec_q, 2'b00};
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
  logic  ok_ext;
  logic  ok_timer;
  logic  ok_soft;
  logic  win_ext;
  logic  win_soft;

  // Ranking by level (doc/irq.rst, "Ranking"): the offer is above the current level by
  // construction, the timer and software interrupts when their level is; among equal levels
  // the order of the privileged specification: external, software, timer. All inputs come
  // from registers.
  assign ok_ext = irq_m_ext_i && mie_ext_q;
  assign ok_timer = mip_timer_q && mie_timer_q && (irq_timer_level_i > irq_level_i);
  assign ok_soft = mip_soft_q && mie_soft_q && (irq_soft_level_i > irq_level_i);
  assign win_ext = ok_ext && (!ok_soft || (irq_ext_level_i >= irq_soft_level_i)) &&
                   (!ok_timer || (irq_ext_level_i >= irq_timer_level_i));
  assign win_soft = !win_ext && ok_soft &&
                    (!ok_timer || (irq_soft_level_i >= irq_timer_level_i));
  assign irq_wake_o = ok_ext || (mip_timer_q && mie_timer_q) || (mip_soft_q && mie_soft_q);
  assign irq_enabled_o = (ok_ext || ok_timer || ok_soft) &&
                         ((priv_q == PRIV_U) || mstatus_mie_q) && nmie && !irq_hold_q &&
                         (uguard_q == '0);
  assign irq_cause_o = win_ext ? IRQ_CAUSE_M_EXT :
                       (win_soft ? IRQ_CAUSE_M_SOFT : IRQ_CAUSE_M_TIMER);
  assign nmi_pending_o = (nmi_pending_q || fault_nmi_q) && nmie;
  // Smrnmi: while mnstatus.NMIE is clear the hart behaves as though mstatus.MPRV were clear;
  // in debug mode MPRV does not apply either (dcsr.mprven is 0).
  assign data_machine_o = (mstatus_mprv_q && nmie && !halted_q) ? (mstatus_mpp_q == PRIV_M) :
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
  // Smrnmi: an exception in M-mode while NMIE is 0 (in the NMI handler, or before software
  // has set NMIE after reset) goes to the RNMI exception trap handler address. No interrupt is
  // taken while NMIE is 0, so only exceptions see this value.
  assign mtvec_o = (!nmie && (priv_q == PRIV_M)) ? {mnevec_q, 2'b00} :
                   {mtvec_base_q, 1'b0, mtvec_mode_q};
  assign mepc_o = {mepc_q, 1'b0};

  // Nesting: the context an entry pushes, and whether an mret now pops it.
  assign irq_ctx_o.mepc = {mepc_q, 1'b0};
  assign irq_ctx_o.mcause = mcause_q;
  assign irq_ctx_o.mpie = mstatus_mpie_q;
  assign irq_ctx_o.mpp = mstatus_mpp_q;

  // Entries and the pop. A prioritized entry is a trap with an interrupt cause (the NMI is
  // not a trap here). An mret pops when the stack is not empty and every exception entered
  // since the handler's entry has returned; else it returns from an exception.
  logic int_entry;
  logic exc_entry;
  logic mret_pop;

  assign int_entry = trap_i && trap_cause_i[31];
  assign exc_entry = trap_i && !trap_cause_i[31];
  assign mret_pop = irq_nested_i && (exc_open_q == '0);
  assign mret_pop_o = mret_pop;
  assign irq_ack_o = int_entry;
  assign irq_pop_o = mret_i && mret_pop;
  assign irq_ack_exc_o = exc_open_q;
  always_comb begin
    unique case (trap_cause_i[4:0])
      IRQ_CAUSE_M_TIMER: irq_ack_kind_o = KindTimer;
      IRQ_CAUSE_M_SOFT: irq_ack_kind_o = KindSoft;
      default: irq_ack_kind_o = KindSource;
    endcase
  end

  // Open exceptions of the current level: pushed with an entry (which starts at 0), restored
  // by the pop, counted up by an exception entry and down by the mret that returns from it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exc_open_q <= '0;
    end else if (int_entry) begin
      exc_open_q <= '0;
    end else if (exc_entry) begin
      if (exc_open_q != ExcMax) begin
        exc_open_q <= exc_open_q + ExcW'(1);
      end
    end else if (mret_i) begin
      if (mret_pop) begin
        exc_open_q <= irq_ctx_top_exc_i;
      end else if (exc_open_q != '0) begin
        exc_open_q <= exc_open_q - ExcW'(1);
      end
    end
  end

  // The controller applies an entry or pop one cycle after it (registered there): hold
  // interrupts off in that cycle, so that nothing is taken under its stale level or offer.
  // Entry guard: after an entry from U-mode, sp is still the U-mode stack pointer until the
  // handler's prologue has switched it; no other interrupt enters until the handler has
  // retired UGUARD instructions (or has left with mret).
  logic [3:0] uguard_dec;
  assign uguard_dec = (uguard_q > 4'(retire_count_i)) ? (uguard_q - 4'(retire_count_i)) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_hold_q <= 1'b0;
      uguard_q <= '0;
    end else begin
      irq_hold_q <= int_entry || (mret_i && mret_pop);
      if (int_entry) begin
        uguard_q <= (priv_q == PRIV_U) ? irq_uguard_i : '0;
      end else if (mret_i || mnret_i) begin
        uguard_q <= '0;
      end else begin
        uguard_q <= uguard_dec;
      end
    end
  end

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
  logic wr_mnevec;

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
  assign wr_mnevec = wr_en_i && (wr_addr_i == CsrMnevec);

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
    end else if (dbg_resume_i && (dbg_resume_priv_i != PRIV_M)) begin
      // Debug specification: a resume to a privilege below M clears MPRV.
      mstatus_mprv_q <= 1'b0;
    end else if (trap_i) begin
      mstatus_mpie_q <= mstatus_mie_q;
      mstatus_mie_q <= int_entry;
      mstatus_mpp_q <= priv_q;
    end else if (mret_i) begin
      mstatus_mie_q <= mstatus_mpie_q;
      mstatus_mpie_q <= mret_pop ? irq_ctx_top_i.mpie : 1'b1;
      mstatus_mpp_q <= mret_pop ? legal_priv(irq_ctx_top_i.mpp) : PRIV_U;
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
    end else if (mret_i && mret_pop) begin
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
      mnevec_q <= '0;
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
      if (wr_mnevec) begin
        mnevec_q <= wr_data_i[31:2];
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

  // The instruction that writes mcountinhibit is counted under the value it writes.
  logic inhibit_cy;
  logic inhibit_ir;
  assign inhibit_cy = wr_inhibit ? wr_data_i[CntCy] : inhibit_cy_q;
  assign inhibit_ir = wr_inhibit ? wr_data_i[CntIr] : inhibit_ir_q;
  assign mcycle_lo_sum = {1'b0, mcycle_q[HalfBits-1:0]} +
                         (HalfBits + 1)'(!inhibit_cy && !dbg_stopcount_i);
  assign mcycle_hi_inc = mcycle_q[63:HalfBits] + HalfBits'(1);
  assign mcycle_next = {(mcycle_lo_sum[HalfBits] ? mcycle_hi_inc : mcycle_q[63:HalfBits]),
                        mcycle_lo_sum[HalfBits-1:0]};
  assign minstret_lo_sum = {1'b0, minstret_q[HalfBits-1:0]} +
                           ((inhibit_ir || dbg_stopcount_i) ? '0 :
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
  // The NMI pin is taken once per rising edge (a pending bit that NMI entry clears). The fault
  // collector's NMI, registered here, is taken while it is high and NMIE is set (again after
  // mnret if software has not acknowledged the event in the collector); its rising edge also
  // sets the pending bit, so a request of one cycle is kept until it is taken.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mip_timer_q <= 1'b0;
      mip_soft_q <= 1'b0;
      nmi_q <= 1'b0;
      nmi_pending_q <= 1'b0;
      fault_nmi_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      mip_timer_q <= irq_m_timer_i;
      mip_soft_q <= irq_m_soft_i;
      nmi_q <= nmi_i;
      fault_nmi_q <= fault_nmi_i;
      if ((nmi_i && !nmi_q) || (fault_nmi_i && !fault_nmi_q)) begin
        nmi_pending_q <= 1'b1;
      end else if (nmi_taken_i) begin
        nmi_pending_q <= 1'b0;
      end
      if (dbg_enter_i) begin
        halted_q <= 1'b1;
      end else if (dbg_resume_i) begin
        halted_q <= 1'b0;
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
  a_entry_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int_entry |-> !irq_hold_q && nmie)
  else $error("ib_csr: interrupt entry in a held cycle or with NMIE clear");
  a_ext_entry_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (int_entry && (irq_ack_kind_o == KindSource)) |-> irq_m_ext_i)
  else $error("ib_csr: controller entry without an offer");
  a_nmi_taken_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    nmi_taken_i |-> (nmi_pending_q || fault_nmi_q))
  else $error("ib_csr: NMI taken while none pending");
`endif

endmodule
