// tb_icache: smoke bench of the I-cache (ib_icache) for bring-up, on ftl or, with
// +define+TB_ICACHE_CHANNEL, channel. A fetch driver with its own credit count sends 8-byte
// block requests (sequential runs, random jumps over twice the cache size so that sets
// conflict, random kills that change the request tag); a checker compares every response in
// order with the independent image of tb_icache_pkg, its tag and its bus errors; the AXI
// memory model (tb_icache_mem) has random latency, ARREADY and beat interleaving between IDs,
// and error lines. Tests (+test=): random (hits, misses, conflicts, refills killed by a
// redirect, bus errors), parity (data and tag errors injected on reads and writes, the second
// error of a refetched line takes its way out of use), parity_transient (errors on a line that
// failed before, each after a clean read: corrected, no way disabled), stuck (data and tag
// entries that fail on every read: their ways disabled, never the last one, no bus_err),
// prefetch_page (no prefetch past a 4 KiB boundary), maint (image rewritten, invalidate-all,
// only new data after it), throughput (hit rate from the arrays, one block a cycle),
// walk_resume (whole-cache invalidates stopped by the abort and resumed, with refills between
// the attempts: tb_icache_test_walk_resume.svh). Prints PASS or FAIL last.
module tb_icache;
  import ib_if_pkg::*;
  import tb_icache_pkg::*;

`ifdef TB_ICACHE_CHANNEL
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgChannel;
  localparam string CfgSuffix = "_channel";
`else
  localparam ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl;
  localparam string CfgSuffix = "";
`endif
  localparam int unsigned Credits = 4;
  localparam int unsigned Sets = Cfg.IcacheBytes / (Cfg.IcacheWays * 32);
  localparam int unsigned SetBits = $clog2(Sets);

  `include "ib_axi_typedef.svh"
  `IB_AXI_TYPEDEF(axi, 32, Cfg.AxiDataWidth, Cfg.AxiIdWidth)

  logic clk;
  initial clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  // DUT ports
  logic           req_valid_q;
  ib_ic_req_t     req_q;
  logic           req_ready;
  logic           rsp_valid;
  ib_ic_rsp_t     rsp;
  logic           kill_q;
  logic           maint_valid_q;
  ib_maint_req_t  maint_q;
  logic           maint_ready;
  logic           maint_done;
  logic           maint_abort_q;
  logic           maint_resume_q;
  logic           maint_stopped;
  axi_req_t       axi_req;
  axi_rsp_t       axi_rsp;
  ib_err_event_t  err_event;
  ib_err_inject_t inj_data_q;
  ib_err_inject_t inj_tag_q;
  logic           inj_data_done;
  logic           inj_tag_done;
  logic [Cfg.IcacheWays-1:0] way_disabled;

  ib_icache #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .req_valid_i       (req_valid_q),
    .req_i             (req_q),
    .req_ready_o       (req_ready),
    .rsp_valid_o       (rsp_valid),
    .rsp_o             (rsp),
    .kill_i            (kill_q),
    .maint_req_valid_i (maint_valid_q),
    .maint_req_i       (maint_q),
    .maint_req_ready_o (maint_ready),
    .maint_done_o      (maint_done),
    .maint_abort_i     (maint_abort_q),
    .maint_resume_i    (maint_resume_q),
    .maint_stopped_o   (maint_stopped),
    .axi_req_o         (axi_req),
    .axi_rsp_i         (axi_rsp),
    .err_event_o       (err_event),
    .inject_data_i     (inj_data_q),
    .inject_data_done_o(inj_data_done),
    .inject_tag_i      (inj_tag_q),
    .inject_tag_done_o (inj_tag_done),
    .way_disabled_o    (way_disabled)
  );

  tb_icache_mem #(
    .DataW    (Cfg.AxiDataWidth),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_mem (
    .clk_i    (clk),
    .rst_ni   (rst_n),
    .axi_req_i(axi_req),
    .axi_rsp_o(axi_rsp)
  );

  // ---------------------------------------------------------------------------------------------
  // Driver and checker state (written at the clock edge only)
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    logic [1:0]  tag;
  } exp_t;

  exp_t          expq[$];
  logic [31:0]   dir_q[$];          // directed addresses, sent in order
  bit            random_mode = 0;
  int unsigned   kill_permille = 0;
  logic [31:0]   span_bytes;
  logic [31:0]   base_addr = ib_pkg::MemBase;
  bit            old_ok = 0;        // data of the previous image version accepted too
  bit            must_new[logic [26:0]];  // lines invalidated by address: new version only
  bit            err_ok[logic [26:0]];  // lines whose blocks may answer bus_err
  longint        cycle;
  int unsigned errors;
  int unsigned responses;
  int unsigned kills;
  int unsigned bus_errs;
  int unsigned ev_corrected;
  int unsigned ev_uncorrected;
  int unsigned inj_done_cnt;
  logic [1:0] tag_cur;
  initial begin
    cycle = 0;
    errors = 0;
    responses = 0;
    kills = 0;
    bus_errs = 0;
    ev_corrected = 0;
    ev_uncorrected = 0;
    inj_done_cnt = 0;
    tag_cur = '0;
  end

  function automatic logic [31:0] pick_next(logic [31:0] prev);
    if ($urandom_range(0, 99) < 85) return prev + 8;
    return base_addr + ({$urandom()} % span_bytes & ~32'h7);
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
      kill_q <= 1'b0;
      expq.delete();
      tag_cur <= '0;
    end else begin
      logic accepted;
      logic [1:0] tag_next;
      cycle <= cycle + 1;
      // Response of this cycle, in order.
      if (rsp_valid) begin
        if (expq.size() == 0) begin
          errors++;
          $display("ERROR tb: response with no request outstanding at cycle %0d", cycle);
        end else begin
          exp_t e;
          e = expq.pop_front();
          responses++;
          if (rsp.tag != e.tag) begin
            errors++;
            $display("ERROR tb: response tag %0d, request tag %0d (%08h)", rsp.tag, e.tag, e.addr);
          end
          for (int w = 0; w < 2; w++) begin
            logic [31:0] a;
            a = e.addr + 4 * w;
            if (!ib_pkg::in_mem(a)) begin
              if (!rsp.bus_err[w]) begin
                errors++;
                $display("ERROR tb: no bus_err for a fetch outside Memory at %08h", a);
              end
            end else if (rsp.bus_err[w]) begin
              bus_errs++;
              if (!u_mem.bad_line.exists(a[31:5]) && !err_ok.exists(a[31:5])) begin
                errors++;
                $display("ERROR tb: unexpected bus_err at %08h, cycle %0d", a, cycle);
              end
            end else if (u_mem.bad_line.exists(a[31:5])) begin
              errors++;
              $display("ERROR tb: no bus_err for the error line at %08h", a);
            end else if (rsp.data[32*w+:32] != image_word(
                a, u_mem.version
              ) && !(old_ok && !must_new.exists(
                a[31:5]
              ) && rsp.data[32*w+:32] == image_word(
                a, u_mem.version - 1
              ))) begin
              errors++;
              $display("ERROR tb: data %08h at %08h, expected %08h, cycle %0d", rsp.data[32*w+:32],
                       a, image_word(a, u_mem.version), cycle);
            end
          end
        end
      end
      accepted = req_valid_q && req_ready;
      tag_next = tag_cur;
      if (kill_q) begin
        // The kill drops the request accepted in its cycle too.
        expq.delete();
        kills++;
        tag_next = tag_cur + 2'd1;
      end else if (accepted) begin
        expq.push_back('{addr: req_q.addr, tag: req_q.tag});
      end
      tag_cur <= tag_next;
      // Next request: held until accepted unless a kill redirects it.
      if (req_valid_q && !accepted && !kill_q) begin
        // held
      end else if (random_mode) begin
        logic [31:0] next;
        next = kill_q ? base_addr + ({$urandom()} % span_bytes & ~32'h7) : pick_next(req_q.addr);
        if (!ib_pkg::in_mem(next)) next = base_addr;
        req_q.addr <= next;
        req_q.tag <= tag_next;
        req_q.user <= 1'($urandom_range(0, 1));
        req_valid_q <= (expq.size() + 32'(!kill_q && accepted) < Credits);
        if (!(expq.size() + 32'(!kill_q && accepted) < Credits)) begin
          req_valid_q <= 1'b0;
        end
      end else if (dir_q.size() != 0 && expq.size() + 32'(!kill_q && accepted) < Credits) begin
        req_q.addr <= dir_q.pop_front();
        req_q.tag <= tag_next;
        req_q.user <= 1'b0;
        req_valid_q <= 1'b1;
      end else begin
        req_valid_q <= 1'b0;
      end
      kill_q <= random_mode && ($urandom_range(0, 999) < kill_permille);
      // Error events: parity only. SLVERR and DECERR on a refill are logged by the instruction
      // master's timeout unit in the fault collector, not by the I-cache (doc/fault.rst, "Event
      // sources"): an event of another source, ERR_SRC_AXI_READ included, is an error.
      if (err_event.corrected || err_event.uncorrected || err_event.fatal) begin
        if (err_event.src == ERR_SRC_ICACHE && err_event.corrected) ev_corrected++;
        else if (err_event.src == ERR_SRC_ICACHE && err_event.uncorrected) ev_uncorrected++;
        else begin
          errors++;
          $display("ERROR tb: unexpected error event src %0d addr %08h (event %h)", err_event.src,
                   err_event.addr, err_event);
        end
      end
      if (inj_data_done) inj_data_q.armed <= 1'b0;
      if (inj_tag_done) inj_tag_q.armed <= 1'b0;
      if (inj_data_done || inj_tag_done) inj_done_cnt++;
    end
  end

  // Responses arrive only while requests are outstanding, and requests stay within credit.
  // Line addresses of every AR handshake, for the prefetch boundary checks.
  logic [26:0] ar_lines[$];
  always @(posedge clk) begin
    if (axi_req.ar_valid && axi_rsp.ar_ready) ar_lines.push_back(axi_req.ar.addr[31:5]);
  end

  // Walk and refill monitors of the walk_resume test: the sets whose tags a walk writes invalid,
  // in order, and the sets into which a refill writes a line block.
  bit          walk_log_on = 0;
  int unsigned walk_visits[$];
  bit          refill_sets[int unsigned];
  always @(posedge clk) begin
    if (rst_n && walk_log_on && u_dut.walk_active_q) begin
      walk_visits.push_back(int'(u_dut.walk_set_q));
    end
    if (rst_n && u_dut.wr_valid && u_dut.wr_ready) begin
      refill_sets[int'(u_dut.wr_line[SetBits-1:0])] = 1;
    end
  end

  a_credit :
  assert property (@(posedge clk) disable iff (!rst_n) expq.size() <= Credits);
  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
                                req_valid_q && !req_ready && !kill_q |=> req_valid_q &&
                                $stable(
    req_q
  ));

  // ---------------------------------------------------------------------------------------------
  // Test sequences
  // ---------------------------------------------------------------------------------------------
  task automatic wait_cycles(int n);
    repeat (n) @(posedge clk);
  endtask

  task automatic wait_idle();
    int guard;
    guard = 0;
    while ((dir_q.size() != 0 || expq.size() != 0 || req_valid_q) && guard < 100000) begin
      @(posedge clk);
      guard++;
    end
    if (guard >= 100000) begin
      errors++;
      $display("ERROR tb: fetches never completed (%0d outstanding)", expq.size());
    end
  endtask

  task automatic fetch(logic [31:0] addr);
    dir_q.push_back(addr);
    wait_idle();
  endtask

  task automatic do_maint(bit all, logic [31:0] addr);
    @(negedge clk);
    maint_q = '{op: MAINT_INVAL, all: all, addr: addr};
    maint_valid_q = 1'b1;
    do @(posedge clk); while (!maint_ready);
    @(negedge clk);
    maint_valid_q = 1'b0;
    while (!maint_done) @(posedge clk);
  endtask

  task automatic inject(bit tag_array, bit on_write, logic [31:0] addr, logic [38:0] mask);
    @(negedge clk);
    if (tag_array) inj_tag_q = '{armed: 1'b1, on_write: on_write, addr: addr, mask: mask};
    else inj_data_q = '{armed: 1'b1, on_write: on_write, addr: addr, mask: mask};
  endtask

  task automatic run_random(int n);
    random_mode = 1;
    repeat (n) @(posedge clk);
    random_mode = 0;
    @(negedge clk);
    kill_permille = 0;
    wait_idle();
  endtask

  bit ok;
  string test_name;

  `include "tb_icache_test_walk_resume.svh"

  initial begin
    maint_valid_q = 1'b0;
    maint_q = '0;
    maint_abort_q = 1'b0;
    maint_resume_q = 1'b0;
    inj_data_q = '0;
    inj_tag_q = '0;
    span_bytes = 2 * Cfg.IcacheBytes;
    ok = 1'b1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    case (test_name)
      "random": begin
        for (int i = 0; i < 12; i++) u_mem.bad_line[27'((ib_pkg::MemBase>>5)+37*i+5)] = 1;
        kill_permille = 15;
        run_random(30000);
        fetch(ib_pkg::PeriphBase);  // outside Memory: access fault, no AXI read
        fetch(ib_pkg::ItcmBase + 8);
        fetch(ib_pkg::MemBase - 8);
        // A reset in the middle of traffic, then more.
        random_mode = 1;
        wait_cycles(500);
        rst_n = 1'b0;
        random_mode = 0;
        wait_cycles(2);
        @(negedge clk);
        rst_n = 1'b1;
        kill_permille = 5;
        run_random(20000);
        $display("icache_random: %0d responses, %0d kills, %0d bus errors, %0d bursts", responses,
                 kills, bus_errs, u_mem.bursts);
        $display("icache_random: max %0d bursts outstanding, %0d interleaved beats",
                 u_mem.max_outstanding, u_mem.interleaved);
        ok = responses > 10000 && kills > 200 && bus_errs > 0 &&
             u_mem.max_outstanding >= 2 && u_mem.interleaved > 0 && ev_corrected == 0;
      end
      "parity": begin
        logic [31:0] a;
        logic [31:0] b;
        a = ib_pkg::MemBase + 32'h400;
        b = ib_pkg::MemBase + 32'h800;
        u_mem.max_latency = 4;
        fetch(a);  // miss, refill
        wait_cycles(40);
        fetch(a);  // hit
        inject(0, 0, a + 4, 39'h20);  // next read of the word sees bit 5 flipped
        err_ok[a[31:5]] = 0;
        fetch(a);  // parity error: invalidate, refetch, corrected
        wait_cycles(40);
        if (ev_corrected != 1 || inj_done_cnt != 1) begin
          errors++;
          $display("ERROR tb: first data error: %0d corrected events, %0d injections",
                   ev_corrected, inj_done_cnt);
        end
        inject(0, 0, a + 4, 39'h20);  // the refetched entry fails again: way disabled
        fetch(a);
        wait_cycles(10);
        if (ev_uncorrected != 1 || bus_errs != 0 || $countones(way_disabled) != 1) begin
          errors++;
          $display("ERROR tb: second data error: %0d uncorrected events, %0d bus errors, %b",
                   ev_uncorrected, bus_errs, way_disabled);
        end
        fetch(a);  // refilled again: good data
        wait_cycles(40);
        fetch(b);  // tag error on a read
        wait_cycles(40);
        inject(1, 0, b, 39'h4);
        fetch(b + 8);
        wait_cycles(40);
        fetch(b + 8);
        if (ev_corrected != 2) begin
          errors++;
          $display("ERROR tb: tag error: %0d corrected events", ev_corrected);
        end
        inject(0, 1, b + 32'h400, 39'h1);  // the refill of the line stores a flipped bit
        fetch(b + 32'h400);
        wait_cycles(40);
        fetch(b + 32'h400);  // read from the arrays: error, refetch
        wait_cycles(40);
        fetch(b + 32'h400);
        if (ev_corrected != 3) begin
          errors++;
          $display("ERROR tb: error stored by a refill: %0d corrected events", ev_corrected);
        end
        inject(1, 1, b + 32'h600, 39'h2);  // the refill stores a tag with a flipped bit
        fetch(b + 32'h600);
        wait_cycles(40);
        fetch(b + 32'h600);
        wait_cycles(40);
        fetch(b + 32'h600);
        $display("icache_parity: %0d corrected, %0d uncorrected, %0d injections, %0d bus errors",
                 ev_corrected, ev_uncorrected, inj_done_cnt, bus_errs);
        ok = ev_corrected == 4 && ev_uncorrected == 1 && inj_done_cnt == 5 && bus_errs == 0;
      end
      "parity_transient": begin
        logic [31:0] a;
        a = ib_pkg::MemBase + 32'h440;
        u_mem.max_latency = 4;
        fetch(a);
        wait_cycles(40);
        for (int i = 0; i < 4; i++) begin
          inject(0, 0, a + 4 * (i % 2), 39'h1 << (3 * i));
          fetch(a);  // error: invalidate, refetch, answered from the fill buffer
          wait_cycles(40);
          fetch(a);  // clean read of the refetched entry
          wait_cycles(10);
        end
        $display("icache_parity_transient: %0d corrected, %0d uncorrected, %0d bus errors, %b",
                 ev_corrected, ev_uncorrected, bus_errs, way_disabled);
        ok = ev_corrected == 4 && ev_uncorrected == 0 && bus_errs == 0 && inj_done_cnt == 4 &&
             way_disabled == '0;
      end
      "stuck": begin
        logic [31:0] a;
        logic [31:0] b;
        int unsigned rounds;
        a = ib_pkg::MemBase + 32'h480;
        b = ib_pkg::MemBase + 32'h4a0;
        u_mem.max_latency = 4;
        // A data entry that fails on every read, until every way but one is out of use; then
        // the last way's errors are refetched and answered, the way stays in use.
        fetch(a + 8);
        wait_cycles(40);
        rounds = 0;
        while (rounds < 3 * Cfg.IcacheWays) begin
          inject(0, 0, a + 12, 39'h100);
          fetch(a + 8);
          wait_cycles(40);
          rounds++;
        end
        if ($countones(
            way_disabled
          ) != Cfg.IcacheWays - 1 || bus_errs != 0 || ev_uncorrected != Cfg.IcacheWays - 1) begin
          errors++;
          $display("ERROR tb: stuck data: ways disabled %b, %0d uncorrected, %0d bus errors",
                   way_disabled, ev_uncorrected, bus_errs);
        end
        // The cache runs on with its last way: hits and misses answer the image.
        for (int i = 0; i < 64; i++) fetch(ib_pkg::MemBase + 32'h20 * i);
        for (int i = 0; i < 64; i++) fetch(ib_pkg::MemBase + 32'h20 * i);
        // A tag entry that fails on every read of the last way: it stays in use.
        fetch(b);
        wait_cycles(40);
        for (int i = 0; i < 4; i++) begin
          inject(1, 0, b, 39'h2);
          fetch(b);
          wait_cycles(40);
        end
        fetch(b);
        $display("icache_stuck: ways disabled %b, %0d corrected, %0d uncorrected, %0d bus errors",
                 way_disabled, ev_corrected, ev_uncorrected, bus_errs);
        ok = $countones(way_disabled) == Cfg.IcacheWays - 1 && bus_errs == 0 &&
          ev_uncorrected == Cfg.IcacheWays - 1 && inj_done_cnt == 3 * Cfg.IcacheWays + 4;
      end
      "prefetch_page": begin
        // Demand misses in the last lines of a 4 KiB page: the prefetch reads the rest of the
        // page and stops at its end; then the next page's first line misses as a demand.
        logic [31:0] page;
        int unsigned crossed;
        page = ib_pkg::MemBase + 32'h3000;
        u_mem.max_latency = 4;
        ar_lines.delete();
        fetch(page - 32'h60);
        wait_cycles(200);
        fetch(page - 32'h20);
        wait_cycles(200);
        crossed = 0;
        foreach (ar_lines[i]) if (ar_lines[i] >= page[31:5]) crossed++;
        if (crossed != 0) begin
          errors++;
          $display("ERROR tb: %0d line reads past the 4 KiB boundary at %08h", crossed, page);
        end
        fetch(page);
        wait_cycles(200);
        $display("icache_prefetch_page: %0d line reads, %0d past the boundary before its fetch",
                 ar_lines.size(), crossed);
        ok = crossed == 0 && ar_lines.size() >= 3;
      end
      "stuck_tag": begin
        logic [31:0] b;
        b = ib_pkg::MemBase + 32'h4c0;
        u_mem.max_latency = 4;
        // A tag entry that fails on every read: its way is taken out of use.
        fetch(b);
        wait_cycles(40);
        for (int i = 0; i < 3; i++) begin
          inject(1, 0, b, 39'h8);
          fetch(b);
          wait_cycles(40);
        end
        fetch(b);
        $display("icache_stuck_tag: ways disabled %b, %0d corrected, %0d uncorrected",
                 way_disabled, ev_corrected, ev_uncorrected);
        ok = $countones(way_disabled) >= 1 && bus_errs == 0 && ev_uncorrected >= 1 &&
          inj_done_cnt == 3;
      end
      "maint": begin
        kill_permille = 10;
        run_random(8000);
        // The code is rewritten: until the invalidate, old data is still legal.
        @(negedge clk);
        old_ok = 1;
        u_mem.version = 1;
        random_mode = 1;
        wait_cycles(300);
        do_maint(1'b1, 32'h0);
        random_mode = 0;
        // The frontend is redirected after done: everything after it is new data.
        @(negedge clk);
        kill_permille = 1000;
        random_mode = 1;
        @(posedge clk);
        @(negedge clk);
        old_ok = 0;
        kill_permille = 10;
        run_random(8000);
        // Invalidate by address: cached lines rewritten, each invalidated alone, then fetched.
        for (int i = 0; i < 8; i++) fetch(ib_pkg::MemBase + 32'h40 * i + 8 * (i % 4));
        wait_cycles(50);
        @(negedge clk);
        old_ok = 1;
        u_mem.version = 2;
        for (int i = 0; i < 8; i++) begin
          logic [31:0] a;
          a = ib_pkg::MemBase + 32'h40 * i + 8 * (i % 4);
          if (i % 2 == 0) begin
            do_maint(1'b0, a);
            must_new[a[31:5]] = 1;
          end
          fetch(a);
        end
        $display("icache_maint: %0d responses, %0d kills, %0d lines invalidated by address",
                 responses, kills, must_new.size());
        ok = responses > 3000;
      end
      "walk_resume": run_walk_resume(ok);
      "throughput": begin
        longint t0;
        int unsigned n;
        int unsigned r0;
        n = Cfg.IcacheBytes / 16;           // half the cache in sequential blocks
        u_mem.max_latency = 8;
        u_mem.ar_ready_percent = 100;
        t0 = cycle;
        for (int i = 0; i < n; i++) dir_q.push_back(ib_pkg::MemBase + 8 * i);
        wait_idle();
        $display("icache_miss_stream_blocks_per_cycle: %0.3f (from memory)",
                 real'(n) / real'(cycle - t0));
        wait_cycles(100);
        r0 = responses;
        t0 = cycle;
        for (int i = 0; i < n; i++) dir_q.push_back(ib_pkg::MemBase + 8 * i);
        wait_idle();
        $display("icache_hit_blocks_per_cycle: %0.3f (target 1 block a cycle, minus 2 cycles)",
                 real'(responses - r0) / real'(cycle - t0));
        ok = (responses - r0 == n) && (cycle - t0 <= longint'(n) + 4);
      end
      default: begin
        $display("ERROR tb: unknown test %s", test_name);
        ok = 1'b0;
      end
    endcase
    wait_cycles(20);
    errors += u_mem.errors;
    $display("icache_%s%s: %0d errors", test_name, CfgSuffix, errors);
    if (ok && errors == 0) $display("PASS icache_%s%s", test_name, CfgSuffix);
    else $display("FAIL icache_%s%s", test_name, CfgSuffix);
    $finish;
  end

  initial begin
    #50ms;
    $display("FAIL icache_%s%s (time-out)", test_name, CfgSuffix);
    $finish;
  end
endmodule
