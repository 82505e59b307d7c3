// ib_backend: decode, issue with register read, two execute pipes, memory and writeback
// stages, forwarding, scoreboard, machine-mode CSRs, traps, interrupts and the retire port.
//
// Stages: D (ib_decode_stage), IS (ib_issue, ib_regfile), EX (ib_ex_stage), MEM
// (ib_mem_stage), WB (ib_wb_stage); CSRs in ib_csr. Up to two instructions a cycle, in order.
// Frontend: fe_valid_i/de_ready_o per queue entry, in order. Redirect: from WB (trap,
// interrupt, NMI, mret: REDIRECT_TRAP; fence.i: REDIRECT_FENCE_I) with priority over the EX
// mispredict (REDIRECT_MISPREDICT); one predictor update a cycle from EX.
// Load-store unit: lsu_req_valid_o as the memory operation moves from EX to MEM (only into a
// free MEM); MEM holds until lsu_rsp_valid_i and takes the response in that cycle;
// lsu_nonspec_o, lsu_commit_o and lsu_flush_o from WB (doc/backend.rst, "Load-store unit").
// Interrupts: irq_m_*_i through mip, mie and mstatus.MIE; nmi_i (rising edge) to the mtvec
// base with mnepc and mncause 0x8000_0000 (Smrnmi), while mnstatus.NMIE is set. core_sleep_o
// while wfi waits in WB. PMP and privilege state (pmp_regions_o, priv_o, data_machine_o) for
// the checkers in ib_core.
// Retire port: one record per retired or trapped instruction and per interrupt, slot 0 first.
// Latency: decode to writeback four cycles without stalls.
module ib_backend #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type retire_t = ib_if_pkg::ib_retire_t
) (
  // Clock and reset
  input  logic                          clk_i,
  input  logic                          rst_ni,
  // Identity
  input  logic [31:0]                   hart_id_i,
  // Frontend instruction queue head
  input  logic [1:0]                    fe_valid_i,
  input  ib_if_pkg::ib_fe_instr_t [1:0] fe_instr_i,
  output logic [1:0]                    de_ready_o,
  // Redirect and predictor training
  output logic                          redirect_valid_o,
  output ib_if_pkg::ib_redirect_t       redirect_o,
  output logic                          bp_update_valid_o,
  output ib_if_pkg::ib_bp_update_t      bp_update_o,
  // Load-store unit
  output logic                          lsu_req_valid_o,
  output ib_if_pkg::ib_lsu_req_t        lsu_req_o,
  input  logic                          lsu_rsp_valid_i,
  input  ib_if_pkg::ib_lsu_rsp_t        lsu_rsp_i,
  output logic                          lsu_nonspec_o,
  output logic                          lsu_commit_o,
  output logic                          lsu_flush_o,
  // Interrupt requests (levels, core domain) and NMI
  input  logic                          irq_m_ext_i,
  input  logic                          irq_m_timer_i,
  input  logic                          irq_m_soft_i,
  input  logic                          nmi_i,
  // Machine timer value (time CSR)
  input  logic [63:0]                   mtime_i,
  // PMP and privilege state towards the fetch and memory-stage checkers
  output ib_if_pkg::ib_pmp_region_t [ib_pkg::PmpMaxRegions-1:0] pmp_regions_o,
  output ib_riscv_pkg::priv_e           priv_o,          // fetch privilege
  output logic                          data_machine_o,  // data privilege M (MPRV applied)
  // menvcfg towards the load-store unit's cache-block operations
  output logic [1:0]                    menvcfg_cbie_o,
  output logic                          menvcfg_cbcfe_o,
  // Status
  output logic                          core_sleep_o,
  // Retire port, slot 0 older than slot 1
  output retire_t [1:0]                 retire_o
);
  import ib_if_pkg::*;
  import ib_riscv_pkg::*;
  import ib_backend_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Signals between the stages
  // ---------------------------------------------------------------------------------------------
  // Decode -> issue
  logic [1:0]          d_valid;
  ib_dec_t [1:0]       d_entry;
  logic [1:0]          issue;
  logic                d_flush;
  // Issue -> execute, register file
  ib_is_slot_t [1:0]   is_slot;
  logic [1:0][31:0]    is_rs1;
  logic [1:0][31:0]    is_rs2;
  logic [3:0][4:0]     rf_raddr;
  logic [3:0][31:0]    rf_rdata;
  logic [1:0]          rf_we;
  logic [1:0][4:0]     rf_waddr;
  logic [1:0][31:0]    rf_wdata;
  // Execute state
  logic                ex_valid;
  logic                ex_accept;
  logic                ex_advance;
  logic                ex_serial;
  ib_prod_t [1:0]      ex_prod;
  logic [1:0]          ex_late;
  logic                ex_redirect_valid;
  logic [31:0]         ex_redirect_pc;
  // Execute -> memory
  logic [1:0]          ex_mem_valid;
  ib_pipe_slot_t [1:0] ex_mem_slot;
  ib_mem_rec_t         ex_mem_rec;
  ib_csr_rec_t         ex_csr_rec;
  logic [31:0]         mul_result;
  // Memory state
  logic                mem_valid;
  logic                mem_hold;
  logic                mem_advance;
  logic                mem_free;
  logic                mem_serial;
  logic                mem_lsu_wait;
  ib_prod_t [1:0]      mem_prod;
  logic [1:0]          mem_late;
  logic [1:0][31:0]    mem_fwd;
  // Memory -> writeback
  logic [1:0]          mem_wb_valid;
  ib_pipe_slot_t [1:0] mem_wb_slot;
  ib_mem_rec_t         mem_wb_rec;
  ib_csr_rec_t         mem_wb_csr_rec;
  // Writeback state
  logic                wb_valid;
  logic                wb_hold;
  logic                wb_flush;
  logic                wb_serial;
  logic                irq_stop;
  ib_prod_t [1:0]      wb_prod;
  logic [1:0][31:0]    wb_fwd;
  logic                wb_redirect_valid;
  ib_redirect_t        wb_redirect;
  // CSR unit
  logic [11:0]         csr_raddr;
  logic                csr_rwrite;
  logic [31:0]         csr_rdata;
  logic                csr_rillegal;
  logic                csr_we;
  logic [11:0]         csr_waddr;
  logic [31:0]         csr_wdata;
  logic                trap;
  logic [31:0]         trap_cause;
  logic [31:0]         trap_epc;
  logic [31:0]         trap_tval;
  logic                mret;
  logic                mnret;
  logic                nmi_taken;
  logic [1:0]          retire_count;
  priv_e               priv;
  logic                tw;
  logic [31:0]         mtvec;
  logic [31:0]         mepc;
  logic [31:0]         mnepc;
  logic                irq_enabled;
  logic [4:0]          irq_cause;
  logic                irq_wake;
  logic                nmi_pending;

  // ---------------------------------------------------------------------------------------------
  // Pipeline control
  // ---------------------------------------------------------------------------------------------
  logic drained;
  logic serial_busy;

  // A serializing instruction issues when execute and memory are empty and writeback is not
  // holding (an instruction retiring there this cycle updates the CSRs before execute reads).
  assign drained = !ex_valid && !mem_valid && !wb_hold;
  // Nothing issues behind a serializing instruction until it leaves writeback.
  assign serial_busy = ex_serial || mem_serial || (wb_serial && wb_hold);
  assign d_flush = wb_flush || ex_redirect_valid;

  assign redirect_valid_o = wb_redirect_valid || ex_redirect_valid;
  always_comb begin
    if (wb_redirect_valid) begin
      redirect_o = wb_redirect;
    end else begin
      redirect_o.kind = REDIRECT_MISPREDICT;
      redirect_o.pc = ex_redirect_pc;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stages
  // ---------------------------------------------------------------------------------------------
  ib_decode_stage #(
    .Cfg(Cfg)
  ) u_decode_stage (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .fe_valid_i(fe_valid_i),
    .fe_instr_i(fe_instr_i),
    .de_ready_o(de_ready_o),
    .issue_i   (issue),
    .flush_i   (d_flush),
    .d_valid_o (d_valid),
    .d_entry_o (d_entry)
  );

  ib_issue #(
    .Cfg(Cfg)
  ) u_issue (
    .d_valid_i    (d_valid),
    .d_entry_i    (d_entry),
    .ex_accept_i  (ex_accept),
    .drained_i    (drained),
    .serial_busy_i(serial_busy),
    .irq_stop_i   (irq_stop),
    .ex_prod_i    (ex_prod),
    .ex_late_i    (ex_late),
    .mem_prod_i   (mem_prod),
    .mem_late_i   (mem_late),
    .mem_advance_i(mem_advance),
    .rf_raddr_o   (rf_raddr),
    .rf_rdata_i   (rf_rdata),
    .rf_we_i      (rf_we),
    .rf_waddr_i   (rf_waddr),
    .rf_wdata_i   (rf_wdata),
    .issue_o      (issue),
    .is_slot_o    (is_slot),
    .is_rs1_o     (is_rs1),
    .is_rs2_o     (is_rs2)
  );

  ib_regfile #(
    .ReadPorts (4),
    .WritePorts(2)
  ) u_regfile (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .raddr_i(rf_raddr),
    .rdata_o(rf_rdata),
    .we_i   (rf_we),
    .waddr_i(rf_waddr),
    .wdata_i(rf_wdata)
  );

  ib_ex_stage #(
    .Cfg(Cfg)
  ) u_ex_stage (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .issue_i          (issue),
    .is_slot_i        (is_slot),
    .is_rs1_i         (is_rs1),
    .is_rs2_i         (is_rs2),
    .mem_prod_i       (mem_prod),
    .wb_prod_i        (wb_prod),
    .mem_fwd_i        (mem_fwd),
    .wb_fwd_i         (wb_fwd),
    .mem_free_i       (mem_free),
    .mem_hold_i       (mem_hold),
    .mem_advance_i    (mem_advance),
    .wb_hold_i        (wb_hold),
    .wb_flush_i       (wb_flush),
    .priv_i           (priv),
    .tw_i             (tw),
    .csr_raddr_o      (csr_raddr),
    .csr_rwrite_o     (csr_rwrite),
    .csr_rdata_i      (csr_rdata),
    .csr_rillegal_i   (csr_rillegal),
    .ex_valid_o       (ex_valid),
    .ex_accept_o      (ex_accept),
    .ex_advance_o     (ex_advance),
    .ex_serial_o      (ex_serial),
    .ex_prod_o        (ex_prod),
    .ex_late_o        (ex_late),
    .mem_valid_o      (ex_mem_valid),
    .mem_slot_o       (ex_mem_slot),
    .mem_rec_o        (ex_mem_rec),
    .csr_rec_o        (ex_csr_rec),
    .mul_result_o     (mul_result),
    .lsu_req_valid_o  (lsu_req_valid_o),
    .lsu_req_o        (lsu_req_o),
    .redirect_valid_o (ex_redirect_valid),
    .redirect_pc_o    (ex_redirect_pc),
    .bp_update_valid_o(bp_update_valid_o),
    .bp_update_o      (bp_update_o)
  );

  ib_mem_stage #(
    .Cfg(Cfg)
  ) u_mem_stage (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .ex_advance_i   (ex_advance),
    .ex_valid_i     (ex_mem_valid),
    .ex_slot_i      (ex_mem_slot),
    .ex_mem_rec_i   (ex_mem_rec),
    .ex_csr_rec_i   (ex_csr_rec),
    .wb_flush_i     (wb_flush),
    .wb_hold_i      (wb_hold),
    .lsu_rsp_valid_i(lsu_rsp_valid_i),
    .lsu_rsp_i      (lsu_rsp_i),
    .mul_result_i   (mul_result),
    .mem_valid_o    (mem_valid),
    .mem_hold_o     (mem_hold),
    .mem_advance_o  (mem_advance),
    .mem_free_o     (mem_free),
    .mem_serial_o   (mem_serial),
    .mem_lsu_wait_o (mem_lsu_wait),
    .mem_prod_o     (mem_prod),
    .mem_late_o     (mem_late),
    .mem_fwd_o      (mem_fwd),
    .wb_valid_o     (mem_wb_valid),
    .wb_slot_o      (mem_wb_slot),
    .wb_mem_rec_o   (mem_wb_rec),
    .wb_csr_rec_o   (mem_wb_csr_rec)
  );

  ib_wb_stage #(
    .Cfg     (Cfg),
    .retire_t(retire_t)
  ) u_wb_stage (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .mem_advance_i   (mem_advance),
    .mem_valid_i     (mem_wb_valid),
    .mem_slot_i      (mem_wb_slot),
    .mem_rec_i       (mem_wb_rec),
    .mem_csr_rec_i   (mem_wb_csr_rec),
    .mem_lsu_wait_i  (mem_lsu_wait),
    .lsu_rsp_valid_i (lsu_rsp_valid_i),
    .first_valid_i   (fe_valid_i[0] && de_ready_o[0]),
    .first_pc_i      (fe_instr_i[0].pc),
    .irq_enabled_i   (irq_enabled),
    .irq_cause_i     (irq_cause),
    .irq_wake_i      (irq_wake),
    .nmi_pending_i   (nmi_pending),
    .mtvec_i         (mtvec),
    .mepc_i          (mepc),
    .mnepc_i         (mnepc),
    .priv_i          (priv),
    .wb_valid_o      (wb_valid),
    .wb_hold_o       (wb_hold),
    .wb_flush_o      (wb_flush),
    .wb_serial_o     (wb_serial),
    .irq_stop_o      (irq_stop),
    .wb_prod_o       (wb_prod),
    .wb_fwd_o        (wb_fwd),
    .rf_we_o         (rf_we),
    .rf_waddr_o      (rf_waddr),
    .rf_wdata_o      (rf_wdata),
    .csr_we_o        (csr_we),
    .csr_waddr_o     (csr_waddr),
    .csr_wdata_o     (csr_wdata),
    .trap_o          (trap),
    .trap_cause_o    (trap_cause),
    .trap_epc_o      (trap_epc),
    .trap_tval_o     (trap_tval),
    .mret_o          (mret),
    .mnret_o         (mnret),
    .nmi_taken_o     (nmi_taken),
    .retire_count_o  (retire_count),
    .redirect_valid_o(wb_redirect_valid),
    .redirect_o      (wb_redirect),
    .lsu_nonspec_o   (lsu_nonspec_o),
    .lsu_commit_o    (lsu_commit_o),
    .lsu_flush_o     (lsu_flush_o),
    .core_sleep_o    (core_sleep_o),
    .retire_o        (retire_o)
  );

  ib_csr #(
    .Cfg(Cfg)
  ) u_csr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hart_id_i     (hart_id_i),
    .mtime_i       (mtime_i),
    .irq_m_ext_i   (irq_m_ext_i),
    .irq_m_timer_i (irq_m_timer_i),
    .irq_m_soft_i  (irq_m_soft_i),
    .nmi_i         (nmi_i),
    .rd_addr_i     (csr_raddr),
    .rd_write_i    (csr_rwrite),
    .rd_data_o     (csr_rdata),
    .rd_illegal_o  (csr_rillegal),
    .wr_en_i       (csr_we),
    .wr_addr_i     (csr_waddr),
    .wr_data_i     (csr_wdata),
    .trap_i        (trap),
    .trap_cause_i  (trap_cause),
    .trap_epc_i    (trap_epc),
    .trap_tval_i   (trap_tval),
    .mret_i        (mret),
    .nmi_taken_i   (nmi_taken),
    .mnret_i       (mnret),
    .retire_count_i(retire_count),
    .priv_o        (priv),
    .tw_o          (tw),
    .mtvec_o       (mtvec),
    .mepc_o        (mepc),
    .mnepc_o       (mnepc),
    .data_machine_o(data_machine_o),
    .pmp_regions_o (pmp_regions_o),
    .menvcfg_cbie_o(menvcfg_cbie_o),
    .menvcfg_cbcfe_o(menvcfg_cbcfe_o),
    .irq_enabled_o (irq_enabled),
    .irq_cause_o   (irq_cause),
    .irq_wake_o    (irq_wake),
    .nmi_pending_o (nmi_pending)
  );

  assign priv_o = priv;

  logic unused_wb_valid;
  assign unused_wb_valid = wb_valid;

`ifndef SYNTHESIS
  // Redirect priority and handshake rules at the unit boundary.
  a_ready_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) de_ready_o[1] |-> de_ready_o[0])
  else $error("ib_backend: de_ready[1] without de_ready[0]");
  a_wb_redirect_priority :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    wb_redirect_valid |-> redirect_valid_o && (redirect_o == wb_redirect))
  else $error("ib_backend: writeback redirect lost");
  a_no_req_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_flush_o |-> !lsu_req_valid_o)
  else $error("ib_backend: load-store request in a flush cycle");
  a_nonspec_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_flush_o |-> !lsu_nonspec_o)
  else $error("ib_backend: side effects allowed in a flush cycle");
  a_no_update_on_flush :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_flush |-> !bp_update_valid_o)
  else $error("ib_backend: predictor update in a writeback flush cycle");
`endif

endmodule
