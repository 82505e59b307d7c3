// ib_fault_regs: registers of the fault collector (system-register block 2).
//
// Decodes one system-register request a cycle; the response (rdata, err) is registered and
// valid in the cycle after the request, and a write takes effect at the same edge. err for a
// U-mode access, an unmapped offset, a partial write, a write to a read-only register and a
// write to a lockable register while locked (CTRL.LOCK, and WDT_LOCK for the windowed
// watchdog's registers). Every register here is on the core reset; the records it reads live
// on the power-on reset in the other blocks (doc/registers.rst, "Fault-collector registers").
// Latency: one cycle. Handshakes: the system-register bus never waits; command outputs
// (pop, clear, counter clears, refresh, configuration write, acknowledge) are one-cycle pulses.
module ib_fault_regs #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type             sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t,
  parameter type             inject_t = ib_if_pkg::ib_err_inject_t,
  parameter type             entry_t = ib_fault_pkg::log_entry_t,
  localparam int unsigned    CountW = $clog2(Cfg.FaultLogEntries + 1),
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits,
  localparam int unsigned    Targets = ib_fault_pkg::InjTargets,
  localparam int unsigned    Classes = ib_fault_pkg::Classes,
  localparam int unsigned    Causes = ib_fault_pkg::Causes,
  localparam int unsigned    EscW = ib_fault_pkg::EscBits,
  localparam int unsigned    ThreshW = ib_fault_pkg::ThreshBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // ---------------------------------------------------------------- system-register target
  input  logic                          sysreg_req_valid_i,
  input  sysreg_req_t                   sysreg_req_i,
  output sysreg_rsp_t                   sysreg_rsp_o,
  // ---------------------------------------------------------------- status in
  input  logic                          fault_i,          // log not empty
  input  logic                          fatal_i,
  input  logic                          safe_i,
  input  logic                          nmi_pending_i,    // fault_nmi
  input  entry_t                        log_head_i,
  input  logic [CountW-1:0]             log_count_i,
  input  logic [31:0]                   cnt_corr_i,
  input  logic [31:0]                   cnt_unc_i,
  input  logic [31:0]                   cnt_fatal_i,
  input  logic [15:0]                   cnt_log_ovf_i,
  input  logic [15:0]                   cnt_drop_i,
  input  logic [31:0]                   time_i,
  input  logic                          wdt_enabled_i,
  input  logic                          wdt_barked_i,
  input  logic                          wdt_bitten_i,
  input  logic                          wdt_cfg_busy_i,
  input  logic                          first_valid_i,    // first-event record
  input  entry_t                        first_i,
  input  logic [15:0]                   drop_corr_i,
  input  logic [7:0]                    drop_unc_i,
  input  logic [7:0]                    drop_fatal_i,
  input  logic                          esc_run_i,
  input  logic [Causes-1:0]             rst_cause_i,
  input  logic                          rst_req_i,
  // ---------------------------------------------------------------- control out
  output logic                          lock_o,
  output logic [3:0]                    nmi_en_o,         // EnCorr, EnUnc, EnFatal, EnWdt
  output logic [2:0]                    safe_en_o,
  output logic                          safe_force_o,     // pulse
  output logic                          log_pop_o,        // pulse
  output logic                          log_clear_o,      // pulse
  output logic                          cnt_corr_clear_o,
  output logic                          cnt_unc_clear_o,
  output logic                          cnt_fatal_clear_o,
  output logic                          cnt_ovf_clear_o,
  output logic                          drop_clear_o,     // pulse
  output logic                          nmi_ack_o,        // in the request cycle
  output logic                          rst_sw_req_o,     // pulse
  output logic [Causes-1:0]             rst_cause_clear_o,  // pulse per cause bit
  output logic [1:0]                    esc_ctrl_o,       // EscTmrEn, EscRstEn
  output logic [EscW-1:0]               esc_timeout_o,
  output logic [Classes-1:0][ThreshW-1:0] class_thresh_o,
  output logic [TmoW-1:0]               axi_tmo_i_o,
  output logic [TmoW-1:0]               axi_tmo_d_o,
  output logic [TmoW-1:0]               pp_tmo_o,
  output logic [ib_fault_pkg::RwdtBits-1:0] rwdt_limit_o,
  output ib_fault_pkg::wdt_cfg_t        wdt_cfg_o,
  output logic                          wdt_cfg_write_o,  // pulse
  output logic                          wdt_refresh_o,    // pulse
  output logic                          wdt_bad_key_o,    // with wdt_refresh_o
  output logic [ib_fault_pkg::ScrubBits-1:0] scrub_interval_o,
  // ---------------------------------------------------------------- injection
  output ib_fault_pkg::axi_inj_e        inj_axi_i_o,
  input  logic                          inj_axi_i_taken_i,
  output ib_fault_pkg::axi_inj_e        inj_axi_d_o,
  input  logic                          inj_axi_d_taken_i,
  output ib_fault_pkg::pp_inj_e         inj_pp_o,
  input  logic                          inj_pp_taken_i,
  output inject_t [Targets-1:0]         inj_mem_o,        // ITCM, DTCM, I$ data/tag, D$ data/tag
  input  logic [Targets-1:0]            inj_mem_done_i,
  // ---------------------------------------------------------------- AXI master adapters
  // Index 1 the instruction master, 0 the data master (the events' master field).
  output ib_fault_pkg::axi_mst_ctrl_t [1:0]   axi_mst_ctrl_o,
  input  ib_fault_pkg::axi_mst_status_t [1:0] axi_mst_status_i
);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------------------------
  logic [11:0] offset;
  logic        rd_en;
  logic        wr_en;
  logic        full_word;
  logic        mapped;
  logic        read_only;
  logic        lockable;
  logic        wdt_reg;       // locked by WDT_LOCK as well
  logic        access_err;
  logic        wr_ok;
  logic [31:0] wdata;

  assign offset = {sysreg_req_i.addr[11:2], 2'b00};
  assign wdata = sysreg_req_i.wdata;
  assign full_word = (sysreg_req_i.be == 4'b1111);

  always_comb begin
    mapped = 1'b1;
    read_only = 1'b0;
    lockable = 1'b0;
    wdt_reg = 1'b0;
    unique case (offset)
      RegStatus, RegLogInfo, RegLogAddr, RegLogTime, RegTime, RegWdtStatus, RegFirstInfo,
      RegFirstAddr, RegFirstTime: read_only = 1'b1;
      RegCtrl, RegCntCorr, RegCntUnc, RegCntFatal, RegCntOvf, RegLogCtrl, RegWdtRefresh,
      RegNmiAck, RegDropCnt, RegRstReq, RegWdtLock: ;
      RegNmiEn, RegSafeEn, RegAxiTmoI, RegAxiTmoD, RegPpTmo, RegRwdtLimit, RegInjAxi, RegInjPp,
      RegInjMemCtrl, RegInjMemAddr, RegInjMemBits, RegScrubIntvl, RegEscCtrl, RegEscTimeout,
      RegClassThresh: lockable = 1'b1;
      RegWdtCtrl, RegWdtTimeout, RegWdtWindow, RegWdtBark: begin
        lockable = 1'b1;
        wdt_reg = 1'b1;
      end
      RegAxiIso, RegAxiQuarI, RegAxiQuarD, RegAxiLate: ;
      RegAxiHsTmo: lockable = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  logic lock_q;
  logic wdt_lock_q;

  assign access_err = sysreg_req_i.user || !mapped ||
                      (sysreg_req_i.we && (!full_word || read_only || (lockable && lock_q) ||
                                           (wdt_reg && wdt_lock_q)));
  assign rd_en = sysreg_req_valid_i && !sysreg_req_i.we && !access_err;
  assign wr_en = sysreg_req_valid_i && sysreg_req_i.we && !access_err;
  assign wr_ok = wr_en;

  function automatic logic wr_at(logic en, logic [11:0] off, logic [11:0] reg_off);
    return en && (off == reg_off);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------------------------
  logic [3:0]           nmi_en_q;
  logic [2:0]           safe_en_q;
  logic [TmoW-1:0]      axi_tmo_i_q;
  logic [TmoW-1:0]      axi_tmo_d_q;
  logic [TmoW-1:0]      pp_tmo_q;
  logic [RwdtBits-1:0]  rwdt_limit_q;
  logic                 wdt_en_q;
  logic [WdtBits-1:0]   wdt_timeout_q;
  logic [WdtBits-1:0]   wdt_window_q;
  logic [WdtBits-1:0]   wdt_bark_q;
  logic [ScrubBits-1:0] scrub_q;
  logic [1:0]           esc_ctrl_q;
  logic [EscW-1:0]      esc_timeout_q;
  logic [Classes-1:0][ThreshW-1:0] thresh_q;
  // NMI_EN: UNC and FATAL can be cleared by a write, not set again before the core reset.
  localparam logic [3:0] NmiEnOneWay = (4'b1 << EnUnc) | (4'b1 << EnFatal);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= 1'b0;
      nmi_en_q <= NmiEnReset;
      safe_en_q <= SafeEnReset;
      axi_tmo_i_q <= AxiTmoReset;
      axi_tmo_d_q <= AxiTmoReset;
      pp_tmo_q <= PpTmoReset;
      rwdt_limit_q <= '0;
      wdt_en_q <= 1'b0;
      wdt_timeout_q <= WdtTimeoutReset;
      wdt_window_q <= '0;
      wdt_bark_q <= '0;
      wdt_lock_q <= 1'b0;
      scrub_q <= ScrubBits'(Cfg.TcmScrubInterval);
      esc_ctrl_q <= EscCtrlReset;
      esc_timeout_q <= EscTimeoutReset;
      thresh_q <= '0;
    end else begin
      if (wr_at(wr_ok, offset, RegCtrl) && wdata[0]) lock_q <= 1'b1;
      if (wr_at(wr_ok, offset, RegWdtLock) && wdata[0]) wdt_lock_q <= 1'b1;
      if (wr_at(wr_ok, offset, RegNmiEn)) begin
        nmi_en_q <= (wdata[3:0] & ~NmiEnOneWay) | (wdata[3:0] & nmi_en_q & NmiEnOneWay);
      end
      if (wr_at(wr_ok, offset, RegWdtBark)) wdt_bark_q <= wdata[WdtBits-1:0];
      if (wr_at(wr_ok, offset, RegEscCtrl)) esc_ctrl_q <= wdata[1:0];
      if (wr_at(wr_ok, offset, RegEscTimeout)) esc_timeout_q <= wdata[EscW-1:0];
      if (wr_at(wr_ok, offset, RegClassThresh)) begin
        for (int unsigned c = 0; c < Classes; c++) begin
          thresh_q[c] <= wdata[ThreshW*c+:ThreshW];
        end
      end
      if (wr_at(wr_ok, offset, RegSafeEn)) safe_en_q <= wdata[2:0];
      if (wr_at(wr_ok, offset, RegAxiTmoI)) axi_tmo_i_q <= wdata[TmoW-1:0];
      if (wr_at(wr_ok, offset, RegAxiTmoD)) axi_tmo_d_q <= wdata[TmoW-1:0];
      if (wr_at(wr_ok, offset, RegPpTmo)) pp_tmo_q <= wdata[TmoW-1:0];
      if (wr_at(wr_ok, offset, RegRwdtLimit)) rwdt_limit_q <= wdata[RwdtBits-1:0];
      if (wr_at(wr_ok, offset, RegWdtCtrl)) wdt_en_q <= wdata[0];
      if (wr_at(wr_ok, offset, RegWdtTimeout)) wdt_timeout_q <= wdata[WdtBits-1:0];
      if (wr_at(wr_ok, offset, RegWdtWindow)) wdt_window_q <= wdata[WdtBits-1:0];
      if (wr_at(wr_ok, offset, RegScrubIntvl)) scrub_q <= wdata[ScrubBits-1:0];
    end
  end

  assign lock_o = lock_q;
  assign nmi_en_o = nmi_en_q;
  assign safe_en_o = safe_en_q;
  assign axi_tmo_i_o = axi_tmo_i_q;
  assign axi_tmo_d_o = axi_tmo_d_q;
  assign pp_tmo_o = pp_tmo_q;
  assign rwdt_limit_o = rwdt_limit_q;
  assign scrub_interval_o = scrub_q;
  assign wdt_cfg_o = '{
          en: wdt_en_q,
          timeout: wdt_timeout_q,
          window: wdt_window_q,
          bark: wdt_bark_q
      };
  assign esc_ctrl_o = esc_ctrl_q;
  assign esc_timeout_o = esc_timeout_q;
  assign class_thresh_o = thresh_q;

  // ---------------------------------------------------------------------------------------------
  // Command pulses (registered, in the cycle after the request)
  // ---------------------------------------------------------------------------------------------
  logic wdt_key1_seen_q;  // the first refresh key was written

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      safe_force_o <= 1'b0;
      log_pop_o <= 1'b0;
      log_clear_o <= 1'b0;
      cnt_corr_clear_o <= 1'b0;
      cnt_unc_clear_o <= 1'b0;
      cnt_fatal_clear_o <= 1'b0;
      cnt_ovf_clear_o <= 1'b0;
      drop_clear_o <= 1'b0;
      rst_sw_req_o <= 1'b0;
      rst_cause_clear_o <= '0;
      wdt_cfg_write_o <= 1'b0;
      wdt_refresh_o <= 1'b0;
      wdt_bad_key_o <= 1'b0;
    end else begin
      safe_force_o <= wr_at(wr_ok, offset, RegCtrl) && wdata[1];
      log_pop_o <= wr_at(wr_ok, offset, RegLogCtrl) && wdata[0];
      log_clear_o <= wr_at(wr_ok, offset, RegLogCtrl) && wdata[1];
      cnt_corr_clear_o <= wr_at(wr_ok, offset, RegCntCorr);
      cnt_unc_clear_o <= wr_at(wr_ok, offset, RegCntUnc);
      cnt_fatal_clear_o <= wr_at(wr_ok, offset, RegCntFatal);
      cnt_ovf_clear_o <= wr_at(wr_ok, offset, RegCntOvf);
      drop_clear_o <= wr_at(wr_ok, offset, RegDropCnt);
      rst_sw_req_o <= wr_at(wr_ok, offset, RegRstReq) && wdata[RstReqSwBit];
      rst_cause_clear_o <= wr_at(wr_ok, offset, RegRstReq) ? wdata[CauseLsb+:Causes] : '0;
      wdt_cfg_write_o <= wr_at(wr_ok, offset, RegWdtCtrl) ||
                         wr_at(wr_ok, offset, RegWdtTimeout) ||
                         wr_at(wr_ok, offset, RegWdtWindow) ||
                         wr_at(wr_ok, offset, RegWdtBark);
      wdt_refresh_o <= wr_at(wr_ok, offset, RegWdtRefresh) &&
                       !((wdata == WdtKey1) && !wdt_key1_seen_q);
      wdt_bad_key_o <= wr_at(wr_ok, offset, RegWdtRefresh) &&
                       !((wdata == WdtKey2) && wdt_key1_seen_q) &&
                       !((wdata == WdtKey1) && !wdt_key1_seen_q);
    end
  end

  // The acknowledge acts in the request cycle, so that fault_nmi is low from the response on
  // and a read after the write (an NMI handler's last access before mnret) sees it low.
  assign nmi_ack_o = wr_at(wr_ok, offset, RegNmiAck) && wdata[0];

  // A first key after a first key restarts nothing: the second first key is a wrong key.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wdt_key1_seen_q <= 1'b0;
    end else if (wr_at(wr_ok, offset, RegWdtRefresh)) begin
      wdt_key1_seen_q <= (wdata == WdtKey1) && !wdt_key1_seen_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Injection registers
  // ---------------------------------------------------------------------------------------------
  axi_inj_e    inj_axi_i_q;
  axi_inj_e    inj_axi_d_q;
  pp_inj_e     inj_pp_q;
  logic        inj_mem_arm_q;
  logic        inj_mem_two_q;
  logic        inj_mem_on_write_q;
  logic [2:0]  inj_mem_target_q;
  logic [31:0] inj_mem_addr_q;
  logic [5:0]  inj_mem_bit0_q;
  logic [5:0]  inj_mem_bit1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_axi_i_q <= AXI_INJ_NONE;
      inj_axi_d_q <= AXI_INJ_NONE;
      inj_pp_q <= PP_INJ_NONE;
    end else begin
      if (wr_at(wr_ok, offset, RegInjAxi)) begin
        inj_axi_i_q <= axi_inj_e'(wdata[1:0]);
        inj_axi_d_q <= axi_inj_e'(wdata[5:4]);
      end else begin
        if (inj_axi_i_taken_i) inj_axi_i_q <= AXI_INJ_NONE;
        if (inj_axi_d_taken_i) inj_axi_d_q <= AXI_INJ_NONE;
      end
      if (wr_at(wr_ok, offset, RegInjPp)) begin
        inj_pp_q <= pp_inj_e'(wdata[1:0]);
      end else if (inj_pp_taken_i) begin
        inj_pp_q <= PP_INJ_NONE;
      end
    end
  end

  assign inj_axi_i_o = inj_axi_i_q;
  assign inj_axi_d_o = inj_axi_d_q;
  assign inj_pp_o = inj_pp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_mem_arm_q <= 1'b0;
      inj_mem_two_q <= 1'b0;
      inj_mem_on_write_q <= 1'b0;
      inj_mem_target_q <= '0;
      inj_mem_addr_q <= '0;
      inj_mem_bit0_q <= '0;
      inj_mem_bit1_q <= '0;
    end else begin
      if (wr_at(wr_ok, offset, RegInjMemCtrl)) begin
        inj_mem_arm_q <= wdata[31];
        inj_mem_two_q <= wdata[8];
        inj_mem_on_write_q <= wdata[4];
        inj_mem_target_q <= wdata[2:0];
      end else if (inj_mem_arm_q && (inj_mem_target_q < 3'(Targets)) &&
                   inj_mem_done_i[inj_mem_target_q]) begin
        inj_mem_arm_q <= 1'b0;
      end
      if (wr_at(wr_ok, offset, RegInjMemAddr)) inj_mem_addr_q <= wdata;
      if (wr_at(wr_ok, offset, RegInjMemBits)) begin
        inj_mem_bit0_q <= wdata[5:0];
        inj_mem_bit1_q <= wdata[13:8];
      end
    end
  end

  // The flip mask of the armed injection: bit bit0, and bit bit1 when two. It is registered,
  // written with the register that changes one of its inputs, so that the arrays' injected
  // reads and writes (a D-cache read's codeword flip ahead of its correction) start from a
  // flop and not from the bit-number decoders.
  function automatic logic [EccCodeBits-1:0] inj_flip_mask(logic [5:0] bit0, logic [5:0] bit1,
                                                           logic two);
    logic [EccCodeBits-1:0] mask;
    mask = '0;
    for (int unsigned b = 0; b < EccCodeBits; b++) begin
      if (bit0 == 6'(b)) mask[b] = 1'b1;
      if (two && (bit1 == 6'(b))) mask[b] = 1'b1;
    end
    return mask;
  endfunction

  logic [EccCodeBits-1:0] inj_mask_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_mask_q <= inj_flip_mask('0, '0, 1'b0);
    end else if (wr_at(wr_ok, offset, RegInjMemCtrl)) begin
      inj_mask_q <= inj_flip_mask(inj_mem_bit0_q, inj_mem_bit1_q, wdata[8]);
    end else if (wr_at(wr_ok, offset, RegInjMemBits)) begin
      inj_mask_q <= inj_flip_mask(wdata[5:0], wdata[13:8], inj_mem_two_q);
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Targets; t++) begin
      inj_mem_o[t] = '0;
      inj_mem_o[t].armed = inj_mem_arm_q && (inj_mem_target_q == 3'(t));
      inj_mem_o[t].on_write = inj_mem_on_write_q;
      inj_mem_o[t].addr = inj_mem_addr_q;
      inj_mem_o[t].mask = inj_mask_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // AXI master adapters (0x0C0 to 0x0DF): the handshake limit, and registered command pulses
  // (release of the isolation and of quarantined IDs, clear of the late count)
  // ---------------------------------------------------------------------------------------------
  logic [TmoW-1:0] axi_hs_tmo_q;
  axi_mst_ctrl_t [1:0] axi_ctrl_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_hs_tmo_q <= AxiHsTmoReset;
    end else if (wr_at(wr_ok, offset, RegAxiHsTmo)) begin
      axi_hs_tmo_q <= wdata[TmoW-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_ctrl_q <= '0;
    end else begin
      for (int unsigned m = 0; m < 2; m++) begin
        axi_ctrl_q[m].iso_release <= wr_at(wr_ok, offset, RegAxiIso) && wdata[1 - m];
        axi_ctrl_q[m].late_clear <= wr_at(wr_ok, offset, RegAxiLate);
      end
      axi_ctrl_q[1].quar_release <= wr_at(wr_ok, offset, RegAxiQuarI) ? wdata[15:0] : '0;
      axi_ctrl_q[0].quar_release <= wr_at(wr_ok, offset, RegAxiQuarD) ? wdata[15:0] : '0;
    end
  end

  always_comb begin
    axi_mst_ctrl_o = axi_ctrl_q;
    axi_mst_ctrl_o[1].hs_limit = axi_hs_tmo_q;
    axi_mst_ctrl_o[0].hs_limit = axi_hs_tmo_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------
  // LOG_INFO layout of one entry; all zero for an empty entry. The address and the time of the
  // entry have registers of their own.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] entry_info(entry_t entry);
    logic [31:0] info;
    info = '0;
    info[31] = (entry.cls != CLASS_NONE);
    info[29:28] = entry.cls;
    info[27:24] = entry.src;
    info[22:16] = entry.syndrome;
    info[15:12] = entry.id;
    info[11:8] = entry.be;
    info[5:4] = entry.way;
    info[0] = entry.master;
    return info;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic [31:0] rdata;

  always_comb begin
    rdata = '0;
    unique case (offset)
      RegStatus: begin
        rdata[0] = fault_i;
        rdata[1] = fatal_i;
        rdata[2] = safe_i;
        rdata[3] = lock_q;
        rdata[4] = nmi_pending_i;
        rdata[5] = rst_req_i;
        rdata[6] = esc_run_i;
        rdata[7] = first_valid_i;
        rdata[15:8] = 8'(log_count_i);
      end
      RegNmiEn: rdata[3:0] = nmi_en_q;
      RegSafeEn: rdata[2:0] = safe_en_q;
      RegCntCorr: rdata = cnt_corr_i;
      RegCntUnc: rdata = cnt_unc_i;
      RegCntFatal: rdata = cnt_fatal_i;
      RegCntOvf: rdata = {cnt_drop_i, cnt_log_ovf_i};
      RegLogInfo: rdata = entry_info(log_head_i);
      RegFirstInfo: rdata = first_valid_i ? entry_info(first_i) : '0;
      RegFirstAddr: rdata = first_valid_i ? first_i.addr : '0;
      RegFirstTime: rdata = first_valid_i ? first_i.time_stamp : '0;
      RegNmiAck: rdata[0] = nmi_pending_i;
      RegEscCtrl: rdata[1:0] = esc_ctrl_q;
      RegEscTimeout: rdata[EscW-1:0] = esc_timeout_q;
      RegClassThresh: rdata[Classes*ThreshW-1:0] = thresh_q;
      RegDropCnt: rdata = {drop_fatal_i, drop_unc_i, drop_corr_i};
      RegRstReq: begin
        rdata[0] = rst_req_i;
        rdata[CauseLsb+:Causes] = rst_cause_i;
      end
      RegWdtBark: rdata[WdtBits-1:0] = wdt_bark_q;
      RegWdtLock: rdata[0] = wdt_lock_q;
      RegLogAddr: rdata = log_head_i.addr;
      RegLogTime: rdata = log_head_i.time_stamp;
      RegTime: rdata = time_i;
      RegAxiTmoI: rdata[TmoW-1:0] = axi_tmo_i_q;
      RegAxiTmoD: rdata[TmoW-1:0] = axi_tmo_d_q;
      RegPpTmo: rdata[TmoW-1:0] = pp_tmo_q;
      RegRwdtLimit: rdata[RwdtBits-1:0] = rwdt_limit_q;
      RegWdtCtrl: rdata[0] = wdt_en_q;
      RegWdtTimeout: rdata[WdtBits-1:0] = wdt_timeout_q;
      RegWdtWindow: rdata[WdtBits-1:0] = wdt_window_q;
      RegWdtStatus: begin
        rdata[0] = wdt_enabled_i;
        rdata[1] = wdt_barked_i;
        rdata[2] = wdt_cfg_busy_i;
        rdata[3] = wdt_bitten_i;
        rdata[4] = wdt_lock_q;
      end
      RegInjAxi: begin
        rdata[1:0] = inj_axi_i_q;
        rdata[5:4] = inj_axi_d_q;
      end
      RegInjPp: rdata[1:0] = inj_pp_q;
      RegInjMemCtrl: begin
        rdata[31] = inj_mem_arm_q;
        rdata[8] = inj_mem_two_q;
        rdata[4] = inj_mem_on_write_q;
        rdata[2:0] = inj_mem_target_q;
      end
      RegInjMemAddr: rdata = inj_mem_addr_q;
      RegInjMemBits: begin
        rdata[5:0] = inj_mem_bit0_q;
        rdata[13:8] = inj_mem_bit1_q;
      end
      RegScrubIntvl: rdata[ScrubBits-1:0] = scrub_q;
      RegAxiIso: begin
        rdata[0] = axi_mst_status_i[1].iso;
        rdata[1] = axi_mst_status_i[0].iso;
        rdata[8] = axi_mst_status_i[1].held;
        rdata[9] = axi_mst_status_i[0].held;
      end
      RegAxiQuarI: rdata[15:0] = axi_mst_status_i[1].quar;
      RegAxiQuarD: rdata[15:0] = axi_mst_status_i[0].quar;
      RegAxiLate: rdata = {axi_mst_status_i[0].late, axi_mst_status_i[1].late};
      RegAxiHsTmo: rdata[TmoW-1:0] = axi_hs_tmo_q;
      default: rdata = '0;
    endcase
  end

  sysreg_rsp_t rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q <= '0;
      if (sysreg_req_valid_i) begin
        rsp_q.err <= access_err;
        rsp_q.rdata <= rd_en ? rdata : '0;
      end
    end
  end

  assign sysreg_rsp_o = rsp_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // The registered flip mask always equals the decode of the bit-number registers.
  a_inj_mask_regs : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     inj_mask_q == inj_flip_mask(inj_mem_bit0_q, inj_mem_bit1_q,
                                                               inj_mem_two_q));
  // At most one memory array is armed.
  a_inj_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  $onehot0({inj_mem_o[5].armed, inj_mem_o[4].armed,
                                            inj_mem_o[3].armed, inj_mem_o[2].armed,
                                            inj_mem_o[1].armed, inj_mem_o[0].armed}));
  // Nothing changes a lockable register while locked.
  a_locked_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     lock_q |=> $stable(nmi_en_q) && $stable(safe_en_q) &&
                                     $stable(axi_tmo_i_q) && $stable(axi_tmo_d_q) &&
                                     $stable(pp_tmo_q) && $stable(rwdt_limit_q) &&
                                     $stable(wdt_en_q) && $stable(scrub_q) &&
                                     $stable(esc_ctrl_q) && $stable(esc_timeout_q) &&
                                     $stable(thresh_q));
  a_wdt_locked_stable : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         wdt_lock_q |=> $stable(wdt_en_q) &&
                                         $stable(wdt_timeout_q) && $stable(wdt_window_q) &&
                                         $stable(wdt_bark_q));
  // UNC and FATAL of NMI_EN never turn on after reset.
  a_nmi_unc_one_way : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       !nmi_en_q[EnUnc] |=> !nmi_en_q[EnUnc]);
  a_nmi_fatal_one_way : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                         !nmi_en_q[EnFatal] |=> !nmi_en_q[EnFatal]);
  // verilog_format: on
`endif

endmodule
