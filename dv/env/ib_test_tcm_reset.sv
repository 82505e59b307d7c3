// ib_test_tcm_reset: warm resets at random phases of clk_i while the program reset_tcm_stores
// drains word, halfword and byte stores into both TCMs and the host's DMA runs through the AXI
// slave port (doc/integration.rst, "Clocking and reset sequence" and "What a core reset
// loses"; doc/tcm.rst). +tcm_resets=<n> resets (default 8) alternate between rst_ni (driven at
// a random picosecond inside the cycle, held 3 to 40 cycles, released at a random picosecond)
// and the debug module's ndmreset (set and cleared through the APB4 port; a flop of the debug
// clock, whose phase against clk_i the bench draws at random with +dbg_phase_random), each
// after a random 300 to 3,000 cycles of the running program (a reset by rst_ni then at the
// first edge after which a retired store still waits to be written into a TCM). Checks:
//   pins    ib_tcm_pin_monitor, bound into every bank of both TCMs: no input of a TCM bank's
//           RAM wrapper (request, write enable, address, write codeword) changes anywhere but
//           at a rising edge of clk_i, from the start to the end of the test;
//   stores  after each reset, with the core held and the DMA drained: each word of a store
//           that had retired but was not yet written (or was written and not retired) at the
//           edge at which the core reset asserts (whose retirements still count: that edge
//           clears the store buffer, and the TCMs' core ports closed one edge before) holds
//           its old value with a prefix of those stores applied in program order, each done
//           whole or not at all (old: the word at the last edge before the reset, or at the
//           edge of the reset, when a read-modify-write of an older store completes); the
//           model takes that value;
//   memory  then both TCMs (and the AXI memory image) equal the model's memory: every store
//           that retired before the reset, every completed DMA write, and no other row
//           written; the model is then restarted from the TCMs' contents and the program from
//           its reset vector, every retirement checked again;
//   premise the monitors sit in 2 x Cfg.TcmBanks banks, the core wrote into both TCMs, and at
//           least one reset met a TCM store in flight.
// The last run ends the program (tcm_passes lowered through the slave port) and is followed by
// the end-of-test memory compare. Several seeds (dv/dv.mk) draw other phases.
class ib_test_tcm_reset extends ib_test_reset;
  localparam int unsigned GapMin = 300;
  localparam int unsigned GapMax = 3000;
  localparam int unsigned HoldMin = 3;
  localparam int unsigned HoldMax = 40;
  localparam int unsigned PeriodPs = 2353;
  localparam int unsigned DmaAfterCycles = 200;  // DMA with the core held after the reset
  localparam int unsigned StoreWaitCycles = 2000;  // for a store in flight before rst_ni
  localparam bit [31:0] LastPasses = 2;

  int unsigned resets;
  int unsigned resets_with_stores;  // resets that met a retired store not yet in its TCM
  int unsigned rst_ni_resets;
  int unsigned ndm_resets;
  int unsigned off_edge_of_kind[2];  // changes in the time step of a reset by rst_ni, ndmreset
  int unsigned settled_words;
  bit [31:0]   passes_addr;
  // The lost writes' words at the last edge before the reset (snap0; a word first met at the
  // edge of the reset: at that edge) and at the edge of the reset (snap1), and the retired
  // ones in program order (their data in their lanes).
  bit [31:0]   snap0[bit [31:0]];
  bit [31:0]   snap1[bit [31:0]];
  bit [31:0]   ret_addr[$];
  bit [3:0]    ret_be[$];
  bit [31:0]   ret_data[$];
  time         reset_times[$];  // the falls of the core reset
  time         reset_phases[$];  // each one's time after the last rising edge of clk_i

  function new(ib_env env);
    super.new(env);
    resets = 8;
    void'($value$plusargs("tcm_resets=%d", resets));
    resets_with_stores = 0;
    rst_ni_resets = 0;
    ndm_resets = 0;
    off_edge_of_kind = '{0, 0};
    settled_words = 0;
    ib_tcm_pin_log::enabled = 1'b1;
  endfunction

  // The store monitor's unmatched TCM writes of this edge (note_lost), the retired ones in
  // program order, and the words they touch as the TCMs hold them now. With keep, a word
  // already noted at the edge before keeps the value it had then.
  task note_with_data(bit keep = 1'b0);
    bit [31:0] prev[bit [31:0]];
    prev = snap0;
    note_lost();
    ret_addr.delete();
    ret_be.delete();
    ret_data.delete();
    for (int t = 0; t < 2; t++) begin
      foreach (env.store_mon.exp_addr[t][i]) begin
        ret_addr.push_back(env.store_mon.exp_addr[t][i]);
        ret_be.push_back(env.store_mon.exp_be[t][i]);
        ret_data.push_back(env.store_mon.exp_data[t][i]);
      end
    end
    snap0.delete();
    foreach (lost_addr[i]) begin
      bit [31:0] w;
      bit [31:0] data;
      bit        ok;
      w = {lost_addr[i][31:2], 2'b00};
      if (snap0.exists(w)) continue;
      if (keep && prev.exists(w)) begin
        snap0[w] = prev[w];
        continue;
      end
      env.mem_cmp.tcm_word(w, data, ok);
      snap0[w] = ok ? data : 32'hxxxx_xxxx;
    end
  endtask

  task snap_after();
    snap1.delete();
    foreach (snap0[w]) begin
      bit [31:0] data;
      bit        ok;
      env.mem_cmp.tcm_word(w, data, ok);
      snap1[w] = ok ? data : 32'hxxxx_xxxx;
    end
  endtask

  static function bit [31:0] lanes(bit [3:0] be);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = be[b] ? 8'hFF : 8'h00;
    return m;
  endfunction

  // Whether value is base with a prefix (0 to all) of the retired stores to word w applied.
  function bit is_prefix(bit [31:0] w, bit [31:0] base, bit [31:0] value);
    bit [31:0] v;
    v = base;
    if ($isunknown(base)) return 1'b0;
    if (value == v) return 1'b1;
    foreach (ret_addr[i]) begin
      if (ret_addr[i] != w) continue;
      v = (v & ~lanes(ret_be[i])) | (ret_data[i] & lanes(ret_be[i]));
      if (value == v) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Each word of a lost write: a prefix of its retired stores on its old value, each store
  // whole or not at all; the model takes it.
  task settle_whole();
    foreach (snap0[w]) begin
      bit [31:0] rtl;
      bit [31:0] model;
      bit        ok;
      bit        whole;
      env.mem_cmp.tcm_word(w, rtl, ok);
      void'(ib_model_read_word(w, model));
      whole = rtl == model || is_prefix(w, snap0[w], rtl) || is_prefix(w, snap1[w], rtl);
      if (!ok) begin
        fail($sformatf("word 0x%08x of a store in flight at the reset is not a codeword", w));
      end else if (!whole) begin
        fail($sformatf(
             "word 0x%08x of a store in flight: 0x%08x, not its old value 0x%08x (%s 0x%08x) %s",
             w,
             rtl,
             snap0[w],
             "after the edge",
             snap1[w],
             $sformatf(
               "with whole stores applied, nor the model's 0x%08x", model
             )
             ));
      end else if (rtl != model) begin
        ib_model_mem_write(w, rtl, 32'hF);
      end
      settled_words++;
    end
  endtask

  // The reference model restarted from reset, its memory the TCMs' contents (checked equal to
  // the model's just before), the DMA window volatile again.
  task model_from_tcms(output bit ok);
    ok = 1'b0;
    void'(ib_model_configure("irq_sources", cfg.irq_sources));
    foreach (cfg.model_setting[key]) void'(ib_model_configure(key, cfg.model_setting[key]));
    if (ib_model_init(
        cfg.elf, cfg.boot_addr, cfg.hart_id, cfg.itcm_bytes, cfg.dtcm_bytes
      ) != 0) begin
      fail($sformatf("the reference model cannot load %s again", cfg.elf));
      return;
    end
    env.mark_error_windows();
    ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
    for (int tcm = 0; tcm < 2; tcm++) begin
      bit [31:0]   base;
      int unsigned bytes;
      base = tcm == 0 ? ib_tb_cfg::ItcmBase : ib_tb_cfg::DtcmBase;
      bytes = tcm == 0 ? cfg.itcm_bytes : cfg.dtcm_bytes;
      for (bit [31:0] a = base; a < base + bytes; a += 4) begin
        bit [31:0] rtl;
        bit [31:0] model;
        bit        word_ok;
        env.mem_cmp.tcm_word(a, rtl, word_ok);
        if (!word_ok) begin
          fail($sformatf("TCM word 0x%08x is not a codeword after a reset", a));
          return;
        end
        void'(ib_model_read_word(a, model));
        if (rtl != model) ib_model_mem_write(a, rtl, 32'hF);
      end
    end
    ok = 1'b1;
  endtask

  // One core reset at a random phase, started 1 ps after an edge; returns once the core has
  // left it, held (fetch_enable low). The lost writes are those the store monitor holds 1 ps
  // after the edge at which the core reset asserts (the first edge after which it is seen
  // low): that edge's retire record still reached the model, and the store it retired was
  // cleared from the store buffer. Their words' old values are taken 1 ps after the edge
  // before it (the last at which the core still ran) and after the edge of the reset, so
  // that a core reset that asserts some edges after its request is followed as well.
  task phase_reset(bit use_ndm);
    int unsigned hold;
    bit          ndm_written;
    hold = $urandom_range(HoldMax, HoldMin);
    ndm_written = 1'b0;
    note_with_data();
    if (!use_ndm) begin
      #($urandom_range(PeriodPs - 60, 1));
      ctrl_core_reset(1'b0);
    end else begin
      fork
        begin
          apb_dmcontrol(DmActive | DmNdmreset);
          ndm_written = 1'b1;
        end
      join_none
    end
    forever begin
      @(env.ctrl.cb);
      #1;
      if (env.probe.core_rst_n !== 1'b1) break;
      note_with_data();
    end
    // The edge at which the core reset asserted still retired (the retire port's record of
    // that edge went to the model) and cleared the store buffer: the stores it retired are
    // lost as well; the words noted at the edge before keep their values of then.
    note_with_data(1'b1);
    snap_after();
    env.ctrl.fetch_enable = 1'b0;
    repeat (hold) @(env.ctrl.cb);
    if (!use_ndm) begin
      #($urandom_range(PeriodPs - 1, 1));
      ctrl_core_reset(1'b1);
      rst_ni_resets++;
    end else begin
      wait (ndm_written);
      apb_dmcontrol(DmActive);
      ndm_resets++;
    end
    while (!env.probe.cb.core_rst_n) @(env.ctrl.cb);
    if (ret_addr.size() != 0) resets_with_stores++;
  endtask

  // After a reset: DMA for a while with the core held, then drained; the lost stores settled
  // and every memory compared with the model.
  task check_after_reset(int unsigned r);
    bit    drained;
    string err;
    repeat (DmaAfterCycles) @(env.ctrl.cb);
    env.host.dma_on = 1'b0;
    env.host.wait_idle_for(64'(DrainLimit), drained);
    if (!drained) begin
      fail($sformatf("reset %0d: %0d host bursts without a response", r, env.host.outstanding()));
      return;
    end
    err = env.agent_error();
    if (err != "") fail(err);
    if (env.scoreboard.failed) fail($sformatf("run %0d: %s", r, env.scoreboard.fail_msg));
    if (failed) return;
    repeat (DrainCycles) @(env.ctrl.cb);
    settle_whole();
    if (failed) return;
    env.mem_cmp.compare(err);
    if (err != "") fail($sformatf("after reset %0d: %s", r, err));
  endtask

  function bit stores_in_flight();
    return env.store_mon.exp_addr[0].size() + env.store_mon.exp_addr[1].size() != 0;
  endfunction

  // The run until the next reset: a random number of cycles, the program still running; then,
  // for a reset by rst_ni, the first edge (at most StoreWaitCycles on) after which a retired
  // store still waits to be written into a TCM. Returns 1 ps after an edge.
  task run_gap(int unsigned r, bit target_store);
    int unsigned gap;
    gap = $urandom_range(GapMax, GapMin);
    repeat (gap) begin
      @(env.ctrl.cb);
      if (env.scoreboard.failed || env.scoreboard.done) break;
    end
    for (int unsigned c = 0; c < StoreWaitCycles; c++) begin
      @(env.ctrl.cb);
      #1;
      if (!target_store || stores_in_flight()) break;
      if (env.scoreboard.failed || env.scoreboard.done) break;
    end
    if (env.scoreboard.failed) fail($sformatf("run %0d: %s", r, env.scoreboard.fail_msg));
    else if (env.scoreboard.done) fail($sformatf("the program ended before reset %0d", r));
    else if (env.scoreboard.retired == 0) fail($sformatf("run %0d retired nothing", r));
  endtask

  // One line a reset: its kind, when the core reset fell (the phase after the last rising
  // edge of clk_i), the stores in flight, and the macro-input changes in that time step.
  function void report_reset(int unsigned r, bit use_ndm);
    time t;
    int unsigned n;
    t = reset_times.size() != 0 ? reset_times[$] : 0;
    n = 0;
    foreach (ib_tcm_pin_log::change_times[i]) if (ib_tcm_pin_log::change_times[i] == t) n++;
    off_edge_of_kind[use_ndm] += n;
    $display("ib_tb: reset %0d by %s at %0t ps (%0t ps after the edge): %0d stores in flight, %s",
             r, use_ndm ? "ndmreset" : "rst_ni", t, reset_phases.size() != 0 ? reset_phases[$] : 0,
             ret_addr.size(), $sformatf("%0d TCM macro-input changes away from the edge", n));
  endfunction

  task reset_edge_thread();
    forever begin
      @(negedge env.probe.core_rst_n);
      reset_times.push_back($time);
      reset_phases.push_back($time - ib_tcm_pin_log::last_rise);
    end
  endtask

  // Reported changes in the time step of a core reset's assertion, and elsewhere.
  function void classify_changes(output int unsigned at_reset, output int unsigned elsewhere);
    at_reset = 0;
    elsewhere = 0;
    foreach (ib_tcm_pin_log::change_times[i]) begin
      bit hit;
      hit = 1'b0;
      foreach (reset_times[j]) if (reset_times[j] == ib_tcm_pin_log::change_times[i]) hit = 1'b1;
      if (hit) at_reset++;
      else elsewhere++;
    end
  endfunction

  function void pin_checks();
    int unsigned banks;
    int unsigned at_reset;
    int unsigned elsewhere;
    banks = env.probe.bd_banks;
    classify_changes(at_reset, elsewhere);
    $display(
      "ib_tb: TCM pins: of the changes away from an edge, %0d %s (%0d rst_ni, %0d %s), %0d %s",
      at_reset, "in the time step of a core reset's assertion", off_edge_of_kind[0],
      off_edge_of_kind[1], "ndmreset", elsewhere, "at other times");
    $display("ib_tb: TCM pins: %0d monitors, core writes into ITCM %0d, DTCM %0d, %0d %s",
             ib_tcm_pin_log::names.size(), ib_tcm_pin_log::writes_of(1'b1),
             ib_tcm_pin_log::writes_of(1'b0), ib_tcm_pin_log::total_off_edge,
             "input changes away from a rising edge of clk_i");
    $display("ib_tb: %0d resets (%0d rst_ni, %0d ndmreset), %0d met a store in flight, %0d %s",
             rst_ni_resets + ndm_resets, rst_ni_resets, ndm_resets, resets_with_stores,
             settled_words, "words of stores in flight settled");
    if (ib_tcm_pin_log::total_off_edge != 0) begin
      fail($sformatf(
           "%0d TCM macro input changes away from a rising edge of clk_i, first: %s",
           ib_tcm_pin_log::total_off_edge,
           ib_tcm_pin_log::first_error
           ));
    end
    if (ib_tcm_pin_log::banks_of(1'b1) != banks || ib_tcm_pin_log::banks_of(1'b0) != banks) begin
      fail($sformatf(
           "premise: %0d ITCM and %0d DTCM bank monitors, %0d banks each",
           ib_tcm_pin_log::banks_of(
             1'b1
           ),
           ib_tcm_pin_log::banks_of(
             1'b0
           ),
           banks
           ));
    end
    if (ib_tcm_pin_log::writes_of(1'b1) == 0 || ib_tcm_pin_log::writes_of(1'b0) == 0) begin
      fail("premise: the core did not write into both TCMs");
    end
    if (resets_with_stores == 0) fail("premise: no reset met a TCM store in flight");
    if (rst_ni_resets == 0 || ndm_resets == 0) fail("premise: not both kinds of reset ran");
  endfunction

  virtual task run();
    bit ok;
    fork
      reset_edge_thread();
    join_none
    start_program(ok);
    if (!ok) begin
      report();
      return;
    end
    if (ib_model_symbol_prefix("tcm_passes", 0, passes_addr) == 0) begin
      fail("the program has no symbol tcm_passes");
      report();
      return;
    end
    apb_dmcontrol(DmActive);
    start_dma();
    for (int unsigned r = 0; r < resets && !failed; r++) begin
      bit use_ndm;
      use_ndm = r[0];
      run_gap(r, !use_ndm);
      if (failed) break;
      if (cfg.verbose) begin
        $display("[%0t] ib_tb: reset %0d (%s), %0d retired", $time, r,
                 use_ndm ? "ndmreset" : "rst_ni", env.scoreboard.retired);
      end
      phase_reset(use_ndm);
      report_reset(r, use_ndm);
      check_after_reset(r);
      if (failed) break;
      if (r + 1 == resets) write_word(passes_addr, LastPasses);
      model_from_tcms(ok);
      if (!ok) break;
      env.scoreboard.restart();
      env.host.dma_on = 1'b1;
      env.start_core();
    end
    if (!failed) begin
      bit drained;
      wait_end();
      env.host.dma_on = 1'b0;
      env.host.wait_idle_for(64'(DrainLimit), drained);
      if (!drained) fail("host bursts without a response at the end");
      memory_check();
      check_end();
    end
    pin_checks();
    report();
  endtask
endclass
