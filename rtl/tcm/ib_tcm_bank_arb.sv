// ib_tcm_bank_arb: per-bank arbitration of one TCM between the fetch port, the core data port,
// the AXI-side port, the scrubber and the bank-internal writes, with starvation counters.
//
// Each requester asks for a set of banks (one bit per bank) and is granted all of them or
// none. The fetch, AXI-side and scrubber grants and the core's ownership of each bank
// (core_own_o) depend on registers and on those requesters' own requests only, never on the
// core's request of the same cycle, whose address comes late from the execute-stage adder:
// the core's request only selects among the banks it owns (core_gnt_o). Priority on a bank,
// highest first: the RMW write of the last cycle's partial write; the core with priority
// (its request on the bank was refused last cycle, or it is urgent, or starved after
// StarveLimit lost cycles); the correction write-back; the starved AXI side; the starved
// scrubber; the fetch; the AXI side; the scrubber; the core without priority, which owns a
// bank only when no other user takes it. A bank locked by the core (lock_i) takes no AXI-side
// or scrubber request; their counts go on. The write-back passes the core with priority only
// while a plain read is decoded on the bank (the correction register cannot overflow). A core
// request refused on a bank owns it in the next cycle unless an RMW write or that write-back
// takes it, so a request held stable waits at most two cycles. other_fetch_o/other_axi_o
// name, per bank, the one requester other than the core that may have it (neither: scrubber).
// Latency: combinational grants; counters and claims update at the clock edge.
// Handshakes: none.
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
  input  logic             core_valid_i,   // arrives late (execute-stage address)
  input  logic [Banks-1:0] core_mask_i,    // bank of the core word (one-hot), late
  input  logic             core_urgent_i,  // the core has priority on every bank (registers)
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
  output logic [Banks-1:0] core_own_o,     // banks free for the core's request this cycle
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
  bank_mask_t    core_claim_q;   // the core's request on the bank was refused last cycle
  bank_mask_t    core_claim_d;
  logic          core_prio_all;  // urgent or starved: priority on every bank
  bank_mask_t    core_prio;      // banks on which the core has priority (registers only)
  logic          axi_starved;
  logic          scrub_starved;

  bank_mask_t    fetch_req;      // request masks, zero without a valid request
  bank_mask_t    axi_req;
  bank_mask_t    scrub_req;
  bank_mask_t    axi_starved_req;
  bank_mask_t    scrub_starved_req;

  // The core's priority comes from registers (its claims and count) and from the urgent flag,
  // which the load-store unit sets from registers; the core's valid and bank are not used.
  assign core_prio_all = core_urgent_i || (core_count_q == StarvedCount);
  assign core_prio = core_claim_q | {Banks{core_prio_all}};
  assign axi_starved = axi_count_q == StarvedCount;
  assign scrub_starved = scrub_count_q == StarvedCount;

  assign fetch_req = (enable_i && fetch_valid_i) ? fetch_mask_i : '0;
  assign axi_req = (enable_i && axi_valid_i) ? axi_mask_i : '0;
  assign scrub_req = (enable_i && scrub_valid_i) ? scrub_mask_i : '0;
  assign axi_starved_req = axi_starved ? axi_req : '0;
  assign scrub_starved_req = scrub_starved ? scrub_req : '0;

  // ---------------------------------------------------------------- blocking masks
  bank_mask_t fetch_block;
  bank_mask_t axi_block;
  bank_mask_t scrub_block;
  bank_mask_t bank_busy;       // RMW write, correction register or core priority

  assign bank_busy = rmw_busy_i | wb_pending_i | core_prio;
  assign fetch_block = bank_busy | axi_starved_req | scrub_starved_req;

  always_comb begin
    if (axi_starved) begin
      axi_block = bank_busy | lock_i;
    end else begin
      axi_block = bank_busy | lock_i | scrub_starved_req | fetch_req;
    end
  end

  always_comb begin
    if (scrub_starved) begin
      scrub_block = bank_busy | lock_i | axi_starved_req;
    end else begin
      scrub_block = bank_busy | lock_i | fetch_req | axi_req;
    end
  end

  // ---------------------------------------------------------------- grants
  bank_mask_t other_used;  // banks granted to the fetch, the AXI side or the scrubber

  assign fetch_gnt_o = enable_i && fetch_valid_i && ((fetch_mask_i & fetch_block) == '0);
  assign axi_gnt_o = enable_i && axi_valid_i && ((axi_mask_i & axi_block) == '0);
  assign scrub_gnt_o = enable_i && scrub_valid_i && ((scrub_mask_i & scrub_block) == '0);

  // The correction write-back takes its bank unless an RMW write or the core with priority has
  // it; it passes the core when a plain read is decoded (the register may load again).
  assign wb_drain_o = enable_i ? (wb_pending_i & ~rmw_busy_i & ~(core_prio & ~plain_read_i)) :
                      '0;

  assign other_used = (fetch_gnt_o ? fetch_mask_i : '0) | (axi_gnt_o ? axi_mask_i : '0) |
                      (scrub_gnt_o ? scrub_mask_i : '0);
  assign core_own_o = enable_i ? (~rmw_busy_i & ~wb_drain_o & ~other_used) : '0;

  // The core's request enters here only: its bank selects among the banks it owns.
  assign core_gnt_o = core_valid_i && ((core_mask_i & core_own_o) != '0);

  // The requesters other than the core are ordered by their requests alone (starved AXI side,
  // starved scrubber, fetch, AXI side, scrubber), so the only one of them that can have a bank
  // is the highest that requests it.
  assign other_axi_o = axi_starved_req | (~scrub_starved_req & ~fetch_req & axi_req);
  assign other_fetch_o = ~axi_starved_req & ~scrub_starved_req & fetch_req;

  // ---------------------------------------------------------------- claims and counters
  // A refused core request claims its bank for the next cycle.
  assign core_claim_d = (enable_i && core_valid_i) ? (core_mask_i & ~core_own_o) : '0;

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
      core_claim_q <= '0;
    end else begin
      core_count_q <= count_next(core_count_q, enable_i && core_valid_i, core_gnt_o);
      axi_count_q <= count_next(axi_count_q, enable_i && axi_valid_i, axi_gnt_o);
      scrub_count_q <= count_next(scrub_count_q, enable_i && scrub_valid_i, scrub_gnt_o);
      core_claim_q <= core_claim_d;
    end
  end

`ifndef SYNTHESIS
  logic [4:0] grant_bank_users[Banks];
  bank_mask_t core_prio_block;      // banks on which the core with priority may lose
  logic       core_prio_free;       // the core's bank is free of them
  logic       core_has_prio;        // the core has priority on its bank
  logic       core_mask_onehot;
  logic       scrub_mask_onehot;

  assign core_prio_block = rmw_busy_i | (wb_pending_i & plain_read_i);
  assign core_prio_free = (core_mask_i & core_prio_block) == '0;
  assign core_has_prio = (core_mask_i & core_prio) != '0;
  assign core_mask_onehot = $onehot(core_mask_i);
  assign scrub_mask_onehot = $onehot(scrub_mask_i);

  for (genvar b = 0; b < Banks; b++) begin : g_check
    logic rmw_and_drain;
    logic own_and_other;

    assign grant_bank_users[b] = {
      core_gnt_o && core_mask_i[b],
      fetch_gnt_o && fetch_mask_i[b],
      axi_gnt_o && axi_mask_i[b],
      scrub_gnt_o && scrub_mask_i[b],
      wb_drain_o[b] || rmw_busy_i[b]
    };
    assign rmw_and_drain = wb_drain_o[b] && rmw_busy_i[b];
    assign own_and_other = core_own_o[b] && (other_used[b] || wb_drain_o[b] || rmw_busy_i[b]);

    // At most one user of a bank a cycle (the RMW write and the write-back never together);
    // a bank the core owns has no other user.
    a_bank_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_bank_users[b]));
    a_rmw_wb_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !rmw_and_drain);
    a_own_exclusive :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !own_and_other);
  end

  // The core with priority on its bank wins unless an RMW write or a passing write-back holds
  // it.
  a_core_prio_wins :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_i && core_valid_i && core_has_prio && core_prio_free |-> core_gnt_o);
  a_core_mask_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_valid_i |-> core_mask_onehot);
  a_scrub_mask_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scrub_valid_i |-> scrub_mask_onehot);
  a_core_gnt_enabled :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_gnt_o |-> enable_i);
`endif

endmodule
