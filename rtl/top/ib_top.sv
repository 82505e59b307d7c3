// ib_top: Ibadan-CPU core complex, the top level handed to SoC integration.
//
// Instantiates the core, the ITCM and DTCM controllers, the AXI4 slave into both TCMs, the
// D-cache and the I-cache with their AXI masters, the system-register bus with the interrupt
// controller and the machine timer (doc/irq.rst), the fault collector and the debug module, and
// synchronizes the four reset inputs. The power-on reset holds the TCMs (with their
// initializers and scrubbers) and the AXI slave; the core reset (rst_ni, the debug module's
// ndmreset, or the power-on reset; asserted and released at a clk_i edge) all the rest of the
// core clock domain, so a core reset keeps the TCMs' contents and lets the AXI slave answer
// the host. Ports are flat and grouped by interface (doc/integration.rst). AXI ports are AXI4
// with Cfg.AxiIdWidth IDs and Cfg.AxiDataWidth data.
// The peripheral port holds a request until pp_ready_i (high in the cycle after the request:
// single cycle); read data and pp_err_i are sampled with pp_ready_i.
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
  input  logic               rst_ni,           // core reset request, active low, on clk_i
  input  logic               por_rst_ni,       // power-on reset: TCMs, AXI slave (and core)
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
  // ---------------------------------------------------------------- debug integration
  output logic               dbg_ndmreset_o,   // dmcontrol.ndmreset: system reset request
  input  logic               dbg_disable_i,    // debug disabled, asynchronous level
  input  logic               dbg_auth_i,       // debugger authenticated, asynchronous level
  // ---------------------------------------------------------------- interrupts
  input  logic [Cfg.IrqSources-1:0] irq_i,     // interrupt sources, core clock domain
  input  logic               nmi_i,            // non-maskable interrupt, core clock domain
  // ---------------------------------------------------------------- faults
  output logic               fault_o,          // a fault was logged (level until cleared)
  output logic               fault_fatal_o,    // an uncorrectable fault was logged
  output logic               safe_state_o,     // the complex requests the safe state
  output logic               rst_req_o         // the fault collector requests a core reset
);
  import ib_pkg::*;
  import ib_if_pkg::*;

  `include "ib_axi_typedef.svh"
  `IB_AXI_TYPEDEF(axi, 32, DataW, IdW)

  ib_cfg_check #(.Cfg(Cfg)) u_cfg_check ();

  // ---------------------------------------------------------------------------------------------
  // Resets: per domain one synchronizer; the core reset asserts and releases on clk_i
  // ---------------------------------------------------------------------------------------------
  logic core_rst_n;
  logic core_guard_n;      // the core's ports into the power-on domain are open
  logic core_run;          // the core is out of reset: a flop copy of core_rst_n, as data
  logic por_rst_n;
  logic dbg_rst_n;
  logic wdt_rst_n;
  logic ndmreset;          // debug module: hold the core domain in reset (debug domain flop)
  logic core_rst_in_n;

  // The power-on reset asserts asynchronously and is released through its own synchronizer.
  ib_rst_sync u_por_rst_sync (
    .clk_i (clk_i),
    .rst_ni(por_rst_ni),
    .rst_no(por_rst_n)
  );

  // The core reset shares clk_i with the power-on domain (TCMs, AXI slave, AXI master adapters,
  // the fault collector's log), which keeps running through it. rst_ni and ndmreset are sampled
  // by the synchronizer's first flop, and the core reset asserts and releases only at a rising
  // edge of clk_i, four edges after the request; the guard closes the TCMs' core-side ports one
  // edge before the core's flops are cleared and opens them one edge after their release. The
  // power-on reset pin clears the synchronizer itself: it asserts the core reset at once, and
  // the chain releases it five edges after the pin, three after the power-on domain's release
  // (u_por_rst_sync), so the core never runs while the power-on domain is held. core_run, a
  // flop that falls and rises at the same edges as the core reset, masks the inputs that the
  // AXI master adapters and the fault collector's power-on half take from core-reset flops.
  assign core_rst_in_n = rst_ni && !ndmreset;

  ib_rst_sync_guard u_core_rst_sync (
    .clk_i   (clk_i),
    .rst_ni  (por_rst_ni),
    .req_ni  (core_rst_in_n),
    .rst_no  (core_rst_n),
    .guard_no(core_guard_n),
    .run_o   (core_run)
  );

  ib_rst_sync u_dbg_rst_sync (
    .clk_i (dbg_clk_i),
    .rst_ni(dbg_rst_ni),
    .rst_no(dbg_rst_n)
  );

  // The power-on reset in the debug domain resets only the debug module's operation tag.
  logic dbg_por_rst_n;
  ib_rst_sync u_dbg_por_rst_sync (
    .clk_i (dbg_clk_i),
    .rst_ni(por_rst_ni),
    .rst_no(dbg_por_rst_n)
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
  logic             dcache_req_valid;
  ib_dc_req_t       dcache_req;
  logic             dcache_req_ready;
  logic             dcache_rsp_valid;
  ib_dc_rsp_t       dcache_rsp;
  logic             dcache_kill;
  logic             dcache_posted_wr;  // posted Uncached/Device stores without their B
  logic             fencei_req;
  logic             fencei_done;
  logic             dcache_maint_abort;    // the load-store unit stops the D-cache's walk
  logic             dcache_maint_stopped;  // the walk has stopped at a line boundary
  logic             fencei_abandon_ok;     // the fence.i sequence may be abandoned now
  logic             sysreg_req_valid;
  ib_sysreg_req_t   sysreg_req;
  ib_sysreg_rsp_t   sysreg_rsp;
  ib_err_event_t    lsu_err_event;
  logic             core_sleep;
  ib_retire_t [1:0] retire;
  logic             irq_req_valid;
  ib_irq_req_t      irq_req;
  logic             irq_ack;
  ib_irq_ctx_t      irq_ack_ctx;
  logic             irq_mret;
  logic             irq_ctx_top_valid;
  ib_irq_ctx_t      irq_ctx_top;
  logic [2:0]       irq_ctx_top_exc;
  logic [1:0]       irq_ack_kind;
  logic [2:0]       irq_ack_exc;
  logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_level;
  logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_timer_level;
  logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_soft_level;
  logic [3:0]       irq_uguard;
  logic [63:0]      mtime;
  logic             irq_m_timer;
  logic             irq_m_soft;
  logic             fault_nmi;

  // Boot inputs come from the SoC with most of a cycle spent outside the complex: register
  // them once, so that no path runs from a pin through the fetch request into the ITCM macros.
  // The core leaves reset with fetch held; it starts one cycle after fetch_enable_i rises.
  logic        fetch_enable_q;
  logic [31:0] boot_addr_q;

  always_ff @(posedge clk_i or negedge core_rst_n) begin
    if (!core_rst_n) begin
      fetch_enable_q <= 1'b0;
      boot_addr_q <= '0;
    end else begin
      fetch_enable_q <= fetch_enable_i;
      boot_addr_q <= boot_addr_i;
    end
  end
  logic             dbg_halt_req;
  logic             dbg_halt_on_reset;
  logic             dbg_resume_req;
  logic             dbg_halted;
  logic             dbg_running;
  logic             dbg_stoptime;
  logic             dbg_reg_req_valid;
  ib_dbg_reg_req_t  dbg_reg_req;
  logic             dbg_reg_rsp_valid;
  ib_dbg_reg_rsp_t  dbg_reg_rsp;
  logic             dbg_mem_req_valid;
  ib_dbg_mem_req_t  dbg_mem_req;
  logic             dbg_mem_req_ready;
  logic             dbg_mem_rsp_valid;
  ib_dbg_mem_rsp_t  dbg_mem_rsp;

  logic             itcm_init_done;    // the TCM initializers are done
  logic             dtcm_init_done;

  ib_core #(
    .Cfg(Cfg)
  ) u_core (
    .clk_i                 (clk_i),
    .rst_ni                (core_rst_n),
    .tcm_init_done_i       (itcm_init_done && dtcm_init_done),
    .fetch_enable_i        (fetch_enable_q),
    .boot_addr_i           (boot_addr_q),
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
    .dcache_req_valid_o    (dcache_req_valid),
    .dcache_req_o          (dcache_req),
    .dcache_req_ready_i    (dcache_req_ready),
    .dcache_rsp_valid_i    (dcache_rsp_valid),
    .dcache_rsp_i          (dcache_rsp),
    .dcache_kill_o         (dcache_kill),
    .fencei_req_o          (fencei_req),
    .fencei_done_i         (fencei_done),
    .dcache_maint_abort_o  (dcache_maint_abort),
    .fencei_abandon_ok_i   (fencei_abandon_ok),
    .dc_posted_wr_i        (dcache_posted_wr),
    .sysreg_req_valid_o    (sysreg_req_valid),
    .sysreg_req_o          (sysreg_req),
    .sysreg_rsp_i          (sysreg_rsp),
    .lsu_err_event_o       (lsu_err_event),
    .irq_req_valid_i       (irq_req_valid),
    .irq_req_i             (irq_req),
    .irq_ack_o             (irq_ack),
    .irq_ack_ctx_o         (irq_ack_ctx),
    .irq_mret_o            (irq_mret),
    .irq_ctx_top_valid_i   (irq_ctx_top_valid),
    .irq_ctx_top_i         (irq_ctx_top),
    .irq_ctx_top_exc_i     (irq_ctx_top_exc),
    .irq_ack_kind_o        (irq_ack_kind),
    .irq_ack_exc_o         (irq_ack_exc),
    .irq_level_i           (irq_level),
    .irq_timer_level_i     (irq_timer_level),
    .irq_soft_level_i      (irq_soft_level),
    .irq_uguard_i          (irq_uguard),
    .mtime_i               (mtime),
    .irq_m_timer_i         (irq_m_timer),
    .irq_m_soft_i          (irq_m_soft),
    .nmi_i                 (nmi_i),
    .fault_nmi_i           (fault_nmi),
    .dbg_halt_req_i        (dbg_halt_req),
    .dbg_halt_on_reset_i   (dbg_halt_on_reset),
    .dbg_resume_req_i      (dbg_resume_req),
    .dbg_halted_o          (dbg_halted),
    .dbg_running_o         (dbg_running),
    .dbg_stoptime_o        (dbg_stoptime),
    .dbg_reg_req_valid_i   (dbg_reg_req_valid),
    .dbg_reg_req_i         (dbg_reg_req),
    .dbg_reg_rsp_valid_o   (dbg_reg_rsp_valid),
    .dbg_reg_rsp_o         (dbg_reg_rsp),
    .dbg_mem_req_valid_i   (dbg_mem_req_valid),
    .dbg_mem_req_i         (dbg_mem_req),
    .dbg_mem_req_ready_o   (dbg_mem_req_ready),
    .dbg_mem_rsp_valid_o   (dbg_mem_rsp_valid),
    .dbg_mem_rsp_o         (dbg_mem_rsp),
    .core_sleep_o          (core_sleep),
    .retire_o              (retire)
  );

  // ---------------------------------------------------------------------------------------------
  // System-register bus (doc/irq.rst): interrupt controller, machine timer, fault collector and
  // cache control, one target port per block
  // ---------------------------------------------------------------------------------------------
  logic           irq_sysreg_req_valid;
  logic           timer_sysreg_req_valid;
  logic           fault_sysreg_req_valid;
  logic           cache_sysreg_req_valid;
  logic           trace_sysreg_req_valid;
  ib_sysreg_req_t sysreg_blk_req;
  ib_sysreg_rsp_t irq_sysreg_rsp;
  ib_sysreg_rsp_t timer_sysreg_rsp;
  ib_sysreg_rsp_t fault_sysreg_rsp;
  ib_sysreg_rsp_t cache_sysreg_rsp;
  ib_sysreg_rsp_t trace_sysreg_rsp;

  ib_sysreg_bus #(
    .Cfg(Cfg)
  ) u_sysreg_bus (
    .clk_i            (clk_i),
    .rst_ni           (core_rst_n),
    .req_valid_i      (sysreg_req_valid),
    .req_i            (sysreg_req),
    .rsp_o            (sysreg_rsp),
    .irq_req_valid_o  (irq_sysreg_req_valid),
    .timer_req_valid_o(timer_sysreg_req_valid),
    .fault_req_valid_o(fault_sysreg_req_valid),
    .cache_req_valid_o(cache_sysreg_req_valid),
    .trace_req_valid_o(trace_sysreg_req_valid),
    .blk_req_o        (sysreg_blk_req),
    .irq_rsp_i        (irq_sysreg_rsp),
    .timer_rsp_i      (timer_sysreg_rsp),
    .fault_rsp_i      (fault_sysreg_rsp),
    .cache_rsp_i      (cache_sysreg_rsp),
    .trace_rsp_i      (trace_sysreg_rsp)
  );

  ib_irq_ctrl #(
    .Cfg(Cfg)
  ) u_irq_ctrl (
    .clk_i              (clk_i),
    .rst_ni             (core_rst_n),
    .irq_i              (irq_i),
    .sysreg_req_valid_i (irq_sysreg_req_valid),
    .sysreg_req_i       (sysreg_blk_req),
    .sysreg_rsp_o       (irq_sysreg_rsp),
    .irq_req_valid_o    (irq_req_valid),
    .irq_req_o          (irq_req),
    .irq_ack_i          (irq_ack),
    .irq_ack_kind_i     (irq_ack_kind),
    .irq_ack_ctx_i      (irq_ack_ctx),
    .irq_ack_exc_i      (irq_ack_exc),
    .irq_mret_i         (irq_mret),
    .irq_ctx_top_valid_o(irq_ctx_top_valid),
    .irq_ctx_top_o      (irq_ctx_top),
    .irq_ctx_top_exc_o  (irq_ctx_top_exc),
    .irq_level_o        (irq_level),
    .irq_timer_level_o  (irq_timer_level),
    .irq_soft_level_o   (irq_soft_level),
    .irq_uguard_o       (irq_uguard)
  );

  ib_mtimer u_mtimer (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .sysreg_req_valid_i(timer_sysreg_req_valid),
    .sysreg_req_i      (sysreg_blk_req),
    .sysreg_rsp_o      (timer_sysreg_rsp),
    .stop_i            (dbg_stoptime),
    .mtime_o           (mtime),
    .irq_timer_o       (irq_m_timer),
    .irq_soft_o        (irq_m_soft)
  );

  // Instruction trace encoder and trace buffer (doc/trace.rst): the retire port and mtime in,
  // its registers in the trace block of the system-register bus.
  ib_trace #(
    .Cfg(Cfg)
  ) u_trace (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .retire_i          (retire),
    .mtime_i           (mtime),
    .sysreg_req_valid_i(trace_sysreg_req_valid),
    .sysreg_req_i      (sysreg_blk_req),
    .sysreg_rsp_o      (trace_sysreg_rsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Peripheral port: the peripheral timeout unit sits between the core and the pins
  // ---------------------------------------------------------------------------------------------
  ib_periph_req_t pp_req;
  ib_periph_rsp_t pp_rsp;
  logic [ib_fault_pkg::TmoBits-1:0] pp_tmo_limit;
  ib_fault_pkg::pp_inj_e pp_inj_mode;
  logic             pp_inj_taken;
  ib_err_event_t    periph_err_event;

  ib_periph_timeout u_periph_timeout (
    .clk_i      (clk_i),
    .rst_ni     (core_rst_n),
    .core_req_i (periph_req),
    .core_rsp_o (periph_rsp),
    .pin_req_o  (pp_req),
    .pin_rsp_i  (pp_rsp),
    .limit_i    (pp_tmo_limit),
    .inj_mode_i (pp_inj_mode),
    .inj_taken_o(pp_inj_taken),
    .event_o    (periph_err_event)
  );

  assign pp_rd_o = pp_req.rd;
  assign pp_wr_o = pp_req.wr;
  assign pp_addr_o = pp_req.addr;
  assign pp_be_o = pp_req.be;
  assign pp_wdata_o = pp_req.wdata;
  assign pp_rsp.rdata = pp_rdata_i;
  assign pp_rsp.ready = pp_ready_i;
  assign pp_rsp.err = pp_err_i;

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
  // Not used at the top level: the end of a TCM's initialization reaches the core and the AXI
  // slave through the TCM's own ready signals, and no reservation lives in ITCM (LR and SC
  // reach DTCM and Memory only), so the ITCM's write snoop has no reader.
  /* verilator lint_off UNUSEDSIGNAL */
  logic             itcm_snoop_valid;
  logic [31:0]      itcm_snoop_addr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0]      scrub_interval;    // from the fault collector's register (16 bits)
  ib_err_inject_t   itcm_inject;       // the fault collector's injection into each TCM
  ib_err_inject_t   dtcm_inject;
  logic             itcm_inject_done;
  logic             dtcm_inject_done;

  // The TCMs and the AXI slave run on the power-on reset. The TCMs' core-side ports (fetch and
  // data) are closed by the core reset's guard: from one cycle before the core's flops are
  // cleared to the first cycle after their release no core request is granted, the core's
  // address and data reach no macro pin and no register of the TCM, and a core lock ends.
  ib_tcm #(
    .Cfg         (Cfg),
    .Bytes       (Cfg.ItcmBytes),
    .Base        (ItcmBase),
    .HasFetchPort(1'b1),
    .IsItcm      (1'b1)
  ) u_itcm (
    .clk_i            (clk_i),
    .rst_ni           (por_rst_n),
    .core_on_i        (core_guard_n),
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
    .err_event_o      (itcm_err_event),
    .inject_i         (itcm_inject),
    .inject_done_o    (itcm_inject_done),
    .scrub_interval_i (scrub_interval)
  );

  ib_tcm #(
    .Cfg         (Cfg),
    .Bytes       (Cfg.DtcmBytes),
    .Base        (DtcmBase),
    .HasFetchPort(1'b0),
    .IsItcm      (1'b0)
  ) u_dtcm (
    .clk_i            (clk_i),
    .rst_ni           (por_rst_n),
    .core_on_i        (core_guard_n),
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
    .err_event_o      (dtcm_err_event),
    .inject_i         (dtcm_inject),
    .inject_done_o    (dtcm_inject_done),
    .scrub_interval_i (scrub_interval)
  );

  ib_axi_slave #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_axi_slave (
    .clk_i           (clk_i),
    .rst_ni          (por_rst_n),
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
  // The instruction master is read-only: the write channels of its request bundle are not
  // brought out.
  /* verilator lint_off UNUSEDSIGNAL */
  axi_req_t       iaxi_req;
  /* verilator lint_on UNUSEDSIGNAL */
  axi_rsp_t       iaxi_rsp;
  logic           icache_maint_valid;
  ib_maint_req_t  icache_maint_req;
  logic           icache_maint_ready;
  logic           icache_maint_done;
  logic           icache_maint_abort;
  logic           icache_maint_resume;
  logic           icache_maint_stopped;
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
    .maint_req_valid_i (icache_maint_valid),
    .maint_req_i       (icache_maint_req),
    .maint_req_ready_o (icache_maint_ready),
    .maint_done_o      (icache_maint_done),
    .maint_abort_i     (icache_maint_abort),
    .maint_resume_i    (icache_maint_resume),
    .maint_stopped_o   (icache_maint_stopped),
    .axi_req_o         (icache_axi_req),
    .axi_rsp_i         (icache_axi_rsp),
    .err_event_o       (icache_err_event),
    .inject_data_i     (icache_inject_data),
    .inject_data_done_o(icache_inject_data_done),
    .inject_tag_i      (icache_inject_tag),
    .inject_tag_done_o (icache_inject_tag_done),
    // A status bit of the cache-control registers when ib_cache_ctrl takes it; reported
    // meanwhile by the uncorrected parity event of the disabling error.
    .way_disabled_o    ()
  );


  // ---------------------------------------------------------------------------------------------
  // ---------------------------------------------------------------------------------------------
  // AXI instruction and data masters: each cache's master reaches its port through an AXI
  // timeout unit
  // ---------------------------------------------------------------------------------------------
  axi_req_t      dcache_axi_req;
  axi_rsp_t      dcache_axi_rsp;
  axi_req_t      daxi_req;
  axi_rsp_t      daxi_rsp;
  logic [ib_fault_pkg::TmoBits-1:0] iaxi_tmo_limit;
  logic [ib_fault_pkg::TmoBits-1:0] daxi_tmo_limit;
  ib_fault_pkg::axi_inj_e iaxi_inj_mode;
  ib_fault_pkg::axi_inj_e daxi_inj_mode;
  logic          iaxi_inj_taken;
  logic          daxi_inj_taken;
  ib_err_event_t iaxi_err_event;
  ib_err_event_t daxi_err_event;

  ib_fault_pkg::axi_mst_ctrl_t [1:0]   axi_mst_ctrl;     // 1 instruction, 0 data master
  ib_fault_pkg::axi_mst_status_t [1:0] axi_mst_status;

  // Both adapters run on the power-on reset and see the core reset as core_run, a flop of the
  // power-on domain: they mask their cache-side and configuration inputs with it, a core reset
  // never cuts a handshake at the pins, and the responses of the transactions issued before it
  // are absorbed (doc/integration.rst, "Bus behaviour across a core reset").
  ib_axi_timeout #(
    .Cfg     (Cfg),
    .req_t   (axi_req_t),
    .rsp_t   (axi_rsp_t),
    .ax_t    (axi_ax_t),
    .w_t     (axi_w_t),
    .r_t     (axi_r_t),
    .b_t     (axi_b_t),
    .HasWrite(1'b0),
    .Master  (1'b1)
  ) u_iaxi_timeout (
    .clk_i      (clk_i),
    .rst_ni     (por_rst_n),
    .core_run_i (core_run),
    .slv_req_i  (icache_axi_req),
    .slv_rsp_o  (icache_axi_rsp),
    .mst_req_o  (iaxi_req),
    .mst_rsp_i  (iaxi_rsp),
    .limit_i    (iaxi_tmo_limit),
    .ctrl_i     (axi_mst_ctrl[1]),
    .status_o   (axi_mst_status[1]),
    .inj_mode_i (iaxi_inj_mode),
    .inj_taken_o(iaxi_inj_taken),
    .event_o    (iaxi_err_event)
  );

  ib_axi_timeout #(
    .Cfg     (Cfg),
    .req_t   (axi_req_t),
    .rsp_t   (axi_rsp_t),
    .ax_t    (axi_ax_t),
    .w_t     (axi_w_t),
    .r_t     (axi_r_t),
    .b_t     (axi_b_t),
    .HasWrite(1'b1),
    .Master  (1'b0)
  ) u_daxi_timeout (
    .clk_i      (clk_i),
    .rst_ni     (por_rst_n),
    .core_run_i (core_run),
    .slv_req_i  (dcache_axi_req),
    .slv_rsp_o  (dcache_axi_rsp),
    .mst_req_o  (daxi_req),
    .mst_rsp_i  (daxi_rsp),
    .limit_i    (daxi_tmo_limit),
    .ctrl_i     (axi_mst_ctrl[0]),
    .status_o   (axi_mst_status[0]),
    .inj_mode_i (daxi_inj_mode),
    .inj_taken_o(daxi_inj_taken),
    .event_o    (daxi_err_event)
  );

  // Instruction master: flat ports <-> bundle (read channels only)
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

  // Data master: flat ports <-> bundle
  // ---------------------------------------------------------------------------------------------
  // D-cache and cache-control registers
  // ---------------------------------------------------------------------------------------------
  ib_err_event_t  dcache_err_event;
  ib_err_inject_t dcache_inject_data;
  ib_err_inject_t dcache_inject_tag;
  logic           dcache_inject_data_done;
  logic           dcache_inject_tag_done;
  logic           dcache_maint_valid;
  ib_maint_req_t  dcache_maint_req;
  logic           dcache_maint_resume;
  logic           dcache_maint_ready;
  logic           dcache_maint_done;
  logic           dcache_busy;
  logic           dcache_walk_abort;  // the LSU's abort, or the walk's fence.i was abandoned

  ib_dcache #(
    .Cfg        (Cfg),
    .req_t      (ib_dc_req_t),
    .rsp_t      (ib_dc_rsp_t),
    .maint_req_t(ib_maint_req_t),
    .axi_req_t  (axi_req_t),
    .axi_rsp_t  (axi_rsp_t)
  ) u_dcache (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .req_valid_i       (dcache_req_valid),
    .req_i             (dcache_req),
    .req_ready_o       (dcache_req_ready),
    .rsp_valid_o       (dcache_rsp_valid),
    .rsp_o             (dcache_rsp),
    .kill_i            (dcache_kill),
    // Posted Uncached and Device stores without their write response, for the LSU's fence
    // and peripheral-port ordering.
    .posted_wr_o       (dcache_posted_wr),
    .maint_valid_i     (dcache_maint_valid),
    .maint_req_i       (dcache_maint_req),
    .maint_ready_o     (dcache_maint_ready),
    .maint_resume_i    (dcache_maint_resume),
    .maint_done_o      (dcache_maint_done),
    .maint_abort_i     (dcache_walk_abort),
    .maint_stopped_o   (dcache_maint_stopped),
    .busy_o            (dcache_busy),
    .axi_req_o         (dcache_axi_req),
    .axi_rsp_i         (dcache_axi_rsp),
    .err_event_o       (dcache_err_event),
    .inject_data_i     (dcache_inject_data),
    .inject_data_done_o(dcache_inject_data_done),
    .inject_tag_i      (dcache_inject_tag),
    .inject_tag_done_o (dcache_inject_tag_done)
  );

  ib_cache_ctrl #(
    .Cfg         (Cfg),
    .sysreg_req_t(ib_sysreg_req_t),
    .sysreg_rsp_t(ib_sysreg_rsp_t),
    .maint_req_t (ib_maint_req_t)
  ) u_cache_ctrl (
    .clk_i             (clk_i),
    .rst_ni            (core_rst_n),
    .sysreg_req_valid_i(cache_sysreg_req_valid),
    .sysreg_req_i      (sysreg_blk_req),
    .sysreg_rsp_o      (cache_sysreg_rsp),
    .fencei_req_i      (fencei_req),
    .fencei_done_o     (fencei_done),
    .fencei_abandon_ok_o(fencei_abandon_ok),
    .dc_maint_valid_o  (dcache_maint_valid),
    .dc_maint_req_o    (dcache_maint_req),
    .dc_maint_resume_o (dcache_maint_resume),
    .dc_maint_ready_i  (dcache_maint_ready),
    .dc_maint_done_i   (dcache_maint_done),
    .dc_stopped_i      (dcache_maint_stopped),
    .dc_abort_i        (dcache_maint_abort),
    .dc_maint_abort_o  (dcache_walk_abort),
    .dc_busy_i         (dcache_busy),
    .ic_maint_valid_o  (icache_maint_valid),
    .ic_maint_req_o    (icache_maint_req),
    .ic_maint_resume_o (icache_maint_resume),
    .ic_maint_ready_i  (icache_maint_ready),
    .ic_maint_done_i   (icache_maint_done),
    .ic_maint_abort_o  (icache_maint_abort),
    .ic_maint_stopped_i(icache_maint_stopped)
  );

  assign daxi_awid_o = daxi_req.aw.id;
  assign daxi_awaddr_o = daxi_req.aw.addr;
  assign daxi_awlen_o = daxi_req.aw.len;
  assign daxi_awsize_o = daxi_req.aw.size;
  assign daxi_awburst_o = daxi_req.aw.burst;
  assign daxi_awlock_o = daxi_req.aw.lock;
  assign daxi_awcache_o = daxi_req.aw.cache;
  assign daxi_awprot_o = daxi_req.aw.prot;
  assign daxi_awqos_o = daxi_req.aw.qos;
  assign daxi_awvalid_o = daxi_req.aw_valid;
  assign daxi_wdata_o = daxi_req.w.data;
  assign daxi_wstrb_o = daxi_req.w.strb;
  assign daxi_wlast_o = daxi_req.w.last;
  assign daxi_wvalid_o = daxi_req.w_valid;
  assign daxi_bready_o = daxi_req.b_ready;
  assign daxi_arid_o = daxi_req.ar.id;
  assign daxi_araddr_o = daxi_req.ar.addr;
  assign daxi_arlen_o = daxi_req.ar.len;
  assign daxi_arsize_o = daxi_req.ar.size;
  assign daxi_arburst_o = daxi_req.ar.burst;
  assign daxi_arlock_o = daxi_req.ar.lock;
  assign daxi_arcache_o = daxi_req.ar.cache;
  assign daxi_arprot_o = daxi_req.ar.prot;
  assign daxi_arqos_o = daxi_req.ar.qos;
  assign daxi_arvalid_o = daxi_req.ar_valid;
  assign daxi_rready_o = daxi_req.r_ready;
  assign daxi_rsp.aw_ready = daxi_awready_i;
  assign daxi_rsp.w_ready = daxi_wready_i;
  assign daxi_rsp.b.id = daxi_bid_i;
  assign daxi_rsp.b.resp = daxi_bresp_i;
  assign daxi_rsp.b_valid = daxi_bvalid_i;
  assign daxi_rsp.ar_ready = daxi_arready_i;
  assign daxi_rsp.r.id = daxi_rid_i;
  assign daxi_rsp.r.data = daxi_rdata_i;
  assign daxi_rsp.r.resp = daxi_rresp_i;
  assign daxi_rsp.r.last = daxi_rlast_i;
  assign daxi_rsp.r_valid = daxi_rvalid_i;

  // ---------------------------------------------------------------------------------------------
  // Debug module: APB4 registers on dbg_clk_i, core-domain half at the core's debug ports
  // ---------------------------------------------------------------------------------------------
  ib_apb_req_t dbg_apb_req;
  ib_apb_rsp_t dbg_apb_rsp;

  assign dbg_apb_req.psel = dbg_psel_i;
  assign dbg_apb_req.penable = dbg_penable_i;
  assign dbg_apb_req.pwrite = dbg_pwrite_i;
  assign dbg_apb_req.paddr = dbg_paddr_i;
  assign dbg_apb_req.pwdata = dbg_pwdata_i;
  assign dbg_apb_req.pstrb = dbg_pstrb_i;
  assign dbg_apb_req.pprot = dbg_pprot_i;
  assign dbg_pready_o = dbg_apb_rsp.pready;
  assign dbg_prdata_o = dbg_apb_rsp.prdata;
  assign dbg_pslverr_o = dbg_apb_rsp.pslverr;
  assign dbg_ndmreset_o = ndmreset;

  ib_dbg_module u_dbg_module (
    .dbg_clk_i      (dbg_clk_i),
    .dbg_rst_ni     (dbg_rst_n),
    .tag_rst_ni     (dbg_por_rst_n),
    .apb_req_i      (dbg_apb_req),
    .apb_rsp_o      (dbg_apb_rsp),
    .ndmreset_o     (ndmreset),
    .disable_i      (dbg_disable_i),
    .auth_i         (dbg_auth_i),
    .clk_i          (clk_i),
    .rst_ni         (core_rst_n),
    .halt_req_o     (dbg_halt_req),
    .halt_on_reset_o(dbg_halt_on_reset),
    .resume_req_o   (dbg_resume_req),
    .halted_i       (dbg_halted),
    .running_i      (dbg_running),
    .reg_req_valid_o(dbg_reg_req_valid),
    .reg_req_o      (dbg_reg_req),
    .reg_rsp_valid_i(dbg_reg_rsp_valid),
    .reg_rsp_i      (dbg_reg_rsp),
    .mem_req_valid_o(dbg_mem_req_valid),
    .mem_req_o      (dbg_mem_req),
    .mem_req_ready_i(dbg_mem_req_ready),
    .mem_rsp_valid_i(dbg_mem_rsp_valid),
    .mem_rsp_i      (dbg_mem_rsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Fault collector: its log, records, counters and sticky outputs on the power-on reset (a
  // core reset or ndmreset keeps them), its registers and watchdogs on the core reset (core_run
  // masks their outputs and the core units' events into the power-on half); the retire
  // watchdog and the escalation timer pause while the debug module halts the core.
  // ---------------------------------------------------------------------------------------------
  logic [ib_fault_pkg::ScrubBits-1:0] fault_scrub_interval;
  ib_err_event_t [ib_fault_pkg::SrcRetireWdt-1:0] fault_events;

  // Event inputs in the order of doc/fault.rst, "Event sources".
  assign fault_events = {periph_err_event, daxi_err_event, iaxi_err_event, lsu_err_event,
                         dcache_err_event, icache_err_event, dtcm_err_event, itcm_err_event};

  // The scrubbers of both TCMs run at the interval of the fault collector's register.
  assign scrub_interval = 32'(fault_scrub_interval);
  ib_fault #(
    .Cfg(Cfg)
  ) u_fault (
    .clk_i                    (clk_i),
    .por_rst_ni               (por_rst_n),
    .rst_ni                   (core_rst_n),
    .core_run_i               (core_run),
    .wdt_clk_i                (wdt_clk_i),
    .wdt_rst_ni               (wdt_rst_n),
    .sysreg_req_valid_i       (fault_sysreg_req_valid),
    .sysreg_req_i             (sysreg_blk_req),
    .sysreg_rsp_o             (fault_sysreg_rsp),
    .event_i                  (fault_events),
    .retire_i                 (retire),
    .fetch_enable_i           (fetch_enable_i),
    .core_sleep_i             (core_sleep),
    .dbg_halted_i             (dbg_halted),
    .axi_tmo_i_o              (iaxi_tmo_limit),
    .axi_tmo_d_o              (daxi_tmo_limit),
    .pp_tmo_o                 (pp_tmo_limit),
    .inj_axi_i_o              (iaxi_inj_mode),
    .inj_axi_i_taken_i        (iaxi_inj_taken),
    .inj_axi_d_o              (daxi_inj_mode),
    .inj_axi_d_taken_i        (daxi_inj_taken),
    .inj_pp_o                 (pp_inj_mode),
    .inj_pp_taken_i           (pp_inj_taken),
    .itcm_inject_o            (itcm_inject),
    .itcm_inject_done_i       (itcm_inject_done),
    .dtcm_inject_o            (dtcm_inject),
    .dtcm_inject_done_i       (dtcm_inject_done),
    .icache_inject_data_o     (icache_inject_data),
    .icache_inject_data_done_i(icache_inject_data_done),
    .icache_inject_tag_o      (icache_inject_tag),
    .icache_inject_tag_done_i (icache_inject_tag_done),
    .dcache_inject_data_o     (dcache_inject_data),
    .dcache_inject_data_done_i(dcache_inject_data_done),
    .dcache_inject_tag_o      (dcache_inject_tag),
    .dcache_inject_tag_done_i (dcache_inject_tag_done),
    .scrub_interval_o         (fault_scrub_interval),
    .axi_mst_ctrl_o           (axi_mst_ctrl),
    .axi_mst_status_i         (axi_mst_status),
    .fault_nmi_o              (fault_nmi),
    .fault_o                  (fault_o),
    .fault_fatal_o            (fault_fatal_o),
    .safe_state_o             (safe_state_o),
    .rst_req_o                (rst_req_o)
  );

endmodule
