// ib_tcm: one tightly coupled memory (ITCM or DTCM) of Bytes bytes at Base, SECDED-protected.
//
// Cfg.TcmBanks word-interleaved banks (ib_tcm_bank; bank = word address bits [BankBits-1:0])
// serve the 64-bit fetch port (HasFetchPort), the 32-bit core data port, the 64-bit AXI-side
// port and the scrubber (ib_tcm_scrub); a 64-bit block uses two adjacent banks, requests to
// different banks proceed in the same cycle. ib_tcm_bank_arb arbitrates each bank with
// starvation counters from registers and the other requests: the core's request (late, from
// the execute-stage adder) only selects a bank it owns. Reads return corrected data; a single
// error is written back corrected, a double error flagged (fetch: per word, core and AXI:
// ecc_err) and never written back. Partial writes read, merge and write in two consecutive
// cycles of the bank. After rst_ni (the power-on reset) ib_tcm_init writes a zero codeword to
// every word; all ready outputs stay low until init_done_o. While core_on_i (the core reset's
// guard) is low, no fetch or core request is granted or reaches a RAM pin or a register, a
// core lock ends, an armed injection waits and scrub_interval_i (taken a cycle late) is held.
// A core read with lock locks its bank against the AXI side and the scrubber until the core
// port's next grant. snoop_valid_o/snoop_addr_o: the cycle after the grant of an AXI-side
// write, the 8-byte aligned address of its block.
// Latency: fetch and core responses one cycle after the grant, AXI-side responses two;
// err_event_o two cycles after the grant at the earliest (0 fetch, 1 core, 2 AXI, 3 scrubber).
// Handshakes: valid/ready requests (ready is a combinational grant); responses have no ready.
module ib_tcm #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter int unsigned     Bytes = Cfg.ItcmBytes,
  parameter logic [31:0]     Base = ib_pkg::ItcmBase,
  parameter bit              HasFetchPort = 1'b1,
  parameter bit              IsItcm = 1'b1,
  parameter type             fetch_req_t = ib_if_pkg::ib_fetch_req_t,
  parameter type             fetch_rsp_t = ib_if_pkg::ib_fetch_rsp_t,
  parameter type             tcm_req_t = ib_if_pkg::ib_tcm_req_t,
  parameter type             tcm_rsp_t = ib_if_pkg::ib_tcm_rsp_t,
  parameter type             wide_req_t = ib_if_pkg::ib_tcm_wide_req_t,
  parameter type             wide_rsp_t = ib_if_pkg::ib_tcm_wide_rsp_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                           clk_i,              // core clock
  input  logic                           rst_ni,             // power-on reset, asynchronous
  input  logic                           core_on_i,          // fetch and core ports open
  output logic                           init_done_o,        // every word initialized
  // ---------------------------------------------------------------- fetch port (64-bit)
  input  logic                           fetch_req_valid_i,
  input  fetch_req_t                     fetch_req_i,        // 8-byte aligned block address
  output logic                           fetch_req_ready_o,
  output logic                           fetch_rsp_valid_o,  // one cycle after the grant
  output fetch_rsp_t                     fetch_rsp_o,
  // ---------------------------------------------------------------- core data port (32-bit)
  input  logic                           core_req_valid_i,
  input  tcm_req_t                       core_req_i,
  output logic                           core_req_ready_o,
  output logic                           core_rsp_valid_o,   // one cycle after the grant
  output tcm_rsp_t                       core_rsp_o,
  // ---------------------------------------------------------------- AXI-side port (64-bit)
  input  logic                           axi_req_valid_i,
  input  wide_req_t                      axi_req_i,
  output logic                           axi_req_ready_o,
  output logic                           axi_rsp_valid_o,    // two cycles after the grant
  output wide_rsp_t                      axi_rsp_o,
  // ---------------------------------------------------------------- AXI-side write snoop
  output logic                           snoop_valid_o,      // an AXI-side write landed
  output logic [31:0]                    snoop_addr_o,       // its 8-byte block address
  // ---------------------------------------------------------------- error events
  output ib_if_pkg::ib_err_event_t [3:0] err_event_o,        // fetch, core, AXI, scrubber
  // ---------------------------------------------------------------- error injection
  input  ib_if_pkg::ib_err_inject_t      inject_i,           // from the fault collector
  output logic                           inject_done_o,      // the injection has acted
  // ---------------------------------------------------------------- scrubber
  input  logic [31:0]                    scrub_interval_i    // cycles between reads, 0: off
);
  import ib_pkg::*;
  import ib_if_pkg::*;

  localparam int unsigned Banks = Cfg.TcmBanks;
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned Words = Bytes / 4;
  localparam int unsigned Rows = Words / Banks;
  localparam int unsigned RowBits = $clog2(Rows);
  localparam int unsigned RowLsb = 2 + BankBits;  // byte-address bit of row bit 0
  localparam int unsigned WordBits = RowBits + BankBits;

  typedef logic [Banks-1:0] bank_mask_t;
  typedef logic [BankBits-1:0] bank_t;
  typedef logic [RowBits-1:0] row_t;

  // Requester of a bank access, returned with its decode.
  typedef enum logic [1:0] {
    TAG_FETCH = 2'd0,
    TAG_CORE  = 2'd1,
    TAG_AXI   = 2'd2,
    TAG_SCRUB = 2'd3
  } tcm_tag_e;

  // ---------------------------------------------------------------- elaboration checks
  if (!is_pow2(Bytes) || Bytes < 8 * Banks) begin : g_bad_bytes
    $fatal(1, "ib_tcm: Bytes must be a power of two of at least 8 * TcmBanks, is %0d", Bytes);
  end
  if (!is_pow2(Banks) || Banks < 2) begin : g_bad_banks
    $fatal(1, "ib_tcm: Cfg.TcmBanks must be a power of two >= 2, is %0d", Banks);
  end
  if ((Base & (Bytes - 1)) != 0) begin : g_bad_base
    $fatal(1, "ib_tcm: Base 0x%08h is not aligned to Bytes (%0d)", Base, Bytes);
  end
  if (HasFetchPort && !IsItcm) begin : g_bad_fetch_port
    $fatal(1, "ib_tcm: a fetch port exists only on the ITCM (HasFetchPort needs IsItcm)");
  end
  if (WordBits > ib_secded_pkg::SecdedAddrBits) begin : g_bad_code_addr
    $fatal(
      1,
      "ib_tcm: %0d word-address bits, the SECDED code folds in %0d",
      WordBits,
      ib_secded_pkg::SecdedAddrBits
    );
  end
  if (Cfg.TcmStarveLimit < 1) begin : g_bad_starve
    $fatal(1, "ib_tcm: Cfg.TcmStarveLimit must be at least 1, is %0d", Cfg.TcmStarveLimit);
  end

  function automatic bank_mask_t bank_onehot(bank_t bank);
    return bank_mask_t'(1) << bank;
  endfunction

  function automatic ib_err_src_e err_src(tcm_tag_e tag);
    unique case (tag)
      TAG_FETCH: return ERR_SRC_ITCM_FETCH;
      TAG_CORE:  return IsItcm ? ERR_SRC_ITCM_CORE : ERR_SRC_DTCM_CORE;
      TAG_AXI:   return IsItcm ? ERR_SRC_ITCM_AXI : ERR_SRC_DTCM_AXI;
      default:   return IsItcm ? ERR_SRC_ITCM_SCRUB : ERR_SRC_DTCM_SCRUB;
    endcase
  endfunction

  // ---------------------------------------------------------------- initializer and scrubber
  logic  init_busy;
  row_t  init_row;
  logic  init_done;
  logic  scrub_valid;
  bank_t scrub_bank;
  row_t  scrub_row;
  logic  scrub_gnt;

  ib_tcm_init #(
    .Rows(Rows)
  ) u_init (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .busy_o(init_busy),
    .row_o (init_row),
    .done_o(init_done)
  );

  // The scrubber's interval comes from a register of the fault collector, which the core reset
  // clears: it is taken one cycle late and held while core_on_i is low, so that its clear does
  // not reach the scrubber's request, the arbiter or a RAM pin.
  logic [31:0] scrub_interval_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_interval_q <= '0;
    end else if (core_on_i) begin
      scrub_interval_q <= scrub_interval_i;
    end
  end

  ib_tcm_scrub #(
    .Words(Words),
    .Banks(Banks)
  ) u_scrub (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .enable_i   (init_done),
    .interval_i (scrub_interval_q),
    .req_valid_o(scrub_valid),
    .req_bank_o (scrub_bank),
    .req_row_o  (scrub_row),
    .req_gnt_i  (scrub_gnt)
  );

  assign init_done_o = init_done;

  // ---------------------------------------------------------------- request decode
  logic       fetch_space;   // the port's event queue has room
  logic       axi_space;
  logic       fetch_valid;
  logic       axi_valid;
  bank_t      fetch_bank_even;
  bank_t      axi_bank_even;
  bank_t      core_bank;
  bank_mask_t fetch_mask;
  bank_mask_t core_mask;
  bank_mask_t axi_mask;
  bank_mask_t scrub_mask;
  row_t       fetch_row;
  row_t       core_row;
  row_t       axi_row;
  logic [1:0] axi_word_en;   // words of the AXI beat with an enabled byte

  // The core-side requests pass only while the core is out of reset (core_on_i, a register):
  // the core's flops change at the clock edge that starts or ends its reset, and none of them
  // then reaches a bank, the arbiter or a register of this TCM.
  logic core_valid;
  logic core_urgent;

  assign fetch_valid = HasFetchPort && fetch_req_valid_i && core_on_i && fetch_space;
  assign core_valid = core_req_valid_i && core_on_i;
  assign core_urgent = core_req_i.urgent && core_on_i;
  assign axi_valid = axi_req_valid_i && axi_space;

  // A 64-bit block starts in an even bank: word address bit 0 (byte address bit 2) is zero.
  assign fetch_bank_even = fetch_req_i.addr[RowLsb-1:2] & ~bank_t'(1);
  assign axi_bank_even = axi_req_i.addr[RowLsb-1:2] & ~bank_t'(1);
  assign core_bank = core_req_i.addr[RowLsb-1:2];
  assign fetch_row = fetch_req_i.addr[RowLsb+:RowBits];
  assign core_row = core_req_i.addr[RowLsb+:RowBits];
  assign axi_row = axi_req_i.addr[RowLsb+:RowBits];
  assign axi_word_en = {|axi_req_i.be[7:4], |axi_req_i.be[3:0]};

  assign fetch_mask = bank_onehot(fetch_bank_even) | (bank_onehot(fetch_bank_even) << 1);
  assign core_mask = bank_onehot(core_bank);
  assign axi_mask = (axi_word_en[0] ? bank_onehot(axi_bank_even) : '0) |
                    (axi_word_en[1] ? (bank_onehot(axi_bank_even) << 1) : '0);
  assign scrub_mask = bank_onehot(scrub_bank);

  // ---------------------------------------------------------------- locked read-modify-write
  // A core read with lock (the read of an AMO) locks its bank: until the core port's next
  // grant, which is the AMO's write, the bank takes no AXI-side or scrubber request, so that
  // no other writer comes between the AMO's read and its write. A locked read that finds a
  // double-bit error is not followed by a write (the AMO faults): its response releases the
  // lock. The lock is a register and blocks the AXI side and the scrubber in the arbiter like
  // an RMW write; their starvation counters keep counting, so after the lock they go first.
  bank_mask_t lock_q;
  bank_mask_t lock_d;
  logic       lock_rsp_q;    // the core response of this cycle is a locked read's
  logic       core_gnt_w;    // the core's grant (the arbiter's output)

  always_comb begin
    lock_d = lock_q;
    if (core_gnt_w) begin
      lock_d = (core_req_i.lock && !core_req_i.we) ? core_mask : '0;
    end else if (lock_rsp_q && core_rsp_o.ecc_err) begin
      lock_d = '0;
    end
  end

  // A core reset in the middle of an AMO ends its lock at the edge the ports close, so that
  // the AXI side is not held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_q <= '0;
      lock_rsp_q <= 1'b0;
    end else if (!core_on_i) begin
      lock_q <= '0;
      lock_rsp_q <= 1'b0;
    end else begin
      lock_q <= lock_d;
      lock_rsp_q <= core_gnt_w && core_req_i.lock && !core_req_i.we;
    end
  end

  // ---------------------------------------------------------------- arbitration
  logic       fetch_gnt;
  logic       core_gnt;
  logic       axi_gnt;
  bank_mask_t rmw_busy;
  bank_mask_t wb_pending;
  bank_mask_t plain_read;
  bank_mask_t wb_drain;
  bank_mask_t core_own;      // banks the core may use now (registers and other requests)
  bank_mask_t other_fetch;   // per bank: the requester besides the core that may have it
  bank_mask_t other_axi;

  ib_tcm_bank_arb #(
    .Banks      (Banks),
    .StarveLimit(Cfg.TcmStarveLimit)
  ) u_arb (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .enable_i     (init_done),
    .fetch_valid_i(fetch_valid),
    .fetch_mask_i (fetch_mask),
    .core_valid_i (core_valid),
    .core_mask_i  (core_mask),
    .core_urgent_i(core_urgent),
    .axi_valid_i  (axi_valid),
    .axi_mask_i   (axi_mask),
    .scrub_valid_i(scrub_valid),
    .scrub_mask_i (scrub_mask),
    .lock_i       (lock_q),
    .rmw_busy_i   (rmw_busy),
    .wb_pending_i (wb_pending),
    .plain_read_i (plain_read),
    .fetch_gnt_o  (fetch_gnt),
    .core_gnt_o   (core_gnt),
    .axi_gnt_o    (axi_gnt),
    .scrub_gnt_o  (scrub_gnt),
    .core_own_o   (core_own),
    .wb_drain_o   (wb_drain),
    .other_fetch_o(other_fetch),
    .other_axi_o  (other_axi)
  );

  assign fetch_req_ready_o = fetch_gnt;
  assign core_req_ready_o = core_gnt;
  assign core_gnt_w = core_gnt;
  assign axi_req_ready_o = axi_gnt;

  // ---------------------------------------------------------------- banks
  logic [31:0]   bank_rdata[Banks];
  logic [31:0]   bank_raw_data[Banks];
  logic          bank_err[Banks];
  logic          bank_ecc_err[Banks];
  logic          bank_rmw_lost[Banks];
  logic [3:0]    bank_be[Banks];
  logic          bank_ev_corrected[Banks];
  logic          bank_ev_uncorrected[Banks];
  logic [6:0]    bank_syndrome[Banks];
  row_t          bank_row[Banks];
  logic [1:0]    bank_tag[Banks];
  ib_err_event_t bank_event[Banks];

  // Write data encoded before the bank selects: the core word (its data does not depend on
  // the execute-stage load, see ib_lsu) and the two words of the AXI beat (from registers).
  localparam int unsigned CodeBits = EccCodeBits;

  typedef logic [ib_secded_pkg::SecdedAddrBits-1:0] code_addr_t;

  logic [CodeBits-1:0] core_code;
  logic [CodeBits-1:0] axi_code[2];
  logic                core_rmw;

  // The word address folded into a codeword: the word's offset in this TCM, divided by 4.
  ib_secded_enc u_core_enc (
    .data_i(core_req_i.wdata),
    .addr_i(code_addr_t'(core_req_i.addr[2+:WordBits])),
    .code_o(core_code)
  );

  for (genvar w = 0; w < 2; w++) begin : g_axi_enc
    ib_secded_enc u_enc (
      .data_i(axi_req_i.wdata[32*w+:32]),
      .addr_i(code_addr_t'({axi_req_i.addr[3+:WordBits-1], w == 1})),
      .code_o(axi_code[w])
    );
  end

  // ---------------------------------------------------------------- error injection
  // The word of the injection, when it lies in this TCM. An injection acts once: after its
  // access it waits until the fault collector drops armed (inj_used_q).
  logic       inj_here;
  bank_t      inj_bank;
  row_t       inj_row;
  bank_mask_t inj_hit;
  logic       inj_used_q;

  // The injection register is on the core reset too: while core_on_i is low it counts as
  // disarmed, so that its clear does not reach a codeword at a RAM pin.
  logic inj_armed;

  assign inj_armed = inject_i.armed && core_on_i;
  assign inj_here = inj_armed && !inj_used_q &&
                    ((inject_i.addr & ~(Bytes - 1)) == Base);
  assign inj_bank = inject_i.addr[RowLsb-1:2];
  assign inj_row = inject_i.addr[RowLsb+:RowBits];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_used_q <= 1'b0;
      inject_done_o <= 1'b0;
    end else begin
      inj_used_q <= inj_armed && (inj_used_q || (inj_hit != '0));
      inject_done_o <= inj_hit != '0;
    end
  end

  assign core_rmw = core_req_i.we && (core_req_i.be != 4'hF);

  for (genvar b = 0; b < Banks; b++) begin : g_bank
    localparam int unsigned Word = b & 1;  // word of a 64-bit block held by this bank

    logic                sel_core;
    logic                sel_fetch;
    logic                sel_axi;
    logic                sel_scrub;
    logic                oth_sel;
    logic                oth_we;
    logic                oth_rmw;
    row_t                oth_row;
    logic [31:0]         oth_wdata;
    logic [CodeBits-1:0] oth_code;
    logic [3:0]          oth_be;
    tcm_tag_e            oth_tag;
    logic [3:0]          axi_be_word;

    assign sel_core = core_gnt && core_mask[b];
    assign sel_fetch = fetch_gnt && fetch_mask[b];
    assign sel_axi = axi_gnt && axi_mask[b];
    assign sel_scrub = scrub_gnt && scrub_mask[b];
    assign oth_sel = sel_fetch || sel_axi || sel_scrub;
    assign axi_be_word = axi_req_i.be[4*Word+:4];

    // The requester besides the core that may have this bank, chosen by the arbiter from
    // requests only; the grants decide only whether it has the bank.
    always_comb begin
      oth_we = 1'b0;
      oth_rmw = 1'b0;
      oth_row = scrub_row;
      oth_wdata = axi_req_i.wdata[32*Word+:32];
      oth_code = axi_code[Word];
      oth_be = axi_be_word;
      oth_tag = TAG_SCRUB;
      if (other_axi[b]) begin
        oth_we = axi_req_i.we;
        oth_rmw = axi_req_i.we && (axi_be_word != 4'hF);
        oth_row = axi_row;
        oth_tag = TAG_AXI;
      end else if (other_fetch[b]) begin
        oth_row = fetch_row;
        oth_tag = TAG_FETCH;
      end
    end

    ib_tcm_bank #(
      .Rows    (Rows),
      .Banks   (Banks),
      .Bank    (b),
      .TagWidth(2)
    ) u_bank (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_i          (init_busy),
      .init_row_i      (init_row),
      .core_own_i      (core_own[b] && core_on_i),
      .core_sel_i      (sel_core),
      .core_we_i       (core_req_i.we),
      .core_rmw_i      (core_rmw),
      .core_row_i      (core_row),
      .core_wdata_i    (core_req_i.wdata),
      .core_code_i     (core_code),
      .core_be_i       (core_req_i.be),
      .oth_sel_i       (oth_sel),
      .oth_we_i        (oth_we),
      .oth_rmw_i       (oth_rmw),
      .oth_row_i       (oth_row),
      .oth_wdata_i     (oth_wdata),
      .oth_code_i      (oth_code),
      .oth_be_i        (oth_be),
      .oth_tag_i       (oth_tag),
      .core_tag_i      (TAG_CORE),
      .wb_drain_i      (wb_drain[b]),
      .inj_valid_i     (inj_here && (inj_bank == bank_t'(b))),
      .inj_on_write_i  (inject_i.on_write),
      .inj_row_i       (inj_row),
      .inj_mask_i      (inject_i.mask),
      .inj_hit_o       (inj_hit[b]),
      .rmw_busy_o      (rmw_busy[b]),
      .wb_pending_o    (wb_pending[b]),
      .plain_read_o    (plain_read[b]),
      .rdata_o         (bank_rdata[b]),
      .raw_data_o      (bank_raw_data[b]),
      .err_o           (bank_err[b]),
      .ecc_err_o       (bank_ecc_err[b]),
      .rmw_lost_o      (bank_rmw_lost[b]),
      .be_o            (bank_be[b]),
      .ev_corrected_o  (bank_ev_corrected[b]),
      .ev_uncorrected_o(bank_ev_uncorrected[b]),
      .syndrome_o      (bank_syndrome[b]),
      .row_o           (bank_row[b]),
      .tag_o           (bank_tag[b])
    );

`ifndef SYNTHESIS
    // The granted requester besides the core is the one the bank's selects were set for.
    a_other_axi :
    assert property (@(posedge clk_i) disable iff (!rst_ni) sel_axi |-> other_axi[b]);
    a_other_fetch :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sel_fetch |-> other_fetch[b] && !other_axi[b]);
    a_other_scrub :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        sel_scrub |-> !other_fetch[b] && !other_axi[b]);
`endif

    always_comb begin
      // Fields a TCM does not have (way, AXI ID, master) are zero.
      bank_event[b] = '0;
      bank_event[b].corrected = bank_ev_corrected[b];
      bank_event[b].uncorrected = bank_ev_uncorrected[b];
      bank_event[b].src = err_src(tcm_tag_e'(bank_tag[b]));
      bank_event[b].addr = Base | (32'({bank_row[b], bank_t'(b)}) << 2);
      bank_event[b].syndrome = bank_syndrome[b];
      // A core partial write lost to a double error: its store has retired, so the data is
      // lost (fatal), reported with the store's byte enables.
      if (bank_rmw_lost[b] && (tcm_tag_e'(bank_tag[b]) == TAG_CORE)) begin
        bank_event[b].fatal = 1'b1;
        bank_event[b].src = ERR_SRC_TCM_RMW;
        bank_event[b].be = bank_be[b];
      end
    end
  end

  // ---------------------------------------------------------------- responses
  logic  fetch_rsp_q;
  logic  core_rsp_q;
  logic  axi_rsp_q;
  bank_t fetch_bank_q;       // even bank of the fetch block
  bank_t core_bank_q;
  bank_t axi_bank_q;         // even bank of the AXI block
  logic [1:0] axi_word_en_q;
  logic  snoop_valid_q;
  logic [31:0] snoop_addr_q;

  // The bank selects of the responses are reset, so the response flags are known from reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_rsp_q <= 1'b0;
      core_rsp_q <= 1'b0;
      axi_rsp_q <= 1'b0;
      snoop_valid_q <= 1'b0;
      fetch_bank_q <= '0;
      core_bank_q <= '0;
      axi_bank_q <= '0;
      axi_word_en_q <= '0;
    end else begin
      fetch_rsp_q <= fetch_gnt;
      core_rsp_q <= core_gnt;
      axi_rsp_q <= axi_gnt;
      snoop_valid_q <= axi_gnt && axi_req_i.we;
      if (fetch_gnt) begin
        fetch_bank_q <= fetch_bank_even;
      end
      if (core_gnt) begin
        core_bank_q <= core_bank;
      end
      if (axi_gnt) begin
        axi_bank_q <= axi_bank_even;
        axi_word_en_q <= axi_word_en;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_gnt && axi_req_i.we) begin
      snoop_addr_q <= Base | (axi_req_i.addr & (Bytes - 1) & ~32'h7);
    end
  end

  always_comb begin
    fetch_rsp_o = '0;
    fetch_rsp_o.data = {bank_rdata[fetch_bank_q | bank_t'(1)], bank_rdata[fetch_bank_q]};
    fetch_rsp_o.ecc_err = {bank_ecc_err[fetch_bank_q | bank_t'(1)], bank_ecc_err[fetch_bank_q]};
    fetch_rsp_o.bus_err = 1'b0;
  end

  // The core port gets the word as read and the error detect ahead of the correction, and the
  // corrected word and double-error flag beside them (ib_tcm_rsp_t).
  always_comb begin
    core_rsp_o = '0;
    core_rsp_o.rdata = bank_raw_data[core_bank_q];
    core_rsp_o.err = bank_err[core_bank_q];
    core_rsp_o.rdata_corr = bank_rdata[core_bank_q];
    core_rsp_o.ecc_err = bank_ecc_err[core_bank_q];
  end

  // AXI side: the corrected block is registered, so the AXI slave starts from a register (the
  // response comes two cycles after the grant). Words of the block without an enabled byte
  // were not read for this beat: zero, no error.
  wide_rsp_t axi_rsp_d;
  wide_rsp_t axi_rsp_data_q;
  logic      axi_rsp_valid_q;

  always_comb begin
    axi_rsp_d = '0;
    axi_rsp_d.rdata = {axi_word_en_q[1] ? bank_rdata[axi_bank_q | bank_t'(1)] : 32'h0,
                       axi_word_en_q[0] ? bank_rdata[axi_bank_q] : 32'h0};
    axi_rsp_d.ecc_err = (axi_word_en_q[1] && bank_ecc_err[axi_bank_q | bank_t'(1)]) ||
                        (axi_word_en_q[0] && bank_ecc_err[axi_bank_q]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_rsp_valid_q <= 1'b0;
    end else begin
      axi_rsp_valid_q <= axi_rsp_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (axi_rsp_q) begin
      axi_rsp_data_q <= axi_rsp_d;
    end
  end

  assign axi_rsp_o = axi_rsp_data_q;

  assign fetch_rsp_valid_o = HasFetchPort && fetch_rsp_q;
  assign core_rsp_valid_o = core_rsp_q;
  assign axi_rsp_valid_o = axi_rsp_valid_q;
  assign snoop_valid_o = snoop_valid_q;
  assign snoop_addr_o = snoop_addr_q;

  // ---------------------------------------------------------------- error events
  // Per source, the events of the banks it read; a 64-bit port has the even bank (lower word)
  // on lane 0 and the odd bank on lane 1.
  logic [1:0]    fetch_push;
  logic [1:0]    axi_push;
  logic [0:0]    core_push;
  logic [0:0]    scrub_push;
  ib_err_event_t fetch_lane[2];
  ib_err_event_t axi_lane[2];
  ib_err_event_t core_lane[1];
  ib_err_event_t scrub_lane[1];

  always_comb begin
    fetch_push = '0;
    axi_push = '0;
    core_push = '0;
    scrub_push = '0;
    fetch_lane[0] = '0;
    fetch_lane[1] = '0;
    axi_lane[0] = '0;
    axi_lane[1] = '0;
    core_lane[0] = '0;
    scrub_lane[0] = '0;
    for (int unsigned b = 0; b < Banks; b++) begin
      logic hit;
      hit = bank_ev_corrected[b] || bank_ev_uncorrected[b];
      unique case (tcm_tag_e'(bank_tag[b]))
        TAG_FETCH: begin
          if (hit) begin
            fetch_push[b&1] = 1'b1;
            fetch_lane[b&1] = bank_event[b];
          end
        end
        TAG_AXI: begin
          if (hit) begin
            axi_push[b&1] = 1'b1;
            axi_lane[b&1] = bank_event[b];
          end
        end
        TAG_CORE: begin
          if (hit) begin
            core_push[0] = 1'b1;
            core_lane[0] = bank_event[b];
          end
        end
        default: begin
          if (hit) begin
            scrub_push[0] = 1'b1;
            scrub_lane[0] = bank_event[b];
          end
        end
      endcase
    end
  end

  if (HasFetchPort) begin : g_fetch_events
    ib_tcm_err_queue #(
      .Lanes(2)
    ) u_fetch_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (fetch_push),
      .event_i(fetch_lane),
      .event_o(err_event_o[0]),
      .space_o(fetch_space)
    );
  end else begin : g_no_fetch_events
    logic fetch_events_unused;  // no fetch port: no fetch tag ever reaches a bank
    assign fetch_events_unused = ^{fetch_push, fetch_lane[0], fetch_lane[1]};
    assign err_event_o[0] = '0;
    assign fetch_space = 1'b0;
  end

  ib_tcm_err_queue #(
    .Lanes(1)
  ) u_core_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (core_push),
    .event_i(core_lane),
    .event_o(err_event_o[1]),
    .space_o()
  );

  ib_tcm_err_queue #(
    .Lanes(2)
  ) u_axi_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (axi_push),
    .event_i(axi_lane),
    .event_o(err_event_o[2]),
    .space_o(axi_space)
  );

  ib_tcm_err_queue #(
    .Lanes(1)
  ) u_scrub_queue (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .push_i (scrub_push),
    .event_i(scrub_lane),
    .event_o(err_event_o[3]),
    .space_o()
  );

`ifndef SYNTHESIS
  // Every granted access answers in the next cycle; nothing is granted during initialization.
  logic fetch_taken;
  logic core_taken;
  logic axi_taken;
  logic any_ready;

  assign fetch_taken = fetch_req_valid_i && fetch_req_ready_o;
  assign core_taken = core_req_valid_i && core_req_ready_o;
  assign axi_taken = axi_req_valid_i && axi_req_ready_o;
  assign any_ready = fetch_req_ready_o || core_req_ready_o || axi_req_ready_o;

  a_fetch_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_taken |=> fetch_rsp_valid_o);
  a_core_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_taken |=> core_rsp_valid_o);
  a_axi_rsp :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_taken |=> ##1 axi_rsp_valid_o);
  a_no_grant_in_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> !any_ready);
  a_fetch_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_req_valid_i |-> fetch_req_i.addr[2:0] == 3'b000);
  a_axi_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req_valid_i |-> axi_req_i.addr[2:0] == 3'b000);

  // The core data port and the scrubber read one bank a cycle, so each has at most one event
  // a cycle and its one-register queue loses none.
  bank_mask_t core_event_banks;
  bank_mask_t scrub_event_banks;

  always_comb begin
    for (int unsigned b = 0; b < Banks; b++) begin
      core_event_banks[b] = (bank_ev_corrected[b] || bank_ev_uncorrected[b]) &&
                            (tcm_tag_e'(bank_tag[b]) == TAG_CORE);
      scrub_event_banks[b] = (bank_ev_corrected[b] || bank_ev_uncorrected[b]) &&
                             (tcm_tag_e'(bank_tag[b]) == TAG_SCRUB);
    end
  end

  a_core_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(core_event_banks));
  a_scrub_one_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(scrub_event_banks));

  // Wait bounds for a request held stable: the core waits at most TcmStarveLimit + 1 cycles;
  // the AXI side at most TcmStarveLimit + 4 (while its event queue has room), plus the
  // LockMax cycles of at most one locked read-modify-write of the core (the AXI side is
  // starved when the lock ends, so it goes before the core's next locked read).
  localparam int unsigned LockMax = 8;
  localparam logic [7:0] CoreWaitMax = 8'(Cfg.TcmStarveLimit + 1);
  localparam logic [7:0] AxiWaitMax = 8'(Cfg.TcmStarveLimit + 4 + LockMax);

  logic       core_waiting;
  logic       axi_waiting;
  logic [7:0] core_wait_q;
  logic [7:0] axi_wait_q;
  logic [68:0] core_key;     // the fields a waiting core request keeps (a read: address, kind)
  logic [68:0] core_key_q;

  assign core_key = {
    core_req_i.addr, core_req_i.we, core_req_i.we ? {core_req_i.be, core_req_i.wdata} : 36'h0
  };
  wide_req_t axi_req_q;

  assign core_waiting = init_done && core_valid && !core_req_ready_o;
  assign axi_waiting = init_done && axi_valid && !axi_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      core_wait_q <= '0;
      axi_wait_q <= '0;
    end else begin
      if (core_waiting && (core_wait_q == '0 || core_key == core_key_q)) begin
        core_wait_q <= core_wait_q + 8'd1;
      end else begin
        core_wait_q <= '0;
      end
      if (axi_waiting && (axi_wait_q == '0 || axi_req_i == axi_req_q)) begin
        axi_wait_q <= axi_wait_q + 8'd1;
      end else begin
        axi_wait_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    core_key_q <= core_key;
    axi_req_q <= axi_req_i;
  end

  a_core_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_wait_q <= CoreWaitMax);
  // The design's own, tighter bound: a refused core request has priority on its bank in the
  // next cycle and loses it at most once more, to an RMW write or a passing write-back.
  localparam logic [7:0] CoreClaimWaitMax = 8'd2;
  a_core_claim_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_wait_q <= CoreClaimWaitMax);
  // A locked bank serves no AXI-side or scrubber access, and a lock ends within LockMax cycles
  // (the AMO's write follows its read within four cycles, behind at most an RMW write or a
  // correction write-back of the bank).
  int unsigned lock_cycles_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_cycles_q <= 0;
    end else begin
      lock_cycles_q <= (lock_q != '0) ? lock_cycles_q + 1 : 0;
    end
  end

  a_lock_excludes_axi :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_gnt |-> (axi_mask & lock_q) == '0);
  a_lock_excludes_scrub :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    scrub_gnt |-> (scrub_mask & lock_q) == '0);
  a_lock_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lock_q));
  a_lock_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lock_cycles_q <= LockMax);
  a_axi_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_wait_q <= AxiWaitMax);
`endif

endmodule
