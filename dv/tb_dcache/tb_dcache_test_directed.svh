// Directed test: hits, misses, evictions with write-back, hit under miss, cbo.* (with a dirty
// eviction racing a clean of the same line), AMOs, LR/SC, uncached and device accesses, bus
// errors, ECC and tag-parity injection, kill, whole-cache clean.
task automatic run_directed();
  logic [31:0] a;
  int unsigned n_aw;
  int unsigned ev;
  // Miss, hit, partial stores and reloads
  push(DC_LOAD, caddr(0, 1, 3));
  push(DC_LOAD, caddr(0, 1, 3));
  push(DC_LOAD, caddr(0, 1, 5) + 1, SIZE_BYTE);
  push(DC_STORE, caddr(0, 1, 3) + 1, SIZE_BYTE, 32'hA5);
  push(DC_LOAD, caddr(0, 1, 3));
  push(DC_STORE, caddr(0, 1, 2) + 2, SIZE_HALF, 32'hBEEF);
  push(DC_LOAD, caddr(0, 1, 2) + 2, SIZE_HALF);
  wait_idle();
  // Dirty lines beyond the ways of one set: evictions with write-back, then reload all
  for (int t = 0; t < Cfg.DcacheWays + 3; t++)
    push(DC_STORE, caddr(t, 2, t % 8), SIZE_WORD, 32'h1000 + t);
  for (int t = 0; t < Cfg.DcacheWays + 3; t++) push(DC_LOAD, caddr(t, 2, t % 8));
  wait_idle();
  // Store miss, then accesses under it
  push(DC_STORE, caddr(1, 3, 0), SIZE_WORD, 32'h3333_0000);
  push(DC_LOAD, caddr(0, 1, 3));
  push(DC_STORE, caddr(1, 3, 1), SIZE_WORD, 32'h3333_0001);
  push(DC_LOAD, caddr(1, 3, 0));
  push(DC_LOAD, caddr(1, 3, 7));
  push(DC_STORE, caddr(1, 4, 0), SIZE_WORD, 32'h4444_0000);
  push(DC_LOAD, caddr(1, 4, 0));
  wait_idle();
  // cbo.clean of a dirty line writes it to memory
  push(DC_STORE, caddr(2, 4, 0), SIZE_WORD, 32'hCAFE_F00D);
  push(DC_CBO_CLEAN, caddr(2, 4, 0));
  wait_idle();
  if ({u_mem.read_byte(
      caddr(2, 4, 0) + 3
    ), u_mem.read_byte(
      caddr(2, 4, 0) + 2
    ), u_mem.read_byte(
      caddr(2, 4, 0) + 1
    ), u_mem.read_byte(
      caddr(2, 4, 0)
    )} != 32'hCAFE_F00D) begin
    $display("ERROR cbo.clean did not write the line back");
    errors++;
  end
  // A dirty eviction racing a clean of the same line: the line is written once
  for (int t = 0; t < Cfg.DcacheWays; t++) push(DC_STORE, caddr(t, 5, 0), SIZE_WORD, 32'h5000 + t);
  wait_idle();
  aw_log.delete();
  push(DC_LOAD, caddr(Cfg.DcacheWays, 5, 0));
  push(DC_CBO_CLEAN, caddr(0, 5, 0));
  push(DC_LOAD, caddr(0, 5, 0));
  wait_idle();
  n_aw = 0;
  foreach (aw_log[i]) if (aw_log[i] == caddr(0, 5, 0)) n_aw++;
  if (n_aw != 1) begin
    $display("ERROR the raced line was written %0d times", n_aw);
    errors++;
  end
  // cbo.flush and cbo.inval
  push(DC_STORE, caddr(3, 6, 0), SIZE_WORD, 32'h1234_5678);
  push(DC_CBO_FLUSH, caddr(3, 6, 0));
  push(DC_LOAD, caddr(3, 6, 0));
  push(DC_STORE, caddr(3, 7, 0), SIZE_WORD, 32'h8765_4321);
  push(DC_CBO_INVAL, caddr(3, 7, 0));
  push(DC_LOAD, caddr(3, 7, 0));
  wait_idle();
  // AMOs (miss, then hit) and LR/SC
  push(DC_AMO, caddr(0, 8, 0), SIZE_WORD, 32'd5, AMO_ADD);
  push(DC_AMO, caddr(0, 8, 0), SIZE_WORD, 32'hFFFF_0000, AMO_MAXU);
  push(DC_AMO, caddr(0, 8, 1), SIZE_WORD, 32'h8000_0000, AMO_MIN);
  push(DC_LOAD, caddr(0, 8, 0));
  push(DC_LR, caddr(0, 9, 0));
  push(DC_SC, caddr(0, 9, 0), SIZE_WORD, 32'h55);
  push(DC_SC, caddr(0, 9, 0), SIZE_WORD, 32'h66);
  push(DC_LOAD, caddr(0, 9, 0));
  push(DC_LR, caddr(0, 10, 0));
  push(DC_STORE, caddr(0, 10, 1), SIZE_WORD, 32'h77);
  push(DC_SC, caddr(0, 10, 0), SIZE_WORD, 32'h88);
  push(DC_LOAD, caddr(0, 10, 0));
  wait_idle();
  // Uncached and device accesses; an AMO there answers a bus error
  push(DC_STORE, 32'hC000_0010, SIZE_WORD, 32'hDEAD_BEEF);
  push(DC_LOAD, 32'hC000_0010);
  push(DC_STORE, 32'hC000_0013, SIZE_BYTE, 32'h11);
  push(DC_LOAD, 32'hC000_0012, SIZE_HALF);
  push(DC_STORE, 32'h6000_0004, SIZE_WORD, 32'h6006_6006);
  push(DC_LOAD, 32'h6000_0004);
  push(DC_LOAD, 32'h6000_0005, SIZE_BYTE);
  push(DC_AMO, 32'hC000_0020, SIZE_WORD, 32'd1, AMO_ADD);
  wait_idle();
  // Bus errors: a refill, an uncached load, an uncached store. The loads answer bus_err (the
  // scoreboard checks it); the D-cache sends no event of the read responses, which the data
  // master's timeout unit logs (doc/fault.rst, "Event sources"), and no fatal event for them,
  // since no store was merged into the failing refill. The posted store's error loses it: one
  // fatal ERR_SRC_AXI_WRITE event.
  ev = evt_axi_read + evt_axi_write + evt_fatal;
  push(DC_LOAD, ErrCached + 32'h40);
  push(DC_LOAD, ErrCached + 32'hC4);  // DECERR
  wait_idle();
  err_base = ErrUncached;
  push(DC_LOAD, ErrUncached + 32'h4);
  push(DC_LOAD, ErrUncached + 32'h84);  // DECERR
  push(DC_STORE, ErrUncached + 32'h8, SIZE_WORD, 32'h1);
  wait_idle();
  repeat (40) @(posedge clk);
  if (evt_axi_read + evt_axi_write + evt_fatal != ev + 2 || evt_axi_write == 0) begin
    $display("ERROR bus errors gave D-cache events: %0d read, %0d write, %0d fatal in all",
             evt_axi_read, evt_axi_write, evt_fatal);
    errors++;
  end
  err_base = ErrCached;
  // ECC: a single-bit error is corrected and scrubbed, a double-bit error is reported
  a = caddr(0, 11, 2);
  push(DC_LOAD, a);
  wait_idle();
  repeat (40) @(posedge clk);  // the line is written into the arrays
  ev = evt_corrected;
  inject_data = '{armed: 1'b1, on_write: 1'b0, addr: a, mask: 39'h20};
  push(DC_LOAD, a);
  wait_idle();
  push(DC_LOAD, a);
  wait_idle();
  repeat (4) @(posedge clk);
  if (evt_corrected != ev + 1) begin
    $display("ERROR single-bit error: %0d corrected events", evt_corrected - ev);
    errors++;
  end
  ev = evt_uncorrected;
  a = caddr(0, 11, 3);
  inject_data = '{armed: 1'b1, on_write: 1'b1, addr: a, mask: 39'h3_0000_0000};
  push(DC_STORE, a, SIZE_WORD, 32'h0BAD_0BAD);
  wait_idle();  // else the load takes the stored word from the store-write stage
  exp_ecc_next = 1'b1;
  push(DC_LOAD, a);
  wait_idle();
  // The stored word is uncorrectable: overwrite it whole before the final flush.
  push(DC_STORE, a, SIZE_WORD, 32'h600D_600D);
  push(DC_LOAD, a);
  wait_idle();
  repeat (4) @(posedge clk);
  if (evt_uncorrected != ev + 1) begin
    $display("ERROR double-bit error: %0d uncorrected events", evt_uncorrected - ev);
    errors++;
  end
  // Tag parity error on a clean line: invalidated and refetched
  a = caddr(0, 12, 0);
  push(DC_LOAD, a);
  wait_idle();
  repeat (40) @(posedge clk);
  ev = evt_corrected;
  inject_tag = '{armed: 1'b1, on_write: 1'b0, addr: a, mask: 39'h1};
  push(DC_LOAD, a + 4);
  wait_idle();
  repeat (4) @(posedge clk);
  if (evt_corrected != ev + 1) begin
    $display("ERROR tag parity: %0d corrected events", evt_corrected - ev);
    errors++;
  end
  // Tag parity error on a dirty line: its stores are lost (a fatal event), and the load of
  // that line, which hits no healthy way, answers ecc_err
  a = caddr(2, 14, 0);
  push(DC_STORE, a, SIZE_WORD, 32'h1111_2222);
  wait_idle();
  repeat (40) @(posedge clk);
  ev = evt_fatal;
  inject_tag = '{armed: 1'b1, on_write: 1'b0, addr: a, mask: 39'h1};
  exp_ecc_next = 1'b1;
  push(DC_LOAD, a + 4);
  wait_idle();
  repeat (4) @(posedge clk);
  if (evt_fatal != ev + 1) begin
    $display("ERROR dirty tag parity: %0d fatal events", evt_fatal - ev);
    errors++;
  end
  for (int b = 0; b < 32; b++) model[{a[31:5], 5'(b)}] = u_mem.read_byte({a[31:5], 5'(b)});
  push(DC_LOAD, a);
  wait_idle();
  // Tag injection on write: the installed entry has a parity error; the next lookup
  // invalidates the clean line and refetches it
  a = caddr(3, 15, 0);
  ev = evt_corrected;
  inject_tag = '{armed: 1'b1, on_write: 1'b1, addr: a, mask: 39'h2};
  push(DC_LOAD, a);
  wait_idle();
  repeat (40) @(posedge clk);
  push(DC_LOAD, a + 8);
  wait_idle();
  repeat (4) @(posedge clk);
  if (evt_corrected != ev + 1 || inject_tag.armed) begin
    $display("ERROR tag injection on write: %0d corrected events", evt_corrected - ev);
    errors++;
  end
  // A store merged into a refill that ends with a bus error is lost: one fatal event
  ev = evt_fatal;
  push(DC_STORE, ErrCached + 32'h24, SIZE_WORD, 32'h0DD0_0DD0);
  wait_idle();
  repeat (60) @(posedge clk);
  if (evt_fatal != ev + 1) begin
    $display("ERROR store lost in a failed refill: %0d fatal events", evt_fatal - ev);
    errors++;
  end
  // Kill drops the response of a missing load; the cache goes on
  begin
    op_t o;
    o.r = mk(DC_LOAD, caddr(5, 13, 0), SIZE_WORD, 0);
    o.kill_next = 1'b1;
    o.kill_delay = 0;
    opq.push_back(o);
  end
  push(DC_LOAD, caddr(5, 13, 1));
  wait_idle();
  repeat (50) @(posedge clk);
  push(DC_LOAD, caddr(5, 13, 0));
  wait_idle();
  // Whole-cache clean
  maint(MAINT_CLEAN);
  check_memory();
endtask
