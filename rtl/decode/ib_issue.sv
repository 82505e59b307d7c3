// ib_issue: IS stage. Pairing, hazard checks, in-order issue and register read.
//
// Slot 0 (older) issues when execute can take it, its sources are forwardable (scoreboard),
// no serializing instruction is in flight and no interrupt is waiting; a serializing
// instruction (CSR, fence, fence.i, ecall, ebreak, mret, wfi, anything that traps at decode)
// also needs a drained pipeline. Slot 1 issues with it when the pair obeys the pairing rules of
// doc/architecture.rst: one memory operation, one multiply or divide, one control transfer, no
// memory operation behind a slot-0 control transfer (its load-store request would wait for the
// branch compare), no serializing or solo instruction, no CSR read (the CSR unit is slot 0's),
// no RAW or WAW dependence on slot 0, sources forwardable.
// Otherwise slot 1 stays and becomes the older of the next pair: never the younger first.
// Register read: four ports; a register written by writeback in this cycle is bypassed from the
// write port. Beside the read, one adder per slot forms pc + imm (branch and jal target), one
// incrementer pc + 2/4 (link), and the target is compared with the predicted one, so that
// execute resolves branches with the compare alone.
// Combinational, no latency; the issue decision goes to the decode register and execute.
module ib_issue #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
) (
  // Decode register
  input  logic [1:0]                        d_valid_i,
  input  ib_backend_pkg::ib_dec_t [1:0]     d_entry_i,
  // Pipeline state
  input  logic                              ex_accept_i,      // execute empty or moving on
  input  logic                              drained_i,        // EX, MEM empty, WB not holding
  input  logic                              serial_busy_i,    // serializing instruction ahead
  input  logic                              irq_stop_i,       // interrupt pending and enabled
  input  ib_backend_pkg::ib_prod_t [1:0]    ex_prod_i,
  input  logic [1:0]                        ex_late_i,
  input  ib_backend_pkg::ib_prod_t [1:0]    mem_prod_i,
  input  logic [1:0]                        mem_late_i,
  input  logic                              mem_advance_i,
  // Register file read ports: 0 = slot 0 rs1, 1 = slot 0 rs2, 2 = slot 1 rs1, 3 = slot 1 rs2
  output logic [3:0][4:0]                   rf_raddr_o,
  input  logic [3:0][31:0]                  rf_rdata_i,
  // Writeback write ports (bypass), port 1 younger
  input  logic [1:0]                        rf_we_i,
  input  logic [1:0][4:0]                   rf_waddr_i,
  input  logic [1:0][31:0]                  rf_wdata_i,
  // Towards execute
  output logic [1:0]                        issue_o,
  output ib_backend_pkg::ib_is_slot_t [1:0] is_slot_o,
  output logic [1:0][31:0]                  is_rs1_o,
  output logic [1:0][31:0]                  is_rs2_o
);
  import ib_if_pkg::*;
  import ib_backend_pkg::*;

  if (Cfg.IqDepth < 2) begin : g_bad_iq_depth
    $fatal(1, "ib_issue: two decoded instructions needed, IqDepth is %0d", Cfg.IqDepth);
  end

  // ---------------------------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------------------------
  logic [1:0][1:0]      src_re;
  logic [1:0][1:0][4:0] src;
  logic [1:0]           sb_busy;

  for (genvar s = 0; s < 2; s++) begin : g_src
    assign src_re[s][0] = d_entry_i[s].uop.rs1_re;
    assign src_re[s][1] = d_entry_i[s].uop.rs2_re;
    assign src[s][0] = d_entry_i[s].uop.rs1;
    assign src[s][1] = d_entry_i[s].uop.rs2;
  end

  ib_scoreboard u_scoreboard (
    .src_re_i     (src_re),
    .src_i        (src),
    .ex_prod_i    (ex_prod_i),
    .ex_late_i    (ex_late_i),
    .mem_prod_i   (mem_prod_i),
    .mem_late_i   (mem_late_i),
    .mem_advance_i(mem_advance_i),
    .busy_o       (sb_busy)
  );

  // ---------------------------------------------------------------------------------------------
  // Pairing rules and intra-pair dependences
  // ---------------------------------------------------------------------------------------------
  logic pair_raw;
  logic pair_waw;
  logic pair_class_ok;
  logic slot0_go;

  // The micro-operations of the pair: read here for their register and unit fields only (the
  // whole entries go on to execute).
  /* verilator lint_off UNUSEDSIGNAL */
  ib_uop_t uop0;
  ib_uop_t uop1;
  /* verilator lint_on UNUSEDSIGNAL */
  assign uop0 = d_entry_i[0].uop;
  assign uop1 = d_entry_i[1].uop;

  assign pair_raw = uop0.rd_we && ((uop1.rs1_re && (uop1.rs1 == uop0.rd)) ||
                                   (uop1.rs2_re && (uop1.rs2 == uop0.rd)));
  assign pair_waw = uop0.rd_we && uop1.rd_we && (uop1.rd == uop0.rd);
  // The CSR unit serves slot 0 only: a CSR read that does not serialize is never the younger
  // (as the older it is solo).
  assign pair_class_ok = !d_entry_i[0].serial && !d_entry_i[0].solo && !d_entry_i[1].serial &&
                         (uop1.fu != FU_CSR) &&
                         !(d_entry_i[0].is_mem && d_entry_i[1].is_mem) &&
                         !(d_entry_i[0].is_muldiv && d_entry_i[1].is_muldiv) &&
                         !(d_entry_i[0].is_cfi && d_entry_i[1].is_cfi) &&
                         !(d_entry_i[0].is_cfi && d_entry_i[1].is_mem);

  assign slot0_go = d_valid_i[0] && ex_accept_i && !sb_busy[0] && !irq_stop_i &&
                    !serial_busy_i && (!d_entry_i[0].serial || drained_i);
  assign issue_o[0] = slot0_go;
  assign issue_o[1] = slot0_go && d_valid_i[1] && pair_class_ok && !pair_raw && !pair_waw &&
                      !sb_busy[1];

  // ---------------------------------------------------------------------------------------------
  // Register read with writeback bypass
  // ---------------------------------------------------------------------------------------------
  logic [3:0][31:0] rd_val;

  assign rf_raddr_o[0] = d_entry_i[0].uop.rs1;
  assign rf_raddr_o[1] = d_entry_i[0].uop.rs2;
  assign rf_raddr_o[2] = d_entry_i[1].uop.rs1;
  assign rf_raddr_o[3] = d_entry_i[1].uop.rs2;

  always_comb begin
    for (int p = 0; p < 4; p++) begin
      rd_val[p] = rf_rdata_i[p];
      if (rf_we_i[1] && (rf_waddr_i[1] == rf_raddr_o[p])) begin
        rd_val[p] = rf_wdata_i[1];
      end else if (rf_we_i[0] && (rf_waddr_i[0] == rf_raddr_o[p])) begin
        rd_val[p] = rf_wdata_i[0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Issue records: target adder, link incrementer, predicted-target compare
  // ---------------------------------------------------------------------------------------------
  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic [31:0] target;
    assign target = d_entry_i[s].pc + d_entry_i[s].uop.imm;
    assign is_slot_o[s].dec = d_entry_i[s];
    assign is_slot_o[s].br_target = target;
    assign is_slot_o[s].link = d_entry_i[s].pc + (d_entry_i[s].rvc ? 32'd2 : 32'd4);
    assign is_slot_o[s].target_miss = (target != d_entry_i[s].bp.target);
    assign is_rs1_o[s] = rd_val[2*s];
    assign is_rs2_o[s] = rd_val[2*s+1];
  end

`ifndef SYNTHESIS
  // A serializing instruction never issues in a pair. (Writes of x0 on the bypassed write
  // ports are checked by ib_regfile at the clock edge, after reset.)
  always_comb begin
    if (issue_o[1] === 1'b1) begin
      assert (!d_entry_i[1].serial && !d_entry_i[0].serial)
      else $error("ib_issue: serializing instruction issued in a pair");
    end
  end
`endif

endmodule
