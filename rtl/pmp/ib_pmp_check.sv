// ib_pmp_check: physical-memory-protection check of one aligned 32-bit word access.
//
// The granularity is 4 bytes (G = 0): every region boundary is word aligned, so an access
// that lies in one 32-bit word (every aligned load, store, AMO and every fetch word) lies
// wholly inside or wholly outside each region, and the check needs the word address only.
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
    assign unused_inputs = ^{regions_i, word_i, machine_i, need_r_i, need_w_i, need_x_i};
    assign deny_o = 1'b0;
  end else begin : g_regions
    // pmpaddr holds address bits [33:2]; physical addresses have 32 bits.
    logic [31:0] addr;
    logic [Regions-1:0] below;   // addr < pmpaddr[i]
    logic [Regions-1:0] match;
    logic [Regions-1:0] perm_ok;

    assign addr = {2'b00, word_i};

    for (genvar i = 0; i < Regions; i++) begin : g_region
      logic [31:0] dont_care;  // NAPOT: the trailing ones of pmpaddr and the zero after them
      logic        above_lo;

      assign below[i] = addr < regions_i[i].addr;
      if (i == 0) begin : g_first
        assign above_lo = 1'b1;
      end else begin : g_next
        assign above_lo = !below[i-1];
      end

      assign dont_care[0] = 1'b1;
      for (genvar b = 1; b < 32; b++) begin : g_dont_care
        assign dont_care[b] = &regions_i[i].addr[b-1:0];
      end

      always_comb begin
        unique case (regions_i[i].mode)
          ModeTor:   match[i] = above_lo && below[i];
          ModeNa4:   match[i] = (addr == regions_i[i].addr);
          ModeNapot: match[i] = ((addr ^ regions_i[i].addr) & ~dont_care) == '0;
          default:   match[i] = 1'b0;
        endcase
      end

      assign perm_ok[i] = (machine_i && !regions_i[i].lock) ||
                          ((regions_i[i].r || !need_r_i) && (regions_i[i].w || !need_w_i) &&
                           (regions_i[i].x || !need_x_i));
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
