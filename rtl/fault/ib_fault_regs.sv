// ib_fault_regs: registers of the fault collector (system-register block 2).
//
// Decodes one system-register request a cycle; the response (rdata, err) is registered and
// valid in the cycle after the request, and a write takes effect at the same edge. err for a
// U-mode access, an unmapped offset, a partial write, a write to a read-only register and a
// write to a lockable register while locked (doc/fault.rst, "Register map").
// Latency: one cycle. Handshakes: the system-register bus never waits; command outputs
// (pop, clear, counter clears, refresh, configuration write) are one-cycle pulses.
module ib_fault_regs #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type             sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t,
  parameter type             inject_t = ib_if_pkg::ib_err_inject_t,
  parameter type             entry_t = ib_fault_pkg::log_entry_t,
  localparam int unsigned    CountW = $clog2(Cfg.FaultLogEntries + 1),
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits,
  localparam int unsigned    Targets = ib_fault_pkg::InjTargets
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
  input  logic                          nmi_pending_i,
  input  entry_t                        log_head_i,
  input  logic [CountW-1:0]             log_count_i,
  input  logic [31:0]                   cnt_corr_i,
  input  logic [31:0]                   cnt_unc_i,
  input  logic [31:0]                   cnt_fatal_i,
  input  logic [15:0]                   cnt_log_ovf_i,
  input  logic [15:0]                   cnt_drop_i,
  input  logic [31:0]                   time_i,
  input  logic                          wdt_enabled_i,
  input  logic                          wdt_first_i,
  input  logic                          wdt_cfg_busy_i,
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
    unique case (offset)
      RegStatus, RegLogInfo, RegLogAddr, RegLogTime, RegTime, RegWdtStatus: read_only = 1'b1;
      RegCtrl, RegCntCorr, RegCntUnc, RegCntFatal, RegCntOvf, RegLogCtrl, RegWdtRefresh: ;
      RegNmiEn, RegSafeEn, RegAxiTmoI, RegAxiTmoD, RegPpTmo, RegRwdtLimit, RegWdtCtrl,
      RegWdtTimeout, RegWdtWindow, RegInjAxi, RegInjPp, RegInjMemCtrl, RegInjMemAddr,
      RegInjMemBits, RegScrubIntvl: lockable = 1'b1;
      RegAxiIso, RegAxiQuarI, RegAxiQuarD, RegAxiLate: ;
      RegAxiHsTmo: lockable = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  logic lock_q;

  assign access_err = sysreg_req_i.user || !mapped ||
                      (sysreg_req_i.we && (!full_word || read_only || (lockable && lock_q)));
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
  logic [ScrubBits-1:0] scrub_q;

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
      scrub_q <= ScrubBits'(Cfg.TcmScrubInterval);
    end else begin
      if (wr_at(wr_ok, offset, RegCtrl) && wdata[0]) lock_q <= 1'b1;
      if (wr_at(wr_ok, offset, RegNmiEn)) nmi_en_q <= wdata[3:0];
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
  assign wdt_cfg_o = '{en: wdt_en_q, timeout: wdt_timeout_q, window: wdt_window_q};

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
      wdt_cfg_write_o <= wr_at(wr_ok, offset, RegWdtCtrl) ||
                         wr_at(wr_ok, offset, RegWdtTimeout) ||
                         wr_at(wr_ok, offset, RegWdtWindow);
      wdt_refresh_o <= wr_at(wr_ok, offset, RegWdtRefresh) &&
                       !((wdata == WdtKey1) && !wdt_key1_seen_q);
      wdt_bad_key_o <= wr_at(wr_ok, offset, RegWdtRefresh) &&
                       !((wdata == WdtKey2) && wdt_key1_seen_q) &&
                       !((wdata == WdtKey1) && !wdt_key1_seen_q);
    end
  end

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

  logic [EccCodeBits-1:0] inj_mask;

  always_comb begin
    inj_mask = '0;
    for (int unsigned b = 0; b < EccCodeBits; b++) begin
      if (inj_mem_bit0_q == 6'(b)) inj_mask[b] = 1'b1;
      if (inj_mem_two_q && (inj_mem_bit1_q == 6'(b))) inj_mask[b] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < Targets; t++) begin
      inj_mem_o[t] = '0;
      inj_mem_o[t].armed = inj_mem_arm_q && (inj_mem_target_q == 3'(t));
      inj_mem_o[t].on_write = inj_mem_on_write_q;
      inj_mem_o[t].addr = inj_mem_addr_q;
      inj_mem_o[t].mask = inj_mask;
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
        rdata[15:8] = 8'(log_count_i);
      end
      RegNmiEn: rdata[3:0] = nmi_en_q;
      RegSafeEn: rdata[2:0] = safe_en_q;
      RegCntCorr: rdata = cnt_corr_i;
      RegCntUnc: rdata = cnt_unc_i;
      RegCntFatal: rdata = cnt_fatal_i;
      RegCntOvf: rdata = {cnt_drop_i, cnt_log_ovf_i};
      RegLogInfo: begin
        rdata[31] = (log_head_i.cls != CLASS_NONE);
        rdata[29:28] = log_head_i.cls;
        rdata[27:24] = log_head_i.src;
        rdata[22:16] = log_head_i.syndrome;
        rdata[15:12] = log_head_i.id;
        rdata[11:8] = log_head_i.be;
        rdata[5:4] = log_head_i.way;
        rdata[0] = log_head_i.master;
      end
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
        rdata[1] = wdt_first_i;
        rdata[2] = wdt_cfg_busy_i;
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
                                     $stable(wdt_en_q) && $stable(scrub_q));
  // verilog_format: on
`endif

endmodule
