// ib_gshare: Cfg.GshareEntries two-bit saturating direction counters in two ib_ram_1r1w.
//
// The counter of the halfword at pc is at index pc[HistLen:1] ^ ghr (HistLen = log2 of the
// entries, the history length), held as rows of four: row pc[HistLen:3] ^ ghr[HistLen-1:2],
// column slot ^ ghr[1:0], so one row gives the four slots of a fetch block; a RAM word holds
// WordRows rows. Lookup: the word of the next cycle's block and history (lookup_next_adv_i
// picks the candidate) is the read address of the lookup RAM, and registers loaded with it
// pick the row (one-hot) and column order, so F1 gets the read data and an AND-OR:
// slot_taken_o, the taken bit (counter >= 2) of each slot. Training (one counter a cycle, up
// when taken, down when not, saturating at 0 and 3): the training RAM, a copy, reads the word
// in the cycle before (train_next_*_i, the update that train_*_i carries one cycle later); the
// modified word is written to both RAMs and seen by a lookup of the next cycle. The last word
// written is kept in a register and replaces a read of the same word made at the edge of its
// write (the RAMs return the old word then). After reset a walk writes every word with
// weakly-not-taken counters (1), one word a cycle, GshareEntries / (4 * WordRows) cycles;
// while it runs (init_busy_o) slot_taken_o is 0 and training is dropped. No handshake.
module ib_gshare #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  localparam int unsigned HistLen = $clog2(Cfg.GshareEntries)
) (
  // Clock and reset
  input  logic                         clk_i,
  input  logic                         rst_ni,
  // Lookup (F1): the block and history of this cycle, and those of the next cycle
  input  ib_frontend_pkg::block_addr_t lookup_blk_i,
  input  logic [HistLen-1:0]           lookup_ghr_i,
  input  logic                         lookup_next_adv_i,       // next lookup is the adv one
  input  ib_frontend_pkg::block_addr_t lookup_next_adv_blk_i,   // next block, advancing
  input  logic [HistLen-1:0]           lookup_next_adv_ghr_i,   // next history, advancing
  input  ib_frontend_pkg::block_addr_t lookup_next_hold_blk_i,  // next block otherwise
  input  logic [HistLen-1:0]           lookup_next_hold_ghr_i,  // next history otherwise
  output ib_frontend_pkg::slot_mask_t  slot_taken_o,       // per slot: counter predicts taken
  // Training read: the conditional branch that trains in the next cycle
  input  logic                         train_next_valid_i,
  input  ib_frontend_pkg::half_addr_t  train_next_pc_i,    // halfword address [31:1]
  input  logic [HistLen-1:0]           train_next_ghr_i,   // history it was predicted with
  // Training (one resolved conditional branch)
  input  logic                         train_valid_i,
  input  ib_frontend_pkg::half_addr_t  train_pc_i,         // halfword address [31:1]
  input  logic [HistLen-1:0]           train_ghr_i,        // history it was predicted with
  input  logic                         train_taken_i,      // resolved direction
  // Initialization walk after reset: no prediction, no training
  output logic                         init_busy_o
);
  import ib_frontend_pkg::*;

  localparam int unsigned Slots = ib_pkg::FetchHalfwords;
  localparam int unsigned CounterBits = 2;
  localparam int unsigned Rows = Cfg.GshareEntries / Slots;
  localparam int unsigned RowBits = HistLen - 2;
  localparam int unsigned WordRows = (Rows >= 8) ? 4 : 2;  // rows in one RAM word
  localparam int unsigned SubBits = $clog2(WordRows);  // row within the word
  localparam int unsigned Words = Rows / WordRows;
  localparam int unsigned WordAddrBits = RowBits - SubBits;
  localparam int unsigned CountersPerWord = WordRows * Slots;
  localparam int unsigned PosBits = $clog2(CountersPerWord);  // counter within the word
  localparam int unsigned WordWidth = CountersPerWord * CounterBits;
  // Arrays up to 256 bits stay flops: at 0.29 um2 a flop, 256 bits with their multiplexers
  // take about the area of the smallest macro (fakeregfile_32x46, 82 um2).
  localparam int unsigned TableFlopMaxBits = 256;
  localparam logic [1:0] CounterReset = 2'b01;
  localparam logic [1:0] CounterMax = 2'b11;
  localparam logic [1:0] CounterMin = 2'b00;

  if (Cfg.GshareEntries < 16 || (Cfg.GshareEntries & (Cfg.GshareEntries - 1)) != 0)
  begin : g_bad_entries
    $fatal(1, "ib_gshare: GshareEntries must be a power of two >= 16, is %0d", Cfg.GshareEntries);
  end

  typedef logic [RowBits-1:0] row_t;
  typedef logic [WordAddrBits-1:0] word_addr_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [WordRows-1:0] sub_sel_t;
  typedef logic [PosBits-1:0] pos_t;

  localparam word_t InitWord = {CountersPerWord{CounterReset}};

  // ---------------------------------------------------------------------------------------------
  // Initialization walk: one word a cycle from word 0 after reset
  // ---------------------------------------------------------------------------------------------
  logic       init_busy_q;
  word_addr_t walk_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_busy_q <= 1'b1;
      walk_addr_q <= '0;
    end else if (init_busy_q) begin
      walk_addr_q <= walk_addr_q + word_addr_t'(1);
      if (walk_addr_q == word_addr_t'(Words - 1)) begin
        init_busy_q <= 1'b0;
      end
    end
  end

  assign init_busy_o = init_busy_q;

  // ---------------------------------------------------------------------------------------------
  // Write port of both RAMs: the walk, else the training; the last word written
  // ---------------------------------------------------------------------------------------------
  logic       wr_req;
  word_addr_t wr_addr;
  word_t      wr_data;
  word_t      last_wr_q;          // word written at the last edge with a write
  word_addr_t train_addr;
  word_t      train_new_word;

  assign wr_req = init_busy_q || train_valid_i;
  assign wr_addr = init_busy_q ? walk_addr_q : train_addr;
  assign wr_data = init_busy_q ? InitWord : train_new_word;

  always_ff @(posedge clk_i) begin
    if (wr_req) begin
      last_wr_q <= wr_data;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Lookup: the next cycle's word into the lookup RAM, row and column registered beside it
  // ---------------------------------------------------------------------------------------------
  row_t       adv_row;
  row_t       hold_row;
  row_t       next_row;
  word_addr_t next_addr;
  logic       adv_bypass;          // the advancing candidate's word is written at this edge
  logic       hold_bypass;
  sub_sel_t   sub_sel_q;           // one-hot: row of the block within the word read
  logic [1:0] col_xor_q;
  logic       lookup_bypass_q;     // the word read was written at the edge of the read
  word_t      lookup_rdata;
  word_t      lookup_word;

  assign adv_row = lookup_next_adv_blk_i[RowBits-1:0] ^ lookup_next_adv_ghr_i[HistLen-1:2];
  assign hold_row = lookup_next_hold_blk_i[RowBits-1:0] ^ lookup_next_hold_ghr_i[HistLen-1:2];
  assign next_row = lookup_next_adv_i ? adv_row : hold_row;
  assign next_addr = next_row[RowBits-1:SubBits];

  // Both candidates are compared with the write address before the late select.
  assign adv_bypass = wr_req && adv_row[RowBits-1:SubBits] == wr_addr;
  assign hold_bypass = wr_req && hold_row[RowBits-1:SubBits] == wr_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_sel_q <= sub_sel_t'(1);
      col_xor_q <= '0;
      lookup_bypass_q <= 1'b0;
    end else begin
      sub_sel_q <= sub_sel_t'(1) << next_row[SubBits-1:0];
      col_xor_q <= lookup_next_adv_i ? lookup_next_adv_ghr_i[1:0] : lookup_next_hold_ghr_i[1:0];
      lookup_bypass_q <= lookup_next_adv_i ? adv_bypass : hold_bypass;
    end
  end

  assign lookup_word = lookup_bypass_q ? last_wr_q : lookup_rdata;

  // Taken bit of each column of the block's row, then the column of each slot.
  logic [Slots-1:0] col_taken;

  always_comb begin
    for (int unsigned c = 0; c < Slots; c++) begin
      col_taken[c] = 1'b0;
      for (int unsigned r = 0; r < WordRows; r++) begin
        col_taken[c] |= sub_sel_q[r] && lookup_word[(r*Slots+c)*CounterBits+1];
      end
    end
  end

  always_comb begin
    for (int unsigned s = 0; s < Slots; s++) begin
      slot_taken_o[s] = !init_busy_q && col_taken[2'(s)^col_xor_q];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Training: word read from the training RAM a cycle early, one counter modified
  // ---------------------------------------------------------------------------------------------
  logic [HistLen-1:0] train_next_index;
  word_addr_t         train_next_addr;
  logic               train_bypass_q;  // the word read was written at the edge of the read
  word_t              train_rdata;
  logic [HistLen-1:0] train_index;
  pos_t               train_pos;
  word_t              train_old_word;
  logic [1:0]         train_old;
  logic [1:0]         train_new;

  assign train_next_index = train_next_pc_i[HistLen-1:0] ^ train_next_ghr_i;
  assign train_next_addr = train_next_index[HistLen-1-:WordAddrBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_bypass_q <= 1'b0;
    end else begin
      train_bypass_q <= wr_req && train_next_addr == wr_addr;
    end
  end

  // The two RAMs, written with the same words: the lookup RAM reads every cycle, the training
  // RAM the word of the next cycle's training.
  localparam int unsigned NumRams = 2;
  localparam int unsigned LookupRam = 0;
  localparam int unsigned TrainRam = 1;

  logic       ram_rd_req[NumRams];
  word_addr_t ram_rd_addr[NumRams];
  word_t      ram_rd_data[NumRams];

  assign ram_rd_req[LookupRam] = 1'b1;
  assign ram_rd_addr[LookupRam] = next_addr;
  assign ram_rd_req[TrainRam] = train_next_valid_i;
  assign ram_rd_addr[TrainRam] = train_next_addr;
  assign lookup_rdata = ram_rd_data[LookupRam];
  assign train_rdata = ram_rd_data[TrainRam];

  for (genvar g = 0; g < NumRams; g++) begin : g_ram
    ib_ram_1r1w #(
      .Depth      (Words),
      .Width      (WordWidth),
      .FlopMaxBits(TableFlopMaxBits),
      .HoldData   (1'b0)
    ) u_ram (
      .clk_i    (clk_i),
      .rd_req_i (ram_rd_req[g]),
      .rd_addr_i(ram_rd_addr[g]),
      .rd_data_o(ram_rd_data[g]),
      .wr_req_i (wr_req),
      .wr_addr_i(wr_addr),
      .wr_data_i(wr_data)
    );
  end

  assign train_index = train_pc_i[HistLen-1:0] ^ train_ghr_i;
  assign train_addr = train_index[HistLen-1-:WordAddrBits];
  assign train_pos = train_index[PosBits-1:0];
  assign train_old_word = train_bypass_q ? last_wr_q : train_rdata;
  assign train_old = train_old_word[train_pos*CounterBits+:CounterBits];

  always_comb begin
    train_new = train_old;
    if (train_taken_i && train_old != CounterMax) begin
      train_new = train_old + 2'd1;
    end else if (!train_taken_i && train_old != CounterMin) begin
      train_new = train_old - 2'd1;
    end
  end

  always_comb begin
    train_new_word = train_old_word;
    train_new_word[train_pos*CounterBits+:CounterBits] = train_new;
  end

  // Block-address bits above the row index are not used by the hash; this cycle's block and
  // history are only checked against the lookup registers.
  logic unused_lookup;
  assign unused_lookup = ^{lookup_next_adv_blk_i[BlockBits-1:RowBits],
                           lookup_next_hold_blk_i[BlockBits-1:RowBits], lookup_blk_i, lookup_ghr_i};

  // The training read needs the word address only.
  logic unused_train_pc;
  assign unused_train_pc = ^{train_pc_i[HalfBits-1:HistLen], train_next_pc_i[HalfBits-1:HistLen],
                             train_next_index[PosBits-1:0]};

`ifndef SYNTHESIS
  // The lookup registers name the row and column order of this cycle's block and history.
  row_t lookup_row;
  row_t lookup_row_q;
  assign lookup_row = lookup_blk_i[RowBits-1:0] ^ lookup_ghr_i[HistLen-1:2];

  // The training of this cycle is the one whose word was read in the last cycle.
  logic       train_read_q;
  word_addr_t train_read_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_row_q <= '0;
      train_read_q <= 1'b0;
      train_read_addr_q <= '0;
    end else begin
      lookup_row_q <= next_row;
      train_read_q <= train_next_valid_i;
      train_read_addr_q <= train_next_addr;
    end
  end

  a_row_sel_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_row_q == lookup_row
                   && sub_sel_q == (sub_sel_t'(1) << lookup_row[SubBits-1:0])
                   && col_xor_q == lookup_ghr_i[1:0]);
  a_sub_sel_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot(sub_sel_q));
  a_train_read_before :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_valid_i == train_read_q
                   && (!train_valid_i || train_addr == train_read_addr_q));
  a_train_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) train_valid_i |-> !$isunknown(
    {train_pc_i[HistLen-1:0], train_ghr_i, train_taken_i}
  ));
  // The word a lookup or a training gets, from its RAM or the register, is the one written
  // last at its address: the reference applies every write at its edge (the walk writes every
  // word before the first lookup that predicts).
  word_t      word_ref_q[Words];
  word_addr_t lookup_addr_q;

  always_ff @(posedge clk_i) begin
    lookup_addr_q <= next_addr;
    if (wr_req) begin
      word_ref_q[wr_addr] <= wr_data;
    end
  end

  a_lookup_word_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !init_busy_q |-> lookup_word == word_ref_q[lookup_addr_q]);
  a_train_word_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   train_valid_i && !init_busy_q |-> train_old_word == word_ref_q[train_addr]);
  // The walk ends GshareEntries / (4 * WordRows) cycles after reset and does not restart.
  a_walk_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_busy_q |=> !init_busy_q);
`endif

endmodule
