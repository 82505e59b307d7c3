// ib_tcm_bank_arb_formal: proof harness of ib_tcm_bank_arb (SymbiYosys,
// dv/formal/ib_tcm_bank_arb.sby): the core's wait bound on a TCM bank.
//
// Free inputs drive an ib_tcm_bank_arb of Banks banks and StarveLimit as ib_tcm instantiates
// it (ftl: 4 banks, channel: 2, both with a limit of 3). The bank state it reads is modelled
// from the grants, as ib_tcm_bank makes it, with every free choice the banks leave open: an RMW
// write in the cycle after any grant on the bank (rmw_busy), a plain read decoded in the cycle
// after a granted read (plain_read), a correction register loaded by any decoded plain read
// and emptied by its write-back or by a write to its row (wb_pending). The fetch, AXI-side and
// scrubber requests and the lock are free. The core holds a refused request, on the same
// bank, until it is granted (the load-store unit's valid/ready rule); the enable (initializer
// done) stays high once high. Proved: a core request refused in two consecutive cycles is
// granted in the third (the specification's bound is four cycles), the one-bank-one-user
// rule, and that a fetch, AXI-side or scrubber grant lies on banks other_fetch_o/other_axi_o
// name for it. The covers reach a core request granted after two refusals, and the AXI side and the
// scrubber winning a bank through their starvation counters. Each property is one clocked
// expression, as the proof front end requires; the same properties follow as concurrent SVA.
module ib_tcm_bank_arb_formal #(
  parameter int unsigned Banks = 4,
  parameter int unsigned StarveLimit = 3
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic             enable_i,        // initializer done, once high kept high here
  input logic             fetch_valid_i,
  input logic [Banks-1:0] fetch_mask_i,
  input logic             core_new_valid_i,  // a new core request when none is held
  input logic [Banks-1:0] core_new_bank_i,   // its bank, as a mask (lowest set bit taken)
  input logic             core_urgent_i,
  input logic             axi_valid_i,
  input logic [Banks-1:0] axi_mask_i,
  input logic             scrub_valid_i,
  input logic [Banks-1:0] scrub_bank_i,      // the scrubbed word's bank (lowest set bit)
  input logic [Banks-1:0] lock_i,
  input logic [Banks-1:0] rmw_i,             // per bank: this cycle's grant is an RMW write
  input logic [Banks-1:0] plain_i,           // per bank: this cycle's grant is a plain read
  input logic [Banks-1:0] single_i,          // per bank: the decoded plain read has one error
  input logic [Banks-1:0] drop_i             // per bank: a write drops the correction register
);
  localparam int unsigned WaitBound = 2;  // refused cycles of a held core request
  localparam int unsigned CountBits = $clog2(StarveLimit + 1);

  typedef logic [Banks-1:0] bank_mask_t;
  typedef logic [1:0] wait_t;

  // verilog_format: off  (keeps the properties laid out by hand)
  logic init_q = 1'b1;
  always_ff @(posedge clk_i) init_q <= 1'b0;
  a_start_in_reset : assume property (@(posedge clk_i) !init_q || !rst_ni);
  // verilog_format: on

  // Lowest set bit of a mask: x & -x (one-hot or zero).
  function automatic bank_mask_t lowest(bank_mask_t m);
    return m & (~m + bank_mask_t'(1));
  endfunction

  // ---------------------------------------------------------------- requests
  logic       enable_q;
  logic       enable;
  logic       core_hold_q;     // a core request was refused last cycle: it is held
  bank_mask_t core_hold_mask_q;
  logic       core_valid;
  bank_mask_t core_mask;
  bank_mask_t scrub_mask;
  logic       scrub_valid;

  assign enable = enable_q || enable_i;
  assign core_valid = core_hold_q || (core_new_valid_i && core_new_bank_i != '0);
  assign core_mask = core_hold_q ? core_hold_mask_q : lowest(core_new_bank_i);
  assign scrub_mask = lowest(scrub_bank_i);
  assign scrub_valid = scrub_valid_i && scrub_mask != '0;

  // ---------------------------------------------------------------- bank state model
  logic       fetch_gnt;
  logic       core_gnt;
  logic       axi_gnt;
  logic       scrub_gnt;
  bank_mask_t core_own;
  bank_mask_t wb_drain;
  bank_mask_t other_fetch;
  bank_mask_t other_axi;
  bank_mask_t granted;         // banks read or written by a requester this cycle
  bank_mask_t rmw_busy_q;
  bank_mask_t plain_read_q;
  bank_mask_t wb_pending_q;

  assign granted = (fetch_gnt ? fetch_mask_i : '0) | (core_gnt ? core_mask : '0) |
                   (axi_gnt ? axi_mask_i : '0) | (scrub_gnt ? scrub_mask : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      core_hold_q <= 1'b0;
      core_hold_mask_q <= '0;
      rmw_busy_q <= '0;
      plain_read_q <= '0;
      wb_pending_q <= '0;
    end else begin
      enable_q <= enable;
      core_hold_q <= core_valid && !core_gnt;
      core_hold_mask_q <= core_mask;
      rmw_busy_q <= granted & rmw_i;
      plain_read_q <= granted & plain_i & ~rmw_i;
      wb_pending_q <= (plain_read_q & single_i) | (wb_pending_q & ~wb_drain & ~drop_i);
    end
  end

  ib_tcm_bank_arb #(
    .Banks      (Banks),
    .StarveLimit(StarveLimit)
  ) u_dut (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (enable),
    .fetch_valid_i(fetch_valid_i),
    .fetch_mask_i (fetch_mask_i),
    .core_valid_i (core_valid),
    .core_mask_i  (core_mask),
    .core_urgent_i(core_urgent_i),
    .axi_valid_i  (axi_valid_i),
    .axi_mask_i   (axi_mask_i),
    .scrub_valid_i(scrub_valid),
    .scrub_mask_i (scrub_mask),
    .lock_i       (lock_i),
    .rmw_busy_i   (rmw_busy_q),
    .wb_pending_i (wb_pending_q),
    .plain_read_i (plain_read_q),
    .fetch_gnt_o  (fetch_gnt),
    .core_gnt_o   (core_gnt),
    .axi_gnt_o    (axi_gnt),
    .scrub_gnt_o  (scrub_gnt),
    .core_own_o   (core_own),
    .wb_drain_o   (wb_drain),
    .other_fetch_o(other_fetch),
    .other_axi_o  (other_axi)
  );

  // ---------------------------------------------------------------- wait counters
  wait_t                core_wait_q;   // consecutive refused cycles of the core's request
  logic [CountBits-1:0] axi_wait_q;    // consecutive refused cycles of the AXI side
  logic [CountBits-1:0] scrub_wait_q;
  logic                 core_refused;

  assign core_refused = enable && core_valid && !core_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_wait_q <= '0;
      axi_wait_q <= '0;
      scrub_wait_q <= '0;
    end else begin
      core_wait_q <= !core_refused ? '0 : (core_wait_q == wait_t'(3)) ? core_wait_q :
                     core_wait_q + wait_t'(1);
      axi_wait_q <= (!enable || !axi_valid_i || axi_gnt) ? '0 :
                    (axi_wait_q == CountBits'(StarveLimit)) ? axi_wait_q :
                    axi_wait_q + CountBits'(1);
      scrub_wait_q <= (!enable || !scrub_valid || scrub_gnt) ? '0 :
                      (scrub_wait_q == CountBits'(StarveLimit)) ? scrub_wait_q :
                      scrub_wait_q + CountBits'(1);
    end
  end

  // One user per bank: the core, the fetch, the AXI side, the scrubber, the write-back or the
  // RMW write.
  logic [Banks-1:0] bank_shared;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      automatic int unsigned users = 0;
      users += int'(core_gnt && core_mask[b]);
      users += int'(fetch_gnt && fetch_mask_i[b]);
      users += int'(axi_gnt && axi_mask_i[b]);
      users += int'(scrub_gnt && scrub_mask[b]);
      users += int'(wb_drain[b]);
      users += int'(rmw_busy_q[b]);
      bank_shared[b] = users > 1;
    end
  end

  // ---------------------------------------------------------------- properties
  // verilog_format: off  (keeps the properties laid out by hand)
  a_core_wait_bound : assert property (@(posedge clk_i) !rst_ni ||
                                       core_wait_q <= wait_t'(WaitBound));
  a_core_third_cycle : assert property (@(posedge clk_i) !rst_ni ||
                                        core_wait_q != wait_t'(WaitBound) || !core_valid ||
                                        core_gnt);
  a_bank_one_user : assert property (@(posedge clk_i) !rst_ni || bank_shared == '0);
  a_core_gnt_owned : assert property (@(posedge clk_i) !rst_ni || !core_gnt ||
                                      (core_mask & core_own) != '0);
  a_other_fetch : assert property (@(posedge clk_i) !rst_ni || !fetch_gnt ||
                                   (fetch_mask_i & ~other_fetch) == '0);
  a_other_axi : assert property (@(posedge clk_i) !rst_ni || !axi_gnt ||
                                 (axi_mask_i & ~other_axi) == '0);
  a_other_scrub : assert property (@(posedge clk_i) !rst_ni || !scrub_gnt ||
                                   (scrub_mask & (other_fetch | other_axi)) == '0);

  // ---------------------------------------------------------------- covers
  c_core_two_refusals : cover property (@(posedge clk_i) rst_ni &&
                                        core_wait_q == wait_t'(WaitBound) && core_gnt);
  c_core_rmw_refusal : cover property (@(posedge clk_i) rst_ni && core_wait_q == wait_t'(1) &&
                                       core_valid && (core_mask & rmw_busy_q) != '0);
  c_axi_starved_wins : cover property (@(posedge clk_i) rst_ni &&
                                       axi_wait_q == CountBits'(StarveLimit) && axi_gnt &&
                                       fetch_valid_i && (fetch_mask_i & axi_mask_i) != '0);
  c_scrub_starved_wins : cover property (@(posedge clk_i) rst_ni &&
                                         scrub_wait_q == CountBits'(StarveLimit) && scrub_gnt &&
                                         fetch_valid_i && (fetch_mask_i & scrub_mask) != '0);
  // verilog_format: on

  // ---------------------------------------------------------------- the same, as concurrent SVA
  // Run in simulation by dv/formal/tb_formal_sim.sv; the proof reads with -DSYNTHESIS.
`ifndef SYNTHESIS
  // verilog_format: off  (keeps the properties laid out by hand)
  s_core_wait_bound : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       core_refused ##1 core_refused |=> core_gnt);
  s_bank_one_user : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                     bank_shared == '0);
  s_core_gnt_owned : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      core_gnt |-> (core_mask & core_own) != '0);
  s_other_fetch : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   fetch_gnt |-> (fetch_mask_i & ~other_fetch) == '0);
  s_other_axi : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 axi_gnt |-> (axi_mask_i & ~other_axi) == '0);
  s_other_scrub : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   scrub_gnt |-> (scrub_mask & (other_fetch | other_axi)) == '0);
  // verilog_format: on
`endif

endmodule
