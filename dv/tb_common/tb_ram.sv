// tb_ram: self-checking test of ib_ram_1p, ib_ram_1r1w and ib_clk_gate.
//
// tb_ram_check runs random accesses on RAMs of several shapes. Built plainly, every RAM is the
// behavioral model and error injection into `mem` is tested. Built with +define+IB_ASAP7 and
// the macro models of dv/tb_common/asap7 (test tb_ram_asap7), the same shapes map to tiled
// fakeram7_2048x39 (4096x39: two tiles; 1024x39: one macro partly used), fakeram7_256x32,
// fakeram_256x64 (512x64: two tiles), and flops (64x20); the 1R1W shapes to
// fakeregfile_128x64 (256x64: two tiles by depth; 96x100: two by width, partly deep),
// fakeregfile_64x64 (64x64 with a 256-bit flop limit), fakeregfile_32x46 (64x32: two tiles
// by depth, 14 bits unused; 16x31: one partly used) and flops (32x46, 64x64 at the default
// limit; 4x31 under a 256-bit one); each check also compares the wrapper's choice. The clock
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
  localparam int unsigned NumChecks = 13;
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

  tb_ram_check #(
    .Depth (4096),
    .Width (39),
    .Inject(Inject)
  ) u_1p_4096x39 (
    .clk_i(clk),
    .done_o(done[0]),
    .errors_o(errors[0])
  );
  tb_ram_check #(
    .Depth (1024),
    .Width (39),
    .Inject(Inject)
  ) u_1p_1024x39 (
    .clk_i(clk),
    .done_o(done[1]),
    .errors_o(errors[1])
  );
  tb_ram_check #(
    .Depth (256),
    .Width (32),
    .Inject(Inject)
  ) u_1p_256x32 (
    .clk_i(clk),
    .done_o(done[2]),
    .errors_o(errors[2])
  );
  tb_ram_check #(
    .Depth (512),
    .Width (64),
    .Inject(Inject)
  ) u_1p_512x64 (
    .clk_i(clk),
    .done_o(done[3]),
    .errors_o(errors[3])
  );
  tb_ram_check #(
    .Depth (64),
    .Width (20),
    .Inject(1'b1)
  ) u_1p_64x20 (
    .clk_i(clk),
    .done_o(done[4]),
    .errors_o(errors[4])
  );
  tb_ram_check #(
    .Depth      (256),
    .Width      (64),
    .TwoPort    (1'b1),
    .Inject     (Inject),
    .ExpectMacro(RegFile128x64)
  ) u_2p_256x64 (
    .clk_i(clk),
    .done_o(done[5]),
    .errors_o(errors[5])
  );
  tb_ram_check #(
    .Depth  (32),
    .Width  (46),
    .TwoPort(1'b1),
    .Inject (1'b1)
  ) u_2p_32x46 (
    .clk_i(clk),
    .done_o(done[6]),
    .errors_o(errors[6])
  );
  tb_ram_check #(
    .Depth  (64),
    .Width  (64),
    .TwoPort(1'b1),
    .Inject (1'b1)
  ) u_2p_64x64 (
    .clk_i(clk),
    .done_o(done[7]),
    .errors_o(errors[7])
  );
  // 1R1W shapes of the predictor tables (gshare words, BTB targets per way) and others
  // under a 256-bit flop limit.
  tb_ram_check #(
    .Depth      (64),
    .Width      (32),
    .TwoPort    (1'b1),
    .Inject     (Inject),
    .FlopMaxBits(256),
    .ExpectMacro(RegFile32x46)
  ) u_2p_64x32 (
    .clk_i(clk),
    .done_o(done[8]),
    .errors_o(errors[8])
  );
  tb_ram_check #(
    .Depth      (16),
    .Width      (31),
    .TwoPort    (1'b1),
    .Inject     (Inject),
    .FlopMaxBits(256),
    .ExpectMacro(RegFile32x46)
  ) u_2p_16x31 (
    .clk_i(clk),
    .done_o(done[9]),
    .errors_o(errors[9])
  );
  tb_ram_check #(
    .Depth      (64),
    .Width      (64),
    .TwoPort    (1'b1),
    .Inject     (Inject),
    .FlopMaxBits(256),
    .ExpectMacro(RegFile64x64)
  ) u_2p_64x64_rf (
    .clk_i(clk),
    .done_o(done[10]),
    .errors_o(errors[10])
  );
  tb_ram_check #(
    .Depth      (96),
    .Width      (100),
    .TwoPort    (1'b1),
    .Inject     (Inject),
    .FlopMaxBits(256),
    .ExpectMacro(RegFile128x64)
  ) u_2p_96x100 (
    .clk_i(clk),
    .done_o(done[11]),
    .errors_o(errors[11])
  );
  tb_ram_check #(
    .Depth      (4),
    .Width      (31),
    .TwoPort    (1'b1),
    .Inject     (1'b1),
    .FlopMaxBits(256)
  ) u_2p_4x31 (
    .clk_i(clk),
    .done_o(done[12]),
    .errors_o(errors[12])
  );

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
