// tb_ram_check: random-access harness for one ib_ram_1p or ib_ram_1r1w configuration.
//
// Random reads and writes (addresses biased to a few recent ones, so reads after writes and,
// for ib_ram_1r1w, same-address read and write in one cycle are frequent) against an
// associative array of the words written. The RAM rules give the expected read data: the
// word at the address one cycle after the read, the old word on a read during a write of the
// same address, held on rdata until the next read. Words never written are not compared.
// With Inject, words written into the behavioral model's array `mem` by hierarchical
// reference (as testbenches inject errors) must read back. For ib_ram_1r1w the macro the
// wrapper selected (its MacroSel) must be ExpectMacro when built with IB_ASAP7, the behavioral
// model (-1) otherwise. Depth need not be a power of two: addresses stay below it. Without
// HoldData (ib_ram_1r1w) read data is compared only in the cycle after its read.
module tb_ram_check #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 32,
  parameter bit          TwoPort = 1'b0,   // ib_ram_1r1w instead of ib_ram_1p
  parameter bit          Inject = 1'b0,    // the behavioral model is built: test `mem`
  parameter int unsigned Cycles = 6000,
  parameter int unsigned FlopMaxBits = 4096,  // ib_ram_1r1w: arrays kept in flops
  parameter int          ExpectMacro = -1,    // ib_ram_1r1w with IB_ASAP7: macro index
  parameter bit          HoldData = 1'b1      // ib_ram_1r1w: read data held until the next read
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);
  localparam int unsigned AddrWidth = $clog2(Depth);

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [Width-1:0] word_t;

  logic  rd_req;
  addr_t rd_addr;
  logic  wr_req;
  addr_t wr_addr;
  word_t wr_data;
  word_t rd_data;

  if (TwoPort) begin : g_1r1w
    ib_ram_1r1w #(
      .Depth      (Depth),
      .Width      (Width),
      .FlopMaxBits(FlopMaxBits),
      .HoldData   (HoldData)
    ) u_dut (
      .clk_i    (clk_i),
      .rd_req_i (rd_req),
      .rd_addr_i(rd_addr),
      .rd_data_o(rd_data),
      .wr_req_i (wr_req),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
    );
  end else begin : g_1p
    // One port: a write takes the port, a read uses it otherwise.
    ib_ram_1p #(
      .Depth(Depth),
      .Width(Width)
    ) u_dut (
      .clk_i  (clk_i),
      .req_i  (rd_req || wr_req),
      .we_i   (wr_req),
      .addr_i (wr_req ? wr_addr : rd_addr),
      .wdata_i(wr_data),
      .rdata_o(rd_data)
    );
  end

  word_t model[addr_t];
  word_t expected;
  bit    expected_known;

  task automatic error(string what);
    errors_o++;
    if (errors_o <= 10) begin
      $display("[%0t] tb_ram_check %0dx%0d TwoPort=%0d: %s", $time, Depth, Width, TwoPort, what);
    end
  endtask

  function automatic addr_t random_addr();
    return addr_t'($urandom % Depth);
  endfunction

  function automatic addr_t pick_addr(addr_t recent[4]);
    if ($urandom % 2 == 0) return recent[$urandom%4];
    return random_addr();
  endfunction

  function automatic word_t random_word();
    word_t w;
    for (int i = 0; i < Width; i += 32) w = (w << 32) | word_t'($urandom);
    return w;
  endfunction

  // Error injection through the behavioral model's array, as the TCM tests do it.
  if (Inject && TwoPort) begin : g_inject
    task automatic poke(addr_t a, word_t w);
      g_1r1w.u_dut.g_model.mem[a] = w;
    endtask
  end else if (Inject) begin : g_inject
    task automatic poke(addr_t a, word_t w);
      g_1p.u_dut.g_model.mem[a] = w;
    endtask
  end else begin : g_inject
    task automatic poke(addr_t a, word_t w);
      $fatal(1, "tb_ram_check: no behavioral model to inject %h at %h", w, a);
    endtask
  end

  task automatic inject_and_check();
    if (Inject) begin
      for (int i = 0; i < 8; i++) begin
        automatic addr_t a = random_addr();
        automatic word_t w = random_word();
        g_inject.poke(a, w);
        model[a] = w;
      end
    end
  endtask

  // The shape the wrapper mapped the array to.
`ifdef IB_ASAP7
  localparam int ExpectSel = ExpectMacro;
`else
  localparam int ExpectSel = -1;
`endif
  if (TwoPort) begin : g_map_check
    initial begin
      #1;
      if (g_1r1w.u_dut.MacroSel != ExpectSel) begin
        error($sformatf("mapped to macro %0d, expected %0d", g_1r1w.u_dut.MacroSel, ExpectSel));
      end
    end
  end

  initial begin : p_init
    errors_o = 0;
    done_o = 1'b0;
    rd_req = 1'b0;
    wr_req = 1'b0;
    rd_addr = '0;
    wr_addr = '0;
    wr_data = '0;
    expected = '0;
    expected_known = 1'b0;
  end

  initial begin : p_check
    addr_t recent[4];
    int unsigned read_pct;
    int unsigned write_pct;
    foreach (recent[i]) recent[i] = random_addr();
    read_pct = 50;
    write_pct = 50;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk_i);
      // ---------------------------------------------------------------- compare held data
      if (expected_known && rd_data !== expected) begin
        error($sformatf("read data %h, expected %h", rd_data, expected));
      end
      // ---------------------------------------------------------------- this cycle's access
      if (rd_req && !(wr_req && !TwoPort)) begin
        expected_known = model.exists(rd_addr);
        if (expected_known) expected = model[rd_addr];
      end else if (!HoldData) begin
        expected_known = 1'b0;  // no read: the next cycle's read data is undefined
      end
      if (wr_req) model[wr_addr] = wr_data;
      // ---------------------------------------------------------------- next access
      if (cycle % 500 == 0) begin
        read_pct = $urandom % 101;
        write_pct = $urandom % 101;
      end
      if (cycle == Cycles / 2) begin
        // Inject between accesses: nothing is in flight after an idle cycle.
        rd_req <= 1'b0;
        wr_req <= 1'b0;
        @(posedge clk_i);
        if (expected_known && rd_data !== expected) error("read data changed while idle");
        if (!HoldData) expected_known = 1'b0;
        inject_and_check();
      end
      rd_req <= ($urandom % 100) < read_pct;
      wr_req <= ($urandom % 100) < write_pct;
      rd_addr <= pick_addr(recent);
      wr_addr <= pick_addr(recent);
      wr_data <= random_word();
      recent[$urandom%4] = random_addr();
    end
    done_o = 1'b1;
  end

endmodule
