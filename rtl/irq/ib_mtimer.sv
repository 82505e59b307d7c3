// ib_mtimer: machine timer (64-bit mtime and mtimecmp) and machine software interrupt (msip),
// block 1 of the system-register window (doc/irq.rst, "Machine timer and software interrupt").
//
// mtime counts every core cycle from reset, except while stop_i holds it (debug mode with
// dcsr.stoptime); each 64-bit register is two 32-bit halves, and
// the high half's increment is formed beside the low half's and chosen by the low half's
// all-ones detect, so no carry chain is longer than 32 bits. irq_timer_o = mtime >= mtimecmp,
// compared in two registered steps (per-half compares, then their combination), so it
// follows a change of mtime or mtimecmp two cycles later. irq_soft_o is the msip bit.
// Register port: one-cycle request, response registered in the next cycle; a U-mode access, an
// unmapped offset or a write with partial byte enables answers err and changes nothing.
// Latency: register reads one cycle; mtime_o is the register itself.
module ib_mtimer #(
  parameter type sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t
) (
  // Clock and reset
  input  logic        clk_i,
  input  logic        rst_ni,
  // System-register target port (block 1)
  input  logic        sysreg_req_valid_i,
  input  sysreg_req_t sysreg_req_i,
  output sysreg_rsp_t sysreg_rsp_o,
  // Debug: the core is halted with dcsr.stoptime set (mtime holds)
  input  logic        stop_i,
  // Timer value and interrupt requests to the core
  output logic [63:0] mtime_o,
  output logic        irq_timer_o,          // mip.MTIP
  output logic        irq_soft_o            // mip.MSIP
);
  // Register offsets: word index, address bits [11:2]
  localparam logic [9:0] RegMtime = 10'h000;
  localparam logic [9:0] RegMtimeh = 10'h001;
  localparam logic [9:0] RegMtimecmp = 10'h002;
  localparam logic [9:0] RegMtimecmph = 10'h003;
  localparam logic [9:0] RegMsip = 10'h004;
  localparam int unsigned HalfBits = 32;

  // ---------------------------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------------------------
  logic [9:0] word;
  logic       known;
  logic       access_ok;
  logic       wr;

  assign word = sysreg_req_i.addr[11:2];
  assign known = (word <= RegMsip);
  assign access_ok = sysreg_req_valid_i && known && !sysreg_req_i.user &&
                     (!sysreg_req_i.we || (sysreg_req_i.be == 4'b1111));
  assign wr = access_ok && sysreg_req_i.we;

  // ---------------------------------------------------------------------------------------------
  // mtime
  // ---------------------------------------------------------------------------------------------
  logic [HalfBits-1:0] mtime_lo_q;
  logic [HalfBits-1:0] mtime_hi_q;
  logic [HalfBits-1:0] mtime_lo_d;
  logic [HalfBits-1:0] mtime_hi_d;
  logic [HalfBits-1:0] lo_inc;
  logic [HalfBits-1:0] hi_inc;
  logic                lo_wraps;

  assign lo_inc = mtime_lo_q + HalfBits'(1);
  assign hi_inc = mtime_hi_q + HalfBits'(1);
  assign lo_wraps = &mtime_lo_q;

  always_comb begin
    mtime_lo_d = stop_i ? mtime_lo_q : lo_inc;
    mtime_hi_d = (lo_wraps && !stop_i) ? hi_inc : mtime_hi_q;
    if (wr && (word == RegMtime)) begin
      mtime_lo_d = sysreg_req_i.wdata;
    end
    if (wr && (word == RegMtimeh)) begin
      mtime_hi_d = sysreg_req_i.wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mtime_lo_q <= '0;
      mtime_hi_q <= '0;
    end else begin
      mtime_lo_q <= mtime_lo_d;
      mtime_hi_q <= mtime_hi_d;
    end
  end

  assign mtime_o = {mtime_hi_q, mtime_lo_q};

  // ---------------------------------------------------------------------------------------------
  // mtimecmp and msip
  // ---------------------------------------------------------------------------------------------
  logic [HalfBits-1:0] cmp_lo_q;
  logic [HalfBits-1:0] cmp_hi_q;
  logic                msip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_lo_q <= '1;
      cmp_hi_q <= '1;
      msip_q <= 1'b0;
    end else begin
      if (wr && (word == RegMtimecmp)) begin
        cmp_lo_q <= sysreg_req_i.wdata;
      end
      if (wr && (word == RegMtimecmph)) begin
        cmp_hi_q <= sysreg_req_i.wdata;
      end
      if (wr && (word == RegMsip)) begin
        msip_q <= sysreg_req_i.wdata[0];
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Compare in two registered steps
  // ---------------------------------------------------------------------------------------------
  logic hi_gt_q;
  logic hi_eq_q;
  logic lo_ge_q;
  logic mtip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hi_gt_q <= 1'b0;
      hi_eq_q <= 1'b0;
      lo_ge_q <= 1'b0;
      mtip_q <= 1'b0;
    end else begin
      hi_gt_q <= mtime_hi_q > cmp_hi_q;
      hi_eq_q <= mtime_hi_q == cmp_hi_q;
      lo_ge_q <= mtime_lo_q >= cmp_lo_q;
      mtip_q <= hi_gt_q || (hi_eq_q && lo_ge_q);
    end
  end

  assign irq_timer_o = mtip_q;
  assign irq_soft_o = msip_q;

  // ---------------------------------------------------------------------------------------------
  // Response, registered
  // ---------------------------------------------------------------------------------------------
  logic [31:0] rdata;

  always_comb begin
    unique case (word)
      RegMtime: rdata = mtime_lo_q;
      RegMtimeh: rdata = mtime_hi_q;
      RegMtimecmp: rdata = cmp_lo_q;
      RegMtimecmph: rdata = cmp_hi_q;
      RegMsip: rdata = {31'd0, msip_q};
      default: rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sysreg_rsp_o <= '0;
    end else begin
      sysreg_rsp_o <= '0;
      if (sysreg_req_valid_i) begin
        sysreg_rsp_o.err <= !access_ok;
        if (access_ok && !sysreg_req_i.we) begin
          sysreg_rsp_o.rdata <= rdata;
        end
      end
    end
  end

  // Offset bits below the word and above the block are not decoded here.
  logic unused_addr;
  assign unused_addr = ^{sysreg_req_i.addr[15:12], sysreg_req_i.addr[1:0]};

`ifndef SYNTHESIS
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sysreg_req_valid_i |-> !$isunknown(
    sysreg_req_i
  ))
  else $error("ib_mtimer: register request with unknown payload");
  a_mtime_counts :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(sysreg_req_valid_i && sysreg_req_i.we) |=> (mtime_o == $past(
    mtime_o
  ) + (64'(!$past(
    stop_i
  )))))
  else $error("ib_mtimer: mtime did not count, or counted while stopped");
`endif

endmodule
