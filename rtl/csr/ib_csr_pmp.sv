// ib_csr_pmp: the PMP CSRs pmpcfg0..15 and pmpaddr0..63 and the region state they hold.
//
// Cfg.PmpRegions regions are implemented; the CSR bytes and pmpaddr registers of the others
// read zero and ignore writes. pmpcfg byte fields: R (0), W (1), X (2), A (4:3), L (7); bits
// 6:5 read zero, and W is cleared when R is clear (R = 0, W = 1 is reserved). A locked region
// ignores writes to its pmpcfg byte and its pmpaddr; a locked TOR region also locks the
// pmpaddr below it. pmpaddr holds address bits [33:2] in full (granularity 4 bytes).
// Reset: every region OFF and unlocked, pmpaddr zero.
// Read port: rd_data_o is the value of the CSR at rd_addr_i (zero for other addresses).
// Write port: wr_en_i with a retiring CSR write; visible in the next cycle.
module ib_csr_pmp #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type region_t = ib_if_pkg::ib_pmp_region_t
) (
  // Clock and reset
  input  logic                                clk_i,
  input  logic                                rst_ni,
  // Read port (execute)
  input  logic [11:0]                         rd_addr_i,
  output logic [31:0]                         rd_data_o,
  // Write port (writeback)
  input  logic                                wr_en_i,
  input  logic [11:0]                         wr_addr_i,
  input  logic [31:0]                         wr_data_i,
  // Regions towards the checkers
  output region_t [ib_pkg::PmpMaxRegions-1:0] regions_o
);
  import ib_pkg::*;

  localparam int unsigned Regions = Cfg.PmpRegions;
  localparam int unsigned RegionsPerCfg = 4;
  localparam logic [7:0] PmpCfgBlock = 8'h3A;  // pmpcfg0..15 at 0x3A0..0x3AF
  localparam logic [7:0] PmpAddrLoBlock = 8'h3B;  // pmpaddr0..15 at 0x3B0..0x3BF
  localparam logic [1:0] ModeTor = 2'd1;
  localparam int unsigned CfgR = 0;
  localparam int unsigned CfgW = 1;
  localparam int unsigned CfgX = 2;
  localparam int unsigned CfgALsb = 3;
  localparam int unsigned CfgAMsb = 4;
  localparam int unsigned CfgL = 7;

  if (Regions > PmpMaxRegions) begin : g_bad_regions
    $fatal(
      1, "ib_csr_pmp: ib_cfg_t.PmpRegions must be at most %0d, is %0d", PmpMaxRegions, Regions
    );
  end

  region_t region_q[PmpMaxRegions];

  // pmpaddr0..15 are 0x3B0..0x3BF; the rest of 0x3B0..0x3EF read zero.
  logic rd_cfg;
  logic rd_addr_lo;
  logic wr_cfg;
  logic wr_addr_lo;

  assign rd_cfg = rd_addr_i[11:4] == PmpCfgBlock;
  assign rd_addr_lo = rd_addr_i[11:4] == PmpAddrLoBlock;
  assign wr_cfg = wr_en_i && (wr_addr_i[11:4] == PmpCfgBlock);
  assign wr_addr_lo = wr_en_i && (wr_addr_i[11:4] == PmpAddrLoBlock);

  function automatic logic [7:0] cfg_byte(logic lock, logic [1:0] mode, logic x, logic w, logic r);
    logic [7:0] b;
    b = '0;
    b[CfgR] = r;
    b[CfgW] = w;
    b[CfgX] = x;
    b[CfgAMsb:CfgALsb] = mode;
    b[CfgL] = lock;
    return b;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rd_data_o = '0;
    for (int unsigned i = 0; i < Regions; i++) begin
      if (rd_cfg && (rd_addr_i[3:0] == 4'(i / RegionsPerCfg))) begin
        rd_data_o[8*(i%RegionsPerCfg)+:8] =
          cfg_byte(region_q[i].lock, region_q[i].mode, region_q[i].x, region_q[i].w, region_q[i].r);
      end
      if (rd_addr_lo && (rd_addr_i[3:0] == 4'(i))) begin
        rd_data_o = region_q[i].addr;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Write port and locks
  // ---------------------------------------------------------------------------------------------

  for (genvar i = 0; i < PmpMaxRegions; i++) begin : g_region
    if (i < Regions) begin : g_impl
      logic [7:0] wbyte;
      logic       cfg_we;
      logic       addr_we;
      logic       addr_locked;

      if (i + 1 < Regions) begin : g_tor_lock
        assign addr_locked = region_q[i].lock ||
                                (region_q[i+1].lock && (region_q[i+1].mode == ModeTor));
      end else begin : g_last
        assign addr_locked = region_q[i].lock;
      end

      assign cfg_we = wr_cfg && (wr_addr_i[3:0] == 4'(i / RegionsPerCfg)) &&
                         !region_q[i].lock;
      assign addr_we = wr_addr_lo && (wr_addr_i[3:0] == 4'(i)) && !addr_locked;
      assign wbyte = wr_data_i[8*(i%RegionsPerCfg)+:8];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          region_q[i] <= '0;
        end else begin
          if (cfg_we) begin
            region_q[i].lock <= wbyte[CfgL];
            region_q[i].mode <= wbyte[CfgAMsb:CfgALsb];
            region_q[i].x <= wbyte[CfgX];
            region_q[i].w <= wbyte[CfgW] && wbyte[CfgR];
            region_q[i].r <= wbyte[CfgR];
          end
          if (addr_we) begin
            region_q[i].addr <= wr_data_i;
          end
        end
      end
    end else begin : g_absent
      assign region_q[i] = '0;
    end
  end

  for (genvar i = 0; i < PmpMaxRegions; i++) begin : g_out
    assign regions_o[i] = region_q[i];
  end

`ifndef SYNTHESIS
  for (genvar i = 0; i < Regions; i++) begin : g_assert
    a_locked_cfg_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      regions_o[i].lock |=> regions_o[i].lock && $stable(
      regions_o[i]
    ))
    else $error("ib_csr_pmp: locked region %0d changed", i);
    a_no_write_only :
    assert property (@(posedge clk_i) disable iff (!rst_ni) regions_o[i].w |-> regions_o[i].r)
    else $error("ib_csr_pmp: region %0d writable but not readable", i);
  end
`endif

endmodule
