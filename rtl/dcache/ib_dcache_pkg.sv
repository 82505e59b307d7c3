// ib_dcache_pkg: constants, types and helper functions of the D-cache (doc/dcache.rst).
//
// Line geometry, the AXI IDs and memory attributes of each kind of D-cache access, the tag
// entry layout helpers, and the merge of a store or AMO into a 32-bit word. Every width that
// depends on the configuration is derived inside the modules from ib_pkg::ib_cfg_t.
package ib_dcache_pkg;

  import ib_if_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Line geometry: 32-byte lines of eight 32-bit words
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned LineBytes = 32;
  localparam int unsigned LineWords = 8;
  localparam int unsigned OffsetBits = 5;  // byte offset in a line
  localparam int unsigned WordBits = 3;  // word index in a line
  localparam int unsigned LineAddrBits = 32 - OffsetBits;  // address bits [31:5]
  localparam int unsigned CodeBits = 39;  // SECDED codeword of a data word
  localparam int unsigned WayIdxBits = 3;  // way index field width (up to 8 ways)

  typedef logic [LineAddrBits-1:0] line_addr_t;
  typedef logic [WordBits-1:0] word_idx_t;
  typedef logic [WayIdxBits-1:0] way_idx_t;
  typedef logic [CodeBits-1:0] code_t;

  // ---------------------------------------------------------------------------------------------
  // AXI IDs of the data master (4-bit IDs): one per read slot and per write source, so that
  // responses are routed by ID alone and every read slot may be outstanding at once.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IdRefillBase = 0;  // refill of MSHR m: ID m
  localparam int unsigned IdUcRead = 2;  // uncached or device load
  localparam int unsigned IdWbufBase = 4;  // write-back of buffer entry e: ID 4 + e
  localparam int unsigned IdUcWrite = 8;  // uncached or device store (in order by ID)

  // AxCACHE per attribute (AXI4 memory types): write-back read and write allocate, normal
  // non-cacheable bufferable, device bufferable (posted stores) and device non-bufferable.
  localparam logic [3:0] AxCacheWriteBack = 4'b1111;
  localparam logic [3:0] AxCacheNormalNc = 4'b0011;
  localparam logic [3:0] AxCacheDeviceBuf = 4'b0001;
  localparam logic [3:0] AxCacheDevice = 4'b0000;

  // AxPROT: [0] privileged, [1] non-secure (0: the complex has no security states), [2] data.
  function automatic logic [2:0] ax_prot(logic user);
    return {1'b0, 1'b0, !user};
  endfunction

  // Store-write stage: the data write (store, SC, AMO or scrub) or tag invalidation that the
  // lookup stage of the previous cycle decided. be = 0 with amo = 0 rewrites the old word.
  typedef struct packed {
    logic        data_we;   // write the merged word into way
    logic [7:0]  tag_inv;   // ways whose tag entry becomes invalid
    way_idx_t    way;
    logic [31:0] addr;      // byte address: set and word
    logic [31:0] old;       // corrected old word
    logic [31:0] wdata;     // store data or AMO operand, lane-aligned
    logic [3:0]  be;
    logic        amo;
    ib_amo_op_e  amo_op;
  } w2_t;

  // ---------------------------------------------------------------------------------------------
  // Word merges
  // ---------------------------------------------------------------------------------------------
  // Bytes of wdata where be is set, else the old word's bytes.
  function automatic logic [31:0] merge_bytes(logic [31:0] old, logic [31:0] wdata, logic [3:0] be);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = be[b] ? wdata[8*b+:8] : old[8*b+:8];
    end
    return result;
  endfunction

  // The word an AMO stores, from the old word and the operand (RISC-V A extension).
  function automatic logic [31:0] amo_result(ib_amo_op_e op, logic [31:0] old,
                                             logic [31:0] operand);
    logic less_signed;
    logic less_unsigned;
    less_signed = $signed(old) < $signed(operand);
    less_unsigned = old < operand;
    case (op)
      AMO_SWAP: return operand;
      AMO_ADD:  return old + operand;
      AMO_XOR:  return old ^ operand;
      AMO_AND:  return old & operand;
      AMO_OR:   return old | operand;
      AMO_MIN:  return less_signed ? old : operand;
      AMO_MAX:  return less_signed ? operand : old;
      AMO_MINU: return less_unsigned ? old : operand;
      AMO_MAXU: return less_unsigned ? operand : old;
      default:  return operand;
    endcase
  endfunction

  // The word the store-write stage writes.
  function automatic logic [31:0] w2_word(logic amo, ib_amo_op_e amo_op, logic [31:0] old,
                                          logic [31:0] wdata, logic [3:0] be);
    return amo ? amo_result(amo_op, old, wdata) : merge_bytes(old, wdata, be);
  endfunction

  // Byte address of a store from its word address and byte enables (lowest enabled byte).
  function automatic logic [1:0] be_offset(logic [3:0] be);
    if (be[0]) return 2'd0;
    if (be[1]) return 2'd1;
    if (be[2]) return 2'd2;
    if (be[3]) return 2'd3;
    return 2'd0;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Tree pseudo-LRU over Ways (1, 2, 4 or 8) ways: Ways - 1 node bits, node n has children
  // 2n + 1 (bit 0: the victim is on this side) and 2n + 2 (bit 1).
  // ---------------------------------------------------------------------------------------------
  typedef logic [6:0] plru_t;

  function automatic way_idx_t plru_victim(plru_t tree, int unsigned ways);
    int unsigned node;
    node = 0;
    for (int unsigned level = 0; level < WayIdxBits; level++) begin
      if ((1 << level) < ways) begin
        node = 2 * node + 1 + int'(tree[node]);
      end
    end
    return way_idx_t'(node - (ways - 1));
  endfunction

  // The tree after an access to way: every node on the way's path points away from it.
  function automatic plru_t plru_touch(plru_t tree, way_idx_t way, int unsigned ways);
    int unsigned node;
    int unsigned levels;
    logic dir;
    plru_t result;
    result = tree;
    node = 0;
    levels = $clog2(ways);
    for (int unsigned level = 0; level < WayIdxBits; level++) begin
      if (level < levels) begin
        dir = way[levels-1-level];
        result[node] = !dir;
        node = 2 * node + 1 + int'(dir);
      end
    end
    return result;
  endfunction

endpackage
