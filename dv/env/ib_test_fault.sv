// ib_test_fault: the fault collector at the top level (doc/fault.rst). A program
// (dv/tests/cases/fault_*.c) programs the collector's registers at 0x5000_2000 and checks its
// log, counters and status against what it asked the test bench to inject; this test adds
// mailbox operations to those of ib_test_ecc (dv/tests/cases/fault_mailbox.h):
//   POISON      ARG0 address, ARG1 1/0: marks or unmarks the word as an error word in the
//               reference model (a load faults; a store to a core-local register faults; a
//               store to the peripheral window, Device or Uncached memory writes nothing)
//   AXI_LATE    ARG0 address, ARG1 latency, ARG2 = limit [15:0], write [16], NMI measured
//               [17]: the data agent answers the next burst that touches the word after
//               ARG1 cycles; the test bench times the burst at the pins and decides from
//               doc/fault.rst, "AXI timeout unit" rules 4 and 5 (independently of the RTL)
//               whether it times out: no response offered by the last progress + limit. A
//               read that times out is marked as an error word in the model before it
//               retires. With [17] the cycles from that expiry to the retirement of the NMI
//               handler's first instruction are measured (axi_timeout_nmi_cycles)
//   AXI_VERDICT RESULT = [0] timed out, [1] decided, [2] response offered exactly at the
//               limit, [11:8] AXI ID; unmarks the word in the model
//   AXI_ERR     ARG0 address, ARG1 0 SLVERR, 1 DECERR: the data agent answers the next burst
//               that touches the word with that error; the word is marked in the model
//               (unmarked by POISON)
//   AXI_ID      RESULT = the AXI ID of the last burst that took an injection
//   SLOW        ARG0 base, ARG1 bytes, ARG2 wait states: fixed wait states for those
//               peripheral words (ARG1 = 0 ends it)
//   INJECT_SYN  as INJECT of ib_test_ecc; RESULT = the 7-bit syndrome of the injected word
//   NMI_EXPECT  ARG0 = count: the number of NMI entries the test bench must see at the end
//   CODE_CHECK  ARG0 TCM word address, ARG1 word: after SettleCycles, the SRAM must hold the
//               clean codeword of ARG1 (a correction written back after a newer store would
//               bring the old word back); RESULT 0
//   SEED        RESULT = +campaign_seed (default 1): the fault campaign's generator seed
//   REPORT      ARG0 injected, ARG1 logged (every entry as expected), ARG2 silent (a fault
//               whose entries were not exactly the expected ones): the campaign's figures
//   REPORT_MORE ARG0 extra entries, ARG1 missing entries, ARG2 lost fatal (missing entries of
//               class uncorrected or fatal); all are printed as fault_campaign_* lines
//               (make bench) against their targets, and a miss fails the test
//   FAULTS      RESULT = +campaign_faults (default CampaignFaults): the campaign's length
//   CODE_SYN    ARG0 INJ_MEM_BITS, ARG1 TWO: RESULT = the SECDED syndrome of those codeword
//               bits (the TCMs' code, which the D-cache's data uses with the address at zero)
//   ICACHE      RESULT = 1 with +campaign_icache: the campaign draws its I-cache kinds too
//   PIN_ID      ARG0 address, ARG1 0 read, 1 write: RESULT = the ID of the last AR (AW) seen
//               at the data master's pins at that address (0xFF: none since the last PIN_ID)
//   EXPECT_INJ  ARG0 TCM word address, ARG1 INJ_MEM_BITS, ARG2 TWO: the program arms the
//               collector's injection into that word; its events are expected with the
//               syndrome of those bits (RESULT)
// With +axi_nmi_bench the worst measured NMI arrival is reported as axi_timeout_nmi_cycles
// against the requirement's bound (16 cycles beyond the timeout); a miss or no measurement
// fails the test. The fault outputs are not checked by the environment (the program raises
// fatal events and the safe state on purpose and reads them back in STATUS), nor the
// peripheral agent's load-store events (the program reads the log instead).
class ib_test_fault extends ib_test_ecc;
  localparam bit [7:0] OpPoison = 8'd13;
  localparam bit [7:0] OpAxiLate = 8'd14;
  localparam bit [7:0] OpAxiVerdict = 8'd15;
  localparam bit [7:0] OpAxiErr = 8'd16;
  localparam bit [7:0] OpAxiId = 8'd17;
  localparam bit [7:0] OpSlow = 8'd18;
  localparam bit [7:0] OpInjectSyn = 8'd19;
  localparam bit [7:0] OpNmiExpect = 8'd20;
  localparam bit [7:0] OpCodeCheck = 8'd21;
  localparam bit [7:0] OpSeed = 8'd22;
  localparam bit [7:0] OpReport = 8'd23;
  localparam bit [7:0] OpExpectInj = 8'd24;
  localparam bit [7:0] OpFaults = 8'd25;
  localparam bit [7:0] OpCodeSyn = 8'd26;
  localparam bit [7:0] OpPinId = 8'd27;
  localparam bit [7:0] OpReportMore = 8'd28;
  localparam bit [7:0] OpIcache = 8'd29;
  localparam int unsigned CampaignFaults = 340;
  localparam int unsigned CampaignTarget = 1000;
  localparam bit [7:0] NoId = 8'hff;
  localparam bit [31:0] NmiCause = 32'h8000_0000;
  localparam int unsigned NmiBound = 16;
  localparam bit [31:0] LineMask = 32'hffff_ffc0;

  // The armed late response (AXI_LATE) and its timing at the pins
  bit              late_armed;
  bit [31:0]       late_addr;
  longint unsigned late_limit;
  bit              late_write;
  bit              late_nmi;
  bit              late_addr_seen;
  bit [3:0]        late_id;
  longint unsigned late_progress;  // cycle of the last progress of the transaction
  bit              late_decided;
  bit              late_timed_out;
  bit              late_at_limit;
  longint unsigned late_expiry;
  // NMI measurement
  longint unsigned nmi_expiry_q[$];  // expiries whose NMI entry is awaited
  bit              nmi_wait_handler;
  longint unsigned nmi_entry_expiry;
  bit              nmi_entry_measured;
  int unsigned     nmi_latency[$];
  int unsigned     nmi_entries;
  int              nmi_expected;
  bit              report_nmi_bench;
  longint unsigned fcycle;
  int unsigned     n_timeouts;
  int unsigned     n_in_time;
  int unsigned     n_at_limit;
  int unsigned     campaign_seed;
  ib_cov_fault     cov;
  bit              status_read_due;  // a STATUS read was requested in the last cycle
  bit              campaign_reported;
  int unsigned     campaign_injected;
  int unsigned     campaign_logged;
  int unsigned     campaign_silent;
  bit              campaign_more_reported;
  int unsigned     campaign_extra;
  int unsigned     campaign_missing;
  int unsigned     campaign_lost_fatal;
  int unsigned     campaign_faults;
  // The data master's address handshakes at the pins, for PIN_ID
  bit [7:0]        pin_ar_id[bit [31:0]];
  bit [7:0]        pin_aw_id[bit [31:0]];

  function new(ib_env env);
    super.new(env);
    env.fault_outputs_checked = 1'b0;
    env.periph.lsu_events_checked = 1'b0;
    late_armed = 1'b0;
    late_decided = 1'b0;
    nmi_wait_handler = 1'b0;
    nmi_entries = 0;
    nmi_expected = -1;
    report_nmi_bench = $test$plusargs("axi_nmi_bench");
    fcycle = 0;
    n_timeouts = 0;
    n_in_time = 0;
    n_at_limit = 0;
    campaign_seed = 1;
    void'($value$plusargs("campaign_seed=%d", campaign_seed));
    campaign_reported = 1'b0;
    campaign_more_reported = 1'b0;
    campaign_faults = CampaignFaults;
    void'($value$plusargs("campaign_faults=%d", campaign_faults));
    // Cfg.FaultLogEntries of each configuration (doc/fault.rst, "Event queue and log")
    cov = new(cfg.cfg_name == "channel" ? 4 : 8);
    status_read_due = 1'b0;
  endfunction

  virtual task run();
    fork
      fault_thread();
    join_none
    super.run();
  endtask

  // The data master's pins, the D-cache's W handshakes and the NMI entries, every core edge.
  task fault_thread();
    forever begin
      @(env.probe.cb);
      fcycle++;
      if (!env.probe.cb.core_rst_n) continue;
      late_step();
      pin_id_step();
      nmi_step();
      cov_step();
    end
  endtask

  // Coverage: events on the collector's inputs, STATUS reads, the armed injections.
  function void cov_step();
    int unsigned target;
    int unsigned axi;
    for (int unsigned i = 0; i < 14; i++) cov.sample_event(i, env.probe.cb.fault_events[i]);
    // The register answers in the cycle after the request.
    if (status_read_due) cov.sample_log(32'(env.probe.cb.fault_rsp_rdata[15:8]));
    status_read_due = env.probe.cb.fault_req_valid && !env.probe.cb.fault_req_we &&
        env.probe.cb.fault_req_addr[11:0] == 12'h000;
    target = 8;
    for (int unsigned t = 0; t < 6; t++) begin
      if (env.probe.cb.mem_inject_armed[t] && target == 8) target = t;
    end
    axi = env.probe.cb.daxi_inj_mode != 0 ? 32'(env.probe.cb.daxi_inj_mode) :
        env.probe.cb.iaxi_inj_mode != 0 ? 4 + 32'(env.probe.cb.iaxi_inj_mode) : 0;
    cov.sample_inject(target, axi, 32'(env.probe.cb.pp_inj_mode));
  endfunction

  function void pin_id_step();
    if (env.probe.cb.daxi_ar_hs) pin_ar_id[env.probe.cb.daxi_araddr] = 8'(env.probe.cb.daxi_arid);
    if (env.probe.cb.daxi_aw_hs) pin_aw_id[env.probe.cb.daxi_awaddr] = 8'(env.probe.cb.daxi_awid);
  endfunction

  function void late_step();
    bit offered;
    if (!late_armed || late_decided) return;
    if (!late_addr_seen) begin
      if (!late_write && env.probe.cb.daxi_ar_hs &&
          (env.probe.cb.daxi_araddr & LineMask) == (late_addr & LineMask)) begin
        late_addr_seen = 1'b1;
        late_id = env.probe.cb.daxi_arid;
        late_progress = fcycle;
      end
      if (late_write && env.probe.cb.daxi_aw_hs &&
          (env.probe.cb.daxi_awaddr & LineMask) == (late_addr & LineMask)) begin
        late_addr_seen = 1'b1;
        late_id = env.probe.cb.daxi_awid;
        late_progress = fcycle;
      end
      return;
    end
    // Rule 4: a W beat taken from the cache is progress of a write (the only write in flight).
    if (late_write && env.probe.cb.dcache_w_hs) late_progress = fcycle;
    offered = late_write ? (env.probe.cb.daxi_bvalid && env.probe.cb.daxi_bid == late_id) :
        (env.probe.cb.daxi_rvalid && env.probe.cb.daxi_rid == late_id);
    // Rule 5: the counter reaches the limit late_limit cycles after the last progress; a
    // response offered in that cycle wins. A limit of 0 never expires.
    if (offered && (late_limit == 0 || fcycle <= late_progress + late_limit)) begin
      late_decided = 1'b1;
      late_timed_out = 1'b0;
      late_at_limit = fcycle == late_progress + late_limit;
      n_in_time++;
      if (late_at_limit) n_at_limit++;
    end else if (late_limit != 0 && fcycle >= late_progress + late_limit) begin
      late_decided = 1'b1;
      late_timed_out = 1'b1;
      late_at_limit = 1'b0;
      late_expiry = late_progress + late_limit;
      n_timeouts++;
      if (!late_write) ib_model_poison(late_addr, 1'b1);
      if (late_nmi) nmi_expiry_q.push_back(late_expiry);
    end
  endfunction

  function void nmi_step();
    ib_if_pkg::ib_retire_t [1:0] r;
    r = env.probe.cb.retire;
    for (int s = 0; s < 2; s++) begin
      if (!r[s].valid) continue;
      if (r[s].irq && r[s].cause == NmiCause) begin
        nmi_entries++;
        // An NMI taken before the handler of a measured one retired its first instruction
        // (a second request): the measurement runs on to the first instruction that retires.
        if (nmi_wait_handler && nmi_entry_measured) continue;
        nmi_wait_handler = 1'b1;
        if (cfg.verbose || nmi_expiry_q.size() == 0) begin
          $display("[%0t] fault: NMI entry at cycle %0d (late: armed %0d, address seen %0d, %s%0d)",
                   $time, fcycle, late_armed, late_addr_seen, "expiry due at ",
                   late_progress + late_limit);
        end
        nmi_entry_measured = nmi_expiry_q.size() > 0;
        nmi_entry_expiry = nmi_entry_measured ? nmi_expiry_q.pop_front() : 0;
      end else if (nmi_wait_handler) begin
        nmi_wait_handler = 1'b0;
        if (nmi_entry_measured) begin
          nmi_latency.push_back(int'(fcycle - nmi_entry_expiry));
          $display("[%0t] fault: NMI handler's first instruction %0d cycles after the expiry",
                   $time, fcycle - nmi_entry_expiry);
        end
      end
    end
  endfunction

  virtual task operation(bit [7:0] op, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                         output bit [31:0] result);
    string msg;
    result = 0;
    msg = "";
    case (op)
      OpPoison: ib_model_poison(arg0, arg1[0]);
      OpAxiLate: begin
        env.dmem.inject({arg0[31:2], 2'b00}, 4, ib_axi_mem_agent::InjLate, 1, arg1);
        late_armed = 1'b1;
        late_addr = arg0;
        late_limit = 64'(arg2[15:0]);
        late_write = arg2[16];
        late_nmi = arg2[17];
        late_addr_seen = 1'b0;
        late_decided = 1'b0;
        late_timed_out = 1'b0;
        late_at_limit = 1'b0;
      end
      OpAxiVerdict: begin
        result = {20'h0, late_id, 5'h0, late_at_limit, late_decided, late_timed_out};
        if (late_armed && late_decided && late_timed_out && !late_write) begin
          ib_model_poison(late_addr, 1'b0);
        end
        $display("[%0t] fault: late %s at 0x%08x, limit %0d: %s", $time, late_write ? "write" :
                 "read", late_addr, late_limit, !late_decided ? "undecided" : late_timed_out ?
                 "timed out" : late_at_limit ? "answered at the limit" : "answered in time");
        late_armed = 1'b0;
      end
      OpAxiErr: begin
        env.dmem.inject({arg0[31:2], 2'b00}, 4, arg1[0] ? ib_axi_mem_agent::InjDecErr :
                        ib_axi_mem_agent::InjSlvErr, 1);
        ib_model_poison(arg0, 1'b1);
      end
      OpAxiId: result = 32'(env.dmem.last_inj_id);
      OpSlow: begin
        env.periph.slow_base = arg0;
        env.periph.slow_bytes = arg1;
        env.periph.slow_wait = arg2;
      end
      OpInjectSyn: begin
        bit          ok;
        bit [6:0]    syndrome;
        bit [38:0]   clean;
        int unsigned b0;
        int unsigned b1;
        inj.inject(arg0, arg1, ok, syndrome, clean, b0, b1);
        if (!ok) begin
          msg = inj.last_error;
        end else begin
          errmon.add_word(arg0, arg1 == 2, syndrome, clean, env.cycle());
          // The program checks the log; the word counts as checked by the test bench.
          errmon.mark_checked(arg0);
          result = 32'(syndrome);
          $display("[%0t] fault: word 0x%08x: %0d bit(s) flipped (bits %0d, %0d), syndrome 0x%02x",
                   $time, arg0, arg1, b0, b1, syndrome);
        end
      end
      OpExpectInj: begin
        // The program arms the fault collector's injection into the TCM word arg0: bits
        // arg1[5:0] and, when arg2 is set, arg1[13:8] (INJ_MEM_BITS). Its events are expected.
        bit [38:0] code;
        bit [6:0]  syndrome;
        inj.read_code(arg0, code);
        syndrome = inj.column[arg1[5:0]] ^ (arg2 != 0 ? inj.column[arg1[13:8]] : 7'h00);
        errmon.add_word(arg0, arg2 != 0, syndrome, code, env.cycle());
        errmon.mark_checked(arg0);
        result = 32'(syndrome);
      end
      OpNmiExpect: nmi_expected = int'(arg0);
      OpSeed: result = campaign_seed;
      OpReport: begin
        campaign_reported = 1'b1;
        campaign_injected = arg0;
        campaign_logged = arg1;
        campaign_silent = arg2;
      end
      OpFaults: result = campaign_faults;
      OpIcache: result = 32'($test$plusargs("campaign_icache"));
      OpCodeSyn: begin
        bit [6:0] syndrome;
        syndrome = 7'h00;
        if (arg0[5:0] < 6'(inj.CodeBits)) syndrome = inj.column[arg0[5:0]];
        if (arg1 != 0 && arg0[13:8] < 6'(inj.CodeBits)) syndrome ^= inj.column[arg0[13:8]];
        result = 32'(syndrome);
      end
      OpPinId: begin
        if (arg1[0]) begin
          result = pin_aw_id.exists(arg0) ? 32'(pin_aw_id[arg0]) : 32'(NoId);
          pin_aw_id.delete();
        end else begin
          result = pin_ar_id.exists(arg0) ? 32'(pin_ar_id[arg0]) : 32'(NoId);
          pin_ar_id.delete();
        end
      end
      OpReportMore: begin
        campaign_more_reported = 1'b1;
        campaign_extra = arg0;
        campaign_missing = arg1;
        campaign_lost_fatal = arg2;
      end
      OpCodeCheck: begin
        bit [38:0] code;
        repeat (SettleCycles) @(env.ctrl.cb);
        inj.read_code(arg0, code);
        if (code != {inj.check_of(arg0, arg1), arg1}) begin
          msg = $sformatf("the SRAM holds 0x%010x at 0x%08x, not the clean codeword of 0x%08x",
                          code, arg0, arg1);
        end
      end
      default: begin
        super.operation(op, arg0, arg1, arg2, result);
        return;
      end
    endcase
    if (msg != "") begin
      fail($sformatf("mailbox operation %0d (0x%08x, 0x%08x, 0x%08x): %s", op, arg0, arg1, arg2, msg
           ));
      result = 1;
    end
  endtask

  // The campaign's figures (make bench). The program reports only once it has ended: no hang
  // (the cycle watchdog is the judge). fault_campaign_injected is compared with the
  // specification's 1,000 faults of a make bench run (one run here; CI's seeds run fewer each).
  function void campaign_figures();
    bit bench_run;
    bench_run = $test$plusargs("bench=fault_campaign");
    ib_bench_stats::metric_line("fault_campaign_injected", $sformatf("%0d", campaign_injected),
                                bench_run ? $sformatf(">= %0d", CampaignTarget) : "none stated",
                                !bench_run || campaign_injected >= CampaignTarget);
    ib_bench_stats::metric_line("fault_campaign_logged", $sformatf("%0d", campaign_logged),
                                "none stated", 1'b1);
    ib_bench_stats::metric_line("fault_campaign_silent", $sformatf("%0d", campaign_silent), "0",
                                campaign_silent == 0);
    ib_bench_stats::metric_line("fault_campaign_hangs", "0", "0", 1'b1);
    if (!campaign_more_reported) begin
      fail("the campaign reported no extra, missing and lost-fatal counts");
      return;
    end
    ib_bench_stats::metric_line("fault_campaign_extra", $sformatf("%0d", campaign_extra), "0",
                                campaign_extra == 0);
    ib_bench_stats::metric_line("fault_campaign_missing", $sformatf("%0d", campaign_missing), "0",
                                campaign_missing == 0);
    ib_bench_stats::metric_line("fault_campaign_lost_fatal", $sformatf("%0d", campaign_lost_fatal),
                                "0", campaign_lost_fatal == 0);
    if (campaign_silent != 0) begin
      fail($sformatf("%0d faults without exactly their entries", campaign_silent));
    end
    if (campaign_extra != 0) fail($sformatf("%0d unexpected log entries", campaign_extra));
    if (campaign_missing != 0) fail($sformatf("%0d expected entries missing", campaign_missing));
    if (campaign_lost_fatal != 0) begin
      fail($sformatf("%0d uncorrected or fatal events missing from the log", campaign_lost_fatal));
    end
    if (campaign_injected == 0) fail("the campaign injected no fault");
    if (bench_run && campaign_injected < CampaignTarget) begin
      fail($sformatf("%0d faults injected, below %0d", campaign_injected, CampaignTarget));
    end
  endfunction

  virtual task end_checks();
    int unsigned worst;
    super.end_checks();
    $display("ib_tb: fault: late responses %0d in time (%0d at the limit), %0d timed out; %0d %s",
             n_in_time, n_at_limit, n_timeouts, nmi_entries, "NMI entries");
    if (campaign_reported) campaign_figures();
    if (nmi_expected >= 0 && nmi_entries != nmi_expected) begin
      fail($sformatf("%0d NMI entries, the program expected %0d", nmi_entries, nmi_expected));
    end
    if (!report_nmi_bench) return;
    worst = 0;
    foreach (nmi_latency[i]) if (nmi_latency[i] > worst) worst = nmi_latency[i];
    if (nmi_latency.size() == 0) begin
      ib_bench_stats::metric_line("axi_timeout_nmi_cycles", "not measured", $sformatf(
                                  "<= %0d", NmiBound), 1'b0);
      fail("axi_timeout_nmi_cycles not measured");
      return;
    end
    ib_bench_stats::metric_line("axi_timeout_nmi_cycles", $sformatf(
                                "%0d (worst of %0d)", worst, nmi_latency.size()), $sformatf(
                                "<= %0d", NmiBound), worst <= NmiBound);
    if (worst > NmiBound) begin
      fail($sformatf("axi_timeout_nmi_cycles %0d beyond the bound of %0d", worst, NmiBound));
    end
  endtask
endclass
