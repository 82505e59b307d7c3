// Ordering and loss tests: write-backs never duplicated (wb_once), tag parity errors that
// spare the healthy ways (tag_parity), write-response errors as fatal events (wr_fatal),
// whole-cache walks stopped by the abort and resumed (abort), and killed cbo, LR and AMO
// operations (kill). The posted-writes and registered-answer checkers of tb_dcache_top run
// in every test.

// A refill that ends in a bus error with dirty victims, then a store and a cbo.clean of every
// line of the set: each line is written back exactly once, and memory (written when each B
// response is sent, in random order across IDs) ends equal to the model.
task automatic run_wb_once();
  for (int s = 0; s < 4; s++) begin
    for (int t = 0; t < Cfg.DcacheWays; t++) begin
      push(DC_STORE, caddr(t, s, 0), SIZE_WORD, 32'hA000_0000 + 32'(16 * s + t));
    end
    wait_idle();
    aw_log.delete();
    push(DC_LOAD, ErrCached + 32'(32 * s + 4 * s));  // set s, the refill answers SLVERR
    wait_idle();
    repeat ($urandom_range(40, 0)) @(posedge clk);
    for (int t = 0; t < Cfg.DcacheWays; t++) begin
      push(DC_STORE, caddr(t, s, 1), SIZE_WORD, 32'hB000_0000 + 32'(16 * s + t));
      push(DC_CBO_CLEAN, caddr(t, s, 0));
    end
    wait_idle();
    for (int t = 0; t < Cfg.DcacheWays; t++) begin
      if (wb_count(caddr(t, s, 0)) != 1) begin
        $display("ERROR set %0d way line %0d written back %0d times", s, t, wb_count(caddr(t, s, 0)
                 ));
        errors++;
      end
    end
    check_memory();
  end
endtask

// A dirty line whose tag entry is written with a parity error, beside a clean line of the same
// set: accesses to the clean line hit as usual, the dirty line's loss is one fatal event
// (reported once although several accesses see the set), a load of the lost line that finds
// the error answers ecc_err, and the lost line then misses.
task automatic run_tag_parity();
  logic [31:0] a;
  logic [31:0] b;
  int unsigned fatal0;
  int unsigned other0;
  for (int s = 0; s < 3; s++) begin
    a = caddr(1, 16 + s, 0);
    b = caddr(2, 16 + s, 0);
    push(DC_LOAD, b);
    wait_idle();
    inject_tag = '{armed: 1'b1, on_write: 1'b1, addr: a, mask: 39'h1};
    push(DC_STORE, a + 8, SIZE_WORD, 32'h7A6_0000 + 32'(s));
    wait_idle();
    repeat (40) @(posedge clk);
    fatal0 = evt_fatal;
    other0 = evt_corrected + evt_uncorrected;
    // The store into the lost line is lost: the model takes memory's copy of the line.
    for (int k = 0; k < 32; k++) model[{a[31:5], 5'(k)}] = u_mem.read_byte({a[31:5], 5'(k)});
    if (s == 1) begin
      // First the lost line itself: it hits no healthy way and answers ecc_err; the load of
      // the healthy line right behind it sees the same tag entry before its invalidation.
      exp_ecc_next = 1'b1;
      push(DC_LOAD, a + 8);
    end
    push(DC_LOAD, b + 4);
    push(DC_LOAD, b + 12);
    push(DC_STORE, b + 16, SIZE_WORD, 32'h600D_0000 + 32'(s));
    push(DC_LOAD, b + 16);
    if (s == 2) push(DC_AMO, b + 20, SIZE_WORD, 32'd3, AMO_ADD);
    wait_idle();
    push(DC_LOAD, a + 8);
    wait_idle();
    repeat (4) @(posedge clk);
    if (evt_fatal != fatal0 + 1 || evt_corrected + evt_uncorrected != other0) begin
      $display("ERROR tag parity on a dirty line: %0d fatal, %0d other events", evt_fatal - fatal0,
               evt_corrected + evt_uncorrected - other0);
      errors++;
    end
  end
endtask

// SLVERR and DECERR on a write-back and on posted stores lose retired stores: one fatal
// ERR_SRC_AXI_WRITE event each.
task automatic run_wr_fatal();
  int unsigned fatal0;
  int unsigned wr0;
  err_base = 32'hFFFF_FF00;
  push(DC_STORE, ErrCached + 32'h40, SIZE_WORD, 32'h1111_0040);  // refill answers OKAY
  push(DC_STORE, ErrCached + 32'hC0, SIZE_WORD, 32'h1111_00C0);
  wait_idle();
  repeat (40) @(posedge clk);
  fatal0 = evt_fatal;
  wr0 = evt_axi_write;
  err_base = ErrCached;
  push(DC_CBO_CLEAN, ErrCached + 32'h40);  // SLVERR
  push(DC_CBO_FLUSH, ErrCached + 32'hC0);  // DECERR
  wait_idle();
  err_base = ErrUncached;
  push(DC_STORE, ErrUncached + 32'h8, SIZE_WORD, 32'h1);  // SLVERR
  push(DC_STORE, ErrUncached + 32'h8C, SIZE_BYTE, 32'h2);  // DECERR
  push(DC_STORE, 32'h6000_0000 + 32'h20, SIZE_WORD, 32'h3);  // OKAY
  wait_idle();
  repeat (40) @(posedge clk);
  if (evt_fatal != fatal0 + 4 || evt_axi_write != wr0 + 4) begin
    $display("ERROR write errors: %0d fatal, %0d write events (4 expected)", evt_fatal - fatal0,
             evt_axi_write - wr0);
    errors++;
  end
  err_base = ErrCached;
endtask

// Whole-cache walks stopped by maint_abort_i at random points and resumed: between attempts
// stores (also to sets already walked) and loads run; the finished clean leaves memory equal
// to the model, and no done pulse comes for a stopped attempt.
task automatic run_abort();
  int unsigned attempts;
  int unsigned dones;
  for (int round = 0; round < 6; round++) begin
    ib_maint_op_e op;
    op = (round % 3 == 2) ? MAINT_FLUSH : MAINT_CLEAN;
    for (int i = 0; i < 40; i++) begin
      push(DC_STORE, caddr($urandom_range(7, 0), $urandom_range(Sets - 1, 0), $urandom_range(7, 0)),
           SIZE_WORD, $urandom());
    end
    wait_idle();
    attempts = 0;
    dones = 0;
    forever begin
      int unsigned n;
      int unsigned delay;
      wait_idle();
      tb_maint_valid <= 1'b1;
      tb_maint_req <= '{op: op, all: 1'b1, addr: '0};
      @(posedge clk);
      while (!maint_ready) @(posedge clk);
      tb_maint_valid <= 1'b0;
      attempts++;
      delay = $urandom_range(30, 0);
      n = 0;
      while (!maint_done && !maint_stopped) begin
        @(posedge clk);
        n++;
        if (n == delay) maint_abort <= 1'b1;
        if (n > 100000) begin
          $display("FAIL %s_%s (walk did not stop)", test, CfgName);
          $finish;
        end
      end
      if (maint_done && maint_stopped) begin
        $display("ERROR done and stopped together");
        errors++;
      end
      repeat ($urandom_range(3, 0)) @(posedge clk);
      maint_abort <= 1'b0;
      if (maint_done) begin
        dones++;
        break;
      end
      // Between attempts: stores and loads anywhere, also in sets already walked.
      for (int i = 0; i < int'($urandom_range(4, 0)); i++) begin
        push(DC_STORE, caddr($urandom_range(7, 0), $urandom_range(Sets - 1, 0), $urandom_range(7, 0)
             ), SIZE_WORD, $urandom());
        push(DC_LOAD, caddr($urandom_range(7, 0), $urandom_range(Sets - 1, 0), 0));
      end
      if (attempts > 4 * Sets * Cfg.DcacheWays + 10) begin
        $display("ERROR walk made no progress over %0d attempts", attempts);
        errors++;
        break;
      end
    end
    wait_idle();
    repeat (4) @(posedge clk);
    check_memory();
    $display("abort round %0d: %0d attempts", round, attempts);
    if (dones != 1) begin
      $display("ERROR %0d done pulses", dones);
      errors++;
    end
  end
endtask

// Killed line operations, LR and AMOs: a cbo.flush or cbo.clean of a dirty line killed while
// it runs gives no answer, its write-back completes, and the load that follows sees the stored
// data (it waits for that write-back); an LR killed while its refill runs leaves no
// reservation (the SC after it fails); an AMO killed before its write has no effect.
task automatic run_kill();
  op_t o;
  logic [31:0] a;
  // Slow memory, so that a load that did not wait for the write-back would read the old line.
  max_lat = 24;
  for (int i = 0; i < 32; i++) begin
    a = caddr($urandom_range(7, 0), 20 + (i % 4), 0);
    push(DC_STORE, a + 4, SIZE_WORD, 32'hC0DE_0000 + 32'(i));
    wait_idle();
    o.r = mk((i % 2 == 0) ? DC_CBO_FLUSH : DC_CBO_CLEAN, a, SIZE_WORD, 0);
    o.kill_next = 1'b1;
    o.kill_delay = $urandom_range(30, 0);
    opq.push_back(o);
    push(DC_LOAD, a + 4);
    push(DC_CBO_CLEAN, a);
    wait_idle();
    // LR that misses, killed while it waits; then the SC must fail.
    a = caddr(8 + $urandom_range(3, 0), 24 + (i % 4), 0);
    o.r = mk(DC_LR, a, SIZE_WORD, 0);
    o.kill_next = 1'b1;
    o.kill_delay = $urandom_range(4, 1);
    opq.push_back(o);
    push(DC_SC, a, SIZE_WORD, 32'h5C5C_0000 + 32'(i));
    push(DC_LOAD, a);
    wait_idle();
    // AMO that misses, killed in the replay queue or in its lookup.
    a = caddr(12 + $urandom_range(3, 0), 28 + (i % 4), 1);
    o.r = mk(DC_AMO, a, SIZE_WORD, 32'd7, AMO_ADD);
    o.kill_next = 1'b1;
    o.kill_delay = $urandom_range(6, 0);
    opq.push_back(o);
    push(DC_LOAD, a);
    wait_idle();
  end
endtask
