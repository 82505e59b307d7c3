// tb_ram: self-checking test of ib_ram_1p, ib_ram_1r1w and ib_clk_gate.
//
// tb_ram_check runs random accesses on RAMs of several shapes. Built plainly, every RAM is the
// behavioral model and error injection into `mem` is tested. Built with +define+IB_ASAP7 and
// the macro models of dv/tb_common/asap7 (test tb_ram_asap7), the same shapes map to tiled
// fakeram7_2048x39 (4096x39: two tiles; 1024x39: one macro partly used), fakeram7_256x32,
// fakeram_256x64 (512x64: two tiles), and flops (64x20); the 1R1W shapes to
// fakeregfile_128x64 (256x64: two tiles by depth; 96x100: two by width, partly deep),
// fakeregfile_64x64 (64x64 with a 256-bit flop limit), fakeregfile_32x46 (64x32: two tiles
// by depth, 14 bits unused; 16x31: one partly used; both also without HoldData) and flops
// (32x46, 64x64 at the default limit; 4x31 under a 256-bit one); each check also compares the
// wrapper's choice. The clock
// gate is checked for a gated-clock pulse exactly in the cycles whose enable (or test enable)
// was set at the rising edge, with the enable changed at random times in both clock phases.
// Prints PASS or FAIL with the test name as its last line.
module tb_ram;
  import "DPI-C" function void exit(int code);  // non-zero exit status of a failing run

`ifdef IB_ASAP7
  localparam string TestName = "tb_ram_asap7";
  localparam bit Inject = 1'b0;
`else
  localparam string TestName = "tb_ram";
  localparam bit Inject = 1'b1;
`endif
  localparam int unsigned NumChecks = 15;
  // ib_ram_1r1w's macro indices (its MacroSel): fakeregfile_128x64, _64x64, _32x46.
  localparam int RegFile128x64 = 0;
  localparam int RegFile64x64 = 1;
  localparam int RegFile32x46 = 2;

  logic        clk;
  logic        done[NumChecks];
  int unsigned errors[NumChecks];
  int unsigned gate_errors;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // The shapes: ib_ram_1p first, then ib_ram_1r1w; the predictor tables' shapes (gshare words,
  // BTB targets per way) and others under a 256-bit flop limit, the last two without
  // read-data hold. A shape that stays flops in every build always tests injection.
  // verilog_format: off  (one row of the table per parameter)
  localparam int unsigned Depths[NumChecks] = '{
    4096, 1024, 256, 512, 64, 256, 32, 64, 64, 16, 64, 96, 4, 64, 16
  };
  localparam int unsigned Widths[NumChecks] = '{
    39, 39, 32, 64, 20, 64, 46, 64, 32, 31, 64, 100, 31, 32, 31
  };
  localparam bit TwoPorts[NumChecks] = '{0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1};
  localparam bit InFlops[NumChecks] = '{0, 0, 0, 0, 1, 0, 1, 1, 0, 0, 0, 0, 1, 0, 0};
  localparam int unsigned FlopLimits[NumChecks] = '{
    4096, 4096, 4096, 4096, 4096, 4096, 4096, 4096, 256, 256, 256, 256, 256, 256, 256
  };
  localparam int ExpectMacros[NumChecks] = '{
    -1, -1, -1, -1, -1, RegFile128x64, -1, -1, RegFile32x46, RegFile32x46, RegFile64x64,
    RegFile128x64, -1, RegFile32x46, RegFile32x46
  };
  localparam bit Holds[NumChecks] = '{1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 1, 0, 0};
  // verilog_format: on

  for (genvar i = 0; i < NumChecks; i++) begin : g_check
    tb_ram_check #(
      .Depth      (Depths[i]),
      .Width      (Widths[i]),
      .TwoPort    (TwoPorts[i]),
      .Inject     (InFlops[i] || Inject),
      .FlopMaxBits(FlopLimits[i]),
      .ExpectMacro(ExpectMacros[i]),
      .HoldData   (Holds[i])
    ) u_check (
      .clk_i   (clk),
      .done_o  (done[i]),
      .errors_o(errors[i])
    );
  end

  // ---------------------------------------------------------------- clock gate
  logic gate_en;
  logic gate_test_en;
  logic gated_clk;
  int unsigned gated_edges;

  ib_clk_gate u_clk_gate (
    .clk_i    (clk),
    .en_i     (gate_en),
    .test_en_i(gate_test_en),
    .clk_o    (gated_clk)
  );

  initial begin : p_gated_count
    gated_edges = 0;
    forever begin
      @(posedge gated_clk);
      gated_edges++;
    end
  end

  // Change the enables at a random time in each cycle; predict one gated pulse per cycle
  // whose enables were set just before the rising edge.
  task automatic check_clk_gate();
    int unsigned expected_edges;
    int unsigned start_edges;
    bit          en_at_edge;
    expected_edges = 0;
    gate_en = 1'b0;
    gate_test_en = 1'b0;
    @(negedge clk);
    start_edges = gated_edges;
    repeat (2000) begin
      #(1 + $urandom % 8);  // anywhere in the cycle, both phases
      gate_en = ($urandom % 2) == 0;
      gate_test_en = ($urandom % 8) == 0;
      @(posedge clk);
      en_at_edge = gate_en || gate_test_en;
      #0.1;
      if (en_at_edge) expected_edges++;
      if (gated_clk !== en_at_edge) begin
        gate_errors++;
        if (gate_errors <= 5)
          $display("[%0t] clock gate: clk_o %b after enable %b", $time, gated_clk, en_at_edge);
      end
    end
    #6;
    if (gated_edges - start_edges != expected_edges) begin
      gate_errors++;
      $display("clock gate: %0d gated edges, expected %0d", gated_edges - start_edges,
               expected_edges);
    end
  endtask

  initial begin
    automatic int unsigned total = 0;
    automatic bit all_done;
    gate_errors = 0;
    check_clk_gate();
    for (int cycle = 0; cycle < 100000; cycle++) begin
      @(posedge clk);
      all_done = 1'b1;
      foreach (done[i]) all_done &= done[i];
      if (all_done) break;
    end
    total = gate_errors;
    foreach (errors[i]) total += errors[i];
    foreach (done[i])
    if (!done[i]) begin
      $display("check %0d did not finish", i);
      total++;
    end
    if (total == 0) begin
      $display("PASS %s", TestName);
      $finish;
    end else begin
      $display("FAIL %s (%0d errors)", TestName, total);
      exit(1);
    end
  end

endmodule
