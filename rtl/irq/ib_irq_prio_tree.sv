// ib_irq_prio_tree: registered priority selection over the interrupt sources.
//
// Each source presents a key: its priority when it is eligible, 0 when not (priority 0 never
// interrupts). Stage 1 reduces each group of GroupSize sources to one candidate (the highest
// key, the lowest source number among equal keys) and registers it; stage 2 reduces the
// candidates the same way and registers the winner. Both stages are balanced binary trees of
// key compares, so no stage searches more than GroupSize (or Groups) entries.
// Latency: a key change is visible at win_*_o two cycles later. No handshakes.
module ib_irq_prio_tree #(
  parameter int unsigned Sources = 64,
  parameter int unsigned KeyBits = 3,
  parameter int unsigned IdBits = 6,
  parameter int unsigned GroupSize = 8
) (
  // Clock and reset
  input  logic                              clk_i,
  input  logic                              rst_ni,
  // Per-source key (0: not eligible)
  input  logic [Sources-1:0][KeyBits-1:0]   key_i,
  // Registered winner
  output logic                              win_valid_o,
  output logic [IdBits-1:0]                 win_id_o,
  output logic [KeyBits-1:0]                win_key_o
);
  localparam int unsigned Groups = (Sources + GroupSize - 1) / GroupSize;

  if (Sources < 1 || Sources > (1 << IdBits)) begin : g_bad_sources
    $fatal(1, "ib_irq_prio_tree: Sources must be 1..%0d, is %0d", 1 << IdBits, Sources);
  end
  if (GroupSize < 2 || (GroupSize & (GroupSize - 1)) != 0 || Groups > GroupSize) begin : g_bad_group
    $fatal(1, "ib_irq_prio_tree: GroupSize must be a power of two with Groups <= GroupSize");
  end

  typedef struct packed {
    logic [KeyBits-1:0] key;
    logic [IdBits-1:0]  id;
  } cand_t;

  // Balanced reduction of GroupSize candidates: the right one wins only with a higher key, so
  // among equal keys the lower index (the lower source number) wins.
  function automatic cand_t reduce(cand_t [GroupSize-1:0] in);
    cand_t [GroupSize-1:0] lvl;
    lvl = in;
    for (int unsigned w = GroupSize / 2; w >= 1; w = w / 2) begin
      for (int unsigned j = 0; j < w; j++) begin
        lvl[j] = (lvl[2*j+1].key > lvl[2*j].key) ? lvl[2*j+1] : lvl[2*j];
      end
    end
    return lvl[0];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 1: one candidate per group
  // ---------------------------------------------------------------------------------------------
  cand_t [Groups-1:0] grp_d;
  cand_t [Groups-1:0] grp_q;

  for (genvar g = 0; g < Groups; g++) begin : g_group
    cand_t [GroupSize-1:0] in;
    for (genvar k = 0; k < GroupSize; k++) begin : g_leaf
      if (g * GroupSize + k < Sources) begin : g_src
        assign in[k].key = key_i[g*GroupSize+k];
      end else begin : g_pad
        assign in[k].key = '0;
      end
      assign in[k].id = IdBits'(g * GroupSize + k);
    end
    assign grp_d[g] = reduce(in);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grp_q <= '0;
    end else begin
      grp_q <= grp_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: the winner of the group candidates
  // ---------------------------------------------------------------------------------------------
  cand_t [GroupSize-1:0] top_in;
  cand_t                 win_d;
  cand_t                 win_q;

  for (genvar g = 0; g < GroupSize; g++) begin : g_top
    if (g < Groups) begin : g_cand
      assign top_in[g] = grp_q[g];
    end else begin : g_pad
      assign top_in[g] = '0;
    end
  end
  assign win_d = reduce(top_in);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_q <= '0;
    end else begin
      win_q <= win_d;
    end
  end

  assign win_valid_o = (win_q.key != '0);
  assign win_id_o = win_q.id;
  assign win_key_o = win_q.key;

`ifndef SYNTHESIS
  a_win_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_valid_o |-> (32'(win_id_o) < Sources))
  else $error("ib_irq_prio_tree: winner outside the sources");
`endif

endmodule
