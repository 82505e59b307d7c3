// ib_ras: return-address stack of Cfg.RasDepth entries, a circular buffer with a top pointer.
//
// top_o is the entry at the pointer (the predicted target of a return); ptr_o is the pointer.
// Both travel with every fetch block as the return-stack checkpoint. A push advances the
// pointer (modulo RasDepth, overwriting the oldest entry when full) and writes the return
// address there; a pop moves the pointer back; a push and a pop together (coroutine swap)
// keep the pointer and replace the top entry. restore_i first replaces the pointer by
// restore_ptr_i and, with restore_top_valid_i, makes restore_top_i the entry there (repair
// after a redirect or a frontend refetch: a wrong-path pop then push has overwritten that
// entry; written one cycle later, read from its register meanwhile); a restore never meets a
// push or pop. One operation a cycle; the new pointer and top are seen the next cycle.
// Entries reset to 0.
module ib_ras #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  localparam int unsigned PtrBits = (Cfg.RasDepth > 1) ? $clog2(Cfg.RasDepth) : 1
) (
  // Clock and reset
  input  logic                        clk_i,
  input  logic                        rst_ni,
  // Top of stack
  output ib_frontend_pkg::half_addr_t top_o,
  output logic [PtrBits-1:0]          ptr_o,
  // Checkpoint restore
  input  logic                        restore_i,
  input  logic [PtrBits-1:0]          restore_ptr_i,
  input  logic                        restore_top_valid_i,
  input  ib_frontend_pkg::half_addr_t restore_top_i,
  // Push, pop, or both
  input  logic                        push_i,
  input  ib_frontend_pkg::half_addr_t push_addr_i,
  input  logic                        pop_i
);
  import ib_frontend_pkg::*;

  localparam int unsigned Depth = Cfg.RasDepth;
  typedef logic [PtrBits-1:0] ptr_t;
  localparam ptr_t LastPtr = ptr_t'(Depth - 1);

  if (Depth < 1 || Depth > (1 << ib_pkg::RasPtrMaxBits)) begin : g_bad_depth
    $fatal(1, "ib_ras: RasDepth must be 1..%0d, is %0d", 1 << ib_pkg::RasPtrMaxBits, Depth);
  end

  function automatic ptr_t ptr_inc(ptr_t ptr);
    return (ptr == LastPtr) ? '0 : ptr + ptr_t'(1);
  endfunction

  function automatic ptr_t ptr_dec(ptr_t ptr);
    return (ptr == '0) ? LastPtr : ptr - ptr_t'(1);
  endfunction

  half_addr_t entry_q[Depth];
  ptr_t       ptr_q;
  ptr_t       ptr_d;
  ptr_t       write_ptr;
  logic       top_pend_q;       // the restored top entry waits in top_pend_data_q
  half_addr_t top_pend_data_q;

  // The restored top entry is written one cycle after its restore (the restore is a late
  // input; it loads one register instead of enabling every entry) and read from its register
  // until then: the pointer still names it in that cycle, since the restore loaded it.
  assign top_o = top_pend_q ? top_pend_data_q : entry_q[ptr_q];
  assign ptr_o = ptr_q;

  // Pointer: a restore loads it; a push alone advances, a pop alone moves back, both keep it.
  always_comb begin
    ptr_d = ptr_q;
    if (restore_i) begin
      ptr_d = restore_ptr_i;
    end else if (push_i && !pop_i) begin
      ptr_d = ptr_inc(ptr_q);
    end else if (pop_i && !push_i) begin
      ptr_d = ptr_dec(ptr_q);
    end
  end

  // A push writes the entry the pointer names after it: the next one, or the top for a swap.
  assign write_ptr = pop_i ? ptr_q : ptr_inc(ptr_q);

  // A push of the cycle after a restore takes precedence over the delayed top write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ptr_q <= '0;
      top_pend_q <= 1'b0;
      for (int unsigned i = 0; i < Depth; i++) begin
        entry_q[i] <= '0;
      end
    end else begin
      ptr_q <= ptr_d;
      top_pend_q <= restore_i && restore_top_valid_i;
      if (top_pend_q) begin
        entry_q[ptr_q] <= top_pend_data_q;
      end
      if (push_i) begin
        entry_q[write_ptr] <= push_addr_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (restore_i) begin
      top_pend_data_q <= restore_top_i;
    end
  end

`ifndef SYNTHESIS
  // A restore comes from a redirect or refetch, which predicts nothing in its cycle: the
  // only operations that meet it are none.
  a_restore_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restore_i |-> !push_i && !pop_i);
  // The pointer stays in range (a depth that is no power of two leaves codes unused).
  if ((1 << PtrBits) != Depth) begin : g_ptr_range
    a_ptr_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) ptr_q <= LastPtr);
  end
`endif

endmodule
