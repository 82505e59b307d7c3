// ib_dcache_maint: clean, flush and invalidate of one line or of the whole D-cache.
//
// A whole-cache request (maint_req_i, from ib_cache_ctrl) is accepted once the lookup stage,
// the replay queue, the MSHRs and the store write are idle; a line request (cbo_start_i, from
// the lookup stage) starts at once, also while a whole-cache request waits. Per set: read the tags of every way, pick the ways that the
// operation applies to (valid and, for a line, the same tag), copy each dirty one to the
// write-back buffer, then write the invalid entry into the ways to invalidate (flush, inval,
// and every way whose tag has a parity error). After the last set it waits until the
// write-back buffer is empty, so that done means every dirty line is written and answered.
// Latency: about three cycles a set plus the copies. Handshakes: maint_req valid/ready with a
// done pulse; cbo_rsp_o once per cbo_start_i.
module ib_dcache_maint #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  localparam int unsigned Ways = Cfg.DcacheWays,
  localparam int unsigned Sets = Cfg.DcacheBytes / (Cfg.DcacheWays * Cfg.DcacheLineBytes),
  localparam int unsigned SetBits = $clog2(Sets),
  localparam int unsigned TagBits = ib_dcache_pkg::LineAddrBits - SetBits,
  localparam int unsigned EntryBits = TagBits + 2
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic                           clk_i,         // core clock
  input  logic                           rst_ni,        // asynchronous reset, active low
  // ---------------------------------------------------------------- requests
  input  logic                           maint_valid_i, // whole-cache (or line) operation
  input  ib_if_pkg::ib_maint_req_t       maint_req_i,
  output logic                           maint_ready_o,
  output logic                           maint_done_o,  // pulse: the operation finished
  input  logic                           cbo_start_i,   // line operation of the lookup stage
  input  ib_if_pkg::ib_maint_op_e        cbo_op_i,
  input  ib_dcache_pkg::line_addr_t      cbo_line_i,
  output logic                           cbo_rsp_o,     // pulse: the line operation finished
  input  logic                           pipe_idle_i,   // nothing in flight elsewhere
  output logic                           pending_o,     // a request waits or runs
  output logic                           running_o,     // the engine owns the cache
  output logic                           idle_o,        // a line operation can start
  // ---------------------------------------------------------------- arrays
  output logic                           tag_rd_o,      // read the tags of set_o
  output logic [Ways-1:0]                tag_inv_o,     // write the invalid entry
  output logic [SetBits-1:0]             set_o,
  input  logic                           arr_gnt_i,
  input  logic [Ways-1:0][EntryBits-1:0] tag_entry_i,   // one cycle after the read
  input  logic [Ways-1:0]                dirty_i,       // dirty bits of set_o
  output logic                           dirty_clr_o,   // clear the dirty bits of tag_inv_o
  // ---------------------------------------------------------------- copies
  output logic                           job_req_o,
  output ib_dcache_pkg::line_addr_t      job_line_o,
  output ib_dcache_pkg::way_idx_t        job_way_o,
  input  logic                           job_done_i,
  input  logic                           wbuf_empty_i,
  // ---------------------------------------------------------------- reservation and events
  output logic                           resv_clr_o,    // drop the reservation
  input  logic                           resv_valid_i,
  input  ib_dcache_pkg::line_addr_t      resv_line_i,
  output logic                           evt_valid_o,   // a dirty line with a tag error
  output ib_if_pkg::ib_err_event_t       evt_o,
  input  logic                           evt_ack_i
);
  import ib_if_pkg::*;
  import ib_dcache_pkg::*;

  typedef enum logic [2:0] {
    M_IDLE,
    M_WAIT_IDLE,  // whole-cache request waits for the pipeline to drain
    M_TAG_RD,
    M_TAG_CHK,
    M_COPY,
    M_INVAL,
    M_DRAIN,
    M_DONE
  } state_e;

  state_e           state_q;
  ib_maint_op_e     op_q;
  logic             all_q;
  logic             from_cbo_q;
  line_addr_t       line_q;
  logic [SetBits-1:0] set_q;
  logic [Ways-1:0]  copy_q;     // dirty ways still to copy
  logic [Ways-1:0]  inval_q;    // ways to invalidate
  logic [Ways-1:0][TagBits-1:0] tag_q;
  logic             evt_valid_q;
  ib_err_event_t    evt_q;
  way_idx_t         perr_way;

  logic [TagBits-1:0] line_tag;
  logic               unused_bits;
  assign line_tag = line_q[LineAddrBits-1:SetBits];
  // The set of a line operation is in set_q; a way index above 3 does not fit an event.
  assign unused_bits = ^{line_q[SetBits-1:0], perr_way[WayIdxBits-1:2]};

  // ---------------------------------------------------------------- tag check
  logic [Ways-1:0] applies;
  logic [Ways-1:0] perr;
  logic [Ways-1:0] perr_dirty;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      perr[w] = ^tag_entry_i[w];
      applies[w] = !perr[w] && tag_entry_i[w][TagBits] &&
        (all_q || tag_entry_i[w][TagBits-1:0] == line_tag);
      perr_dirty[w] = perr[w] && dirty_i[w];
    end
  end

  // ---------------------------------------------------------------- copy select
  logic [Ways-1:0] copy_pick;
  way_idx_t        copy_way;

  always_comb begin
    copy_pick = '0;
    copy_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (copy_q[w]) begin
        copy_pick = Ways'(1) << w;
        copy_way = way_idx_t'(w);
      end
    end
  end

  assign job_req_o = state_q == M_COPY && (|copy_q);
  assign job_way_o = copy_way;
  always_comb begin
    job_line_o = '0;
    for (int w = 0; w < Ways; w++) begin
      if (copy_pick[w]) job_line_o = {tag_q[w], set_q};
    end
  end

  // ---------------------------------------------------------------- control
  logic last_set;
  assign last_set = !all_q || set_q == SetBits'(Sets - 1);
  assign maint_ready_o = state_q == M_WAIT_IDLE && !cbo_start_i && maint_valid_i && pipe_idle_i;
  assign tag_rd_o = state_q == M_TAG_RD;
  assign tag_inv_o = (state_q == M_INVAL) ? inval_q : '0;
  assign set_o = set_q;
  assign dirty_clr_o = state_q == M_INVAL && arr_gnt_i;
  assign pending_o = state_q != M_IDLE;
  assign running_o = state_q != M_IDLE && state_q != M_WAIT_IDLE;
  assign idle_o = state_q == M_IDLE || state_q == M_WAIT_IDLE;
  assign maint_done_o = state_q == M_DONE && !from_cbo_q;
  assign cbo_rsp_o = state_q == M_DONE && from_cbo_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= M_IDLE;
      op_q <= MAINT_CLEAN;
      all_q <= 1'b0;
      from_cbo_q <= 1'b0;
      set_q <= '0;
      copy_q <= '0;
      inval_q <= '0;
    end else begin
      case (state_q)
        M_IDLE: begin
          if (cbo_start_i) begin
            state_q <= M_TAG_RD;
            op_q <= cbo_op_i;
            all_q <= 1'b0;
            from_cbo_q <= 1'b1;
            set_q <= cbo_line_i[SetBits-1:0];
          end else if (maint_valid_i) begin
            state_q <= M_WAIT_IDLE;
          end
        end
        M_WAIT_IDLE: begin
          // The request stays on the port until the pipeline is idle; a line operation of
          // the lookup stage (older than the request) is done first.
          if (cbo_start_i) begin
            state_q <= M_TAG_RD;
            op_q <= cbo_op_i;
            all_q <= 1'b0;
            from_cbo_q <= 1'b1;
            set_q <= cbo_line_i[SetBits-1:0];
          end else if (!maint_valid_i) begin
            state_q <= M_IDLE;
          end else if (pipe_idle_i) begin
            state_q <= M_TAG_RD;
            op_q <= maint_req_i.op;
            all_q <= maint_req_i.all;
            from_cbo_q <= 1'b0;
            set_q <= maint_req_i.all ? '0 : maint_req_i.addr[OffsetBits+:SetBits];
          end
        end
        M_TAG_RD: if (arr_gnt_i) state_q <= M_TAG_CHK;
        M_TAG_CHK: begin
          // A dirty line with a tag parity error cannot be written back (its address is
          // lost): it is invalidated and reported as uncorrected.
          if (!evt_valid_q || evt_ack_i) begin
            state_q <= M_COPY;
            copy_q <= (op_q == MAINT_INVAL) ? '0 : applies & dirty_i;
            inval_q <= ((op_q == MAINT_CLEAN) ? '0 : applies) | perr;
          end
        end
        M_COPY: begin
          if (!(|copy_q)) begin
            state_q <= M_INVAL;
          end else if (job_done_i) begin
            copy_q <= copy_q & ~copy_pick;
          end
        end
        M_INVAL: begin
          if (!(|inval_q) || arr_gnt_i) begin
            state_q <= last_set ? M_DRAIN : M_TAG_RD;
            set_q <= set_q + 1'b1;
          end
        end
        M_DRAIN: if (wbuf_empty_i) state_q <= M_DONE;
        M_DONE: state_q <= M_IDLE;
        default: state_q <= M_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (cbo_start_i) line_q <= cbo_line_i;
    else if (maint_ready_o) line_q <= maint_req_i.addr[31:5];
    if (state_q == M_TAG_CHK) begin
      for (int w = 0; w < Ways; w++) begin
        tag_q[w] <= tag_entry_i[w][TagBits-1:0];
      end
    end
  end

  // The reservation goes with a flushed or invalidated line, and with every line of a
  // whole-cache flush or invalidate.
  assign resv_clr_o = resv_valid_i && (
    (cbo_start_i && cbo_op_i != MAINT_CLEAN && cbo_line_i == resv_line_i) ||
    (maint_ready_o && maint_req_i.op != MAINT_CLEAN &&
     (maint_req_i.all || maint_req_i.addr[31:5] == resv_line_i)));

  // ---------------------------------------------------------------- error event
  always_comb begin
    perr_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (perr_dirty[w]) perr_way = way_idx_t'(w);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else if (state_q == M_TAG_CHK && (|perr_dirty) && (!evt_valid_q || evt_ack_i)) begin
      evt_valid_q <= 1'b1;
      evt_q <= '0;
      evt_q.uncorrected <= 1'b1;
      evt_q.src <= ERR_SRC_DCACHE;
      evt_q.addr <= 32'(set_q) << OffsetBits;  // the set; the tag is unknown
      evt_q.syndrome <= 7'd1;
      evt_q.way <= 2'(perr_way);
    end else if (evt_ack_i) begin
      evt_valid_q <= 1'b0;
    end
  end

  assign evt_valid_o = evt_valid_q;
  assign evt_o = evt_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // maint_req held until ready; one done per request; a copy only in the copy state.
  a_req_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    maint_valid_i && !maint_ready_o |=> maint_valid_i && $stable(maint_req_i));
  a_cbo_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    cbo_start_i |-> idle_o);
  a_copy_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(copy_pick));
  // verilog_format: on
`endif

endmodule
