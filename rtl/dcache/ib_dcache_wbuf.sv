// ib_dcache_wbuf: victim copy, write-back buffer, uncached store slot and the AXI write side.
//
// A copy job (jobs 0 to Jobs - 2: the dirty victim of that MSHR; job Jobs - 1: a line of the
// maintenance engine) takes a free entry and reads the line's eight codewords, one a cycle as
// granted, correcting each (SECDED) into the entry. A line already in an entry is not copied
// again until that entry is free. A maintenance copy clears the line's dirty bit; a victim's
// entry is held until its MSHR installs the new line (release) or drops a failed refill
// (cancel: the entry is freed unwritten and the victim, still dirty, stays in the cache). A
// ready entry is written back as one INCR burst with its own ID and freed by its response.
// The uncached store slot takes one posted store (one beat of the request's size); up to
// UcDepth of them wait for their responses, in order on one ID. AW and W of one transaction
// are issued together. An error response is a fatal event (retired stores are lost), as is a
// double-bit error in a copy. BREADY is a register: low only while the event queue is full.
// Latency: copy nine cycles when granted every cycle. Handshakes: AXI AW/W/B; copy jobs held
// until job_done_o; array reads held until granted.
module ib_dcache_wbuf #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter int unsigned  Jobs = 2,
  localparam int unsigned Ways = Cfg.DcacheWays,
  localparam int unsigned Sets = Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.DcacheLineBytes),
  localparam int unsigned SetBits = $clog2(Sets),
  localparam int unsigned Entries = Cfg.DcacheWbufEntries,
  localparam int unsigned DataW = Cfg.AxiDataWidth,
  localparam int unsigned IdW = Cfg.AxiIdWidth
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                                    clk_i,        // core clock
  input  logic                                    rst_ni,       // asynchronous reset
  // ---------------------------------------------------------------- copy jobs
  input  logic [Jobs-1:0]                         job_req_i,    // copy this line out
  input  ib_dcache_pkg::line_addr_t [Jobs-1:0]    job_line_i,
  input  ib_dcache_pkg::way_idx_t [Jobs-1:0]      job_way_i,
  output logic [Jobs-1:0]                         job_start_o,  // the copy starts
  output logic [Jobs-1:0]                         job_done_o,   // the line is in the buffer
  input  logic [Jobs-1:0]                         release_i,    // write the held victim back
  input  logic [Jobs-1:0]                         cancel_i,     // free the held victim unwritten
  // ---------------------------------------------------------------- data array reads
  output logic                                    rd_req_o,
  output logic [SetBits+2:0]                      rd_idx_o,     // {set, word}
  input  logic                                    rd_gnt_i,
  input  ib_dcache_pkg::code_t [Ways-1:0]         data_code_i,  // one cycle after the grant
  output logic                                    dirty_clr_o,  // clear the copied line's bit
  output logic [SetBits-1:0]                      dirty_clr_set_o,
  output ib_dcache_pkg::way_idx_t                 dirty_clr_way_o,
  // ---------------------------------------------------------------- buffer status
  output logic [Entries-1:0]                      valid_o,      // entry in use
  output ib_dcache_pkg::line_addr_t [Entries-1:0] line_o,
  output logic                                    empty_o,      // nothing to write back
  // ---------------------------------------------------------------- uncached store slot
  input  logic                                    uc_wr_i,      // take a posted store
  input  logic [31:0]                             uc_addr_i,    // word address
  input  logic [3:0]                              uc_be_i,
  input  logic [31:0]                             uc_wdata_i,
  input  ib_if_pkg::ib_size_e                     uc_size_i,
  input  ib_if_pkg::ib_pma_e                      uc_pma_i,
  input  logic                                    uc_user_i,
  output logic                                    uc_full_o,    // no store can be taken
  output logic                                    uc_pending_o, // a store is not complete
  output logic                                    uc_pending_next_o, // uc_pending_o next cycle
  // ---------------------------------------------------------------- AXI AW, W and B
  output logic                                    aw_valid_o,
  output logic [IdW-1:0]                          aw_id_o,
  output logic [31:0]                             aw_addr_o,
  output logic [7:0]                              aw_len_o,
  output logic [2:0]                              aw_size_o,
  output logic [3:0]                              aw_cache_o,
  output logic [2:0]                              aw_prot_o,
  input  logic                                    aw_ready_i,
  output logic                                    w_valid_o,
  output logic [DataW-1:0]                        w_data_o,
  output logic [DataW/8-1:0]                      w_strb_o,
  output logic                                    w_last_o,
  input  logic                                    w_ready_i,
  input  logic                                    b_valid_i,
  input  logic [IdW-1:0]                          b_id_i,
  input  logic [1:0]                              b_resp_i,
  output logic                                    b_ready_o,
  // ---------------------------------------------------------------- error events
  output logic                                    evt_valid_o,
  output ib_if_pkg::ib_err_event_t                evt_o,
  input  logic                                    evt_ack_i     // evt_o taken
);
  import ib_if_pkg::*;
  import ib_dcache_pkg::*;

  localparam int unsigned Wpb = DataW / 32;
  localparam int unsigned Beats = LineWords / Wpb;
  localparam int unsigned BeatBits = $clog2(Beats);
  localparam logic [2:0] BeatSize = 3'($clog2(DataW / 8));
  localparam int unsigned Srcs = Entries + 1;  // write sources: entries, then the store slot
  localparam int unsigned UcDepth = 2;  // posted uncached stores awaiting their response

  typedef enum logic [1:0] {
    WB_FREE,
    WB_FILL,   // being copied
    WB_READY,  // to be written back
    WB_RESP    // waiting for the write response
  } wb_state_e;

  typedef struct packed {
    logic [31:0] addr;
    logic [3:0]  be;
  } uc_rec_t;

  if (Entries < 1 || Entries > 4) begin : g_bad_entries
    $fatal(1, "ib_cfg_t.DcacheWbufEntries must be 1..4, is %0d", Entries);
  end

  wb_state_e [Entries-1:0]       state_q;
  logic [Entries-1:0]            hold_q;      // victim held until its MSHR installs
  logic [Entries-1:0][Jobs-1:0]  owner_q;     // job that filled the entry
  line_addr_t [Entries-1:0]      line_q;
  logic [Entries-1:0][7:0][31:0] data_q;

  // ---------------------------------------------------------------- copy engine
  logic             ev_busy_q;
  logic [Jobs-1:0]  ev_job_q;
  logic [Entries-1:0] ev_entry_q;
  line_addr_t       ev_line_q;
  way_idx_t         ev_way_q;
  word_idx_t        ev_word_q;
  logic             ev_issued_q;   // all eight reads granted
  logic             ev_rd_q;       // a read was granted last cycle
  word_idx_t        ev_rd_word_q;
  logic [Jobs-1:0]  job_pick;
  logic [Entries-1:0] free_pick;
  logic             ev_start;
  logic [1:0]       ev_evt_count;
  logic             ev_collect;
  logic             ev_last;

  always_comb begin
    job_pick = '0;
    for (int j = Jobs - 1; j >= 0; j--) begin
      if (job_req_i[j]) job_pick = Jobs'(1) << j;
    end
    free_pick = '0;
    for (int e = Entries - 1; e >= 0; e--) begin
      if (state_q[e] == WB_FREE) free_pick = Entries'(1) << e;
    end
  end

  // A line already in the buffer is not copied again until its entry is free, so that no
  // line is in two entries (two write-backs of it could complete in either order).
  logic       start_dup;
  line_addr_t start_line;
  way_idx_t   start_way;
  always_comb begin
    start_line = '0;
    start_way = '0;
    for (int j = 0; j < Jobs; j++) begin
      if (job_pick[j]) begin
        start_line = job_line_i[j];
        start_way = job_way_i[j];
      end
    end
    start_dup = 1'b0;
    for (int e = 0; e < Entries; e++) begin
      if (state_q[e] != WB_FREE && line_q[e] == start_line) start_dup = 1'b1;
    end
  end

  assign ev_start = !ev_busy_q && (|job_pick) && (|free_pick) && !start_dup;
  assign job_start_o = ev_start ? job_pick : '0;

  // A maintenance copy leaves the line valid and clean (a store after the copy dirties it
  // again). A victim keeps its dirty bit: the install overwrites it, and a dropped refill
  // leaves the victim in the cache as dirty as it was.
  assign dirty_clr_o = ev_start && job_pick[Jobs-1];
  assign dirty_clr_set_o = start_line[SetBits-1:0];
  assign dirty_clr_way_o = start_way;

  // One read a cycle while no copy error event waits (a read in flight may still add one).
  assign rd_req_o = ev_busy_q && !ev_issued_q && ev_evt_count == '0;
  assign rd_idx_o = {ev_line_q[SetBits-1:0], ev_word_q};
  assign ev_collect = ev_rd_q;
  assign ev_last = ev_collect && ev_rd_word_q == word_idx_t'(LineWords - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ev_busy_q <= 1'b0;
      ev_job_q <= '0;
      ev_entry_q <= '0;
      ev_word_q <= '0;
      ev_issued_q <= 1'b0;
      ev_rd_q <= 1'b0;
      ev_rd_word_q <= '0;
    end else begin
      ev_rd_q <= rd_req_o && rd_gnt_i;
      if (rd_req_o && rd_gnt_i) begin
        ev_rd_word_q <= ev_word_q;
        ev_word_q <= ev_word_q + 1'b1;
        ev_issued_q <= ev_word_q == word_idx_t'(LineWords - 1);
      end
      if (ev_start) begin
        ev_busy_q <= 1'b1;
        ev_job_q <= job_pick;
        ev_entry_q <= free_pick;
        ev_word_q <= '0;
        ev_issued_q <= 1'b0;
      end else if (ev_last) begin
        ev_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ev_start) begin
      ev_line_q <= start_line;
      ev_way_q <= start_way;
    end
  end

  assign job_done_o = ev_last ? ev_job_q : '0;

  // Correct the copied codeword.
  code_t       ev_code;
  logic [31:0] ev_data;
  logic [6:0]  ev_syndrome;
  logic        ev_single;
  logic        ev_double;

  always_comb begin
    ev_code = '0;
    for (int w = 0; w < Ways; w++) begin
      if (ev_way_q == way_idx_t'(w)) ev_code = data_code_i[w];
    end
  end

  ib_secded_dec u_ev_dec (
    .code_i      (ev_code),
    .addr_i      ('0),
    .data_o      (ev_data),
    .syndrome_o  (ev_syndrome),
    .err_o       (),
    .single_err_o(ev_single),
    .double_err_o(ev_double)
  );

  // ---------------------------------------------------------------- write issue
  logic             uc_slot_q;
  uc_rec_t          uc_rec_q;
  logic [31:0]      uc_wdata_q;
  ib_size_e         uc_size_q;
  ib_pma_e          uc_pma_q;
  logic             uc_user_q;
  logic             wr_busy_q;
  logic [Srcs-1:0]  wr_sel_q;
  logic             aw_done_q;
  logic [BeatBits:0] w_cnt_q;
  logic [Srcs-1:0]  wr_want;
  logic [Srcs-1:0]  wr_pick;
  logic             wr_start;
  logic             wr_is_uc;
  logic [BeatBits:0] wr_beats;
  logic             wr_end;
  logic             uc_fifo_ready;
  logic [1:0]       uc_fifo_count;
  uc_rec_t          uc_fifo_head;
  logic             uc_b;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      wr_want[e] = state_q[e] == WB_READY && !hold_q[e];
    end
    wr_want[Entries] = uc_slot_q && uc_fifo_ready;
    wr_pick = '0;
    for (int s = Srcs - 1; s >= 0; s--) begin
      if (wr_want[s]) wr_pick = Srcs'(1) << s;
    end
  end

  assign wr_start = !wr_busy_q && (|wr_pick);
  assign wr_is_uc = wr_sel_q[Entries];
  assign wr_beats = wr_is_uc ? (BeatBits + 1)'(1) : (BeatBits + 1)'(Beats);
  assign aw_valid_o = wr_busy_q && !aw_done_q;
  assign w_valid_o = wr_busy_q && w_cnt_q != wr_beats;
  assign wr_end = wr_busy_q && (aw_done_q || aw_ready_i) &&
    (w_cnt_q == wr_beats || (w_valid_o && w_ready_i && w_cnt_q + 1'b1 == wr_beats));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_busy_q <= 1'b0;
      wr_sel_q <= '0;
      aw_done_q <= 1'b0;
      w_cnt_q <= '0;
    end else if (wr_start) begin
      wr_busy_q <= 1'b1;
      wr_sel_q <= wr_pick;
      aw_done_q <= 1'b0;
      w_cnt_q <= '0;
    end else if (wr_busy_q) begin
      if (wr_end) wr_busy_q <= 1'b0;
      if (aw_valid_o && aw_ready_i) aw_done_q <= 1'b1;
      if (w_valid_o && w_ready_i) w_cnt_q <= w_cnt_q + 1'b1;
    end
  end

  always_comb begin
    aw_id_o = IdW'(IdUcWrite);
    aw_addr_o = {uc_rec_q.addr[31:2], be_offset(uc_rec_q.be)};
    aw_len_o = '0;
    aw_size_o = {1'b0, uc_size_q};
    aw_cache_o = (uc_pma_q == PMA_DEVICE) ? AxCacheDeviceBuf : AxCacheNormalNc;
    aw_prot_o = ax_prot(uc_user_q);
    w_data_o = {Wpb{uc_wdata_q}};
    w_strb_o = (DataW / 8)'(uc_rec_q.be);
    if (DataW == 64 && uc_rec_q.addr[2]) w_strb_o = (DataW / 8)'({uc_rec_q.be, 4'b0});
    w_last_o = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      if (wr_sel_q[e]) begin
        aw_id_o = IdW'(IdWbufBase + e);
        aw_addr_o = {line_q[e], OffsetBits'(0)};
        aw_len_o = 8'(Beats - 1);
        aw_size_o = BeatSize;
        aw_cache_o = AxCacheWriteBack;
        aw_prot_o = ax_prot(1'b0);
        for (int k = 0; k < Wpb; k++) begin
          w_data_o[32*k+:32] = data_q[e][word_idx_t'(w_cnt_q[BeatBits-1:0]*Wpb+k)];
        end
        w_strb_o = '1;
        w_last_o = w_cnt_q == (BeatBits + 1)'(Beats - 1);
      end
    end
  end

  // ---------------------------------------------------------------- uncached store slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      uc_slot_q <= 1'b0;
    end else if (uc_wr_i) begin
      uc_slot_q <= 1'b1;
    end else if (wr_start && wr_pick[Entries]) begin
      uc_slot_q <= 1'b0;
    end
  end

  // The slot's fields are read until its transaction ends; a new store waits for that.
  always_ff @(posedge clk_i) begin
    if (uc_wr_i) begin
      uc_rec_q <= '{addr: uc_addr_i, be: uc_be_i};
      uc_wdata_q <= uc_wdata_i;
      uc_size_q <= uc_size_i;
      uc_pma_q <= uc_pma_i;
      uc_user_q <= uc_user_i;
    end
  end

  assign uc_b = b_valid_i && b_ready_o && b_id_i == IdW'(IdUcWrite);

  ib_fifo #(
    .data_t     (uc_rec_t),
    .Depth      (UcDepth),
    .FallThrough(1'b0)
  ) u_uc_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (wr_start && wr_pick[Entries]),
    .in_ready_o (uc_fifo_ready),
    .in_data_i  (uc_rec_q),
    .out_valid_o(),
    .out_ready_i(uc_b),
    .out_data_o (uc_fifo_head),
    .count_o    (uc_fifo_count)
  );

  assign uc_full_o = uc_slot_q || (wr_busy_q && wr_is_uc);
  assign uc_pending_o = uc_slot_q || uc_fifo_count != '0;

  // The same next cycle, for the registered posted-writes output of the cache.
  logic       uc_push;
  logic       uc_slot_next;
  logic [1:0] uc_count_next;
  assign uc_push = wr_start && wr_pick[Entries];
  assign uc_slot_next = uc_wr_i || (uc_slot_q && !uc_push);
  assign uc_count_next = uc_fifo_count + 2'(uc_push) - 2'(uc_b);
  assign uc_pending_next_o = uc_slot_next || uc_count_next != '0;

  // ---------------------------------------------------------------- entry states
  logic [Entries-1:0] b_entry;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    assign b_entry[e] = b_valid_i && b_ready_o && b_id_i == IdW'(IdWbufBase + e);

    logic release_e;
    logic cancel_e;
    assign release_e = hold_q[e] && (|(release_i & owner_q[e]));
    assign cancel_e = hold_q[e] && (|(cancel_i & owner_q[e]));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[e] <= WB_FREE;
        hold_q[e] <= 1'b0;
        owner_q[e] <= '0;
      end else begin
        case (state_q[e])
          WB_FREE: begin
            if (ev_start && free_pick[e]) begin
              state_q[e] <= WB_FILL;
              hold_q[e] <= !job_pick[Jobs-1];
              owner_q[e] <= job_pick;
            end
          end
          WB_FILL:  if (ev_last && ev_entry_q[e]) state_q[e] <= WB_READY;
          WB_READY: begin
            if (cancel_e) begin
              state_q[e] <= WB_FREE;
              hold_q[e] <= 1'b0;
            end else if (release_e) begin
              hold_q[e] <= 1'b0;
            end else if (wr_busy_q && wr_sel_q[e] && wr_end) begin
              state_q[e] <= WB_RESP;
            end
          end
          WB_RESP:  if (b_entry[e]) state_q[e] <= WB_FREE;
          default:  state_q[e] <= WB_FREE;
        endcase
      end
    end

    always_ff @(posedge clk_i) begin
      if (ev_start && free_pick[e]) line_q[e] <= start_line;
      if (ev_collect && ev_entry_q[e]) data_q[e][ev_rd_word_q] <= ev_data;
    end

    assign valid_o[e] = state_q[e] != WB_FREE;
  end

  assign line_o = line_q;
  assign empty_o = !(|valid_o) && !ev_busy_q;

  // ---------------------------------------------------------------- error events
  // Copy errors: corrected, or fatal for a double-bit error (the line is written back as it
  // was read). A write response with SLVERR or DECERR (a timeout unit's error response
  // included) loses retired stores: a fatal event with the line's or the store's address; the
  // timeout unit logs the response itself.
  ib_err_event_t ev_evt;
  ib_err_event_t ev_evt_head;
  logic          ev_evt_valid;

  always_comb begin
    ev_evt = '0;
    ev_evt.corrected = ev_single;
    ev_evt.fatal = ev_double;
    ev_evt.src = ERR_SRC_DCACHE;
    ev_evt.addr = {ev_line_q, ev_rd_word_q, 2'b00};
    ev_evt.syndrome = ev_syndrome;
    ev_evt.way = 2'(ev_way_q);
  end

  ib_fifo #(
    .data_t     (ib_err_event_t),
    .Depth      (2),
    .FallThrough(1'b0)
  ) u_ev_evt_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (ev_collect && (ev_single || ev_double)),
    .in_ready_o (),
    .in_data_i  (ev_evt),
    .out_valid_o(ev_evt_valid),
    .out_ready_i(evt_ack_i && ev_evt_valid),
    .out_data_o (ev_evt_head),
    .count_o    (ev_evt_count)
  );

  // Write-response errors. BREADY is a register that drops while the queue could not take
  // one more event, so no B response is taken without room for its event.
  localparam int unsigned BEvtDepth = 2;

  ib_err_event_t b_evt;
  ib_err_event_t b_evt_head;
  logic          b_evt_push;
  logic          b_evt_valid;
  logic [1:0]    b_evt_count;
  logic          b_evt_ack;
  logic          b_ready_q;

  always_comb begin
    b_evt = '0;
    b_evt.fatal = 1'b1;
    b_evt.src = ERR_SRC_AXI_WRITE;
    b_evt.syndrome = 7'(b_resp_i);
    b_evt.id = 4'(b_id_i);
    b_evt.addr = {uc_fifo_head.addr[31:2], be_offset(uc_fifo_head.be)};
    b_evt.be = uc_fifo_head.be;
    for (int e = 0; e < Entries; e++) begin
      if (b_entry[e]) begin
        b_evt.addr = {line_q[e], OffsetBits'(0)};
        b_evt.be = '0;
      end
    end
  end

  assign b_evt_push = (uc_b || (|b_entry)) && b_resp_i[1];

  ib_fifo #(
    .data_t     (ib_err_event_t),
    .Depth      (BEvtDepth),
    .FallThrough(1'b0)
  ) u_b_evt_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (1'b0),
    .in_valid_i (b_evt_push),
    .in_ready_o (),
    .in_data_i  (b_evt),
    .out_valid_o(b_evt_valid),
    .out_ready_i(b_evt_ack),
    .out_data_o (b_evt_head),
    .count_o    (b_evt_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b1;  // the event queue is empty
    end else begin
      b_ready_q <= 32'(b_evt_count) + 32'(b_evt_push) < BEvtDepth;
    end
  end

  assign b_ready_o = b_ready_q;

  // One event to the parent: copy errors first.
  assign b_evt_ack = evt_ack_i && !ev_evt_valid && b_evt_valid;
  assign evt_valid_o = ev_evt_valid || b_evt_valid;
  assign evt_o = ev_evt_valid ? ev_evt_head : b_evt_head;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // AW and W: valid held until ready with a stable payload; B only for a known source.
  a_aw_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable({aw_id_o, aw_addr_o, aw_len_o}));
  a_w_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_valid_o && !w_ready_i |=> w_valid_o && $stable({w_data_o, w_strb_o, w_last_o}));
  a_b_known : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_valid_i && b_ready_o |-> uc_b && uc_fifo_count != '0 || (|b_entry));
  for (genvar e = 0; e < Entries; e++) begin : g_a_b_entry
    a_b_waited : assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_entry[e] |-> state_q[e] == WB_RESP);
  end
  a_job_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(ev_job_q));
  a_uc_slot_free : assert property (@(posedge clk_i) disable iff (!rst_ni)
    uc_wr_i |-> !uc_full_o);
  a_sel_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    wr_busy_q |-> $onehot(wr_sel_q));
  a_b_evt_room : assert property (@(posedge clk_i) disable iff (!rst_ni)
    b_evt_push |-> b_evt_count < 2'(BEvtDepth));
  a_job_release_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
    !(|(release_i & cancel_i)));
  for (genvar e = 0; e < Entries; e++) begin : g_a_entry
    // No line in two write-back entries; a held victim is written only after its release.
    for (genvar f = e + 1; f < Entries; f++) begin : g_a_pair
      a_line_once : assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q[e] != WB_FREE && state_q[f] != WB_FREE |-> line_q[e] != line_q[f]);
    end
    a_held_not_written : assert property (@(posedge clk_i) disable iff (!rst_ni)
      hold_q[e] |-> state_q[e] inside {WB_FILL, WB_READY} && !(wr_busy_q && wr_sel_q[e]));
    a_release_ready : assert property (@(posedge clk_i) disable iff (!rst_ni)
      (|((release_i | cancel_i) & owner_q[e])) && hold_q[e] |-> state_q[e] == WB_READY);
  end
  // verilog_format: on
`endif

endmodule
