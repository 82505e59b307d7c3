// ib_lsu_port_sel: selection of the load-store unit's requests on the ITCM and DTCM data ports.
//
// Each port has these requesters, highest priority first: a locked drain (a forced drain that
// was presented and refused; it keeps the port until granted), the memory-stage operation
// (load retry, LR, AMO read, SC or AMO write), a forced drain (the committed store-buffer head
// has waited DrainForceWait cycles), the drain of the committed head while no load is in
// execute (ex_live_i), and the execute-stage load (an aligned load or LR in execute whose
// address has the port's TCM nibble). The execute-stage load is speculative: it is presented
// from the address alone, whether or not it leaves execute in this cycle, and the memory stage
// decides whether the word is used. Every other request, and which of them is presented, comes
// from registers: the execute-stage load enters the valid in one gate after the nibble
// compare and the address in a multiplexer selected from registers. A request from a forced
// or locked drain, and the memory-stage retry of a load that gave its port to one, is urgent.
// The read of an AMO carries lock (mem_lock_i).
// Latency: combinational; the drain's wait counter and lock update at the clock edge.
// Handshakes: valid/ready per port; a request not granted is presented again unchanged, except
// an execute-stage load that did not leave execute, a drain (a load may take its port), a
// request of a flushed operation and an SC write that may no longer happen (mem_write_ok_i).
module ib_lsu_port_sel #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type tcm_req_t = ib_if_pkg::ib_tcm_req_t,
  localparam int unsigned NumPorts = 2  // index 0: ITCM, 1: DTCM
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                     clk_i,            // core clock
  input  logic                     rst_ni,           // asynchronous reset, active low
  input  logic                     tcm_init_done_i,  // TCMs initialized: wait bounds apply
  input  logic                     flush_i,          // the memory-stage operation is killed
  // ---------------------------------------------------------------- execute-stage load
  input  logic                     ex_live_i,        // a load or LR is in execute (registers)
  input  logic                     ex_valid_i,       // and it is aligned
  input  logic                     ex_move_i,        // it moves to memory now (assertions)
  input  logic [NumPorts-1:0]      ex_nibble_i,      // its address has the port's nibble
  input  logic [29:0]              ex_word_i,        // its word address (from the adder)
  output logic                     ex_presented_o,   // it requests a port now
  output logic                     ex_granted_o,     // and is granted
  output logic                     ex_drain_first_o, // its port went to a forced drain
  // ---------------------------------------------------------------- memory-stage operation
  input  logic                     mem_read_i,       // load retry, LR or AMO read state
  input  logic                     mem_write_i,      // SC or AMO write state
  input  logic                     mem_write_ok_i,   // the write may be performed now
  input  logic                     mem_dtcm_i,       // its port: DTCM, else ITCM
  input  logic [29:0]              mem_word_i,
  input  logic [31:0]              mem_wdata_i,      // SC data or new AMO word
  input  logic                     mem_urgent_i,     // a load that gave its port to a drain
  input  logic                     mem_lock_i,       // the read of a locked RMW (AMO)
  output logic                     mem_granted_o,
  // ---------------------------------------------------------------- store-buffer head
  input  logic                     drain_valid_i,    // committed head
  input  logic                     drain_itcm_i,
  input  logic [29:0]              drain_word_i,
  input  logic [3:0]               drain_be_i,
  input  logic [31:0]              drain_data_i,
  output logic                     drain_ready_o,    // the head is granted
  // ---------------------------------------------------------------- TCM data ports
  output logic [NumPorts-1:0]      port_valid_o,
  output tcm_req_t [NumPorts-1:0]  port_req_o,
  input  logic [NumPorts-1:0]      port_ready_i
);
  localparam int unsigned PortItcm = 0;
  localparam int unsigned PortDtcm = 1;

  // Cycles the committed head may wait before it is taken before execute-stage loads: four
  // times the TCM's wait bound, so that forced drains stay rare under long runs of loads.
  localparam int unsigned TcmWaitMax = Cfg.TcmStarveLimit + 1;
  localparam int unsigned DrainForceWait = 4 * TcmWaitMax;
  localparam int unsigned DrainWaitBits = $clog2(DrainForceWait + 1);

  typedef logic [DrainWaitBits-1:0] drain_wait_t;

  logic [NumPorts-1:0] mem_wants;      // memory-stage operation requests the port
  logic [NumPorts-1:0] mem_holds;      // memory-stage operation is in a port state
  logic [NumPorts-1:0] drain_wants;    // store-buffer head targets the port
  logic [NumPorts-1:0] drain_first;    // the head is taken before the execute-stage load
  logic [NumPorts-1:0] ex_ok;          // the execute-stage load may take the port
  logic [NumPorts-1:0] sel_mem;
  logic [NumPorts-1:0] sel_ex;
  logic [NumPorts-1:0] sel_drain;
  logic [NumPorts-1:0] base_valid;     // the port's request without the execute-stage load
  tcm_req_t            base_req[NumPorts];
  tcm_req_t            mem_req;
  tcm_req_t            drain_req;
  drain_wait_t         drain_wait_q;   // cycles the committed head has waited
  drain_wait_t         drain_wait_d;
  logic                drain_force_q;  // drain_wait_q is at DrainForceWait
  logic                drain_force_d;
  logic                drain_lock_q;   // the head is held on its port until granted
  logic                drain_lock_d;

  if (Cfg.TcmStarveLimit < 1) begin : g_bad_starve
    $fatal(1, "ib_lsu_port_sel: Cfg.TcmStarveLimit must be at least 1, is %0d", Cfg.TcmStarveLimit);
  end

  // ---------------------------------------------------------------- requests from registers
  always_comb begin
    mem_req = '0;
    mem_req.addr = {mem_word_i, 2'b00};
    mem_req.we = mem_write_i;
    mem_req.be = 4'b1111;
    mem_req.wdata = mem_wdata_i;
    mem_req.urgent = mem_urgent_i;
    mem_req.lock = mem_lock_i;

    drain_req = '0;
    drain_req.addr = {drain_word_i, 2'b00};
    drain_req.we = 1'b1;
    drain_req.be = drain_be_i;
    drain_req.wdata = drain_data_i;
  end

  // Everything but sel_ex is a register or a function of registers and of lsu_nonspec_i (in
  // mem_write_ok_i): the execute-stage load joins the valid in one gate after the nibble
  // compare; which request is presented is decided without it. A drain that is not forced
  // waits while a load is in execute, so that it never depends on that load's address.
  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      mem_holds[p] = (mem_dtcm_i == (p == PortDtcm)) && (mem_read_i || mem_write_i);
      mem_wants[p] = mem_holds[p] && (mem_read_i || mem_write_ok_i);
      drain_wants[p] = drain_valid_i && (drain_itcm_i == (p == PortItcm));
      drain_first[p] = drain_wants[p] && (drain_force_q || drain_lock_q);
      sel_mem[p] = mem_wants[p] && !(drain_wants[p] && drain_lock_q);
      sel_drain[p] = !sel_mem[p] && drain_wants[p] && (drain_first[p] || !ex_live_i);
      ex_ok[p] = ex_valid_i && !mem_holds[p] && !drain_first[p];
      base_valid[p] = sel_mem[p] || sel_drain[p];
      base_req[p] = sel_mem[p] ? mem_req : drain_req;
      // A forced or locked drain is urgent; an execute-stage load never is.
      base_req[p].urgent = sel_mem[p] ? mem_urgent_i : drain_first[p];
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      sel_ex[p] = ex_ok[p] && ex_nibble_i[p];
      port_valid_o[p] = base_valid[p] || sel_ex[p];
      port_req_o[p] = '0;
      if (base_valid[p]) begin
        port_req_o[p] = base_req[p];
      end else begin
        port_req_o[p].addr = {ex_word_i, 2'b00};
      end
    end
  end

  assign ex_presented_o = (sel_ex != '0);
  assign ex_granted_o = ((sel_ex & port_ready_i) != '0);
  assign ex_drain_first_o = ex_valid_i && ((ex_nibble_i & ~mem_holds & drain_first) != '0);
  assign mem_granted_o = ((sel_mem & port_ready_i) != '0);
  assign drain_ready_o = ((sel_drain & port_ready_i) != '0);

  // ---------------------------------------------------------------- drain wait and lock
  // Wait of the committed head: counts every cycle it is not granted, whether a load had its
  // port or the TCM refused it (saturating). The lock starts only in a cycle in which the
  // forced drain itself was presented and refused, so it never passes a presented load.
  always_comb begin
    drain_wait_d = drain_wait_q;
    if (!drain_valid_i || drain_ready_o) begin
      drain_wait_d = '0;
    end else if (drain_wait_q != drain_wait_t'(DrainForceWait)) begin
      drain_wait_d = drain_wait_q + drain_wait_t'(1);
    end
    drain_force_d = (drain_wait_d == drain_wait_t'(DrainForceWait));
    drain_lock_d = drain_valid_i && !drain_ready_o &&
                   (drain_lock_q || ((sel_drain != '0) && drain_force_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_wait_q <= '0;
      drain_force_q <= 1'b0;
      drain_lock_q <= 1'b0;
    end else begin
      drain_wait_q <= drain_wait_d;
      drain_force_q <= drain_force_d;
      drain_lock_q <= drain_lock_d;
    end
  end

`ifndef SYNTHESIS
  // A request that is not granted is presented again unchanged (address and kind; the write
  // data and byte enables of a write), except when a flush kills its operation, an SC or AMO
  // write is withdrawn or the request is a drain: a load may take the port from a drain, and
  // the drain is presented again when the port is free of loads.
  logic [NumPorts-1:0][68:0] port_key;  // the fields a waiting request keeps

  always_comb begin
    for (int unsigned p = 0; p < NumPorts; p++) begin
      port_key[p] = {
        port_req_o[p].addr,
        port_req_o[p].we,
        port_req_o[p].we ? {port_req_o[p].be, port_req_o[p].wdata} : 36'h0
      };
    end
  end

  for (genvar p = 0; p < NumPorts; p++) begin : g_port_assert
    a_tcm_req_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_valid_o[p] && !port_ready_i[p] && !sel_drain[p] && !flush_i &&
      !(sel_mem[p] && mem_write_i) && !(sel_ex[p] && !ex_move_i)
      |=> port_valid_o[p] && $stable(
      port_key[p]
    ));
    a_drain_stable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      sel_drain[p] && !port_ready_i[p]
      |=> sel_mem[p] || ex_live_i || (sel_drain[p] && $stable(
      port_key[p]
    )));
    // The execute-stage load is presented only on a port without a registered request.
    a_ex_alone :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sel_ex[p] |-> !base_valid[p]);
    a_tcm_one_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {sel_mem[p], sel_ex[p], sel_drain[p]}
    ));
    a_tcm_req_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) port_valid_o[p] |-> !$isunknown(
      {port_req_o[p].addr, port_req_o[p].we, port_req_o[p].urgent}
    ));
    // Only a forced or locked drain and a memory-stage load are urgent.
    a_urgent_source :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      port_valid_o[p] && port_req_o[p].urgent |-> (sel_drain[p] && drain_first[p]) ||
                                                  (sel_mem[p] && mem_read_i));
  end

  // A locked drain has its port and keeps it until granted: as a request held stable it is
  // granted within the TCM's wait bound. The committed head is granted at the latest
  // DrainWaitMax cycles after it became the head: DrainForceWait cycles until it is forced,
  // a presented load's wait bound and one cycle until it is presented, the TCM's bound then.
  // The bounds apply to initialized TCMs: while an initializer runs every request waits.
  localparam int unsigned DrainWaitMax = DrainForceWait + 2 * TcmWaitMax + 1;
  int unsigned lock_cycles_q;
  int unsigned head_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_cycles_q <= 0;
      head_wait_q <= 0;
    end else if (!tcm_init_done_i) begin
      lock_cycles_q <= 0;
      head_wait_q <= 0;
    end else begin
      lock_cycles_q <= (drain_lock_q && !drain_ready_o) ? lock_cycles_q + 1 : 0;
      head_wait_q <= (drain_valid_i && !drain_ready_o) ? head_wait_q + 1 : 0;
    end
  end

  a_drain_lock_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_lock_q |-> (sel_drain != '0));
  a_drain_lock_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_cycles_q <= TcmWaitMax);
  a_drain_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_wait_q <= DrainWaitMax);
`endif

endmodule
