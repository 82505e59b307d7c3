// ib_lsu_side: the load-store unit's record of started side effects and of the uncached read
// that a flush abandoned.
//
// Side effect (side_effect_q_o): set in the cycle after a peripheral or system-register access
// is issued, a device load is granted by the D-cache, or a DTCM SC write or AMO locked read is
// granted; cleared by the operation's answer or a flush. Each of these starts only with
// lsu_nonspec, which is low while a trap is taken or an entry is requested, so the flag is
// never late for an entry.
// Uncached read kept (doc/lsu.rst, "Uncached loads executed again"): a flush of an uncached
// load after its grant, with no buffered store on its word, records its address; the D-cache
// keeps that read's answer. The next uncached load of that address asks the D-cache for it
// (reuse_o, on its request) and is answered from it, at once or when the read's beat arrives.
// The record is cleared by the answer of an uncached load, by a fence or fence.i in the memory
// stage and by a store to its word entering the store buffer: after any of them the load reads
// the bus again.
// Latency: registers; reuse_o from registers only. Handshakes: none.
module ib_lsu_side (
  // ---------------------------------------------------------------- clock and reset
  input  logic                  clk_i,            // core clock
  input  logic                  rst_ni,           // asynchronous reset, active low
  // ---------------------------------------------------------------- memory-stage operation
  input  logic                  flush_i,          // the operation is flushed
  input  logic                  fire_i,           // the operation answers now
  input  ib_if_pkg::ib_lsu_op_e op_i,
  input  ib_if_pkg::ib_pma_e    pma_i,
  input  logic [31:0]           addr_i,
  input  logic                  dc_rsp_state_i,   // MEM_DC_RSP: a D-cache response is owed
  input  logic                  fence_state_i,    // MEM_FENCE or MEM_FENCEI
  input  logic                  fwd_hit_i,        // a buffered store covers part of its word
  input  logic                  store_enq_i,      // a store enters the store buffer now
  // ---------------------------------------------------------------- side-effect starts
  input  logic                  io_issue_i,       // peripheral or system-register issue
  input  logic                  dc_granted_i,     // memory-stage D-cache request granted
  input  logic                  tcm_locked_i,     // DTCM SC write or AMO locked read granted
  output logic                  side_effect_q_o,  // a started side effect (register)
  // ---------------------------------------------------------------- uncached read kept
  output logic                  reuse_o           // the D-cache request may take the kept read
);
  import ib_if_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Started side effect
  // ---------------------------------------------------------------------------------------------
  logic side_effect_q;
  logic device_load;   // the operation is a device load (its D-cache grant starts its read)

  assign device_load = (op_i == LSU_LOAD) && (pma_i == PMA_DEVICE);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_effect_q <= 1'b0;
    end else if (flush_i || fire_i) begin
      side_effect_q <= 1'b0;
    end else if (io_issue_i || (dc_granted_i && device_load) || tcm_locked_i) begin
      side_effect_q <= 1'b1;
    end
  end

  assign side_effect_q_o = side_effect_q;

  // ---------------------------------------------------------------------------------------------
  // Uncached read kept. Progress: an uncached load abandoned after its grant leaves its read to
  // complete in the D-cache, which keeps the answer; the load executed again takes that answer
  // (at once, or when the beat arrives) instead of a new read, so every attempt after the read
  // has completed is answered within the D-cache's lookup and answer cycles, and a stream of
  // interrupts cannot hold it back longer than any other load. The answer is read once on the
  // bus for that load; using it for the load executed again is the load performed before the
  // handler's instructions, which the memory model allows unless a fence or a store to the
  // same word by this hart lies between (those clear the record). Uncached memory is not
  // DTCM: no snoop sees another master's writes there, as for any load that read the bus.
  // ---------------------------------------------------------------------------------------------
  logic        uc_load;        // the operation is an uncached load
  logic        keep_set;       // a flush abandons it after its grant, with no store on its word
  logic        keep_clear;
  logic        keep_valid_q;
  logic [31:0] keep_addr_q;

  assign uc_load = (op_i == LSU_LOAD) && (pma_i == PMA_UNCACHED);
  assign keep_set = flush_i && uc_load && dc_rsp_state_i && !fwd_hit_i;
  assign keep_clear = (fire_i && uc_load && dc_rsp_state_i) || fence_state_i ||
                      (store_enq_i && (addr_i[31:2] == keep_addr_q[31:2])) ||
                      (flush_i && uc_load && dc_rsp_state_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      keep_valid_q <= 1'b0;
    end else if (keep_set) begin
      keep_valid_q <= 1'b1;
    end else if (keep_clear) begin
      keep_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (keep_set) begin
      keep_addr_q <= addr_i;
    end
  end

  assign reuse_o = keep_valid_q && uc_load && (addr_i == keep_addr_q);

`ifndef SYNTHESIS
  // A kept read is asked for only by an uncached load; a load abandoned is never answered.
  a_reuse_uncached :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reuse_o |-> uc_load && keep_valid_q)
  else $error("ib_lsu_side: a kept uncached read offered to another operation");
  a_keep_one_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) keep_set |-> !fire_i)
  else $error("ib_lsu_side: an uncached load kept and answered in one cycle");
`endif

endmodule
