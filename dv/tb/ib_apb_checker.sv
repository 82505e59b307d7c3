// ib_apb_checker: APB4 protocol checker on the debug port (AMBA APB Protocol Specification,
// issue C), as concurrent assertions in the debug clock domain. It checks every rule this port
// shows: a transfer starts with one setup phase (PSEL without PENABLE) followed by the access
// phase; PENABLE only with PSEL; address, direction, write data, strobes and protection stable
// from the setup phase until PREADY; PENABLE low after the cycle that completes a transfer;
// PSTRB all zero for a read; PSLVERR only in the cycle PREADY is high; no unknown value on the
// controls, nor on PREADY, PSLVERR and the read data of a completed read. It counts the
// completed transfers, with and without PSLVERR, and the access-phase cycles with PREADY low,
// so that a run can show the checker saw traffic. No latency: it only observes.
module ib_apb_checker (
  input logic        clk_i,
  input logic        rst_ni,
  // APB4 completer port, as seen at the DUT
  input logic        psel_i,
  input logic        penable_i,
  input logic        pwrite_i,
  input logic [11:0] paddr_i,
  input logic [31:0] pwdata_i,
  input logic [ 3:0] pstrb_i,
  input logic [ 2:0] pprot_i,
  input logic        pready_i,
  input logic [31:0] prdata_i,
  input logic        pslverr_i
);
  logic setup_phase;
  logic access_phase;
  logic access_wait;
  logic access_done;

  assign setup_phase = psel_i && !penable_i;
  assign access_phase = psel_i && penable_i;
  assign access_wait = access_phase && !pready_i;
  assign access_done = access_phase && pready_i;

  // Counts printed at the end of the simulation
  longint unsigned transfers_done;
  longint unsigned transfers_err;
  longint unsigned wait_cycles;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfers_done <= 0;
      transfers_err <= 0;
      wait_cycles <= 0;
    end else begin
      if (access_done) transfers_done <= transfers_done + 1;
      if (access_done && pslverr_i) transfers_err <= transfers_err + 1;
      if (access_wait) wait_cycles <= wait_cycles + 1;
    end
  end

  final begin
    $display("ib_tb: APB4 checker: %0d transfers, %0d with PSLVERR, %0d wait cycles",
             transfers_done, transfers_err, wait_cycles);
  end

  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  a_psel_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(psel_i))
  else $error("APB4: PSEL unknown");

  a_ctrl_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i |-> !$isunknown(
    {penable_i, pwrite_i, paddr_i, pstrb_i, pprot_i}
  ))
  else $error("APB4: PENABLE, PWRITE, PADDR, PSTRB or PPROT unknown while PSEL");

  a_wdata_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (psel_i && pwrite_i) |-> !$isunknown(
    pwdata_i
  ))
  else $error("APB4: PWDATA unknown in a write");

  a_penable_needs_psel :
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i)
  else $error("APB4: PENABLE without PSEL");

  // The setup phase lasts one cycle and is followed by the access phase of the same transfer.
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_phase |=> access_phase && $stable(
    {pwrite_i, paddr_i, pstrb_i, pprot_i}
  ))
  else $error("APB4: setup phase not followed by its access phase");

  a_setup_wdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (setup_phase && pwrite_i) |=> $stable(
    pwdata_i
  ))
  else $error("APB4: PWDATA changed from the setup to the access phase");

  // While PREADY is low the transfer is extended with every control held.
  a_wait_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_wait |=> access_phase && $stable(
    {pwrite_i, paddr_i, pstrb_i, pprot_i}
  ))
  else $error("APB4: access phase not held, or controls changed, while PREADY was low");

  a_wait_wdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (access_wait && pwrite_i) |=> $stable(
    pwdata_i
  ))
  else $error("APB4: PWDATA changed while PREADY was low");

  // After the completing cycle the bus goes idle or starts the setup phase of the next transfer.
  a_done_then_idle_or_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_done |=> !penable_i)
  else $error("APB4: PENABLE held after the cycle that completed the transfer");

  a_read_strb_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (psel_i && !pwrite_i) |-> pstrb_i == 4'b0000)
  else $error("APB4: PSTRB not zero in a read transfer");

  a_pready_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) access_phase |-> !$isunknown(
    {pready_i, pslverr_i}
  ))
  else $error("APB4: PREADY or PSLVERR unknown in the access phase");

  a_slverr_with_pready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (access_phase && pslverr_i) |-> pready_i)
  else $error("APB4: PSLVERR high in an access-phase cycle without PREADY");

  a_rdata_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (access_done && !pwrite_i && !pslverr_i) |-> !$isunknown(
    prdata_i
  ))
  else $error("APB4: PRDATA unknown in a completed read");
endmodule
