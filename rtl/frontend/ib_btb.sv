// ib_btb: set-associative branch target buffer, Cfg.BtbEntries in Cfg.BtbWays ways.
//
// The set is indexed by the fetch-block address (pc[3 +: IndexBits]), so that the four
// halfword slots of a block share one set; an entry holds a valid bit, the full tag
// pc[31:3+IndexBits], the slot pc[2:1] where its instruction starts, its length (compressed
// or not) and its kind (branch, jump, call, return) in flops, and its last target in one
// ib_ram_1r1w per way. F1 looks up one set a cycle and gets, per slot, a hit and the hitting
// entry's length, kind and target. The set is selected by a one-hot register loaded every
// cycle with the decoded set of the next cycle's block (both candidates decoded,
// lookup_next_adv_i selects last; reset to set 0); the same next set is the read address of
// the target RAMs, so their data arrives in F1; the tag uses lookup_blk_i. Training (one update
// a cycle) looks up the set of the update's PC: a hit rewrites length and kind, and the target
// when the transfer was taken; a miss of a taken transfer allocates the first invalid way of
// the set, else the way the set's tree pseudo-LRU names; hits and allocations become most
// recently used. A lookup sees the training writes of earlier cycles: a target written at the
// edge of the lookup's read comes from a register. flush_i (fence.i) clears every valid bit.
// A removal (remove_valid_i) clears the entry of the slot of remove_pc_i and a 32-bit entry of
// the slot before it, in the cycle after an instruction that is no control transfer
// mispredicted on it or a 32-bit instruction was refetched because of it.
module ib_btb #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
) (
  // Clock and reset
  input  logic                               clk_i,
  input  logic                               rst_ni,
  // Lookup (F1)
  input  ib_frontend_pkg::block_addr_t       lookup_blk_i,
  input  logic                               lookup_next_adv_i,       // next block is adv_blk
  input  ib_frontend_pkg::block_addr_t       lookup_next_adv_blk_i,   // next block, advancing
  input  ib_frontend_pkg::block_addr_t       lookup_next_hold_blk_i,  // next block otherwise
  output ib_frontend_pkg::slot_mask_t        slot_hit_o,
  output ib_frontend_pkg::slot_mask_t        slot_rvc_o,
  output ib_frontend_pkg::ib_btb_kind_e [ib_pkg::FetchHalfwords-1:0] slot_kind_o,
  output ib_frontend_pkg::half_addr_t [ib_pkg::FetchHalfwords-1:0] slot_target_o,
  // Training
  input  logic                               train_valid_i,
  input  ib_frontend_pkg::half_addr_t        train_pc_i,
  input  logic                               train_rvc_i,
  input  ib_frontend_pkg::ib_btb_kind_e      train_kind_i,
  input  logic                               train_taken_i,
  input  ib_frontend_pkg::half_addr_t        train_target_i,
  // Removal of the entry that predicted a transfer where there is none
  input  logic                               remove_valid_i,
  input  ib_frontend_pkg::half_addr_t        remove_pc_i,
  // Invalidate all entries
  input  logic                               flush_i
);
  import ib_frontend_pkg::*;

  localparam int unsigned Ways = Cfg.BtbWays;
  localparam int unsigned Sets = Cfg.BtbEntries / Cfg.BtbWays;
  localparam int unsigned IndexBits = (Sets > 1) ? $clog2(Sets) : 1;
  localparam int unsigned UsedIndexBits = $clog2(Sets);
  localparam int unsigned TagBits = BlockBits - UsedIndexBits;
  localparam int unsigned WayBits = (Ways > 1) ? $clog2(Ways) : 1;
  localparam int unsigned LruBits = (Ways > 1) ? Ways - 1 : 1;
  localparam int unsigned Slots = ib_pkg::FetchHalfwords;

  if (Cfg.BtbEntries < 4 || (Cfg.BtbEntries & (Cfg.BtbEntries - 1)) != 0) begin : g_bad_entries
    $fatal(1, "ib_btb: BtbEntries must be a power of two >= 4, is %0d", Cfg.BtbEntries);
  end
  if (Ways < 1 || (Ways & (Ways - 1)) != 0 || Ways > Cfg.BtbEntries) begin : g_bad_ways
    $fatal(1, "ib_btb: BtbWays must be a power of two <= BtbEntries, is %0d", Ways);
  end

  typedef logic [TagBits-1:0] tag_t;
  typedef logic [IndexBits-1:0] index_t;
  typedef logic [WayBits-1:0] way_t;

  // Arrays up to 256 bits stay flops: at 0.29 um2 a flop, 256 bits with their multiplexers
  // take about the area of the smallest macro (fakeregfile_32x46, 82 um2).
  localparam int unsigned TableFlopMaxBits = 256;
  localparam int unsigned RamSets = 1 << IndexBits;  // at least 2 words

  // Entry fields in flops; the target is in the way's target RAM.
  typedef struct packed {
    tag_t         tag;
    slot_t        slot;
    logic         rvc;
    ib_btb_kind_e kind;
  } entry_t;

  logic   valid_q[Sets][Ways];
  entry_t entry_q[Sets][Ways];
  logic [LruBits-1:0] lru_q[Sets];

  function automatic tag_t tag_of(block_addr_t blk);
    return tag_t'(blk >> UsedIndexBits);
  endfunction

  // Tree pseudo-LRU over Ways leaves. Node n has children 2n+1 and 2n+2; a node bit of 0
  // means the next victim lies in the left (lower-numbered) half.
  function automatic way_t lru_victim(logic [LruBits-1:0] tree);
    int unsigned node;
    way_t way;
    node = 0;
    way = '0;
    for (int unsigned level = 0; level < WayBits; level++) begin
      if (Ways > 1) begin
        way[WayBits-1-level] = tree[node];
        node = 2 * node + 1 + int'(tree[node]);
      end
    end
    return way;
  endfunction

  // Marks a way most recently used: every node on its path points away from it.
  function automatic logic [LruBits-1:0] lru_touch(logic [LruBits-1:0] tree, way_t way);
    logic [LruBits-1:0] result;
    int unsigned node;
    logic dir;
    result = tree;
    node = 0;
    for (int unsigned level = 0; level < WayBits; level++) begin
      if (Ways > 1) begin
        dir = way[WayBits-1-level];
        result[node] = !dir;
        node = 2 * node + 1 + int'(dir);
      end
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Lookup: one-hot set select, a tag compare per way, a slot match per way and slot
  // ---------------------------------------------------------------------------------------------
  typedef logic [Sets-1:0] set_sel_t;

  index_t   lookup_index;
  index_t   adv_index;
  index_t   hold_index;
  index_t   next_index;
  set_sel_t set_sel_q;
  tag_t     lookup_tag;
  logic [Ways-1:0] way_valid;
  entry_t   way_entry[Ways];
  half_addr_t way_target[Ways];
  logic [Ways-1:0] lookup_match;

  assign lookup_index = (Sets > 1) ? lookup_blk_i[IndexBits-1:0] : '0;
  assign adv_index = (Sets > 1) ? lookup_next_adv_blk_i[IndexBits-1:0] : '0;
  assign hold_index = (Sets > 1) ? lookup_next_hold_blk_i[IndexBits-1:0] : '0;
  assign next_index = lookup_next_adv_i ? adv_index : hold_index;
  assign lookup_tag = tag_of(lookup_blk_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_sel_q <= set_sel_t'(1);
    end else begin
      set_sel_q <= lookup_next_adv_i ? set_sel_t'(1) << adv_index : set_sel_t'(1) << hold_index;
    end
  end

  // The selected set's ways: an AND-OR over the sets by the one-hot select.
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      way_valid[w] = 1'b0;
      way_entry[w] = '0;
      for (int unsigned i = 0; i < Sets; i++) begin
        way_valid[w] |= set_sel_q[i] && valid_q[i][w];
        way_entry[w] |= set_sel_q[i] ? entry_q[i][w] : '0;
      end
      lookup_match[w] = way_valid[w] && way_entry[w].tag == lookup_tag;
    end
  end

  // Training never holds two valid entries for one slot of one block (it allocates only on a
  // miss), so at most one way hits a slot (a_slot_hit_onehot) and the fields are an AND-OR
  // over the ways.
  logic [Ways-1:0] slot_way_hit[Slots];

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      slot_hit_o[s] = 1'b0;
      slot_rvc_o[s] = 1'b0;
      slot_kind_o[s] = BTB_BRANCH;
      slot_target_o[s] = '0;
      for (int unsigned w = 0; w < Ways; w++) begin
        slot_way_hit[s][w] = lookup_match[w] && way_entry[w].slot == slot_t'(s);
        slot_hit_o[s] |= slot_way_hit[s][w];
        slot_rvc_o[s] |= slot_way_hit[s][w] && way_entry[w].rvc;
        slot_kind_o[s] = ib_btb_kind_e'(slot_kind_o[s] | (slot_way_hit[s][w] ? way_entry[w].kind
                                                                              : BTB_BRANCH));
        slot_target_o[s] |= slot_way_hit[s][w] ? way_target[w] : '0;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Training
  // ---------------------------------------------------------------------------------------------
  block_addr_t train_blk;
  slot_t       train_slot;
  index_t      train_index;
  tag_t        train_tag;
  logic        train_hit;
  way_t        train_hit_way;
  logic        train_has_invalid;
  way_t        train_invalid_way;
  way_t        train_way;
  logic        train_write;
  entry_t      train_entry;

  assign train_blk = train_pc_i[HalfBits-1:SlotBits];
  assign train_slot = train_pc_i[SlotBits-1:0];
  assign train_index = (Sets > 1) ? train_blk[IndexBits-1:0] : '0;
  assign train_tag = tag_of(train_blk);

  always_comb begin
    train_hit = 1'b0;
    train_hit_way = '0;
    train_has_invalid = 1'b0;
    train_invalid_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (valid_q[train_index][w] && entry_q[train_index][w].tag == train_tag &&
          entry_q[train_index][w].slot == train_slot) begin
        train_hit = 1'b1;
        train_hit_way = way_t'(w);
      end
      if (!valid_q[train_index][w]) begin
        train_has_invalid = 1'b1;
        train_invalid_way = way_t'(w);
      end
    end
  end

  always_comb begin
    if (train_hit) begin
      train_way = train_hit_way;
    end else if (train_has_invalid) begin
      train_way = train_invalid_way;
    end else begin
      train_way = lru_victim(lru_q[train_index]);
    end
  end

  // Removal: the entry starting at the slot, or a 32-bit one ending there (same block).
  block_addr_t     rm_blk;
  slot_t           rm_slot;
  index_t          rm_index;
  tag_t            rm_tag;
  logic [Ways-1:0] rm_way;

  assign rm_blk = remove_pc_i[HalfBits-1:SlotBits];
  assign rm_slot = remove_pc_i[SlotBits-1:0];
  assign rm_index = (Sets > 1) ? rm_blk[IndexBits-1:0] : '0;
  assign rm_tag = tag_of(rm_blk);

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      rm_way[w] = remove_valid_i && valid_q[rm_index][w] && entry_q[rm_index][w].tag == rm_tag &&
                  (entry_q[rm_index][w].slot == rm_slot ||
                   (!entry_q[rm_index][w].rvc && rm_slot != '0 &&
                    entry_q[rm_index][w].slot == rm_slot - slot_t'(1)));
    end
  end

  // A hit is rewritten (length, kind, and the target when taken); a miss is allocated only
  // when the transfer was taken.
  assign train_write = train_valid_i && (train_hit || train_taken_i);

  assign train_entry.tag = train_tag;
  assign train_entry.slot = train_slot;
  assign train_entry.rvc = train_rvc_i;
  assign train_entry.kind = train_kind_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned i = 0; i < Sets; i++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          valid_q[i][w] <= 1'b0;
        end
        lru_q[i] <= '0;
      end
    end else if (flush_i) begin
      for (int unsigned i = 0; i < Sets; i++) begin
        for (int unsigned w = 0; w < Ways; w++) begin
          valid_q[i][w] <= 1'b0;
        end
      end
    end else begin
      // A removal and a training write of one cycle never name the same entry: training
      // comes from control transfers, removals from the others and from length refetches.
      for (int unsigned w = 0; w < Ways; w++) begin
        if (rm_way[w]) begin
          valid_q[rm_index][w] <= 1'b0;
        end
      end
      if (train_write) begin
        valid_q[train_index][train_way] <= 1'b1;
        if (Ways > 1) begin
          lru_q[train_index] <= lru_touch(lru_q[train_index], train_way);
        end
      end
    end
  end

  // Entry contents are datapath: written with their valid bit, never read while invalid.
  always_ff @(posedge clk_i) begin
    if (train_write && !flush_i) begin
      entry_q[train_index][train_way] <= train_entry;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Targets: one RAM per way, read at the next set, written by a taken training (a hit that was
  // not taken keeps its target). A target written at the edge of the read that returns the
  // old word comes from the register of the last target written.
  // ---------------------------------------------------------------------------------------------
  logic            target_write;
  logic [Ways-1:0] target_way_write;
  logic            adv_same_set;        // the advancing candidate's set is written at this edge
  logic            hold_same_set;
  logic [Ways-1:0] target_bypass_q;     // per way: the target read was written at its edge
  half_addr_t      last_target_q;
  half_addr_t      target_rdata[Ways];

  assign target_write = train_valid_i && train_taken_i && !flush_i;
  assign adv_same_set = adv_index == train_index;
  assign hold_same_set = hold_index == train_index;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      target_way_write[w] = target_write && train_way == way_t'(w);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_bypass_q <= '0;
    end else begin
      target_bypass_q <= target_way_write & {Ways{lookup_next_adv_i ? adv_same_set :
                                                                      hold_same_set}};
    end
  end

  always_ff @(posedge clk_i) begin
    if (target_write) begin
      last_target_q <= train_target_i;
    end
  end

  for (genvar gw = 0; gw < Ways; gw++) begin : g_target
    ib_ram_1r1w #(
      .Depth      (RamSets),
      .Width      (HalfBits),
      .FlopMaxBits(TableFlopMaxBits),
      .HoldData   (1'b0)
    ) u_target_ram (
      .clk_i    (clk_i),
      .rd_req_i (1'b1),
      .rd_addr_i(next_index),
      .rd_data_o(target_rdata[gw]),
      .wr_req_i (target_way_write[gw]),
      .wr_addr_i(train_index),
      .wr_data_i(train_target_i)
    );

    assign way_target[gw] = target_bypass_q[gw] ? last_target_q : target_rdata[gw];
  end

  // Block-address bits above the set index are not needed to select the next set.
  logic unused_next_blk;
  assign unused_next_blk = ^{lookup_next_adv_blk_i, lookup_next_hold_blk_i};

`ifndef SYNTHESIS
  // The select register names the set of this cycle's block.
  a_set_sel_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   set_sel_q == (set_sel_t'(1) << lookup_index));
  // At most one way holds a given slot of a given block.
  for (genvar gs = 0; gs < Slots; gs++) begin : g_one_hit
    a_slot_hit_onehot :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(slot_way_hit[gs]));
  end
  // One target RAM written a cycle.
  a_target_write_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(target_way_write));
  // A valid way's target, from its RAM or the register, is the one written last for it: the
  // reference applies every target write at its edge.
  half_addr_t target_ref_q[Sets][Ways];

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < Ways; w++) begin
      if (target_way_write[w]) begin
        target_ref_q[train_index][w] <= train_target_i;
      end
    end
  end

  for (genvar gw = 0; gw < Ways; gw++) begin : g_target_chk
    a_target_matches :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     way_valid[gw] |-> way_target[gw] == target_ref_q[lookup_index][gw]);
  end
`endif

endmodule
