// ib_trace_ingress: the trace encoder's input stage from the core's retire port.
//
// Registers both slots of the retire port (ib_retire_t, program order, slot 0 first) and turns
// each record into a trace element: a retired instruction with its type (conditional branch,
// uninferable discontinuity or other), address, next sequential address, size and privilege,
// or a trap record (exception or interrupt) with its cause, tval and the address it was taken
// at. Each element is qualified when tracing is enabled and the address and privilege filter
// admits it (a trap record is qualified when tracing is enabled).
// Latency: one cycle from the retire port to elem_o. Handshakes: none; every retirement is
// taken (the core never waits for trace).
module ib_trace_ingress #(
  parameter type retire_t = ib_if_pkg::ib_retire_t
) (
  // Clock and reset
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // Retire port of the core, both slots
  input  retire_t [1:0]             retire_i,
  // Qualification, from the registers
  input  logic                      tracing_i,      // encoder active, enabled, tracing
  input  logic                      flt_enable_i,   // filter 0 applies
  input  logic                      flt_priv_en_i,  // filter 0 matches privilege
  input  logic [3:0]                flt_priv_mask_i,  // bit p admits privilege p
  input  logic                      flt_addr_en_i,  // filter 0 matches the address range
  input  logic [31:0]               flt_addr_lo_i,  // lowest admitted address
  input  logic [31:0]               flt_addr_hi_i,  // highest admitted address
  // Trace elements, program order
  output ib_trace_pkg::trace_elem_t [1:0] elem_o
);
  import ib_trace_pkg::*;

  localparam logic [31:0] InsnMret = 32'h3020_0073;
  localparam logic [31:0] InsnMnret = 32'h7020_0073;
  localparam logic [31:0] InsnDret = 32'h7b20_0073;
  localparam logic [6:0] OpBranch = 7'b110_0011;
  localparam logic [6:0] OpJalr = 7'b110_0111;

  // Control-transfer type of an instruction from its bits (RV32IC).
  function automatic itype_e itype_of(logic [31:0] raw, logic rvc);
    itype_e t;
    t = ItypeOther;
    if (!rvc) begin
      if (raw[6:0] == OpBranch) begin
        t = ItypeBranch;
      end else if (raw[6:0] == OpJalr) begin
        t = ItypeUpdisc;
      end else if (raw == InsnMret || raw == InsnMnret || raw == InsnDret) begin
        t = ItypeUpdisc;
      end
    end else begin
      // c.beqz, c.bnez: quadrant 1, funct3 110 and 111
      if (raw[1:0] == 2'b01 && raw[15:14] == 2'b11) begin
        t = ItypeBranch;
      end
      // c.jr, c.jalr: quadrant 2, funct3 100, rs1 != 0, rs2 == 0
      if (raw[1:0] == 2'b10 && raw[15:13] == 3'b100 && raw[11:7] != '0 && raw[6:2] == '0) begin
        t = ItypeUpdisc;
      end
    end
    return t;
  endfunction

  trace_elem_t [1:0] elem_d;
  trace_elem_t [1:0] elem_q;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic is_trap;
    logic flt_pass;
    logic priv_pass;
    logic addr_pass;

    assign is_trap = retire_i[s].trap || retire_i[s].irq;
    assign priv_pass = !flt_priv_en_i || flt_priv_mask_i[retire_i[s].priv];
    assign addr_pass = !flt_addr_en_i ||
        (retire_i[s].pc >= flt_addr_lo_i && retire_i[s].pc <= flt_addr_hi_i);
    assign flt_pass = !flt_enable_i || (priv_pass && addr_pass);

    always_comb begin
      elem_d[s] = '0;
      elem_d[s].valid = retire_i[s].valid;
      elem_d[s].trap = is_trap;
      elem_d[s].irq = retire_i[s].irq;
      elem_d[s].pc = retire_i[s].pc;
      elem_d[s].npc = retire_i[s].pc + (retire_i[s].rvc ? 32'd2 : 32'd4);
      elem_d[s].itype = is_trap ? ItypeOther : itype_of(retire_i[s].raw, retire_i[s].rvc);
      elem_d[s].rvc = retire_i[s].rvc;
      elem_d[s].priv = retire_i[s].priv;
      elem_d[s].cause = retire_i[s].cause[EcauseWidth-1:0];
      elem_d[s].tval = retire_i[s].tval;
      elem_d[s].qualified = tracing_i && (is_trap || flt_pass);
    end
  end

  // Only the valid bits are control state; the payload is captured with them.
  logic [1:0] valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      valid_q <= {elem_d[1].valid, elem_d[0].valid};
    end
  end

  for (genvar s = 0; s < 2; s++) begin : g_payload
    trace_elem_t payload_q;

    always_ff @(posedge clk_i) begin
      if (elem_d[s].valid) begin
        payload_q <= elem_d[s];
      end
    end

    always_comb begin
      elem_q[s] = payload_q;
      elem_q[s].valid = valid_q[s];
    end
  end

  assign elem_o = elem_q;

  // The retire port's records are unused beyond these fields (register and memory results are
  // the reference-model checker's).
  logic unused_retire;
  assign unused_retire = ^retire_i;

`ifndef SYNTHESIS
  // A retirement's record is known when it is valid.
  for (genvar s = 0; s < 2; s++) begin : g_chk
    a_retire_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni) retire_i[s].valid |-> !$isunknown(
      {retire_i[s].pc, retire_i[s].trap, retire_i[s].irq, retire_i[s].priv}
    ))
    else $error("ib_trace_ingress: retirement with unknown fields in slot %0d", s);
  end
`endif

endmodule
