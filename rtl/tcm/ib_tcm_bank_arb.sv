// ib_tcm_bank_arb: per-bank arbitration of one TCM between the fetch port, the core data port,
// the AXI-side port, the scrubber and the bank-internal writes, with starvation counters.
//
// Each requester asks for a set of banks (one bit per bank) and is granted all of them or
// none. Priority on a bank, highest first: the RMW write of the last cycle's partial write;
// the starved core; the correction write-back; the starved AXI side; the starved scrubber;
// the core; the fetch; the AXI side; the scrubber. A requester is starved after it has lost
// StarveLimit cycles in a row (the core also while core_urgent_i); a grant or a cycle without
// request clears its count. A bank locked by the core (lock_i: an AMO between its read and its
// write) takes no AXI-side or scrubber request, starved or not; their counts go on. The
// correction write-back yields to the starved core only when no plain read is decoded on the
// bank (so the one-entry correction register cannot overflow); the starved core then loses
// at most one more cycle, to an RMW write or that write-back, and waits at most
// StarveLimit + 1 cycles. The fetch has no counter: it yields only to the core, whose
// requests depend on fetched instructions, and to starved requesters, which are bounded.
// A requester is blocked by the requests (not the grants) of those above it; the core's
// request, which comes last (from the execute-stage address), enters every grant in the last
// gate. other_fetch_o/other_axi_o name, per bank, the one requester other than the core that
// may have the bank (from requests only; neither: the scrubber), for the bank's selects.
// Latency: combinational grants; counters update at the clock edge. Handshakes: none.
module ib_tcm_bank_arb #(
  parameter int unsigned Banks = 4,
  parameter int unsigned StarveLimit = 3
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic             clk_i,          // core clock
  input  logic             rst_ni,         // asynchronous reset, active low
  input  logic             enable_i,       // initializer done: grants allowed
  // ---------------------------------------------------------------- requests
  input  logic             fetch_valid_i,
  input  logic [Banks-1:0] fetch_mask_i,   // banks of the fetch block
  input  logic             core_valid_i,
  input  logic [Banks-1:0] core_mask_i,    // bank of the core word (one-hot)
  input  logic             core_urgent_i,  // the core request counts as starved now
  input  logic             axi_valid_i,
  input  logic [Banks-1:0] axi_mask_i,     // banks of the enabled words of the AXI beat
  input  logic             scrub_valid_i,
  input  logic [Banks-1:0] scrub_mask_i,   // bank of the scrubbed word (one-hot)
  input  logic [Banks-1:0] lock_i,         // banks locked by the core (register)
  // ---------------------------------------------------------------- bank state (registers)
  input  logic [Banks-1:0] rmw_busy_i,     // RMW write this cycle
  input  logic [Banks-1:0] wb_pending_i,   // correction register occupied
  input  logic [Banks-1:0] plain_read_i,   // plain read decoded this cycle
  // ---------------------------------------------------------------- grants
  output logic             fetch_gnt_o,
  output logic             core_gnt_o,
  output logic             axi_gnt_o,
  output logic             scrub_gnt_o,
  output logic [Banks-1:0] wb_drain_o,     // write the correction register back
  // ---------------------------------------------------------------- other requester per bank
  output logic [Banks-1:0] other_fetch_o,  // the fetch may have the bank
  output logic [Banks-1:0] other_axi_o     // the AXI side may have the bank
);
  localparam int unsigned CountBits = $clog2(StarveLimit + 1);

  typedef logic [Banks-1:0] bank_mask_t;
  typedef logic [CountBits-1:0] starve_count_t;

  localparam starve_count_t StarvedCount = starve_count_t'(StarveLimit);

  if (StarveLimit < 1) begin : g_bad_starve_limit
    $fatal(1, "ib_tcm_bank_arb: StarveLimit must be at least 1, is %0d", StarveLimit);
  end

  starve_count_t core_count_q;
  starve_count_t axi_count_q;
  starve_count_t scrub_count_q;
  logic          core_starved;
  logic          axi_starved;
  logic          scrub_starved;

  bank_mask_t    fetch_req;      // request masks, zero without a valid request
  bank_mask_t    core_req;
  bank_mask_t    axi_req;
  bank_mask_t    scrub_req;
  bank_mask_t    core_starved_req;
  bank_mask_t    axi_starved_req;
  bank_mask_t    scrub_starved_req;
  bank_mask_t    core_block;     // banks taken by requests above the core

  // An urgent core request (one that already waited behind another request of the port) is
  // starved from its first cycle; the flag comes from registers of the load-store unit.
  assign core_starved = (core_count_q == StarvedCount) || core_urgent_i;
  assign axi_starved = axi_count_q == StarvedCount;
  assign scrub_starved = scrub_count_q == StarvedCount;

  assign fetch_req = (enable_i && fetch_valid_i) ? fetch_mask_i : '0;
  assign core_req = (enable_i && core_valid_i) ? core_mask_i : '0;
  assign axi_req = (enable_i && axi_valid_i) ? axi_mask_i : '0;
  assign scrub_req = (enable_i && scrub_valid_i) ? scrub_mask_i : '0;
  assign core_starved_req = core_starved ? core_req : '0;
  assign axi_starved_req = axi_starved ? axi_req : '0;
  assign scrub_starved_req = scrub_starved ? scrub_req : '0;

  // ---------------------------------------------------------------- blocking masks
  // Each mask is split into the part from registers and from the other requesters (early)
  // and the part the core's request adds (late), so that the core enters every grant last.
  bank_mask_t fetch_block_early;
  bank_mask_t axi_block_early;
  bank_mask_t scrub_block_early;
  logic       axi_yields_core;    // the core's request blocks the AXI side
  logic       scrub_yields_core;  // the core's request blocks the scrubber
  logic       fetch_gnt_early;
  logic       axi_gnt_early;
  logic       scrub_gnt_early;

  always_comb begin
    if (core_starved) begin
      core_block = rmw_busy_i | (wb_pending_i & plain_read_i);
    end else begin
      core_block = rmw_busy_i | wb_pending_i | axi_starved_req | scrub_starved_req;
    end
  end

  assign fetch_block_early = rmw_busy_i | wb_pending_i | axi_starved_req | scrub_starved_req;

  always_comb begin
    if (axi_starved) begin
      axi_block_early = rmw_busy_i | wb_pending_i | lock_i;
      axi_yields_core = core_starved;
    end else begin
      axi_block_early = rmw_busy_i | wb_pending_i | lock_i | scrub_starved_req | fetch_req;
      axi_yields_core = 1'b1;
    end
  end

  always_comb begin
    if (scrub_starved) begin
      scrub_block_early = rmw_busy_i | wb_pending_i | lock_i | axi_starved_req;
      scrub_yields_core = core_starved;
    end else begin
      scrub_block_early = rmw_busy_i | wb_pending_i | lock_i | fetch_req | axi_req;
      scrub_yields_core = 1'b1;
    end
  end

  // ---------------------------------------------------------------- grants
  assign fetch_gnt_early = enable_i && fetch_valid_i &&
                           ((fetch_mask_i & fetch_block_early) == '0);
  assign axi_gnt_early = enable_i && axi_valid_i && ((axi_mask_i & axi_block_early) == '0);
  assign scrub_gnt_early = enable_i && scrub_valid_i &&
                           ((scrub_mask_i & scrub_block_early) == '0);

  assign core_gnt_o = enable_i && core_valid_i && ((core_mask_i & core_block) == '0);
  assign fetch_gnt_o = fetch_gnt_early && !(core_valid_i && ((fetch_mask_i & core_mask_i) != '0));
  assign axi_gnt_o = axi_gnt_early &&
                     !(axi_yields_core && core_valid_i && ((axi_mask_i & core_mask_i) != '0));
  assign scrub_gnt_o = scrub_gnt_early &&
                       !(scrub_yields_core && core_valid_i &&
                         ((scrub_mask_i & core_mask_i) != '0));

  // The requesters other than the core are ordered by their requests alone (starved AXI side,
  // starved scrubber, fetch, AXI side, scrubber), so the only one of them that can have a bank
  // is the highest that requests it.
  assign other_axi_o = axi_starved_req | (~scrub_starved_req & ~fetch_req & axi_req);
  assign other_fetch_o = ~axi_starved_req & ~scrub_starved_req & fetch_req;

  // The correction write-back takes its bank unless an RMW write or the starved core has it;
  // it passes the starved core when a plain read is decoded (the register may load again).
  assign wb_drain_o = enable_i ? (wb_pending_i & ~rmw_busy_i &
                                  ~(core_starved_req & ~plain_read_i)) : '0;

  // ---------------------------------------------------------------- starvation counters
  function automatic starve_count_t count_next(starve_count_t count, logic valid, logic gnt);
    if (!valid || gnt) begin
      return '0;
    end
    return (count == StarvedCount) ? count : count + starve_count_t'(1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_count_q <= '0;
      axi_count_q <= '0;
      scrub_count_q <= '0;
    end else begin
      core_count_q <= count_next(core_count_q, enable_i && core_valid_i, core_gnt_o);
      axi_count_q <= count_next(axi_count_q, enable_i && axi_valid_i, axi_gnt_o);
      scrub_count_q <= count_next(scrub_count_q, enable_i && scrub_valid_i, scrub_gnt_o);
    end
  end

`ifndef SYNTHESIS
  logic [4:0] grant_bank_users[Banks];
  bank_mask_t core_starved_block;   // banks on which the starved core may lose
  logic       core_starved_free;    // the starved core's bank is free of them
  logic       core_mask_onehot;
  logic       scrub_mask_onehot;

  assign core_starved_block = rmw_busy_i | (wb_pending_i & plain_read_i);
  assign core_starved_free = (core_mask_i & core_starved_block) == '0;
  assign core_mask_onehot = $onehot(core_mask_i);
  assign scrub_mask_onehot = $onehot(scrub_mask_i);

  for (genvar b = 0; b < Banks; b++) begin : g_check
    logic rmw_and_drain;

    assign grant_bank_users[b] = {
      core_gnt_o && core_mask_i[b],
      fetch_gnt_o && fetch_mask_i[b],
      axi_gnt_o && axi_mask_i[b],
      scrub_gnt_o && scrub_mask_i[b],
      wb_drain_o[b] || rmw_busy_i[b]
    };
    assign rmw_and_drain = wb_drain_o[b] && rmw_busy_i[b];

    // At most one user of a bank a cycle (the RMW write and the write-back never together).
    a_bank_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_bank_users[b]));
    a_rmw_wb_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rmw_and_drain);
  end

  // The starved core wins unless an RMW write or a passing write-back holds its bank.
  a_core_starved_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && core_valid_i && core_starved && core_starved_free |-> core_gnt_o);
  a_core_mask_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_valid_i |-> core_mask_onehot);
  a_scrub_mask_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_valid_i |-> scrub_mask_onehot);
`endif

endmodule
