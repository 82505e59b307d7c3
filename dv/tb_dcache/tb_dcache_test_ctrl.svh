// Cache-control test: the registers of system-register block 3 (commands, STATUS, the err
// cases) and the fence.i sequence through ib_cache_ctrl. After a whole-cache clean, and
// after fence.i, the AXI memory must equal the model; fence.i invalidates the I-cache after
// the D-cache clean has finished.
task automatic sysreg(input logic we, input logic [11:0] off, input logic [31:0] wdata,
                      input logic user, output logic [31:0] rdata, output logic err);
  sr_valid <= 1'b1;
  sr_req <= '{we: we, addr: {4'h3, off}, be: 4'hF, wdata: wdata, user: user};
  @(posedge clk);
  sr_valid <= 1'b0;
  @(posedge clk);
  rdata = sr_rsp.rdata;
  err = sr_rsp.err;
endtask

task automatic expect_err(input logic we, input logic [11:0] off, input logic [31:0] wdata,
                          input logic user, input logic exp, input string what);
  logic [31:0] rdata;
  logic err;
  sysreg(we, off, wdata, user, rdata, err);
  if (err !== exp) begin
    $display("ERROR register access %s: err %0d, expected %0d", what, err, exp);
    errors++;
  end
endtask

task automatic wait_status_idle();
  logic [31:0] rdata;
  logic err;
  int unsigned n;
  n = 0;
  do begin
    sysreg(1'b0, 12'h008, 0, 1'b0, rdata, err);
    n++;
    if (err !== 1'b0) begin
      $display("ERROR STATUS read answered err");
      errors++;
    end
    if (n > 20000) begin
      $display("FAIL %s_%s (STATUS stays busy)", test, CfgName);
      $finish;
    end
  end while (rdata[2:0] != 0);
endtask

task automatic dirty_some(int unsigned seed);
  for (int i = 0; i < 24; i++) begin
    push(DC_STORE, caddr(i % 6, i % 4, (i + seed) % 8), SIZE_WORD, 32'hC0DE_0000 + i + seed);
  end
  wait_idle();
endtask

task automatic run_ctrl();
  int unsigned ic;
  use_ctrl = 1'b1;
  // Whole D-cache clean from DC_CMD, then STATUS
  dirty_some(0);
  expect_err(1'b1, 12'h000, 32'd1, 1'b0, 1'b0, "DC_CMD clean");
  expect_err(1'b1, 12'h000, 32'd2, 1'b0, 1'b1, "DC_CMD while busy");
  wait_status_idle();
  check_memory();
  // I-cache invalidate from IC_CMD
  ic = ic_invals;
  expect_err(1'b1, 12'h004, 32'd1, 1'b0, 1'b0, "IC_CMD");
  wait_status_idle();
  if (ic_invals != ic + 1) begin
    $display("ERROR IC_CMD gave %0d I-cache invalidates", ic_invals - ic);
    errors++;
  end
  // Refused accesses
  expect_err(1'b1, 12'h000, 32'd3, 1'b0, 1'b1, "DC_CMD reserved op");
  expect_err(1'b1, 12'h008, 32'd0, 1'b0, 1'b1, "write of STATUS");
  expect_err(1'b0, 12'h00C, 32'd0, 1'b0, 1'b1, "unmapped offset");
  expect_err(1'b0, 12'h008, 32'd0, 1'b1, 1'b1, "U-mode read");
  expect_err(1'b0, 12'h008, 32'd0, 1'b0, 1'b0, "STATUS read");
  // fence.i: D-cache clean, then I-cache invalidate, then done
  dirty_some(3);
  ic = ic_invals;
  fencei_req <= 1'b1;
  @(posedge clk);
  while (!fencei_done) @(posedge clk);
  fencei_req <= 1'b0;
  @(posedge clk);
  if (ic_invals != ic + 1 || ic_inval_cycle <= dc_done_cycle) begin
    $display("ERROR fence.i: %0d I-cache invalidates, at %0d, D-cache clean done at %0d",
             ic_invals - ic, ic_inval_cycle, dc_done_cycle);
    errors++;
  end
  check_memory();
  // Whole D-cache invalidate: dirty data is dropped; the model takes memory's bytes
  push(DC_LOAD, caddr(1, 1, 1));
  wait_idle();
  expect_err(1'b1, 12'h000, 32'd0, 1'b0, 1'b0, "DC_CMD invalidate");
  wait_status_idle();
  resync_model();
  push(DC_LOAD, caddr(1, 1, 1));
  push(DC_LOAD, caddr(0, 0, 0));
  wait_idle();
  use_ctrl = 1'b0;
endtask
