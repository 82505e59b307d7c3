// ib_fault: fault collector of the core complex (system-register block 2).
//
// Takes the error events of the TCMs, caches, load-store unit, AXI and peripheral timeout
// units and of its own retire and windowed watchdogs; queues them (ib_fault_queue) into the
// log (ib_fault_log), raises the NMI level, fault_fatal_o and safe_state_o on their arrival
// and escalates (ib_fault_esc), and holds the registers (ib_fault_regs) that configure the
// timeout units, the watchdogs and the error injection (doc/fault.rst). The queue, the log,
// the counters, the records, TIME and the sticky outputs are on the power-on reset; the
// registers, the NMI and the watchdogs on the core reset. While core_run_i is low the power-on
// half takes neither the core units' events nor the registers' outputs (reset values instead).
// The windowed watchdog counts wdt_clk_i. Latency: fault_nmi_o, fault_fatal_o and safe_state_o
// one cycle after an event arrives, every output from a register; register responses one
// cycle after the request.
// Handshakes: events are one cycle each, no ready; the system-register target answers in the
// next cycle and never waits.
module ib_fault #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type             sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type             sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t,
  parameter type             event_t = ib_if_pkg::ib_err_event_t,
  parameter type             inject_t = ib_if_pkg::ib_err_inject_t,
  parameter type             retire_t = ib_if_pkg::ib_retire_t,
  localparam int unsigned    ExtSources = ib_fault_pkg::SrcRetireWdt,
  localparam int unsigned    TmoW = ib_fault_pkg::TmoBits
) (
  // ---------------------------------------------------------------- clocks and resets
  input  logic                    clk_i,              // core clock
  input  logic                    por_rst_ni,         // power-on reset, synchronized
  input  logic                    rst_ni,             // core reset, synchronized
  input  logic                    core_run_i,         // 0: core in reset (flop, same edges)
  input  logic                    wdt_clk_i,          // watchdog clock, 50 MHz
  input  logic                    wdt_rst_ni,         // watchdog reset, synchronized
  // ---------------------------------------------------------------- system-register target
  input  logic                    sysreg_req_valid_i,
  input  sysreg_req_t             sysreg_req_i,
  output sysreg_rsp_t             sysreg_rsp_o,
  // ---------------------------------------------------------------- error events
  input  event_t [ExtSources-1:0] event_i,            // inputs 0..13 (doc/fault.rst)
  // ---------------------------------------------------------------- core status
  input  retire_t [1:0]           retire_i,
  input  logic                    fetch_enable_i,
  input  logic                    core_sleep_i,       // waiting in wfi
  input  logic                    dbg_halted_i,       // halted by debug
  // ---------------------------------------------------------------- timeout units
  output logic [TmoW-1:0]         axi_tmo_i_o,        // instruction-master limit
  output logic [TmoW-1:0]         axi_tmo_d_o,        // data-master limit
  output logic [TmoW-1:0]         pp_tmo_o,           // peripheral limit
  output ib_fault_pkg::axi_inj_e  inj_axi_i_o,
  input  logic                    inj_axi_i_taken_i,
  output ib_fault_pkg::axi_inj_e  inj_axi_d_o,
  input  logic                    inj_axi_d_taken_i,
  output ib_fault_pkg::pp_inj_e   inj_pp_o,
  input  logic                    inj_pp_taken_i,
  // ---------------------------------------------------------------- memory error injection
  output inject_t                 itcm_inject_o,
  input  logic                    itcm_inject_done_i,
  output inject_t                 dtcm_inject_o,
  input  logic                    dtcm_inject_done_i,
  output inject_t                 icache_inject_data_o,
  input  logic                    icache_inject_data_done_i,
  output inject_t                 icache_inject_tag_o,
  input  logic                    icache_inject_tag_done_i,
  output inject_t                 dcache_inject_data_o,
  input  logic                    dcache_inject_data_done_i,
  output inject_t                 dcache_inject_tag_o,
  input  logic                    dcache_inject_tag_done_i,
  output logic [ib_fault_pkg::ScrubBits-1:0] scrub_interval_o,  // cycles between scrub reads
  // ---------------------------------------------------------------- AXI master adapters
  output ib_fault_pkg::axi_mst_ctrl_t [1:0]   axi_mst_ctrl_o,     // 1 instruction, 0 data
  input  ib_fault_pkg::axi_mst_status_t [1:0] axi_mst_status_i,
  // ---------------------------------------------------------------- fault outputs
  output logic                    fault_nmi_o,        // NMI level, held until NMI_ACK
  output logic                    fault_o,            // the log holds an entry
  output logic                    fault_fatal_o,      // a fatal event arrived (power-on reset)
  output logic                    safe_state_o,       // safe state requested (power-on reset)
  output logic                    rst_req_o           // reset request, falls at the core reset
);
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  localparam int unsigned Sources = FaultSources;
  localparam int unsigned Entries = Cfg.FaultLogEntries;
  localparam int unsigned CountW = $clog2(Entries + 1);

  localparam int unsigned QueueDepth = (Entries < 2) ? 2 : Entries;
  localparam int unsigned SrcCntW = $clog2(Sources + 1);

  if (Entries < 1 || Entries > 32) begin : g_bad_entries
    $fatal(1, "ib_fault: ib_cfg_t.FaultLogEntries must be 1 to 32, is %0d", Entries);
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic [3:0]           nmi_en;
  logic [2:0]           safe_en;
  logic                 safe_force;
  logic                 log_pop;
  logic                 log_clear;
  logic                 cnt_corr_clear;
  logic                 cnt_unc_clear;
  logic                 cnt_fatal_clear;
  logic                 cnt_ovf_clear;
  logic                 drop_clear;
  logic                 nmi_ack;
  logic                 rst_sw_req;
  logic [Causes-1:0]    rst_cause_clear;
  logic [1:0]           esc_ctrl;
  logic [EscBits-1:0]   esc_timeout;
  logic [Classes-1:0][ThreshBits-1:0] class_thresh;
  logic                 first_valid;
  log_entry_t           first_entry;
  logic [15:0]          drop_corr;
  logic [7:0]           drop_unc;
  logic [7:0]           drop_fatal;
  logic                 esc_run;
  logic [Causes-1:0]    rst_cause;
  logic                 wdt_barked;
  logic                 wdt_bitten;
  logic [RwdtBits-1:0]  rwdt_limit;
  wdt_cfg_t             wdt_cfg;
  logic                 wdt_cfg_write;
  logic                 wdt_refresh;
  logic                 wdt_bad_key;
  logic                 wdt_enabled;
  logic                 wdt_cfg_busy;
  log_entry_t           log_head;
  logic [CountW-1:0]    log_count;
  logic [31:0]          cnt_corr;
  logic [31:0]          cnt_unc;
  logic [31:0]          cnt_fatal;
  logic [15:0]          cnt_log_ovf;
  logic [15:0]          cnt_drop;
  logic [31:0]          time_q;
  inject_t [InjTargets-1:0] inj_mem;
  logic [InjTargets-1:0]    inj_mem_done;

  assign inj_mem_done = {dcache_inject_tag_done_i, dcache_inject_data_done_i,
                         icache_inject_tag_done_i, icache_inject_data_done_i,
                         dtcm_inject_done_i, itcm_inject_done_i};
  assign itcm_inject_o = inj_mem[InjItcm];
  assign dtcm_inject_o = inj_mem[InjDtcm];
  assign icache_inject_data_o = inj_mem[InjIcacheData];
  assign icache_inject_tag_o = inj_mem[InjIcacheTag];
  assign dcache_inject_data_o = inj_mem[InjDcacheData];
  assign dcache_inject_tag_o = inj_mem[InjDcacheTag];

  ib_fault_regs #(
    .Cfg         (Cfg),
    .sysreg_req_t(sysreg_req_t),
    .sysreg_rsp_t(sysreg_rsp_t),
    .inject_t    (inject_t),
    .entry_t     (log_entry_t)
  ) u_regs (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .sysreg_req_valid_i(sysreg_req_valid_i),
    .sysreg_req_i      (sysreg_req_i),
    .sysreg_rsp_o      (sysreg_rsp_o),
    .fault_i           (fault_o),
    .fatal_i           (fault_fatal_o),
    .safe_i            (safe_state_o),
    .nmi_pending_i     (fault_nmi_o),
    .log_head_i        (log_head),
    .log_count_i       (log_count),
    .cnt_corr_i        (cnt_corr),
    .cnt_unc_i         (cnt_unc),
    .cnt_fatal_i       (cnt_fatal),
    .cnt_log_ovf_i     (cnt_log_ovf),
    .cnt_drop_i        (cnt_drop),
    .time_i            (time_q),
    .wdt_enabled_i     (wdt_enabled),
    .wdt_barked_i      (wdt_barked),
    .wdt_bitten_i      (wdt_bitten),
    .wdt_cfg_busy_i    (wdt_cfg_busy),
    .first_valid_i     (first_valid),
    .first_i           (first_entry),
    .drop_corr_i       (drop_corr),
    .drop_unc_i        (drop_unc),
    .drop_fatal_i      (drop_fatal),
    .esc_run_i         (esc_run),
    .rst_cause_i       (rst_cause),
    .rst_req_i         (rst_req_o),
    .lock_o            (),
    .nmi_en_o          (nmi_en),
    .safe_en_o         (safe_en),
    .safe_force_o      (safe_force),
    .log_pop_o         (log_pop),
    .log_clear_o       (log_clear),
    .cnt_corr_clear_o  (cnt_corr_clear),
    .cnt_unc_clear_o   (cnt_unc_clear),
    .cnt_fatal_clear_o (cnt_fatal_clear),
    .cnt_ovf_clear_o   (cnt_ovf_clear),
    .drop_clear_o      (drop_clear),
    .nmi_ack_o         (nmi_ack),
    .rst_sw_req_o      (rst_sw_req),
    .rst_cause_clear_o (rst_cause_clear),
    .esc_ctrl_o        (esc_ctrl),
    .esc_timeout_o     (esc_timeout),
    .class_thresh_o    (class_thresh),
    .axi_tmo_i_o       (axi_tmo_i_o),
    .axi_tmo_d_o       (axi_tmo_d_o),
    .pp_tmo_o          (pp_tmo_o),
    .rwdt_limit_o      (rwdt_limit),
    .wdt_cfg_o         (wdt_cfg),
    .wdt_cfg_write_o   (wdt_cfg_write),
    .wdt_refresh_o     (wdt_refresh),
    .wdt_bad_key_o     (wdt_bad_key),
    .scrub_interval_o  (scrub_interval_o),
    .inj_axi_i_o       (inj_axi_i_o),
    .inj_axi_i_taken_i (inj_axi_i_taken_i),
    .inj_axi_d_o       (inj_axi_d_o),
    .inj_axi_d_taken_i (inj_axi_d_taken_i),
    .inj_pp_o          (inj_pp_o),
    .inj_pp_taken_i    (inj_pp_taken_i),
    .inj_mem_o         (inj_mem),
    .inj_mem_done_i    (inj_mem_done),
    .axi_mst_ctrl_o    (axi_mst_ctrl_o),
    .axi_mst_status_i  (axi_mst_status_i)
  );

  // ---------------------------------------------------------------------------------------------
  // Watchdogs
  // ---------------------------------------------------------------------------------------------
  event_t rwdt_event;
  event_t wwdt_event;

  ib_retire_wdt #(
    .retire_t(retire_t)
  ) u_retire_wdt (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .retire_i      (retire_i),
    .fetch_enable_i(fetch_enable_i),
    .sleep_i       (core_sleep_i),
    .halted_i      (dbg_halted_i),
    .limit_i       (rwdt_limit),
    .event_o       (rwdt_event)
  );

  ib_window_wdt u_window_wdt (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .cfg_i      (wdt_cfg),
    .cfg_write_i(wdt_cfg_write),
    .refresh_i  (wdt_refresh),
    .bad_key_i  (wdt_bad_key),
    .enabled_o  (wdt_enabled),
    .barked_o   (wdt_barked),
    .bitten_o   (wdt_bitten),
    .cfg_busy_o (wdt_cfg_busy),
    .event_o    (wwdt_event),
    .wdt_clk_i  (wdt_clk_i),
    .wdt_rst_ni (wdt_rst_ni)
  );

  // ---------------------------------------------------------------------------------------------
  // All sources. core_run_i falls at the edge on which the core's flops are cleared: that edge
  // still takes the events and the register commands of the core's last cycle, and from the
  // next edge on the power-on half takes neither the events of core-reset sources nor the
  // registers' outputs (it uses their reset values), so no clear of a core flop reaches its
  // registers. The TCMs and the AXI master adapters are on the power-on reset: their events
  // are always taken.
  // ---------------------------------------------------------------------------------------------
  localparam logic [Sources-1:0] CoreSources = Sources'((1 << SrcIcache) | (1 << SrcDcache) |
                                                        (1 << SrcLsu) | (1 << SrcPeriph) |
                                                        (1 << SrcRetireWdt) |
                                                        (1 << SrcWindowWdt));

  event_t events[Sources];

  always_comb begin
    for (int unsigned i = 0; i < ExtSources; i++) begin
      events[i] = event_i[i];
    end
    events[SrcRetireWdt] = rwdt_event;
    events[SrcWindowWdt] = wwdt_event;
    for (int unsigned i = 0; i < Sources; i++) begin
      if (CoreSources[i] && !core_run_i) events[i] = '0;
    end
  end

  // The registers' outputs into the power-on half: their reset values while the core is in
  // reset (the commands idle, SAFE_EN at its reset value).
  logic       log_pop_m;
  logic       log_clear_m;
  logic [4:0] cnt_clear_m;   // corr, unc, fatal, ovf, drop
  logic [2:0] safe_en_m;
  logic       safe_force_m;

  assign log_pop_m = core_run_i && log_pop;
  assign log_clear_m = core_run_i && log_clear;
  assign cnt_clear_m = core_run_i ? {cnt_corr_clear, cnt_unc_clear, cnt_fatal_clear,
                                     cnt_ovf_clear, drop_clear} : '0;
  assign safe_en_m = core_run_i ? safe_en : SafeEnReset;
  assign safe_force_m = core_run_i && safe_force;

  logic                               queue_valid;
  event_t                             queue_event;
  logic [31:0]                        queue_time;
  logic [Classes-1:0][SrcCntW-1:0]    arrived;
  logic [Classes-1:0][SrcCntW-1:0]    queue_dropped;

  ib_fault_queue #(
    .Sources(Sources),
    .Depth  (QueueDepth),
    .event_t(event_t)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (por_rst_ni),
    .event_i    (events),
    .time_i     (time_q),
    .out_valid_o(queue_valid),
    .out_event_o(queue_event),
    .out_time_o (queue_time),
    .arrived_o  (arrived),
    .dropped_o  (queue_dropped)
  );

  ib_fault_log #(
    .Entries(Entries),
    .Sources(Sources),
    .event_t(event_t),
    .entry_t(log_entry_t)
  ) u_log (
    .clk_i            (clk_i),
    .rst_ni           (por_rst_ni),
    .in_valid_i       (queue_valid),
    .in_event_i       (queue_event),
    .in_time_i        (queue_time),
    .arrived_i        (arrived),
    .queue_dropped_i  (queue_dropped),
    .pop_i            (log_pop_m),
    .clear_i          (log_clear_m),
    .cnt_corr_clear_i (cnt_clear_m[4]),
    .cnt_unc_clear_i  (cnt_clear_m[3]),
    .cnt_fatal_clear_i(cnt_clear_m[2]),
    .cnt_ovf_clear_i  (cnt_clear_m[1]),
    .drop_clear_i     (cnt_clear_m[0]),
    .head_o           (log_head),
    .count_o          (log_count),
    .fault_o          (fault_o),
    .first_valid_o    (first_valid),
    .first_o          (first_entry),
    .cnt_corr_o       (cnt_corr),
    .cnt_unc_o        (cnt_unc),
    .cnt_fatal_o      (cnt_fatal),
    .cnt_log_ovf_o    (cnt_log_ovf),
    .cnt_drop_o       (cnt_drop),
    .drop_corr_o      (drop_corr),
    .drop_unc_o       (drop_unc),
    .drop_fatal_o     (drop_fatal)
  );

  // ---------------------------------------------------------------------------------------------
  // Arrival effects: NMI request, fatal flag and safe state, from the events as they arrive
  // ---------------------------------------------------------------------------------------------
  logic nmi_req;
  logic fatal_arrival;
  logic safe_req;
  logic wdt_bite;

  assign wdt_bite = events[SrcWindowWdt].fatal && events[SrcWindowWdt].syndrome[WdtSynBite];

  always_comb begin
    nmi_req = 1'b0;
    fatal_arrival = 1'b0;
    safe_req = safe_force_m;
    for (int unsigned i = 0; i < Sources; i++) begin
      unique case (event_class(
        events[i].fatal, events[i].uncorrected, events[i].corrected
      ))
        CLASS_CORRECTED: begin
          nmi_req = nmi_req || nmi_en[EnCorr];
          safe_req = safe_req || safe_en_m[EnCorr];
        end
        CLASS_UNCORRECTED: begin
          nmi_req = nmi_req || nmi_en[EnUnc];
          safe_req = safe_req || safe_en_m[EnUnc];
        end
        CLASS_FATAL: begin
          nmi_req = nmi_req || nmi_en[EnFatal];
          safe_req = safe_req || safe_en_m[EnFatal];
          fatal_arrival = 1'b1;
        end
        default: ;
      endcase
    end
    // The windowed watchdog: its bark, early refresh and wrong key have an NMI enable of their
    // own; its bite escalates (safe state and reset request) whatever SAFE_EN.
    if (events[SrcWindowWdt].uncorrected && !events[SrcWindowWdt].fatal && nmi_en[EnWdt]) begin
      nmi_req = 1'b1;
    end
  end

  logic [Classes-1:0][31:0] class_count;

  assign class_count[ClsCorr] = cnt_corr;
  assign class_count[ClsUnc] = cnt_unc;
  assign class_count[ClsFatal] = cnt_fatal;

  ib_fault_esc u_esc (
    .clk_i        (clk_i),
    .por_rst_ni   (por_rst_ni),
    .rst_ni       (rst_ni),
    .core_run_i   (core_run_i),
    .nmi_req_i    (nmi_req),
    .fatal_i      (fatal_arrival),
    .safe_req_i   (safe_req),
    .wdt_bite_i   (wdt_bite),
    .ack_i        (nmi_ack),
    .sw_req_i     (rst_sw_req),
    .cause_clear_i(rst_cause_clear),
    .esc_ctrl_i   (esc_ctrl),
    .esc_timeout_i(esc_timeout),
    .thresh_i     (class_thresh),
    .count_i      (class_count),
    .halted_i     (dbg_halted_i),
    .fault_nmi_o  (fault_nmi_o),
    .esc_run_o    (esc_run),
    .cause_o      (rst_cause),
    .rst_req_o    (rst_req_o),
    .fault_fatal_o(fault_fatal_o),
    .safe_state_o (safe_state_o)
  );

  // Time since the power-on reset: the timestamps stay ordered across a core reset.
  always_ff @(posedge clk_i or negedge por_rst_ni) begin
    if (!por_rst_ni) begin
      time_q <= '0;
    end else begin
      time_q <= time_q + 32'd1;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // A reset request comes only from an escalation, which always sets the safe state.
  a_rst_req_safe : assert property (@(posedge clk_i) disable iff (!por_rst_ni)
                                    rst_req_o |-> safe_state_o);
  // The mask is the flop copy of the core reset: low at exactly the edges the reset is low.
  a_run_is_reset : assert property (@(posedge clk_i) disable iff (!por_rst_ni)
                                    core_run_i == rst_ni);
  // The fault outputs are known from the power-on reset on.
  a_outputs_known : assert property (@(posedge clk_i) disable iff (!por_rst_ni)
                                     !$isunknown({fault_o, fault_fatal_o, safe_state_o,
                                                  rst_req_o}));
  // verilog_format: on
`endif

endmodule
