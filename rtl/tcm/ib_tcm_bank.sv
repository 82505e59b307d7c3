// ib_tcm_bank: one bank of a TCM: a one-port RAM of 39-bit SECDED codewords (each with its word
// address {row, Bank} folded in, ib_secded_pkg), the decode of the word read in the previous
// cycle, the read-modify-write merge and the correction register.
// Access cycle: exactly one of the initializer, the RMW write, the core, the other granted
// requester (fetch, AXI side or scrubber, chosen from requests only) and the correction
// write-back drives the RAM (ib_tcm_bank_arb makes them exclusive). The codeword and row of
// every source but the core are chosen from registers and requests; the core's ownership of
// the bank (core_own_i: registers and the other requests only) selects in the last level.
// Decode cycle (the next one): the data bits as read and the error detect (syndrome not zero)
// come out ahead of the correction, then the corrected data, flags and syndrome, with the row
// and requester tag of the read. An RMW read merges its enabled bytes into the corrected word
// and writes it back in this cycle (rmw_busy_o; its check bits are encoded from the word as
// read and corrected by the syndrome), unless the word holds a double error: then
// nothing is written (rmw_lost_o). A plain read that finds a single error loads the
// correction register, written back in a later free cycle (wb_pending_o, wb_drain_i); a write
// to that row drops it; an error found again on the row it holds is not reported again.
// Injection: while inj_valid_i, the next read of inj_row_i decodes its codeword with
// inj_mask_i flipped, or (inj_on_write_i) the next requester or RMW write of that row stores
// it flipped (inj_hit_o marks that access).
// Latency: read data one cycle after the access. Handshakes: none.
module ib_tcm_bank #(
  parameter int unsigned  Rows = 2048,
  parameter int unsigned  Banks = 4,
  parameter int unsigned  Bank = 0,
  parameter int unsigned  TagWidth = 2,
  localparam int unsigned RowBits = $clog2(Rows),
  localparam int unsigned CodeBits = ib_pkg::EccCodeBits
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                clk_i,           // core clock
  input  logic                rst_ni,          // asynchronous reset, active low
  // ---------------------------------------------------------------- initializer
  input  logic                init_i,          // write a zero codeword to init_row_i
  input  logic [RowBits-1:0]  init_row_i,
  // ---------------------------------------------------------------- core data port
  input  logic                core_own_i,      // the core owns the bank (no other user now)
  input  logic                core_sel_i,      // the core was granted this bank (arrives late)
  input  logic                core_we_i,       // write (full word or RMW)
  input  logic                core_rmw_i,      // partial write: read now, merge and write next
  input  logic [RowBits-1:0]  core_row_i,
  input  logic [31:0]         core_wdata_i,    // write data, lane-aligned
  input  logic [CodeBits-1:0] core_code_i,     // core_wdata_i encoded
  input  logic [3:0]          core_be_i,       // byte enables of an RMW
  // ---------------------------------------------------------------- other requester
  input  logic                oth_sel_i,       // the other requester was granted this bank
  input  logic                oth_we_i,
  input  logic                oth_rmw_i,
  input  logic [RowBits-1:0]  oth_row_i,
  input  logic [31:0]         oth_wdata_i,
  input  logic [CodeBits-1:0] oth_code_i,      // oth_wdata_i encoded
  input  logic [3:0]          oth_be_i,
  input  logic [TagWidth-1:0] oth_tag_i,       // its requester, returned with the decode
  input  logic [TagWidth-1:0] core_tag_i,      // tag of the core (a constant)
  // ---------------------------------------------------------------- correction write-back
  input  logic                wb_drain_i,      // write the correction register back now
  // ---------------------------------------------------------------- error injection
  input  logic                inj_valid_i,     // an injection into this bank is armed
  input  logic                inj_on_write_i,  // into the next write (else the next read)
  input  logic [RowBits-1:0]  inj_row_i,
  input  logic [CodeBits-1:0] inj_mask_i,      // codeword bits to flip
  output logic                inj_hit_o,       // the injection acts on this cycle's access
  // ---------------------------------------------------------------- state for the arbiter
  output logic                rmw_busy_o,      // the RMW write of the last access is now
  output logic                wb_pending_o,    // the correction register is occupied
  output logic                plain_read_o,    // a plain read is decoded now (may load it)
  // ---------------------------------------------------------------- decode cycle
  output logic [31:0]         rdata_o,         // corrected word
  output logic [31:0]         raw_data_o,      // data bits as read, before the correction
  output logic                err_o,           // any error in that word (ahead of rdata_o)
  output logic                ecc_err_o,       // double error in that word
  output logic                rmw_lost_o,      // an RMW read found it: its write is dropped
  output logic [3:0]          be_o,            // byte enables of the access decoded
  output logic                ev_corrected_o,  // single error to report
  output logic                ev_uncorrected_o,// double error to report
  output logic [6:0]          syndrome_o,
  output logic [RowBits-1:0]  row_o,           // row of the word decoded
  output logic [TagWidth-1:0] tag_o            // requester of the word decoded
);
  localparam int unsigned BankBits = $clog2(Banks);
  localparam int unsigned WordBits = RowBits + BankBits;

  if (WordBits > ib_secded_pkg::SecdedAddrBits) begin : g_bad_words
    $fatal(
      1,
      "ib_tcm_bank: %0d word-address bits, the code folds in %0d",
      WordBits,
      ib_secded_pkg::SecdedAddrBits
    );
  end
  if (Bank >= Banks || Banks < 2) begin : g_bad_bank
    $fatal(1, "ib_tcm_bank: Bank %0d of Banks %0d", Bank, Banks);
  end

  typedef logic [ib_secded_pkg::SecdedAddrBits-1:0] code_addr_t;

  localparam logic [BankBits-1:0] BankIdx = BankBits'(Bank);

  // Word address of a row of this bank, as the code folds it in.
  function automatic code_addr_t word_addr(logic [RowBits-1:0] row);
    return code_addr_t'({row, BankIdx});
  endfunction

  // ---------------------------------------------------------------- decode-cycle registers
  logic                s1_read_q;    // the RAM was read in the last cycle (plain or RMW)
  logic                s1_plain_q;   // ... by a plain read
  logic                s1_rmw_q;     // ... by an RMW read
  logic [RowBits-1:0]  s1_row_q;
  logic [31:0]         s1_wdata_q;
  logic [3:0]          s1_be_q;
  logic [TagWidth-1:0] s1_tag_q;

  // ---------------------------------------------------------------- correction register
  logic                wb_valid_q;   // loaded (see wb_stale_q)
  logic                wb_valid_d;
  logic                wb_stale_q;   // the word loaded last cycle was overwritten meanwhile
  logic                wb_stale_d;
  logic                wb_live;      // the register holds a correction to write back
  logic [RowBits-1:0]  wb_row_q;
  logic [CodeBits-1:0] wb_code_q;    // corrected word, encoded
  logic [CodeBits-1:0] wb_code_d;
  logic                wb_fill;
  logic                wb_drop;
  logic                wb_same_row;  // the register holds the row decoded now

  // ---------------------------------------------------------------- access of this cycle
  logic                acc_valid;    // a requester (core or other) has the bank
  logic                core_full_write;
  logic                oth_full_write;
  logic                full_write;   // a requester writes a whole word now
  logic [RowBits-1:0]  acc_row;

  // ---------------------------------------------------------------- RAM port
  logic                ram_req;
  logic                ram_we;
  logic [RowBits-1:0]  ram_addr;
  logic [RowBits-1:0]  early_addr;   // row of every user but the core
  logic [CodeBits-1:0] early_code;   // codeword of every writer but the core
  logic [CodeBits-1:0] ram_wcode;
  logic [CodeBits-1:0] ram_rcode;
  logic [CodeBits-1:0] init_code;    // the zero word at the initializer's row
  logic [CodeBits-1:0] rd_code;      // ram_rcode with a read injection applied

  // ---------------------------------------------------------------- error injection
  logic                inj_rd_q;     // the word decoded now takes the read injection
  logic                inj_rd_now;
  logic                inj_core_wr;  // the core's write now takes the write injection
  logic                inj_early_wr; // the RMW or other requester's write now takes it
  logic                acc_read;     // a requester reads the bank now (plain or RMW)
  logic [CodeBits-1:0] core_wcode;
  logic [CodeBits-1:0] early_wcode;

  // ---------------------------------------------------------------- decode
  logic [31:0]         dec_data;
  logic [6:0]          dec_syndrome;
  logic                dec_err;
  logic                dec_single;
  logic                dec_double;
  logic [31:0]         merged;
  logic [CodeBits-1:0] merged_code;
  logic [31:0]         merged_raw;       // the merge with the word as read
  // Its codeword: only the check bits are used (the data bits are merged_raw itself).
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CodeBits-1:0] merged_raw_code;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0]         keep_mask;        // data bits the partial write keeps
  logic                fix_kept;         // the correction flips a kept data bit

  assign rd_code = inj_rd_q ? (ram_rcode ^ inj_mask_i) : ram_rcode;

  ib_secded_dec u_dec (
    .code_i      (rd_code),
    .addr_i      (word_addr(s1_row_q)),
    .data_o      (dec_data),
    .syndrome_o  (dec_syndrome),
    .err_o       (dec_err),
    .single_err_o(dec_single),
    .double_err_o(dec_double)
  );

  // RMW merge: enabled bytes from the write, the others from the corrected word. The check
  // bits are encoded from the same merge of the word as read, in parallel with the syndrome,
  // and then corrected: the code is linear, so a single error in data bit j outside the
  // enabled bytes adds column j, which is the syndrome. The encoder is thus off the path
  // from the correction to the RAM's write data; a double error drops the write anyway.
  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      merged[8*i+:8] = s1_be_q[i] ? s1_wdata_q[8*i+:8] : dec_data[8*i+:8];
      merged_raw[8*i+:8] = s1_be_q[i] ? s1_wdata_q[8*i+:8] : rd_code[8*i+:8];
      keep_mask[8*i+:8] = {8{!s1_be_q[i]}};
    end
  end

  ib_secded_enc u_merge_enc (
    .data_i(merged_raw),
    .addr_i(word_addr(s1_row_q)),
    .code_o(merged_raw_code)
  );

  assign fix_kept = |((dec_data ^ rd_code[31:0]) & keep_mask);
  assign merged_code = {merged_raw_code[CodeBits-1:32] ^ (fix_kept ? dec_syndrome : 7'h00), merged};

  ib_secded_enc u_wb_enc (
    .data_i(dec_data),
    .addr_i(word_addr(s1_row_q)),
    .code_o(wb_code_d)
  );

  ib_secded_enc u_init_enc (
    .data_i(32'h0),
    .addr_i(word_addr(init_row_i)),
    .code_o(init_code)
  );

  assign acc_valid = core_sel_i || oth_sel_i;
  assign core_full_write = core_sel_i && core_we_i && !core_rmw_i;
  assign oth_full_write = oth_sel_i && oth_we_i && !oth_rmw_i;
  assign full_write = core_full_write || oth_full_write;
  assign acc_row = core_own_i ? core_row_i : oth_row_i;

  // RAM port. The users other than the core are ordered by registers: the initializer, the
  // RMW write, the correction register (while it is occupied only the core with priority can
  // pass it, so no other requester writes), then the other requester. The core's ownership
  // selects last; the arbiter never gives the core a bank beside the initializer, an RMW
  // write or a write-back.
  always_comb begin
    if (init_i) begin
      early_addr = init_row_i;
      early_code = init_code;
    end else if (s1_rmw_q) begin
      early_addr = s1_row_q;
      early_code = merged_code;
    end else if (wb_live) begin
      early_addr = wb_row_q;
      early_code = wb_code_q;
    end else begin
      early_addr = oth_row_i;
      early_code = oth_code_i;
    end
  end

  // Write injection: the core's full write, an RMW write or the other requester's full write
  // of the armed row (never the initializer or a correction write-back).
  assign inj_core_wr = inj_valid_i && inj_on_write_i && core_full_write &&
                       (core_row_i == inj_row_i);
  assign inj_early_wr = inj_valid_i && inj_on_write_i && !init_i &&
                        ((s1_rmw_q && !dec_double && (s1_row_q == inj_row_i)) ||
                         (!s1_rmw_q && !wb_live && oth_full_write && (oth_row_i == inj_row_i)));
  assign core_wcode = inj_core_wr ? (core_code_i ^ inj_mask_i) : core_code_i;
  assign early_wcode = inj_early_wr ? (early_code ^ inj_mask_i) : early_code;

  // The select is the core's ownership, which depends on registers and on the other users'
  // requests only: the core's row (from the execute-stage adder) passes one multiplexer.
  assign ram_addr = core_own_i ? core_row_i : early_addr;
  assign ram_wcode = core_own_i ? core_wcode : early_wcode;

  // Read injection: the next read of the armed row by any requester, decoded next cycle.
  assign acc_read = (core_sel_i && (!core_we_i || core_rmw_i)) ||
                    (oth_sel_i && (!oth_we_i || oth_rmw_i));
  assign inj_rd_now = inj_valid_i && !inj_on_write_i && acc_read && (acc_row == inj_row_i);
  assign inj_hit_o = inj_rd_now || inj_core_wr || (inj_early_wr && !core_own_i);

  // A double error drops the RMW write: the word is never rewritten from bad data.
  assign ram_req = init_i || (s1_rmw_q && !dec_double) || acc_valid || wb_drain_i;
  assign ram_we = init_i || s1_rmw_q || full_write || wb_drain_i;

  ib_ram_1p #(
    .Depth(Rows),
    .Width(CodeBits)
  ) u_ram (
    .clk_i  (clk_i),
    .req_i  (ram_req),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wcode),
    .rdata_o(ram_rcode)
  );

  // ---------------------------------------------------------------- decode-cycle registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_read_q <= 1'b0;
      s1_plain_q <= 1'b0;
      s1_rmw_q <= 1'b0;
      inj_rd_q <= 1'b0;
    end else begin
      inj_rd_q <= inj_rd_now;
      s1_read_q <= acc_read;
      s1_plain_q <= (core_sel_i && !core_we_i) || (oth_sel_i && !oth_we_i);
      s1_rmw_q <= (core_sel_i && core_we_i && core_rmw_i) || (oth_sel_i && oth_we_i && oth_rmw_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid) begin
      s1_row_q <= acc_row;
      s1_wdata_q <= core_own_i ? core_wdata_i : oth_wdata_i;
      s1_be_q <= core_own_i ? core_be_i : oth_be_i;
      s1_tag_q <= core_own_i ? core_tag_i : oth_tag_i;
    end
  end

  // ---------------------------------------------------------------- correction register
  // A plain read with a single error loads the register unless it holds this row already.
  // The load does not wait for the writes of this cycle: when a whole-word write to the same
  // row happens now, the loaded word is stale, which wb_stale_q records for the next cycle
  // (one flop after the late grant instead of the enables of the whole register).
  assign wb_live = wb_valid_q && !wb_stale_q;
  assign wb_same_row = wb_live && (wb_row_q == s1_row_q);
  assign wb_fill = s1_plain_q && dec_single && !wb_same_row;
  assign wb_stale_d = wb_fill && full_write && (acc_row == s1_row_q);

  // A write to the row held drops it: the RMW write now (from an RMW read of that row), or a
  // full-word write by the only requester that may pass the register (the core with priority).
  assign wb_drop = wb_live &&
                   ((s1_rmw_q && (s1_row_q == wb_row_q)) ||
                    (full_write && (acc_row == wb_row_q)));

  assign wb_valid_d = wb_fill || (wb_live && !wb_drain_i && !wb_drop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_valid_q <= 1'b0;
      wb_stale_q <= 1'b0;
    end else begin
      wb_valid_q <= wb_valid_d;
      wb_stale_q <= wb_stale_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wb_fill) begin
      wb_row_q <= s1_row_q;
      wb_code_q <= wb_code_d;
    end
  end

  // ---------------------------------------------------------------- outputs
  assign rmw_busy_o = s1_rmw_q;
  assign wb_pending_o = wb_live;
  assign plain_read_o = s1_plain_q;

  assign rdata_o = dec_data;
  assign raw_data_o = rd_code[31:0];
  assign err_o = s1_read_q && dec_err;
  assign ecc_err_o = s1_read_q && dec_double;
  assign rmw_lost_o = s1_rmw_q && dec_double;
  assign be_o = s1_be_q;
  assign ev_corrected_o = s1_read_q && dec_single && !wb_same_row;
  assign ev_uncorrected_o = s1_read_q && dec_double;
  assign syndrome_o = dec_syndrome;
  assign row_o = s1_row_q;
  assign tag_o = s1_tag_q;

`ifndef SYNTHESIS
  logic [4:0] ram_users;  // users of the RAM port this cycle
  logic [CodeBits-1:0] merged_ref_code;  // the merge encoded after the correction

  ib_secded_enc u_merge_ref_enc (
    .data_i(merged),
    .addr_i(word_addr(s1_row_q)),
    .code_o(merged_ref_code)
  );

  // The RMW write's codeword, encoded from the word as read and corrected by the syndrome, is
  // the codeword of the corrected merge.
  a_merge_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_rmw_q && !dec_double |-> merged_code == merged_ref_code);

  assign ram_users = {init_i, s1_rmw_q, core_sel_i, oth_sel_i, wb_drain_i};

  // One user of the RAM port a cycle.
  a_one_user :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ram_users));
  // The core uses only a bank it owns, and an owned bank has no other user.
  a_core_owns :
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_sel_i |-> core_own_i);
  a_own_alone :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      core_own_i |-> !init_i && !s1_rmw_q && !oth_sel_i && !wb_drain_i);
  // While the correction register is occupied, no requester but the core writes the bank, so
  // its codeword is the one selected.
  a_wb_writer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_live |-> !oth_full_write);
  // The correction register is loaded only when free or freed in the same cycle.
  a_wb_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wb_fill |-> !wb_live || wb_drain_i || wb_drop);
  // A write-back only of an occupied register; no access while the initializer runs.
  a_wb_drain_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wb_drain_i |-> wb_live);
  a_no_read_during_init :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i |-> !acc_valid && !s1_read_q);
`endif

endmodule
