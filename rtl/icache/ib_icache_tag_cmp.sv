// ib_icache_tag_cmp: F2 tag check of one I-cache set: parity, compare and way choice.
//
// Each way's tag codeword ({parity, valid, tag}, even parity) is checked and compared with
// cmp_tag_i. A way hits when its parity holds, it is valid and its tag matches; a way whose
// parity fails never hits and is reported (the lowest such way). The free way for a refill is
// the lowest invalid or parity-failing way. A read injection (inj_valid_i) flips inj_mask_i
// in the codeword of the lowest way whose stored tag matches before the check, and fires only
// when there is one. A way disabled (way_en_i low) never hits, is never reported and is never
// chosen as the free way. tag_bad_w_o gives the parity check of every enabled way.
// Latency: combinational, after the tag arrays' read data. Handshakes: none.
module ib_icache_tag_cmp #(
  parameter int unsigned  Ways = 4,
  parameter int unsigned  TagBits = 19,
  localparam int unsigned TagCwBits = TagBits + 2,
  localparam int unsigned WaysBits = (Ways > 1) ? $clog2(Ways) : 1
) (
  // Tags of the set and the tag looked for
  input  logic [Ways-1:0][TagCwBits-1:0] tag_rdata_i,
  input  logic [TagBits-1:0]             cmp_tag_i,
  input  logic [Ways-1:0]                way_en_i,         // ways in use
  // Read injection
  input  logic                           inj_valid_i,
  input  logic [TagCwBits-1:0]           inj_mask_i,
  output logic                           inj_fire_o,
  // Result
  output logic [Ways-1:0]                hit_w_o,
  output logic                           hit_o,
  output logic [WaysBits-1:0]            hit_way_o,
  output logic                           tag_bad_o,
  output logic [WaysBits-1:0]            tag_bad_way_o,
  output logic [Ways-1:0]                tag_bad_w_o,      // parity fails, per enabled way
  output logic                           have_free_o,
  output logic [WaysBits-1:0]            free_way_o
);
  logic [Ways-1:0]                raw_match;
  logic [Ways-1:0]                tag_bad_w;
  logic [Ways-1:0][TagCwBits-1:0] tag_eff;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      raw_match[w] = way_en_i[w] && tag_rdata_i[w][TagBits] && tag_rdata_i[w][TagBits-1:0] == cmp_tag_i;
    end
  end

  assign inj_fire_o = inj_valid_i && |raw_match;

  always_comb begin
    logic first;
    first = 1'b1;
    for (int w = 0; w < Ways; w++) begin
      tag_eff[w] = tag_rdata_i[w];
      if (inj_fire_o && raw_match[w] && first) begin
        tag_eff[w] = tag_rdata_i[w] ^ inj_mask_i;
      end
      if (raw_match[w]) begin
        first = 1'b0;
      end
    end
  end

  always_comb begin
    hit_o = 1'b0;
    hit_way_o = '0;
    tag_bad_o = 1'b0;
    tag_bad_way_o = '0;
    have_free_o = 1'b0;
    free_way_o = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      tag_bad_w[w] = way_en_i[w] && ^tag_eff[w];
      hit_w_o[w] = way_en_i[w] && !tag_bad_w[w] && tag_eff[w][TagBits] &&
                   tag_eff[w][TagBits-1:0] == cmp_tag_i;
      if (hit_w_o[w]) begin
        hit_o = 1'b1;
        hit_way_o = WaysBits'(w);
      end
      if (tag_bad_w[w]) begin
        tag_bad_o = 1'b1;
        tag_bad_way_o = WaysBits'(w);
      end
      if (way_en_i[w] && (tag_bad_w[w] || !tag_eff[w][TagBits])) begin
        have_free_o = 1'b1;
        free_way_o = WaysBits'(w);
      end
    end
  end

  assign tag_bad_w_o = tag_bad_w;

endmodule
