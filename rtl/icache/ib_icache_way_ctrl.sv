// ib_icache_way_ctrl: ways in use of the I-cache, after repeated parity errors.
//
// Each way records the entry of its last parity error: the tag of a set, or a 64-bit data
// block of a set. A clean read of the recorded entry (a lookup of the set whose tag in that
// way passes parity, or a hit of the block in that way without a data error) clears the
// record. An error on the recorded entry again (after the invalidation and refill that
// followed the first, before any clean read of it) is a stuck bit: way_disable_o takes the
// way out of use from the next cycle, unless it is the last way in use. Errors of a lookup
// that a kill drops in its compare cycle neither record nor disable. alt_way_o is the lowest
// way in use other than the failing one, where the failing line is refetched.
// Latency: way_disable_o in the cycle of the error; way_en_o from a register. Handshakes: none.
module ib_icache_way_ctrl #(
  parameter  int unsigned Ways = 4,
  parameter  int unsigned Sets = 256,
  localparam int unsigned SetBits = $clog2(Sets),
  localparam int unsigned WaysBits = (Ways > 1) ? $clog2(Ways) : 1
) (
  // Clock and reset
  input  logic                clk_i,
  input  logic                rst_ni,
  // Lookup compare of this cycle
  input  logic                lk_cmp_i,        // the lookup evaluates fresh array data
  input  logic                kill_i,          // the lookup is dropped in this cycle
  input  logic [SetBits-1:0]  lk_set_i,
  input  logic [1:0]          lk_blk_i,        // 64-bit block of the line
  input  logic                hit_i,
  input  logic [WaysBits-1:0] hit_way_i,
  input  logic                data_err_i,      // data parity error in the hit way
  input  logic [Ways-1:0]     tag_bad_w_i,     // tag parity error, per way in use
  input  logic                par_data_i,      // the lookup takes a data error
  input  logic                par_tag_i,       // the lookup takes a tag error (no hit)
  input  logic [WaysBits-1:0] tag_bad_way_i,   // the way of that tag error
  // Ways in use
  output logic [Ways-1:0]     way_en_o,
  output logic                way_disable_o,   // the failing way is taken out of use
  output logic [WaysBits-1:0] alt_way_o
);
  typedef logic [SetBits-1:0] set_t;
  typedef logic [WaysBits-1:0] way_t;

  logic [Ways-1:0] way_en_q;
  logic [Ways-1:0] rec_valid_q;
  logic [Ways-1:0] rec_tag_q;        // the entry is the way's tag, else a data block
  set_t            rec_set_q[Ways];
  logic [1:0]      rec_blk_q[Ways];
  logic            par_any;
  way_t            fail_way;
  logic            par_repeat;
  logic            multi_en;         // more than one way in use
  logic            way_disable;
  logic [Ways-1:0] rec_clear;

  assign par_any = (par_data_i || par_tag_i) && !kill_i;
  assign fail_way = par_data_i ? hit_way_i : tag_bad_way_i;
  assign par_repeat = rec_valid_q[fail_way] && rec_tag_q[fail_way] == par_tag_i &&
                      rec_set_q[fail_way] == lk_set_i &&
                      (par_tag_i || rec_blk_q[fail_way] == lk_blk_i);
  assign multi_en = (way_en_q & (way_en_q - 1'b1)) != '0;
  assign way_disable = par_any && par_repeat && multi_en;

  always_comb begin
    alt_way_o = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_en_q[w] && way_t'(w) != fail_way) begin
        alt_way_o = way_t'(w);
      end
    end
  end

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      rec_clear[w] = lk_cmp_i && rec_valid_q[w] && rec_set_q[w] == lk_set_i &&
                     (rec_tag_q[w] ? !tag_bad_w_i[w] :
                      hit_i && !data_err_i && hit_way_i == way_t'(w) &&
                      rec_blk_q[w] == lk_blk_i);
    end
  end

  assign way_en_o = way_en_q;
  assign way_disable_o = way_disable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      way_en_q <= '1;
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (par_any && fail_way == way_t'(w)) begin
          rec_valid_q[w] <= !way_disable;
        end else if (rec_clear[w]) begin
          rec_valid_q[w] <= 1'b0;
        end
      end
      if (way_disable) begin
        way_en_q[fail_way] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Ways; w++) begin
      if (par_any && fail_way == way_t'(w)) begin
        rec_tag_q[w] <= par_tag_i;
        rec_set_q[w] <= lk_set_i;
        rec_blk_q[w] <= lk_blk_i;
      end
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // At least one way stays in use; only a way in use is disabled, and never the last one.
  a_way_in_use : assert property (@(posedge clk_i) disable iff (!rst_ni) way_en_q != '0);
  a_disable_en : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  way_disable |-> way_en_q[fail_way] && multi_en);
  // The refetch of a disabled way's line goes to another way in use.
  a_alt_way : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               way_disable |-> way_en_q[alt_way_o] && alt_way_o != fail_way);
  // An error comes from a lookup compare; data and tag errors are exclusive.
  a_par_cmp : assert property (@(posedge clk_i) disable iff (!rst_ni)
                               (par_data_i || par_tag_i) |-> lk_cmp_i &&
                                                            !(par_data_i && par_tag_i));
  // verilog_format: on
`endif

endmodule
