// ib_frontend_pkg: types shared by the sub-modules of ib_frontend.
//
// A fetch block is the 8-byte aligned group of four halfword slots that F1 requests. F1
// predicts it whole and sends its prediction summary (ib_fetch_block_t) with the request; the
// summary waits in the outstanding-fetch queue until the block's response is written into the
// realignment buffer, where every halfword (ib_halfword_t) carries the parts of the summary
// that its instruction needs. Widths of the history and return-stack pointer fields are the
// maxima of ib_bp_meta_t; a configuration uses the low bits and leaves the rest zero.
package ib_frontend_pkg;

  import ib_pkg::*;

  localparam int unsigned SlotBits = $clog2(FetchHalfwords);  // slot index in a fetch block
  localparam int unsigned BlockBits = XLEN - $clog2(FetchBytes);  // fetch-block address bits
  localparam int unsigned HalfBits = XLEN - 1;  // halfword address bits [31:1]
  localparam int unsigned HwCountBits = SlotBits + 1;  // 0..FetchHalfwords halfwords
  // Fetch blocks outstanding; on the I-cache port also the credits of its response FIFO.
  localparam int unsigned FetchQueueDepth = 6;
  // Halfwords reserved in the realignment buffer for the outstanding blocks.
  localparam int unsigned ResvBits = $clog2(FetchQueueDepth * FetchHalfwords + 1);

  typedef logic [SlotBits-1:0] slot_t;
  typedef logic [BlockBits-1:0] block_addr_t;  // address bits [31:3]
  typedef logic [HalfBits-1:0] half_addr_t;  // address bits [31:1]
  typedef logic [FetchHalfwords-1:0] slot_mask_t;  // one bit per halfword slot of a block
  typedef logic [HwCountBits-1:0] hw_count_t;  // halfwords of one block, 0..4
  typedef logic [ResvBits-1:0] resv_count_t;  // halfwords of the outstanding blocks

  // Kind of control transfer held in a BTB entry.
  typedef enum logic [2:0] {
    BTB_BRANCH    = 3'd0, // conditional branch: direction from the gshare counter
    BTB_JUMP      = 3'd1, // jal or jalr that is neither call nor return
    BTB_CALL      = 3'd2, // pushes the return address
    BTB_RET       = 3'd3, // target from the return stack, pops
    BTB_COROUTINE = 3'd4  // target from the return stack, pops, then pushes the return address
  } ib_btb_kind_e;

  // Prediction summary of one fetch block, from F1 to the realignment buffer.
  typedef struct packed {
    block_addr_t              blk;        // fetch-block address
    slot_t                    first_slot; // first halfword used (the fetch PC's slot)
    slot_t                    last_slot;  // last halfword used
    logic                     taken;      // last_slot ends a predicted-taken transfer
    half_addr_t               target;     // predicted target when taken
    slot_mask_t               btb_hit;    // per slot: the BTB holds a transfer starting here
    slot_mask_t               cond_before;// per slot: a BTB-hit branch of the block before it
    logic [GhrMaxBits-1:0]    ghr;        // history the block was predicted with
    logic [RasPtrMaxBits-1:0] ras_ptr;    // return-stack pointer before the block
    half_addr_t               ras_top;    // return-stack top entry before the block
    logic                     icache;     // sent to the I-cache port, else to the ITCM port
  } ib_fetch_block_t;

  // Datapath part of one realignment-buffer halfword. Its control part (valid through the
  // occupancy, first half of a 32-bit instruction, predicted-taken end, fault) is kept apart.
  typedef struct packed {
    logic [15:0]              data;
    half_addr_t               pc;         // halfword address
    logic                     btb_hit;
    half_addr_t               target;     // predicted target when this halfword ends a taken
                                          // transfer
    logic                     cond_before;
    logic [GhrMaxBits-1:0]    ghr;
    logic [RasPtrMaxBits-1:0] ras_ptr;
    half_addr_t               ras_top;
  } ib_halfword_t;

  // Control part of one realignment-buffer halfword.
  typedef struct packed {
    logic long_start;                     // bits [1:0] == 2'b11: starts a 32-bit instruction
    logic taken;                          // ends a predicted-taken transfer; the next
                                          // halfword comes from the predicted target
    logic fault;                          // fetched with a bus or uncorrectable ECC error
  } ib_halfword_ctrl_t;

endpackage
