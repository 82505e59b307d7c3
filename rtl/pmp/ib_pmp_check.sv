// ib_pmp_check: physical-memory-protection check of one aligned 32-bit word access, or of a
// whole 32-byte block (block_i: a cache-block operation).
//
// The granularity is 4 bytes (G = 0): every region boundary is word aligned, so an access
// that lies in one 32-bit word (every aligned load, store, AMO and every fetch word) lies
// wholly inside or wholly outside each region, and the check needs the word address only.
// A block can overlap a region in part (a TOR bound inside it, an NA4 or an 8- or 16-byte
// NAPOT region): the lowest-numbered region that matches any byte of the block decides, and
// it must match all of it, else the access is denied. A block needs R or W (Zicbom).
// Matching per region: OFF never; TOR pmpaddr[i-1] <= a < pmpaddr[i] (0 for region 0); NA4
// a == pmpaddr[i]; NAPOT a and pmpaddr[i] equal above the trailing ones of pmpaddr[i] and
// the zero after them. The lowest-numbered matching region decides: the access is allowed
// when its permission bits hold every requested one, or in M-mode when the region is not
// locked. With no match an M-mode access is allowed and a U-mode access is denied (allowed
// when no region is implemented).
// Latency: combinational. One comparator per region serves both the region's upper bound
// and the next region's TOR lower bound.
module ib_pmp_check #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type region_t = ib_if_pkg::ib_pmp_region_t
) (
  // Region configuration (CSR file, registered)
  input  region_t [ib_pkg::PmpMaxRegions-1:0] regions_i,
  // Access
  input  logic [31:2]                         word_i,      // word address
  input  logic                                machine_i,   // effective privilege is M
  input  logic                                need_r_i,    // load, LR, AMO
  input  logic                                need_w_i,    // store, SC, AMO
  input  logic                                need_x_i,    // instruction fetch
  input  logic                                block_i,     // the 32-byte block of word_i
  // Result
  output logic                                deny_o
);
  import ib_pkg::*;

  localparam int unsigned Regions = Cfg.PmpRegions;
  localparam logic [1:0] ModeTor = 2'd1;
  localparam logic [1:0] ModeNa4 = 2'd2;
  localparam logic [1:0] ModeNapot = 2'd3;

  if (Regions > PmpMaxRegions) begin : g_bad_regions
    $fatal(
      1, "ib_pmp_check: ib_cfg_t.PmpRegions must be at most %0d, is %0d", PmpMaxRegions, Regions
    );
  end

  if (Regions == 0) begin : g_no_regions
    // No region implemented: every access is allowed.
    logic unused_inputs;
    assign unused_inputs = ^{regions_i, word_i, machine_i, need_r_i, need_w_i, need_x_i,
                             block_i};
    assign deny_o = 1'b0;
  end else begin : g_regions
    // pmpaddr holds address bits [33:2]; physical addresses have 32 bits.
    // Block: addr is the block's first word, its end (exclusive) is addr + 8 words.
    localparam logic [31:0] BlockWordMask = 32'h0000_0007;
    logic [31:0] addr;
    logic [31:0] blk_mask;       // word-address bits that the block spans
    logic [Regions-1:0] below;   // addr < pmpaddr[i]
    logic [Regions-1:0] end_le;  // block: addr + 8 <= pmpaddr[i]
    logic [Regions-1:0] match;   // matches a byte of the access
    logic [Regions-1:0] whole;   // matches every byte of the access
    logic [Regions-1:0] perm_ok;

    assign addr = block_i ? {2'b00, word_i[31:5], 3'b000} : {2'b00, word_i};
    assign blk_mask = block_i ? BlockWordMask : '0;

    for (genvar i = 0; i < Regions; i++) begin : g_region
      logic [31:0] dont_care;  // NAPOT: the trailing ones of pmpaddr and the zero after them
      logic        above_lo;   // pmpaddr[i-1] <= addr
      logic        start_lt;   // block: pmpaddr[i-1] < addr + 8

      // addr has its three low bits clear for a block, so addr + 8 <= pmpaddr[i] exactly when
      // addr < pmpaddr[i] and pmpaddr[i] is not inside the block's eight words.
      assign below[i] = addr < regions_i[i].addr;
      assign end_le[i] = below[i] && (regions_i[i].addr[31:3] != addr[31:3]);
      if (i == 0) begin : g_first
        assign above_lo = 1'b1;
        assign start_lt = 1'b1;
      end else begin : g_next
        assign above_lo = !below[i-1];
        assign start_lt = !end_le[i-1];
      end

      assign dont_care[0] = 1'b1;
      for (genvar b = 1; b < 32; b++) begin : g_dont_care
        assign dont_care[b] = &regions_i[i].addr[b-1:0];
      end

      // NAPOT: a region of 32 bytes or more (dont_care[2]) holds a block wholly or not at all.
      always_comb begin
        unique case (regions_i[i].mode)
          ModeTor: begin
            match[i] = block_i ? (start_lt && below[i]) : (above_lo && below[i]);
            whole[i] = above_lo && (block_i ? end_le[i] : below[i]);
          end
          ModeNa4: begin
            match[i] = ((addr ^ regions_i[i].addr) & ~blk_mask) == '0;
            whole[i] = !block_i;
          end
          ModeNapot: begin
            match[i] = ((addr ^ regions_i[i].addr) & ~(dont_care | blk_mask)) == '0;
            whole[i] = !block_i || dont_care[2];
          end
          default: begin
            match[i] = 1'b0;
            whole[i] = 1'b0;
          end
        endcase
      end

      assign perm_ok[i] = whole[i] &&
                          ((machine_i && !regions_i[i].lock) ||
                           (block_i ? (regions_i[i].r || regions_i[i].w) :
                            ((regions_i[i].r || !need_r_i) && (regions_i[i].w || !need_w_i) &&
                             (regions_i[i].x || !need_x_i))));
    end

    // Lowest-numbered match decides.
    always_comb begin
      deny_o = !machine_i;
      for (int i = Regions - 1; i >= 0; i--) begin
        if (match[i]) begin
          deny_o = !perm_ok[i];
        end
      end
    end

    if (Regions < PmpMaxRegions) begin : g_unused_regions
      logic unused_regions;
      assign unused_regions = ^regions_i[PmpMaxRegions-1:Regions];
    end
  end

endmodule
