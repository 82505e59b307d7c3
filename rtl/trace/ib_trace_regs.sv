// ib_trace_regs: registers of the trace encoder and its RAM sink, in the layout of the RISC-V
// trace control interface (doc/registers.rst, "Trace"), on the system-register bus.
//
// The encoder's registers are at offsets 0x000 to 0x7FF of the block (trTeControl,
// trTeImpl, trTeInstFeatures, trTeInstFilters, the drop counter, filter 0), the RAM sink's at
// 0x800 to 0xFFF (trRamControl, trRamImpl, trRamStart, trRamLimit, trRamWP, trRamRP,
// trRamData). Writes take the byte enables; read-only fields ignore writes. An offset that is
// not mapped, or a U-mode access, answers err. A read of trRamData reads the RAM at the read
// pointer; its data comes from the RAM in the response cycle.
// Latency: response in the cycle after the request. Handshakes: one cycle of valid, no ready.
module ib_trace_regs #(
  parameter int unsigned  Bytes = 4096,
  parameter type sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t,
  localparam int unsigned OffBits = $clog2(Bytes)
) (
  // Clock and reset
  input  logic               clk_i,
  input  logic               rst_ni,
  // System-register bus target
  input  logic               req_valid_i,
  input  sysreg_req_t        req_i,
  output sysreg_rsp_t        rsp_o,
  // Encoder control and status
  output logic               tracing_o,        // active, enabled, instruction tracing on
  output logic [1:0]         sync_mode_o,
  output logic [3:0]         sync_max_o,
  input  logic               enc_empty_i,      // encoder and packer hold nothing
  input  logic [1:0]         drop_i,           // packets dropped this cycle
  // Filter 0
  output logic               flt_enable_o,
  output logic               flt_priv_en_o,
  output logic [3:0]         flt_priv_mask_o,
  output logic               flt_addr_en_o,
  output logic [31:0]        flt_addr_lo_o,
  output logic [31:0]        flt_addr_hi_o,
  // RAM sink control and status
  output logic               ram_enable_o,
  output logic               ram_stop_on_wrap_o,
  output logic [OffBits-1:0] ram_start_o,
  output logic [OffBits:0]   ram_limit_o,
  output logic               ram_wp_we_o,
  output logic               ram_rp_we_o,
  output logic [31:0]        ram_wdata_o,      // the write data of wp_we and rp_we
  output logic               ram_rd_o,
  input  logic [OffBits-1:0] ram_wp_i,
  input  logic               ram_wrap_i,
  input  logic [OffBits-1:0] ram_rp_i,
  input  logic [31:0]        ram_rdata_i
);
  import ib_trace_pkg::*;

  localparam logic [31:0] TeImplValue = 32'h0000_0101;  // version 1, RAM sink present
  localparam logic [31:0] RamImplValue = 32'h0000_0101;  // version 1, SRAM mode
  // Filter 0 addresses are halfword aligned ([0] reads 0); the high address resets to the
  // highest halfword, so that the range admits every address.
  localparam logic [31:0] FltAddrMask = 32'hFFFF_FFFE;
  localparam logic [31:0] FltHiReset = 32'hFFFF_FFFE;

  // ---------------------------------------------------------------------------------------------
  // Request decode
  // ---------------------------------------------------------------------------------------------
  logic [11:0] off;
  logic        rd;
  logic        wr;
  logic [31:0] wmask;
  logic        mapped;

  assign off = {req_i.addr[11:2], 2'b00};
  assign rd = req_valid_i && !req_i.we && !req_i.user;
  assign wr = req_valid_i && req_i.we && !req_i.user;
  assign wmask = {{8{req_i.be[3]}}, {8{req_i.be[2]}}, {8{req_i.be[1]}}, {8{req_i.be[0]}}};

  always_comb begin
    unique case (off)
      RegTeControl, RegTeImpl, RegTeInstFeatures, RegTeInstFilters, RegTeDropCount,
      RegTeFilter0Control, RegTeFilter0AddrLow, RegTeFilter0AddrHigh, RegRamControl,
      RegRamImpl, RegRamStartLow, RegRamStartHigh, RegRamLimitLow, RegRamLimitHigh, RegRamWpLow,
      RegRamWpHigh, RegRamRpLow, RegRamRpHigh, RegRamData:
      mapped = 1'b1;
      default: mapped = 1'b0;
    endcase
  end

  function automatic logic [31:0] merge(logic [31:0] old, logic [31:0] wdata, logic [31:0] m);
    return (old & ~m) | (wdata & m);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  logic        te_active_q;
  logic        te_enable_q;
  logic        te_inst_tracing_q;
  logic [2:0]  te_inst_mode_q;
  logic        te_overflow_q;      // trTeInstStallOrOverflow
  logic [1:0]  te_sync_mode_q;
  logic [3:0]  te_sync_max_q;
  logic        te_filters_q;       // trTeInstFilters[0]: filter 0 applies
  logic [31:0] drop_cnt_q;
  logic [31:0] flt_ctl_q;
  logic [31:0] flt_lo_q;
  logic [31:0] flt_hi_q;
  logic        ram_active_q;
  logic        ram_enable_q;
  logic        ram_stop_q;
  logic [OffBits-1:0] ram_start_q;
  logic [OffBits:0]   ram_limit_q;
  logic [31:0] te_ctl_rd;
  logic [31:0] ram_ctl_rd;
  logic [31:0] te_ctl_new;
  logic [31:0] ram_ctl_new;

  always_comb begin
    te_ctl_rd = '0;
    te_ctl_rd[TeCtlActive] = te_active_q;
    te_ctl_rd[TeCtlEnable] = te_enable_q;
    te_ctl_rd[TeCtlInstTracing] = te_inst_tracing_q;
    te_ctl_rd[TeCtlEmpty] = enc_empty_i;
    te_ctl_rd[TeCtlInstModeLsb+:3] = te_inst_mode_q;
    te_ctl_rd[TeCtlOverflow] = te_overflow_q;
    te_ctl_rd[TeCtlSyncModeLsb+:2] = te_sync_mode_q;
    te_ctl_rd[TeCtlSyncMaxLsb+:4] = te_sync_max_q;
    ram_ctl_rd = '0;
    ram_ctl_rd[RamCtlActive] = ram_active_q;
    ram_ctl_rd[RamCtlEnable] = ram_enable_q;
    ram_ctl_rd[RamCtlEmpty] = (ram_wp_i == ram_start_q) && !ram_wrap_i;
    ram_ctl_rd[RamCtlStopOnWrap] = ram_stop_q;
  end

  logic [31:0] start_new;
  logic [31:0] limit_new;

  assign te_ctl_new = merge(te_ctl_rd, req_i.wdata, wmask);
  assign start_new = merge(32'(ram_start_q), req_i.wdata, wmask);
  assign limit_new = merge(32'(ram_limit_q), req_i.wdata, wmask);
  assign ram_ctl_new = merge(ram_ctl_rd, req_i.wdata, wmask);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      te_active_q <= 1'b0;
      te_enable_q <= 1'b0;
      te_inst_tracing_q <= 1'b0;
      te_inst_mode_q <= InstModeBranch;
      te_sync_mode_q <= SyncModePackets;
      te_sync_max_q <= 4'd4;
    end else if (wr && off == RegTeControl) begin
      te_active_q <= te_ctl_new[TeCtlActive];
      te_enable_q <= te_ctl_new[TeCtlEnable];
      te_inst_tracing_q <= te_ctl_new[TeCtlInstTracing];
      // WARL: branch trace is the only instruction trace mode; sync counts packets or is off.
      te_inst_mode_q <= InstModeBranch;
      te_sync_mode_q <= (te_ctl_new[TeCtlSyncModeLsb+:2] == SyncModeOff) ? SyncModeOff :
          SyncModePackets;
      te_sync_max_q <= te_ctl_new[TeCtlSyncMaxLsb+:4];
    end
  end

  // Overflow flag: set by a drop, cleared by writing 1; the drop counter: cleared by a write.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      te_overflow_q <= 1'b0;
      drop_cnt_q <= '0;
    end else begin
      if (drop_i != 2'd0) begin
        te_overflow_q <= 1'b1;
      end else if (wr && off == RegTeControl && req_i.be[1] && req_i.wdata[TeCtlOverflow]) begin
        te_overflow_q <= 1'b0;
      end
      if (wr && off == RegTeDropCount) begin
        drop_cnt_q <= '0;
      end else if (drop_cnt_q <= 32'hFFFF_FFFD) begin
        drop_cnt_q <= drop_cnt_q + 32'(drop_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      te_filters_q <= 1'b0;
      flt_ctl_q <= '0;
      flt_lo_q <= '0;
      flt_hi_q <= FltHiReset;
    end else if (wr) begin
      if (off == RegTeInstFilters) begin
        te_filters_q <= merge({31'd0, te_filters_q}, req_i.wdata, wmask) != 32'd0;
      end
      if (off == RegTeFilter0Control) begin
        flt_ctl_q <= merge(flt_ctl_q, req_i.wdata, wmask) & 32'h0000_0F07;
      end
      if (off == RegTeFilter0AddrLow) begin
        flt_lo_q <= merge(flt_lo_q, req_i.wdata, wmask) & FltAddrMask;
      end
      if (off == RegTeFilter0AddrHigh) begin
        flt_hi_q <= merge(flt_hi_q, req_i.wdata, wmask) & FltAddrMask;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ram_active_q <= 1'b0;
      ram_enable_q <= 1'b0;
      ram_stop_q <= 1'b0;
      ram_start_q <= '0;
      ram_limit_q <= (OffBits + 1)'(Bytes);
    end else if (wr) begin
      if (off == RegRamControl) begin
        ram_active_q <= ram_ctl_new[RamCtlActive];
        ram_enable_q <= ram_ctl_new[RamCtlEnable];
        ram_stop_q <= ram_ctl_new[RamCtlStopOnWrap];
      end
      if (off == RegRamStartLow) begin
        ram_start_q <= {start_new[OffBits-1:2], 2'b00};
      end
      // WARL: the limit is a word offset, at most the buffer's size.
      if (off == RegRamLimitLow) begin
        ram_limit_q <= (limit_new > 32'(Bytes)) ? (OffBits + 1)'(Bytes) :
            {limit_new[OffBits:2], 2'b00};
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Read data and response
  // ---------------------------------------------------------------------------------------------
  logic [31:0] rdata;
  logic        rsp_valid_q;
  logic        rsp_err_q;
  logic        rsp_ram_q;    // the response carries the RAM's read data
  logic [31:0] rsp_rdata_q;

  always_comb begin
    rdata = '0;
    unique case (off)
      RegTeControl: rdata = te_ctl_rd;
      RegTeImpl: rdata = TeImplValue;
      RegTeInstFilters: rdata = {31'd0, te_filters_q};
      RegTeDropCount: rdata = drop_cnt_q;
      RegTeFilter0Control: rdata = flt_ctl_q;
      RegTeFilter0AddrLow: rdata = flt_lo_q;
      RegTeFilter0AddrHigh: rdata = flt_hi_q;
      RegRamControl: rdata = ram_ctl_rd;
      RegRamImpl: rdata = RamImplValue;
      RegRamStartLow: rdata = 32'(ram_start_q);
      RegRamLimitLow: rdata = 32'(ram_limit_q);
      RegRamWpLow: rdata = 32'(ram_wp_i) | 32'(ram_wrap_i);
      RegRamRpLow: rdata = 32'(ram_rp_i);
      default: rdata = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_err_q <= 1'b0;
      rsp_ram_q <= 1'b0;
    end else begin
      rsp_valid_q <= req_valid_i;
      rsp_err_q <= req_valid_i && (req_i.user || !mapped);
      rsp_ram_q <= rd && off == RegRamData;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd) begin
      rsp_rdata_q <= rdata;
    end
  end

  always_comb begin
    rsp_o = '0;
    rsp_o.err = rsp_err_q;
    rsp_o.rdata = rsp_ram_q ? ram_rdata_i : rsp_rdata_q;
  end

  assign tracing_o = te_active_q && te_enable_q && te_inst_tracing_q;
  assign sync_mode_o = te_sync_mode_q;
  assign sync_max_o = te_sync_max_q;
  assign flt_enable_o = te_filters_q && flt_ctl_q[FltCtlEnable];
  assign flt_priv_en_o = flt_ctl_q[FltCtlMatchPriv];
  assign flt_priv_mask_o = flt_ctl_q[FltCtlPrivMaskLsb+:4];
  assign flt_addr_en_o = flt_ctl_q[FltCtlMatchAddr];
  assign flt_addr_lo_o = flt_lo_q;
  assign flt_addr_hi_o = flt_hi_q;
  assign ram_enable_o = ram_active_q && ram_enable_q;
  assign ram_stop_on_wrap_o = ram_stop_q;
  assign ram_start_o = ram_start_q;
  assign ram_limit_o = ram_limit_q;
  assign ram_wp_we_o = wr && off == RegRamWpLow;
  assign ram_rp_we_o = wr && off == RegRamRpLow;
  assign ram_wdata_o = req_i.wdata;
  assign ram_rd_o = rd && off == RegRamData;

  // Fields the registers do not keep: upper and lower offset bits beyond the buffer.
  logic unused_bits;
  assign unused_bits = ^{rsp_valid_q, start_new[31:OffBits], start_new[1:0], limit_new[1:0]};

`ifndef SYNTHESIS
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_i |-> !$isunknown(req_i))
  else $error("ib_trace_regs: request with unknown payload");
`endif

endmodule
