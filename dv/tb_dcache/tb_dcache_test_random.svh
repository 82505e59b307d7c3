// Random test: loads, stores, AMOs, LR/SC, cbo.clean/flush, uncached and device accesses and
// whole-cache cleans over a few sets with more lines than ways, random memory latency and
// backpressure. Every response is checked against the model; the memory at the end.
task automatic run_random();
  int unsigned n;
  if (!$value$plusargs("ops=%d", n)) n = 4000;
  for (int i = 0; i < int'(n); i++) begin
    int unsigned r;
    logic [31:0] a;
    ib_size_e sz;
    r = $urandom_range(99, 0);
    a = caddr($urandom_range(7, 0), $urandom_range(3, 0), $urandom_range(7, 0));
    sz = ib_size_e'($urandom_range(2, 0));
    if (sz == SIZE_HALF) a = a + 2 * $urandom_range(1, 0);
    if (sz == SIZE_BYTE) a = a + $urandom_range(3, 0);
    if (i % 500 == 0) max_lat = $urandom_range(12, 0);
    if (r < 1) push(DC_LOAD, ErrCached + 4 * $urandom_range(63, 0));
    else if (r < 2) begin
      op_t o;
      o.r = mk(DC_LOAD, ($urandom_range(1, 0) != 0) ? a : 32'hC000_0000 + 4 * $urandom_range(63, 0),
               sz, 0);
      o.kill_next = 1'b1;
      o.kill_delay = $urandom_range(12, 0);
      opq.push_back(o);
    end else if (r < 38) push(DC_LOAD, a, sz);
    else if (r < 70) push(DC_STORE, a, sz, $urandom());
    else if (r < 75)
      push(DC_AMO, {a[31:2], 2'b00}, SIZE_WORD, $urandom(), ib_amo_op_e'($urandom_range(8, 0)));
    else if (r < 79) begin
      push(DC_LR, {a[31:2], 2'b00});
      if ($urandom_range(1, 0) != 0) push(DC_STORE, a, sz, $urandom());
      push(DC_SC, {a[31:2], 2'b00}, SIZE_WORD, $urandom());
    end else if (r < 82) push(($urandom_range(1, 0) != 0) ? DC_CBO_CLEAN : DC_CBO_FLUSH, a);
    else if (r < 90) begin
      a = 32'hC000_0000 + 4 * $urandom_range(63, 0);
      if ($urandom_range(1, 0) != 0) push(DC_LOAD, a);
      else push(DC_STORE, a, SIZE_WORD, $urandom());
    end else if (r < 93) begin
      a = 32'h6000_0000 + 4 * $urandom_range(15, 0);
      if ($urandom_range(1, 0) != 0) push(DC_LOAD, a);
      else push(DC_STORE, a, SIZE_WORD, $urandom());
    end else if (r < 94 && i % 7 == 0) begin
      maint(($urandom_range(1, 0) != 0) ? MAINT_CLEAN : MAINT_FLUSH);
    end else begin
      push(DC_LOAD, a, sz);
    end
    if (opq.size() > 16) begin
      while (opq.size() > 4) @(posedge clk);
    end
  end
endtask
