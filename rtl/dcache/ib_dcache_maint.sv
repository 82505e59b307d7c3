// ib_dcache_maint: clean, flush and invalidate of one line or of the whole D-cache.
//
// A whole-cache request (maint_req_i, from ib_cache_ctrl) is accepted once the lookup stage,
// the replay queue, the MSHRs and the store write are idle; a line request (cbo_start_i, from
// the lookup stage) starts at once, also while a whole-cache request waits. Per set: read the
// tags of every way, pick the ways that the operation applies to (valid and, for a line, the
// same tag), copy each dirty one to the write-back buffer, then write the invalid entry into
// the ways to invalidate (flush, inval, and every way whose tag has a parity error). A whole-
// cache walk visits the sets of todo_q (a bit per set, lowest first): all of them when fresh,
// with maint_resume_i those left in the record of the same operation; a finished set's bit
// clears, a line made dirty sets its set's bit (a set outside todo_q holds no dirty line).
// After the last set it waits until the write-back buffer is empty (done: every dirty line
// written and answered; the record becomes a clean's). maint_abort_i stops a walk at its next
// line boundary once this attempt has finished a line (stopped_o pulses instead of done); the
// set it stopped inside stays in todo_q. A killed line operation finishes its line and leaves
// its write-back to the buffer, without an answer.
// Latency: about four cycles a set plus the copies. Handshakes: maint_req valid/ready with a
// done or stopped pulse; cbo_rsp_o once per cbo_start_i that is not killed.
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
  input  logic                           maint_resume_i, // with the request: resume the walk
  output logic                           maint_done_o,  // pulse: the operation finished
  input  logic                           maint_abort_i, // stop a walk at a line boundary
  output logic                           stopped_o,     // pulse: the walk stopped, not done
  input  logic                           cbo_start_i,   // line operation of the lookup stage
  input  ib_if_pkg::ib_maint_op_e        cbo_op_i,
  input  ib_dcache_pkg::line_addr_t      cbo_line_i,
  output logic                           cbo_rsp_o,     // pulse: the line operation finished
  input  logic                           cbo_kill_i,    // its answer is no longer owed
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
  input  logic                           lk_dirtied_i,  // a hit line became dirty (lookup)
  input  logic [SetBits-1:0]             lk_dirtied_set_i,
  input  logic                           inst_dirtied_i, // an MSHR installed a dirty line
  input  logic [SetBits-1:0]             inst_dirtied_set_i,
  output logic                           dirty_clr_o,   // clear the dirty bits of tag_inv_o
  // ---------------------------------------------------------------- copies
  output logic                           job_req_o,
  output ib_dcache_pkg::line_addr_t      job_line_o,
  output ib_dcache_pkg::way_idx_t        job_way_o,
  input  logic                           job_start_i,   // the buffer starts the copy
  input  logic                           job_done_i,
  input  logic                           wbuf_empty_i,
  // ---------------------------------------------------------------- reservation and events
  output logic                           resv_clr_o,    // drop the reservation
  input  logic                           resv_valid_i,
  input  ib_dcache_pkg::line_addr_t      resv_line_i,
  output logic                           evt_valid_o,   // a tag parity error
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

  typedef logic [Sets-1:0] set_mask_t;

  state_e           state_q;
  logic             attempt_done_q;  // this attempt has finished a line
  logic             job_started_q;   // the buffer has started the current copy
  logic             stopped_q;
  logic             rec_valid_q;     // todo_q is the record of a whole-cache walk
  ib_maint_op_e     rec_op_q;        // ... of this operation
  set_mask_t        todo_q;          // sets a resumed walk of rec_op_q must still visit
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

  assign job_way_o = copy_way;
  always_comb begin
    job_line_o = '0;
    for (int w = 0; w < Ways; w++) begin
      if (copy_pick[w]) job_line_o = {tag_q[w], set_q};
    end
  end

  // ---------------------------------------------------------------- control
  // A walk stops (abort) or a killed line operation leaves (kill) at a line boundary: after a
  // copy, after a set, or before a copy that has not started once this attempt has finished
  // a line. A killed line operation leaves its write-back to the buffer, unanswered.
  logic last_set;
  logic stop_walk;
  logic kill_cbo;
  logic leave_copy;
  logic resume;
  logic resume_drain;
  logic set_done;
  logic whole_accept;

  // ---------------------------------------------------------------- next set
  // From registers only: the lowest set of todo_q other than set_q (while a request waits:
  // the lowest set of todo_q, where a resumed walk begins).
  set_mask_t set_bit;
  set_mask_t todo_rest;
  logic      next_found;
  logic [SetBits-1:0] next_set;

  assign set_bit = set_mask_t'(1) << set_q;
  assign todo_rest = todo_q & ~((state_q == M_WAIT_IDLE) ? '0 : set_bit);

  ib_find_first #(
    .Width(Sets)
  ) u_next_set (
    .bits_i (todo_rest),
    .found_o(next_found),
    .idx_o  (next_set)
  );

  assign last_set = !all_q || !next_found;
  assign stop_walk = all_q && !from_cbo_q && maint_abort_i;
  assign kill_cbo = from_cbo_q && cbo_kill_i;
  assign leave_copy = ((stop_walk && attempt_done_q) || kill_cbo) && !job_started_q;
  assign resume = maint_req_i.all && maint_resume_i && rec_valid_q && rec_op_q == maint_req_i.op;
  assign resume_drain = resume && !next_found;
  assign set_done = state_q == M_INVAL && (!(|inval_q) || arr_gnt_i);

  logic stop_now;
  always_comb begin
    case (state_q)
      M_TAG_RD: stop_now = attempt_done_q;
      M_COPY:   stop_now = (|copy_q) && (job_done_i || leave_copy);
      M_INVAL:  stop_now = (!(|inval_q) || arr_gnt_i) && !last_set;
      M_DRAIN:  stop_now = !wbuf_empty_i;
      default:  stop_now = 1'b0;
    endcase
    stop_now = stop_now && stop_walk;
  end

  assign job_req_o = state_q == M_COPY && (|copy_q) && !leave_copy;
  assign maint_ready_o = state_q == M_WAIT_IDLE && !cbo_start_i && maint_valid_i && pipe_idle_i;
  assign tag_rd_o = state_q == M_TAG_RD && !(stop_walk && attempt_done_q);
  assign tag_inv_o = (state_q == M_INVAL) ? inval_q : '0;
  assign set_o = set_q;
  assign dirty_clr_o = state_q == M_INVAL && arr_gnt_i;
  assign pending_o = state_q != M_IDLE;
  assign running_o = state_q != M_IDLE && state_q != M_WAIT_IDLE;
  assign idle_o = state_q == M_IDLE || state_q == M_WAIT_IDLE;
  assign maint_done_o = state_q == M_DONE && !from_cbo_q;
  assign cbo_rsp_o = state_q == M_DONE && from_cbo_q;
  assign stopped_o = stopped_q;
  assign whole_accept = maint_ready_o && maint_req_i.all;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= M_IDLE;
      op_q <= MAINT_CLEAN;
      all_q <= 1'b0;
      from_cbo_q <= 1'b0;
      set_q <= '0;
      copy_q <= '0;
      inval_q <= '0;
      attempt_done_q <= 1'b0;
      job_started_q <= 1'b0;
      stopped_q <= 1'b0;
    end else begin
      stopped_q <= stop_now;
      if (job_start_i) job_started_q <= 1'b1;
      case (state_q)
        M_IDLE: begin
          if (cbo_start_i) begin
            state_q <= M_TAG_RD;
            op_q <= cbo_op_i;
            all_q <= 1'b0;
            from_cbo_q <= 1'b1;
            set_q <= cbo_line_i[SetBits-1:0];
            attempt_done_q <= 1'b0;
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
            attempt_done_q <= 1'b0;
          end else if (!maint_valid_i) begin
            state_q <= M_IDLE;
          end else if (pipe_idle_i) begin
            state_q <= resume_drain ? M_DRAIN : M_TAG_RD;
            op_q <= maint_req_i.op;
            all_q <= maint_req_i.all;
            from_cbo_q <= 1'b0;
            if (!maint_req_i.all) begin
              set_q <= maint_req_i.addr[OffsetBits+:SetBits];
            end else if (resume) begin
              set_q <= next_set;
            end else begin
              set_q <= '0;
            end
            attempt_done_q <= 1'b0;
          end
        end
        M_TAG_RD: begin
          if (stop_walk && attempt_done_q) begin
            state_q <= M_IDLE;
          end else if (arr_gnt_i) begin
            state_q <= M_TAG_CHK;
          end
        end
        M_TAG_CHK: begin
          // A dirty line with a tag parity error cannot be written back (its address is
          // lost): it is invalidated and reported as fatal.
          if (!evt_valid_q || evt_ack_i) begin
            state_q <= M_COPY;
            copy_q <= (op_q == MAINT_INVAL) ? '0 : applies & dirty_i;
            inval_q <= ((op_q == MAINT_CLEAN) ? '0 : applies) | perr;
            job_started_q <= 1'b0;
          end
        end
        M_COPY: begin
          if (!(|copy_q)) begin
            state_q <= M_INVAL;
          end else if (job_done_i) begin
            copy_q <= copy_q & ~copy_pick;
            job_started_q <= 1'b0;
            attempt_done_q <= 1'b1;
            if (stop_walk || kill_cbo) begin
              // The set is read again on resume: the copied ways are clean by then.
              state_q <= M_IDLE;
            end
          end else if (leave_copy) begin
            state_q <= M_IDLE;
          end
        end
        M_INVAL: begin
          if (set_done) begin
            set_q <= next_set;
            attempt_done_q <= 1'b1;
            if (last_set) begin
              state_q <= M_DRAIN;
            end else if (stop_walk) begin
              state_q <= M_IDLE;
            end else begin
              state_q <= M_TAG_RD;
            end
          end
        end
        M_DRAIN: begin
          if (wbuf_empty_i) begin
            state_q <= M_DONE;
          end else if (stop_walk || kill_cbo) begin
            // Every line is done; the write-backs complete in the buffer.
            state_q <= M_IDLE;
          end
        end
        M_DONE: state_q <= M_IDLE;
        default: state_q <= M_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------- walk record
  // A fresh whole-cache request replaces the record with every set to visit; a set's bit
  // clears when the walk has copied its dirty ways and written its tags; a line made dirty
  // (a store, SC or AMO hit in the lookup stage, an MSHR install with merged stores; two sets
  // in one cycle) sets its set's bit, also while no record is kept. A completed walk of any
  // operation leaves no dirty line: its record becomes a clean's, of the sets dirtied since.
  set_mask_t todo_clr;
  set_mask_t todo_set;

  assign todo_clr = (set_done && all_q && !from_cbo_q) ? set_bit : '0;
  assign todo_set = (set_mask_t'(lk_dirtied_i) << lk_dirtied_set_i) |
                    (set_mask_t'(inst_dirtied_i) << inst_dirtied_set_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      todo_q <= '1;
    end else if (whole_accept && !resume) begin
      todo_q <= '1;
    end else begin
      todo_q <= (todo_q & ~todo_clr) | todo_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= 1'b0;
      rec_op_q <= MAINT_CLEAN;
    end else if (whole_accept) begin
      rec_valid_q <= 1'b1;
      rec_op_q <= maint_req_i.op;
    end else if (maint_done_o && all_q) begin
      rec_op_q <= MAINT_CLEAN;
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
      if (perr[w]) perr_way = way_idx_t'(w);
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (perr_dirty[w]) perr_way = way_idx_t'(w);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else if (state_q == M_TAG_CHK && (|perr) && (!evt_valid_q || evt_ack_i)) begin
      // One event a set: fatal when a dirty line is lost (retired stores), else corrected.
      evt_valid_q <= 1'b1;
      evt_q <= '0;
      evt_q.fatal <= |perr_dirty;
      evt_q.corrected <= !(|perr_dirty);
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
  // A stopped attempt has finished a line, and no copy of it is left running.
  a_stop_progress : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_now |-> attempt_done_q || job_done_i || state_q inside {M_INVAL, M_DRAIN});
  a_stop_no_done : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stopped_o |-> !maint_done_o && state_q == M_IDLE);
  a_no_copy_left : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_now |-> !job_started_q || job_done_i);
  // A walk stopped before its final drain leaves a set to visit in todo_q.
  a_stop_leaves_todo : assert property (@(posedge clk_i) disable iff (!rst_ni)
    stop_now && state_q != M_DRAIN |=> rec_valid_q && (|todo_q));
  // A resumed request with nothing left in todo_q goes straight to the final drain.
  a_resume_empty_drain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    whole_accept && resume_drain |=> state_q == M_DRAIN);
  // A whole-cache walk reads only sets of todo_q, and the bit of a set it finished is clear.
  a_walk_in_todo : assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q == M_TAG_RD && all_q && !from_cbo_q |-> todo_q[set_q]);
  a_finished_set_clear : assert property (@(posedge clk_i) disable iff (!rst_ni)
    |todo_clr |=> !todo_q[$past(set_q)]);
  // No line becomes dirty while a whole-cache walk owns the cache.
  a_no_dirty_in_walk : assert property (@(posedge clk_i) disable iff (!rst_ni)
    running_o && all_q && !from_cbo_q |-> !lk_dirtied_i && !inst_dirtied_i);
  // A completed whole-cache walk leaves a clean's record.
  a_done_clean_record : assert property (@(posedge clk_i) disable iff (!rst_ni)
    maint_done_o && all_q |=> rec_valid_q && rec_op_q == MAINT_CLEAN);
  // verilog_format: on
`endif

endmodule
