// ib_lsu_decode: execute-stage decode of a load-store request.
//
// From the operation, size and address (straight from the address adder): the access size
// (LR, SC and AMOs are words), alignment, the region (full decode of ITCM, DTCM and the
// peripheral window, and the fast ITCM/DTCM decode from address bits [31:28] that steers the
// execute-stage TCM request), the exception with its cause, the byte enables and the store
// data replicated to every lane (the byte enables pick the lane, so no shifter follows the
// adder). Exceptions: address misaligned takes priority over access fault; LR is a load
// (causes 4 and 5), SC and AMOs are stores (6 and 7); LR, SC and AMOs reach DTCM only; an
// address outside ITCM, DTCM, the peripheral window and the system-register window faults (the
// units behind the other regions are not built). Purely combinational: only the fast decode and the alignment feed
// the TCM request in the same cycle; the rest lands in memory-stage registers.
// Latency: none. Handshakes: none.
module ib_lsu_decode #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type lsu_req_t = ib_if_pkg::ib_lsu_req_t
) (
  // ---------------------------------------------------------------- request (execute)
  input  lsu_req_t                  req_i,
  // ---------------------------------------------------------------- decode
  output logic                      load_like_o,    // load or LR
  output ib_if_pkg::ib_size_e       size_o,         // access size
  output logic                      misaligned_o,
  output logic                      in_periph_o,    // peripheral window (full decode)
  output logic                      in_sysreg_o,    // system-register window (full decode)
  output logic                      nibble_itcm_o,  // address bits [31:28] of ITCM
  output logic                      nibble_dtcm_o,  // address bits [31:28] of DTCM
  output logic                      exc_o,          // the access raises an exception
  output ib_riscv_pkg::exc_cause_e  cause_o,
  output logic [3:0]                be_o,           // byte enables
  output logic [31:0]               lane_data_o     // store data replicated to all lanes
);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_riscv_pkg::*;

  localparam logic [3:0] ItcmNibble = ItcmBase[31:28];
  localparam logic [3:0] DtcmNibble = DtcmBase[31:28];

  logic atomic;     // LR, SC or AMO
  logic itcm_hit;   // full decode: ITCM
  logic dtcm_hit;   // full decode: DTCM
  logic in_any;     // a region whose unit is built

  assign load_like_o = (req_i.op == LSU_LOAD) || (req_i.op == LSU_LR);
  assign atomic = (req_i.op == LSU_LR) || (req_i.op == LSU_SC) || (req_i.op == LSU_AMO);
  assign size_o = atomic ? SIZE_WORD : req_i.size;
  assign nibble_itcm_o = (req_i.addr[31:28] == ItcmNibble);
  assign nibble_dtcm_o = (req_i.addr[31:28] == DtcmNibble);
  assign itcm_hit = in_itcm(Cfg, req_i.addr);
  assign dtcm_hit = in_dtcm(Cfg, req_i.addr);
  assign in_periph_o = in_periph(req_i.addr);
  assign in_sysreg_o = in_sysreg(req_i.addr);
  assign in_any = itcm_hit || dtcm_hit || in_periph_o || in_sysreg_o;

  // The PC, AMO kind and extension are not needed to decode the access.
  logic unused_fields;
  assign unused_fields = ^{req_i.pc, req_i.amo_op, req_i.unsigned_load};

  always_comb begin
    unique case (size_o)
      SIZE_BYTE: misaligned_o = 1'b0;
      SIZE_HALF: misaligned_o = req_i.addr[0];
      default:   misaligned_o = (req_i.addr[1:0] != 2'b00);
    endcase
  end

  always_comb begin
    unique case (size_o)
      SIZE_BYTE: begin
        be_o = 4'b0001 << req_i.addr[1:0];
        lane_data_o = {4{req_i.wdata[7:0]}};
      end
      SIZE_HALF: begin
        be_o = req_i.addr[1] ? 4'b1100 : 4'b0011;
        lane_data_o = {2{req_i.wdata[15:0]}};
      end
      default: begin
        be_o = 4'b1111;
        lane_data_o = req_i.wdata;
      end
    endcase
  end

  always_comb begin
    unique case (req_i.op)
      LSU_LOAD: begin
        exc_o = misaligned_o || !in_any;
        cause_o = misaligned_o ? EXC_LOAD_MISALIGNED : EXC_LOAD_ACCESS;
      end
      LSU_LR: begin
        exc_o = misaligned_o || !dtcm_hit;
        cause_o = misaligned_o ? EXC_LOAD_MISALIGNED : EXC_LOAD_ACCESS;
      end
      LSU_STORE: begin
        exc_o = misaligned_o || !in_any;
        cause_o = misaligned_o ? EXC_STORE_MISALIGNED : EXC_STORE_ACCESS;
      end
      LSU_SC, LSU_AMO: begin
        exc_o = misaligned_o || !dtcm_hit;
        cause_o = misaligned_o ? EXC_STORE_MISALIGNED : EXC_STORE_ACCESS;
      end
      default: begin
        exc_o = 1'b0;
        cause_o = EXC_LOAD_ACCESS;
      end
    endcase
  end

endmodule
