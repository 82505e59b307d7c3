// ib_test_ecc_random: single-bit errors injected at random times into words that a running
// program fetches, loads and stores (dv/tests/cases/ecc_stress.S), while the host keeps random
// DMA running in the DMA window at the top of DTCM.
//
// Every 20 to 80 cycles one bit of a random codeword is flipped: 45 % in the program's loaded
// image in ITCM (code, constants), 45 % in the program's array in DTCM (its address and size
// are in the mailbox words ARRAY_BASE and ARRAY_BYTES, written by the program at its start),
// 10 % anywhere in DTCM below the DMA window. A word is injected only while its codeword is
// clean and no injection or corrected event of it came in the last ReinjectGapCycles cycles
// (a read may still have found the replaced error just before a store overwrote it: its
// report is accepted for ib_err_monitor::LateEventCycles cycles).
// No double-bit error is injected. The reference model checks every retirement, so every
// instruction fetched and every word loaded must be the corrected one; ib_err_monitor checks
// every event (address, syndrome, source, one report per injection). At the end every
// injected word must be clean (reported and written back, or overwritten by a store or a DMA
// write) or still hold exactly the injected error (never read); at least MinInjections errors
// were injected and MinEvents of them reported, none as uncorrected.
class ib_test_ecc_random extends ib_test_ecc;
  localparam bit [31:0] MbArrayBase = MbBase + 32'h18;
  localparam bit [31:0] MbArrayBytes = MbBase + 32'h1C;
  localparam int unsigned MinInjections = 50;
  localparam int unsigned MinEvents = 20;
  localparam longint unsigned ReinjectGapCycles = 200;

  bit          inject_stop;
  bit [31:0]   image_base;
  int unsigned image_bytes;
  int unsigned n_skipped;

  function new(ib_env env);
    super.new(env);
    inject_stop = 1'b0;
    image_base = '0;
    image_bytes = 0;
    n_skipped = 0;
  endfunction

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) begin
      int unsigned segment;
      int unsigned base;
      int unsigned bytes;
      // The loaded ITCM image (the first ITCM segment of the program)
      segment = 0;
      while (ib_model_image_range(
        segment, base, bytes
      ) != 0) begin
        if (image_bytes == 0 && bytes != 0 && cfg.in_itcm(base)) begin
          image_base = base & ~32'h3;
          image_bytes = bytes;
        end
        segment++;
      end
      ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
      env.host.dma_base = cfg.dma_base;
      env.host.dma_bytes = cfg.dma_bytes;
      env.host.dma_outstanding = 2;
      env.host.dma_error_pct = 0;
      env.host.dma_on = 1'b1;
      errmon.allow_reinject = 1'b1;
      fork
        monitor_thread();
        inject_thread();
      join_none
      wait_end();
      inject_stop = 1'b1;
      env.host.dma_on = 1'b0;
    end
    memory_check();
    check_end();
    if (ok && !failed) end_checks();
    ecc_report();
    $display("ib_tb: ecc random: %0d injections skipped (word not clean or recently used), %0d %s",
             n_skipped, errmon.n_late, "reports of a replaced injection");
    report();
  endtask

  function bit [31:0] pick_word();
    int unsigned r;
    bit [31:0]   array_base;
    bit [31:0]   array_bytes;
    array_base = mb_read(MbArrayBase);
    array_bytes = mb_read(MbArrayBytes);
    r = $urandom_range(99, 0);
    if (r < 45 && image_bytes >= 4) begin
      return image_base + 4 * $urandom_range(image_bytes / 4 - 1, 0);
    end
    if (r < 90 && array_bytes >= 4 && cfg.in_dtcm(
        array_base
      ) && cfg.in_dtcm(
        array_base + array_bytes - 1
      )) begin
      return (array_base & ~32'h3) + 4 * $urandom_range(array_bytes / 4 - 1, 0);
    end
    return ib_tb_cfg::DtcmBase + 4 * $urandom_range(
      (cfg.dma_base - ib_tb_cfg::DtcmBase) / 4 - 1, 0
    );
  endfunction

  task inject_thread();
    while (!inject_stop) begin
      bit [31:0]   addr;
      bit          ok;
      bit [6:0]    syndrome;
      bit [38:0]   clean;
      int unsigned b0;
      int unsigned b1;
      repeat ($urandom_range(80, 20)) @(env.ctrl.cb);
      if (inject_stop) break;
      addr = pick_word();
      if (errmon.words.exists(
          addr
        ) && errmon.last_activity(
          addr
        ) + ReinjectGapCycles > env.cycle()) begin
        n_skipped++;
        continue;
      end
      // inject() refuses a codeword that is not clean (an error not read yet): skipped.
      inj.inject(addr, 1, ok, syndrome, clean, b0, b1);
      if (!ok) begin
        n_skipped++;
        continue;
      end
      errmon.add_word(addr, 1'b0, syndrome, clean, env.cycle());
      if (cfg.verbose) begin
        $display("[%0t] ecc: cycle %0d: word 0x%08x: bit %0d flipped (syndrome 0x%02x)", $time,
                 env.cycle(), addr, b0, syndrome);
      end
    end
  endtask

  virtual task end_checks();
    longint unsigned limit;
    int unsigned     unread;
    limit = env.cycle() + OpBudgetCycles;
    while (!env.host.idle() && env.cycle() < limit) @(env.ctrl.cb);
    if (!env.host.idle()) fail("DMA bursts still outstanding at the end");
    repeat (SettleCycles) @(env.ctrl.cb);
    if (errmon.errors != 0) fail(errmon.first_error);
    unread = 0;
    foreach (errmon.words[a]) begin
      bit [38:0] code;
      bit [6:0]  s;
      inj.read_code(a, code);
      s = inj.syndrome_of(a, code);
      if (errmon.words[a].n_corr_total == 0 && s == errmon.words[a].syndrome) begin
        unread++;
      end else if ($isunknown(code) || s != 0) begin
        fail($sformatf(
             "word 0x%08x: codeword 0x%010x (syndrome 0x%02x) at the end, %s",
             a,
             code,
             s,
             "neither clean nor as injected"
             ));
      end
    end
    $display("ib_tb: ecc random: %0d injected words never read", unread);
    if (inj.n_single < MinInjections) begin
      fail($sformatf("%0d errors injected, expected at least %0d", inj.n_single, MinInjections));
    end
    if (errmon.n_corrected < longint'(MinEvents)) begin
      fail($sformatf("%0d corrected events, expected at least %0d", errmon.n_corrected, MinEvents));
    end
    if (errmon.n_uncorrected != 0) begin
      fail($sformatf("%0d uncorrected events, none expected", errmon.n_uncorrected));
    end
  endtask
endclass
