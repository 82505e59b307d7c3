// ib_top: Ibadan-CPU core complex, the top level handed to SoC integration.
//
// Instantiates the core, the ITCM and DTCM controllers and the AXI4 slave into both TCMs, and
// synchronizes the three reset inputs. Ports are flat and grouped by interface
// (doc/integration.rst). AXI ports are AXI4 with Cfg.AxiIdWidth IDs and Cfg.AxiDataWidth data.
// The peripheral port is single cycle: read data is sampled one cycle after pp_rd_o.
// Units not yet built drive their outputs to idle values (doc/integration.rst, "Idle values").
// The default configuration is IB_TOP_CFG (ib_pkg::IbCfgFtl unless defined otherwise, e.g.
// +define+IB_TOP_CFG=ib_pkg::IbCfgChannel); an SoC instantiates ib_top #(.Cfg(...)).
`ifndef IB_TOP_CFG
`define IB_TOP_CFG ib_pkg::IbCfgFtl
`endif
module ib_top #(
  parameter ib_pkg::ib_cfg_t Cfg = `IB_TOP_CFG,
  localparam int unsigned IdW = Cfg.AxiIdWidth,
  localparam int unsigned DataW = Cfg.AxiDataWidth,
  localparam int unsigned StrbW = Cfg.AxiDataWidth / 8
) (
  // ---------------------------------------------------------------- clocks and resets
  input  logic               clk_i,            // core clock, 425 MHz
  input  logic               rst_ni,           // core reset, asynchronous, active low
  input  logic               dbg_clk_i,        // debug clock, 100 MHz
  input  logic               dbg_rst_ni,       // debug reset, asynchronous, active low
  input  logic               wdt_clk_i,        // watchdog clock, 50 MHz
  input  logic               wdt_rst_ni,       // watchdog reset, asynchronous, active low
  // ---------------------------------------------------------------- boot and identity
  input  logic               fetch_enable_i,   // core held while low (host loads the TCMs)
  input  logic [31:0]        boot_addr_i,      // reset PC, sampled while held
  input  logic [31:0]        hart_id_i,        // mhartid
  // ---------------------------------------------------------------- AXI4 instruction master
  output logic [IdW-1:0]     iaxi_arid_o,
  output logic [31:0]        iaxi_araddr_o,
  output logic [7:0]         iaxi_arlen_o,
  output logic [2:0]         iaxi_arsize_o,
  output logic [1:0]         iaxi_arburst_o,
  output logic               iaxi_arlock_o,
  output logic [3:0]         iaxi_arcache_o,
  output logic [2:0]         iaxi_arprot_o,
  output logic [3:0]         iaxi_arqos_o,
  output logic               iaxi_arvalid_o,
  input  logic               iaxi_arready_i,
  input  logic [IdW-1:0]     iaxi_rid_i,
  input  logic [DataW-1:0]   iaxi_rdata_i,
  input  logic [1:0]         iaxi_rresp_i,
  input  logic               iaxi_rlast_i,
  input  logic               iaxi_rvalid_i,
  output logic               iaxi_rready_o,
  // ---------------------------------------------------------------- AXI4 data master
  output logic [IdW-1:0]     daxi_awid_o,
  output logic [31:0]        daxi_awaddr_o,
  output logic [7:0]         daxi_awlen_o,
  output logic [2:0]         daxi_awsize_o,
  output logic [1:0]         daxi_awburst_o,
  output logic               daxi_awlock_o,
  output logic [3:0]         daxi_awcache_o,
  output logic [2:0]         daxi_awprot_o,
  output logic [3:0]         daxi_awqos_o,
  output logic               daxi_awvalid_o,
  input  logic               daxi_awready_i,
  output logic [DataW-1:0]   daxi_wdata_o,
  output logic [StrbW-1:0]   daxi_wstrb_o,
  output logic               daxi_wlast_o,
  output logic               daxi_wvalid_o,
  input  logic               daxi_wready_i,
  input  logic [IdW-1:0]     daxi_bid_i,
  input  logic [1:0]         daxi_bresp_i,
  input  logic               daxi_bvalid_i,
  output logic               daxi_bready_o,
  output logic [IdW-1:0]     daxi_arid_o,
  output logic [31:0]        daxi_araddr_o,
  output logic [7:0]         daxi_arlen_o,
  output logic [2:0]         daxi_arsize_o,
  output logic [1:0]         daxi_arburst_o,
  output logic               daxi_arlock_o,
  output logic [3:0]         daxi_arcache_o,
  output logic [2:0]         daxi_arprot_o,
  output logic [3:0]         daxi_arqos_o,
  output logic               daxi_arvalid_o,
  input  logic               daxi_arready_i,
  input  logic [IdW-1:0]     daxi_rid_i,
  input  logic [DataW-1:0]   daxi_rdata_i,
  input  logic [1:0]         daxi_rresp_i,
  input  logic               daxi_rlast_i,
  input  logic               daxi_rvalid_i,
  output logic               daxi_rready_o,
  // ---------------------------------------------------------------- AXI4 slave into the TCMs
  input  logic [IdW-1:0]     saxi_awid_i,
  input  logic [31:0]        saxi_awaddr_i,
  input  logic [7:0]         saxi_awlen_i,
  input  logic [2:0]         saxi_awsize_i,
  input  logic [1:0]         saxi_awburst_i,
  input  logic               saxi_awlock_i,
  input  logic [3:0]         saxi_awcache_i,
  input  logic [2:0]         saxi_awprot_i,
  input  logic [3:0]         saxi_awqos_i,
  input  logic               saxi_awvalid_i,
  output logic               saxi_awready_o,
  input  logic [DataW-1:0]   saxi_wdata_i,
  input  logic [StrbW-1:0]   saxi_wstrb_i,
  input  logic               saxi_wlast_i,
  input  logic               saxi_wvalid_i,
  output logic               saxi_wready_o,
  output logic [IdW-1:0]     saxi_bid_o,
  output logic [1:0]         saxi_bresp_o,
  output logic               saxi_bvalid_o,
  input  logic               saxi_bready_i,
  input  logic [IdW-1:0]     saxi_arid_i,
  input  logic [31:0]        saxi_araddr_i,
  input  logic [7:0]         saxi_arlen_i,
  input  logic [2:0]         saxi_arsize_i,
  input  logic [1:0]         saxi_arburst_i,
  input  logic               saxi_arlock_i,
  input  logic [3:0]         saxi_arcache_i,
  input  logic [2:0]         saxi_arprot_i,
  input  logic [3:0]         saxi_arqos_i,
  input  logic               saxi_arvalid_i,
  output logic               saxi_arready_o,
  output logic [IdW-1:0]     saxi_rid_o,
  output logic [DataW-1:0]   saxi_rdata_o,
  output logic [1:0]         saxi_rresp_o,
  output logic               saxi_rlast_o,
  output logic               saxi_rvalid_o,
  input  logic               saxi_rready_i,
  // ---------------------------------------------------------------- peripheral port (32-bit)
  output logic               pp_rd_o,          // read request, one cycle
  output logic               pp_wr_o,          // write request, one cycle
  output logic [31:0]        pp_addr_o,        // word-aligned byte address
  output logic [3:0]         pp_be_o,          // byte enables
  output logic [31:0]        pp_wdata_o,
  input  logic [31:0]        pp_rdata_i,       // valid with pp_ready_i
  input  logic               pp_ready_i,       // the request completes (1: single cycle)
  input  logic               pp_err_i,         // it completes with an error (with pp_ready_i)
  // ---------------------------------------------------------------- APB4 debug port (dbg_clk_i)
  input  logic               dbg_psel_i,
  input  logic               dbg_penable_i,
  input  logic               dbg_pwrite_i,
  input  logic [11:0]        dbg_paddr_i,
  input  logic [31:0]        dbg_pwdata_i,
  input  logic [3:0]         dbg_pstrb_i,
  input  logic [2:0]         dbg_pprot_i,
  output logic               dbg_pready_o,
  output logic [31:0]        dbg_prdata_o,
  output logic               dbg_pslverr_o,
  // ---------------------------------------------------------------- interrupts
  input  logic [Cfg.IrqSources-1:0] irq_i,     // interrupt sources, core clock domain
  input  logic               nmi_i,            // non-maskable interrupt, core clock domain
  // ---------------------------------------------------------------- faults
  output logic               fault_o,          // a fault was logged (level until cleared)
  output logic               fault_fatal_o,    // an uncorrectable fault was logged
  output logic               safe_state_o      // the complex requests the safe state
);
  import ib_pkg::*;
  import ib_if_pkg::*;

  `include "ib_axi_typedef.svh"
  `IB_AXI_TYPEDEF(axi, 32, DataW, IdW)

  ib_cfg_check #(.Cfg(Cfg)) u_cfg_check ();

  // ---------------------------------------------------------------------------------------------
  // Resets: asynchronous assertion, synchronized deassertion per domain
  // ---------------------------------------------------------------------------------------------
  logic core_rst_n;
  logic dbg_rst_n;
  logic wdt_rst_n;

  ib_rst_sync u_core_rst_sync (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .rst_no(core_rst_n)
  );

  ib_rst_sync u_dbg_rst_sync (
    .clk_i (dbg_clk_i),
    .rst_ni(dbg_rst_ni),
    .rst_no(dbg_rst_n)
  );

  ib_rst_sync u_wdt_rst_sync (
    .clk_i (wdt_clk_i),
    .rst_ni(wdt_rst_ni),
    .rst_no(wdt_rst_n)
  );

  // ---------------------------------------------------------------------------------------------
  // Core
  // ---------------------------------------------------------------------------------------------
  logic             itcm_fetch_req_valid;
  ib_fetch_req_t    itcm_fetch_req;
  logic             itcm_fetch_req_ready;
  logic             itcm_fetch_rsp_valid;
  ib_fetch_rsp_t    itcm_fetch_rsp;
  logic             icache_req_valid;
  ib_ic_req_t       icache_req;
  logic             icache_req_ready;
  logic             icache_rsp_valid;
  ib_ic_rsp_t       icache_rsp;
  logic             icache_kill;
  logic             itcm_data_req_valid;
  ib_tcm_req_t      itcm_data_req;
  logic             itcm_data_req_ready;
  logic             itcm_data_rsp_valid;
  ib_tcm_rsp_t      itcm_data_rsp;
  logic             dtcm_data_req_valid;
  ib_tcm_req_t      dtcm_data_req;
  logic             dtcm_data_req_ready;
  logic             dtcm_data_rsp_valid;
  ib_tcm_rsp_t      dtcm_data_rsp;
  logic             dtcm_snoop_valid;
  logic [31:0]      dtcm_snoop_addr;
  ib_periph_req_t   periph_req;
  ib_periph_rsp_t   periph_rsp;
  logic             core_sleep;
  ib_retire_t [1:0] retire;

  ib_core #(
    .Cfg(Cfg)
  ) u_core (
    .clk_i                 (clk_i),
    .rst_ni                (core_rst_n),
    .fetch_enable_i        (fetch_enable_i),
    .boot_addr_i           (boot_addr_i),
    .hart_id_i             (hart_id_i),
    .itcm_fetch_req_valid_o(itcm_fetch_req_valid),
    .itcm_fetch_req_o      (itcm_fetch_req),
    .itcm_fetch_req_ready_i(itcm_fetch_req_ready),
    .itcm_fetch_rsp_valid_i(itcm_fetch_rsp_valid),
    .itcm_fetch_rsp_i      (itcm_fetch_rsp),
    .icache_req_valid_o    (icache_req_valid),
    .icache_req_o          (icache_req),
    .icache_req_ready_i    (icache_req_ready),
    .icache_rsp_valid_i    (icache_rsp_valid),
    .icache_rsp_i          (icache_rsp),
    .icache_kill_o         (icache_kill),
    .itcm_data_req_valid_o (itcm_data_req_valid),
    .itcm_data_req_o       (itcm_data_req),
    .itcm_data_req_ready_i (itcm_data_req_ready),
    .itcm_data_rsp_valid_i (itcm_data_rsp_valid),
    .itcm_data_rsp_i       (itcm_data_rsp),
    .dtcm_data_req_valid_o (dtcm_data_req_valid),
    .dtcm_data_req_o       (dtcm_data_req),
    .dtcm_data_req_ready_i (dtcm_data_req_ready),
    .dtcm_data_rsp_valid_i (dtcm_data_rsp_valid),
    .dtcm_data_rsp_i       (dtcm_data_rsp),
    .dtcm_snoop_valid_i    (dtcm_snoop_valid),
    .dtcm_snoop_addr_i     (dtcm_snoop_addr),
    .periph_req_o          (periph_req),
    .periph_rsp_i          (periph_rsp),
    .irq_m_ext_i           (1'b0),
    .irq_m_timer_i         (1'b0),
    .irq_m_soft_i          (1'b0),
    .nmi_i                 (nmi_i),
    .core_sleep_o          (core_sleep),
    .retire_o              (retire)
  );

  // ---------------------------------------------------------------------------------------------
  // Peripheral port
  // ---------------------------------------------------------------------------------------------
  assign pp_rd_o = periph_req.rd;
  assign pp_wr_o = periph_req.wr;
  assign pp_addr_o = periph_req.addr;
  assign pp_be_o = periph_req.be;
  assign pp_wdata_o = periph_req.wdata;
  assign periph_rsp.rdata = pp_rdata_i;
  assign periph_rsp.ready = pp_ready_i;
  assign periph_rsp.err = pp_err_i;

  // ---------------------------------------------------------------------------------------------
  // TCMs and the AXI slave into them
  // ---------------------------------------------------------------------------------------------
  axi_req_t         saxi_req;
  axi_rsp_t         saxi_rsp;
  logic             itcm_axi_req_valid;
  ib_tcm_wide_req_t itcm_axi_req;
  logic             itcm_axi_req_ready;
  logic             itcm_axi_rsp_valid;
  ib_tcm_wide_rsp_t itcm_axi_rsp;
  logic             dtcm_axi_req_valid;
  ib_tcm_wide_req_t dtcm_axi_req;
  logic             dtcm_axi_req_ready;
  logic             dtcm_axi_rsp_valid;
  ib_tcm_wide_rsp_t dtcm_axi_rsp;
  ib_err_event_t [3:0] itcm_err_event;
  ib_err_event_t [3:0] dtcm_err_event;
  logic             itcm_init_done;
  logic             dtcm_init_done;
  logic             itcm_snoop_valid;
  logic [31:0]      itcm_snoop_addr;

  ib_tcm #(
    .Cfg         (Cfg),
    .Bytes       (Cfg.ItcmBytes),
    .Base        (ItcmBase),
    .HasFetchPort(1'b1),
    .IsItcm      (1'b1)
  ) u_itcm (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .init_done_o      (itcm_init_done),
    .fetch_req_valid_i(itcm_fetch_req_valid),
    .fetch_req_i      (itcm_fetch_req),
    .fetch_req_ready_o(itcm_fetch_req_ready),
    .fetch_rsp_valid_o(itcm_fetch_rsp_valid),
    .fetch_rsp_o      (itcm_fetch_rsp),
    .core_req_valid_i (itcm_data_req_valid),
    .core_req_i       (itcm_data_req),
    .core_req_ready_o (itcm_data_req_ready),
    .core_rsp_valid_o (itcm_data_rsp_valid),
    .core_rsp_o       (itcm_data_rsp),
    .axi_req_valid_i  (itcm_axi_req_valid),
    .axi_req_i        (itcm_axi_req),
    .axi_req_ready_o  (itcm_axi_req_ready),
    .axi_rsp_valid_o  (itcm_axi_rsp_valid),
    .axi_rsp_o        (itcm_axi_rsp),
    .snoop_valid_o    (itcm_snoop_valid),
    .snoop_addr_o     (itcm_snoop_addr),
    .err_event_o      (itcm_err_event)
  );

  ib_tcm #(
    .Cfg         (Cfg),
    .Bytes       (Cfg.DtcmBytes),
    .Base        (DtcmBase),
    .HasFetchPort(1'b0),
    .IsItcm      (1'b0)
  ) u_dtcm (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .init_done_o      (dtcm_init_done),
    .fetch_req_valid_i(1'b0),
    .fetch_req_i      ('0),
    .fetch_req_ready_o(),
    .fetch_rsp_valid_o(),
    .fetch_rsp_o      (),
    .core_req_valid_i (dtcm_data_req_valid),
    .core_req_i       (dtcm_data_req),
    .core_req_ready_o (dtcm_data_req_ready),
    .core_rsp_valid_o (dtcm_data_rsp_valid),
    .core_rsp_o       (dtcm_data_rsp),
    .axi_req_valid_i  (dtcm_axi_req_valid),
    .axi_req_i        (dtcm_axi_req),
    .axi_req_ready_o  (dtcm_axi_req_ready),
    .axi_rsp_valid_o  (dtcm_axi_rsp_valid),
    .axi_rsp_o        (dtcm_axi_rsp),
    .snoop_valid_o    (dtcm_snoop_valid),
    .snoop_addr_o     (dtcm_snoop_addr),
    .err_event_o      (dtcm_err_event)
  );

  ib_axi_slave #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_axi_slave (
    .clk_i           (clk_i),
    .rst_ni          (core_rst_n),
    .axi_req_i       (saxi_req),
    .axi_rsp_o       (saxi_rsp),
    .itcm_req_valid_o(itcm_axi_req_valid),
    .itcm_req_o      (itcm_axi_req),
    .itcm_req_ready_i(itcm_axi_req_ready),
    .itcm_rsp_valid_i(itcm_axi_rsp_valid),
    .itcm_rsp_i      (itcm_axi_rsp),
    .dtcm_req_valid_o(dtcm_axi_req_valid),
    .dtcm_req_o      (dtcm_axi_req),
    .dtcm_req_ready_i(dtcm_axi_req_ready),
    .dtcm_rsp_valid_i(dtcm_axi_rsp_valid),
    .dtcm_rsp_i      (dtcm_axi_rsp)
  );

  // AXI slave: flat ports <-> bundle
  assign saxi_req.aw.id = saxi_awid_i;
  assign saxi_req.aw.addr = saxi_awaddr_i;
  assign saxi_req.aw.len = saxi_awlen_i;
  assign saxi_req.aw.size = saxi_awsize_i;
  assign saxi_req.aw.burst = saxi_awburst_i;
  assign saxi_req.aw.lock = saxi_awlock_i;
  assign saxi_req.aw.cache = saxi_awcache_i;
  assign saxi_req.aw.prot = saxi_awprot_i;
  assign saxi_req.aw.qos = saxi_awqos_i;
  assign saxi_req.aw_valid = saxi_awvalid_i;
  assign saxi_req.w.data = saxi_wdata_i;
  assign saxi_req.w.strb = saxi_wstrb_i;
  assign saxi_req.w.last = saxi_wlast_i;
  assign saxi_req.w_valid = saxi_wvalid_i;
  assign saxi_req.b_ready = saxi_bready_i;
  assign saxi_req.ar.id = saxi_arid_i;
  assign saxi_req.ar.addr = saxi_araddr_i;
  assign saxi_req.ar.len = saxi_arlen_i;
  assign saxi_req.ar.size = saxi_arsize_i;
  assign saxi_req.ar.burst = saxi_arburst_i;
  assign saxi_req.ar.lock = saxi_arlock_i;
  assign saxi_req.ar.cache = saxi_arcache_i;
  assign saxi_req.ar.prot = saxi_arprot_i;
  assign saxi_req.ar.qos = saxi_arqos_i;
  assign saxi_req.ar_valid = saxi_arvalid_i;
  assign saxi_req.r_ready = saxi_rready_i;
  assign saxi_awready_o = saxi_rsp.aw_ready;
  assign saxi_wready_o = saxi_rsp.w_ready;
  assign saxi_bid_o = saxi_rsp.b.id;
  assign saxi_bresp_o = saxi_rsp.b.resp;
  assign saxi_bvalid_o = saxi_rsp.b_valid;
  assign saxi_arready_o = saxi_rsp.ar_ready;
  assign saxi_rid_o = saxi_rsp.r.id;
  assign saxi_rdata_o = saxi_rsp.r.data;
  assign saxi_rresp_o = saxi_rsp.r.resp;
  assign saxi_rlast_o = saxi_rsp.r.last;
  assign saxi_rvalid_o = saxi_rsp.r_valid;

  // ---------------------------------------------------------------------------------------------
  // I-cache and the AXI4 instruction master
  // ---------------------------------------------------------------------------------------------
  axi_req_t       icache_axi_req;
  axi_rsp_t       icache_axi_rsp;
  axi_req_t       iaxi_req;
  axi_rsp_t       iaxi_rsp;
  logic           icache_maint_req_valid;
  ib_maint_req_t  icache_maint_req;
  logic           icache_maint_req_ready;
  logic           icache_maint_done;
  ib_err_event_t  icache_err_event;
  ib_err_inject_t icache_inject_data;
  ib_err_inject_t icache_inject_tag;
  logic           icache_inject_data_done;
  logic           icache_inject_tag_done;

  ib_icache #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_icache (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .req_valid_i       (icache_req_valid),
    .req_i             (icache_req),
    .req_ready_o       (icache_req_ready),
    .rsp_valid_o       (icache_rsp_valid),
    .rsp_o             (icache_rsp),
    .kill_i            (icache_kill),
    .maint_req_valid_i (icache_maint_req_valid),
    .maint_req_i       (icache_maint_req),
    .maint_req_ready_o (icache_maint_req_ready),
    .maint_done_o      (icache_maint_done),
    .axi_req_o         (icache_axi_req),
    .axi_rsp_i         (icache_axi_rsp),
    .err_event_o       (icache_err_event),
    .inject_data_i     (icache_inject_data),
    .inject_data_done_o(icache_inject_data_done),
    .inject_tag_i      (icache_inject_tag),
    .inject_tag_done_o (icache_inject_tag_done)
  );

  // Until ib_cache_ctrl is built: no maintenance (fence.i does not invalidate the I-cache).
  assign icache_maint_req_valid = 1'b0;
  assign icache_maint_req = '0;

  // Until ib_fault is built: no error injection; the error events are not logged.
  assign icache_inject_data = '0;
  assign icache_inject_tag = '0;

  assign iaxi_req = icache_axi_req;
  assign icache_axi_rsp = iaxi_rsp;

  // AXI instruction master: bundle <-> flat ports (read channels only)
  assign iaxi_arid_o = iaxi_req.ar.id;
  assign iaxi_araddr_o = iaxi_req.ar.addr;
  assign iaxi_arlen_o = iaxi_req.ar.len;
  assign iaxi_arsize_o = iaxi_req.ar.size;
  assign iaxi_arburst_o = iaxi_req.ar.burst;
  assign iaxi_arlock_o = iaxi_req.ar.lock;
  assign iaxi_arcache_o = iaxi_req.ar.cache;
  assign iaxi_arprot_o = iaxi_req.ar.prot;
  assign iaxi_arqos_o = iaxi_req.ar.qos;
  assign iaxi_arvalid_o = iaxi_req.ar_valid;
  assign iaxi_rready_o = iaxi_req.r_ready;
  always_comb begin
    iaxi_rsp = '0;
    iaxi_rsp.ar_ready = iaxi_arready_i;
    iaxi_rsp.r.id = iaxi_rid_i;
    iaxi_rsp.r.data = iaxi_rdata_i;
    iaxi_rsp.r.resp = iaxi_rresp_i;
    iaxi_rsp.r.last = iaxi_rlast_i;
    iaxi_rsp.r_valid = iaxi_rvalid_i;
  end

  // ---------------------------------------------------------------------------------------------
  // AXI data master: idle until the D-cache is built
  // ---------------------------------------------------------------------------------------------
  assign daxi_awid_o = '0;
  assign daxi_awaddr_o = '0;
  assign daxi_awlen_o = '0;
  assign daxi_awsize_o = '0;
  assign daxi_awburst_o = AXI_BURST_INCR;
  assign daxi_awlock_o = 1'b0;
  assign daxi_awcache_o = '0;
  assign daxi_awprot_o = '0;
  assign daxi_awqos_o = '0;
  assign daxi_awvalid_o = 1'b0;
  assign daxi_wdata_o = '0;
  assign daxi_wstrb_o = '0;
  assign daxi_wlast_o = 1'b0;
  assign daxi_wvalid_o = 1'b0;
  assign daxi_bready_o = 1'b1;
  assign daxi_arid_o = '0;
  assign daxi_araddr_o = '0;
  assign daxi_arlen_o = '0;
  assign daxi_arsize_o = '0;
  assign daxi_arburst_o = AXI_BURST_INCR;
  assign daxi_arlock_o = 1'b0;
  assign daxi_arcache_o = '0;
  assign daxi_arprot_o = '0;
  assign daxi_arqos_o = '0;
  assign daxi_arvalid_o = 1'b0;
  assign daxi_rready_o = 1'b1;

  // ---------------------------------------------------------------------------------------------
  // APB4 debug port: the debug module is not built; every access completes at once with
  // PSLVERR so that a debugger never hangs the bus.
  // ---------------------------------------------------------------------------------------------
  assign dbg_pready_o = 1'b1;
  assign dbg_prdata_o = '0;
  assign dbg_pslverr_o = dbg_psel_i && dbg_penable_i;

  // ---------------------------------------------------------------------------------------------
  // Fault outputs: the fault collector is not built
  // ---------------------------------------------------------------------------------------------
  assign fault_o = 1'b0;
  assign fault_fatal_o = 1'b0;
  assign safe_state_o = 1'b0;

endmodule
