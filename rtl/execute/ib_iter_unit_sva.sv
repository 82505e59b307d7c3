// ib_iter_unit_sva: the concurrent assertions of the start, kill and ack handshake shared by the
// iterative units of execute (ib_div, ib_mul_iter), bound inside each of them.
//
// done_i and busy_i exclusive; start only while idle; idle after a kill; done and the result
// held until ack_i or a kill; busy for at most MaxLatency cycles; no unknown status, and no
// unknown result while done. Inputs only, no logic. Latency: none. Handshakes: the checked one.
module ib_iter_unit_sva #(
  parameter int unsigned MaxLatency = 20,
  parameter string       Unit = "ib_div"   // name in the messages
) (
  // Clock and reset
  input logic        clk_i,
  input logic        rst_ni,
  // The unit's handshake and status
  input logic        start_i,
  input logic        kill_i,
  input logic        ack_i,
  input logic        busy_i,
  input logic        done_i,
  input logic [31:0] result_i
);
  a_done_not_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> !busy_i)
  else $error("%s: done while busy", Unit);
  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_i && !done_i)
  else $error("%s: start while not idle", Unit);
  a_kill_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kill_i |=> !busy_i && !done_i)
  else $error("%s: not idle after kill", Unit);
  a_done_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_i && !ack_i && !kill_i |=> done_i && $stable(
    result_i
  ))
  else $error("%s: result dropped or changed before ack", Unit);
  a_latency_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
    busy_i
  ) |-> ##[1:MaxLatency] !busy_i)
  else $error("%s: operation exceeds the latency bound", Unit);
  a_status_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({busy_i, done_i}))
  else $error("%s: status unknown", Unit);
  a_result_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_i |-> !$isunknown(result_i))
  else $error("%s: result unknown while done", Unit);

endmodule
