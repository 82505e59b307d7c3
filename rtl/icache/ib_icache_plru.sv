// ib_icache_plru: tree pseudo-LRU replacement state of the I-cache, Ways - 1 bits per set.
//
// Node bits form a heap (node 1 the root, children 2n and 2n+1); each bit points to the half
// that holds the next victim (0 the lower ways, 1 the upper ways). An access (a hit answered
// from the arrays, or a line written by a refill) turns every node on the way's path away
// from it. The state is in flops (at most 4,096 bits) and resets to zero. The victim of a set
// is read combinationally. One update a cycle: the request (set, way) is registered, then the
// nodes on the way's path are written with per-bit enables (no read of the old state), so no
// path runs from the tag compare into the state flops.
// Latency: the update is visible two cycles after its request. Handshakes: none.
module ib_icache_plru #(
  parameter int unsigned  Sets = 256,
  parameter int unsigned  Ways = 4,
  localparam int unsigned SetBits = $clog2(Sets),
  localparam int unsigned WaysBits = (Ways > 1) ? $clog2(Ways) : 1
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  // Victim of one set
  input  logic [SetBits-1:0]  rd_set_i,
  output logic [WaysBits-1:0] victim_o,
  // Access to one way of one set
  input  logic                upd_valid_i,
  input  logic [SetBits-1:0]  upd_set_i,
  input  logic [WaysBits-1:0] upd_way_i
);
  if (Ways != 1 && Ways != 2 && Ways != 4) begin : g_bad_ways
    $fatal(1, "ib_icache_plru: Ways must be 1, 2 or 4, is %0d", Ways);
  end
  if ((Ways - 1) * Sets > 4096) begin : g_bad_size
    $fatal(1, "ib_icache_plru: %0d state bits exceed the flop limit", (Ways - 1) * Sets);
  end

  if (Ways == 1) begin : g_direct
    assign victim_o = '0;
    logic unused;
    assign unused = ^{clk_i, rst_ni, rd_set_i, upd_valid_i, upd_set_i, upd_way_i};
  end else begin : g_tree
    localparam int unsigned Nodes = Ways - 1;
    logic [Nodes:1]      state_q[Sets];
    logic [Nodes:1]      rd_state;
    logic                upd_valid_q;
    logic [SetBits-1:0]  upd_set_q;
    logic [WaysBits-1:0] upd_way_q;
    logic [Nodes:1]      path_en;      // nodes on the registered way's path
    logic [Nodes:1]      path_val;     // their new values: away from the way

    assign rd_state = state_q[rd_set_i];

    // Walk from the root: at each level follow the node's bit.
    always_comb begin
      int unsigned node;
      node = 1;
      for (int unsigned lvl = 0; lvl < WaysBits; lvl++) begin
        node = 2 * node + 32'(rd_state[node]);
      end
      victim_o = WaysBits'(node - Ways);
    end

    // Point every node on the accessed way's path to the other half.
    always_comb begin
      int unsigned node;
      logic        bit_val;
      path_en = '0;
      path_val = '0;
      node = 1;
      for (int unsigned lvl = 0; lvl < WaysBits; lvl++) begin
        bit_val = upd_way_q[WaysBits-1-lvl];
        path_en[node] = 1'b1;
        path_val[node] = !bit_val;
        node = 2 * node + 32'(bit_val);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        upd_valid_q <= 1'b0;
      end else begin
        upd_valid_q <= upd_valid_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (upd_valid_i) begin
        upd_set_q <= upd_set_i;
        upd_way_q <= upd_way_i;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        for (int unsigned s = 0; s < Sets; s++) begin
          state_q[s] <= '0;
        end
      end else begin
        for (int unsigned n = 1; n <= Nodes; n++) begin
          if (upd_valid_q && path_en[n]) begin
            state_q[upd_set_q][n] <= path_val[n];
          end
        end
      end
    end

`ifndef SYNTHESIS
    // verilog_format: off  (keeps the assertions laid out by hand)
    // A way just accessed is not the next victim of its set.
    a_not_victim : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    upd_valid_i ##2 rd_set_i == $past(upd_set_i, 2)
                                    |-> victim_o != $past(upd_way_i, 2));
    // verilog_format: on
`endif
  end

endmodule
