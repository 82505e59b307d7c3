// ib_cache_ctrl: cache-control registers (system-register block 3) and the fence.i sequence.
//
// Registers (doc/dcache.rst, doc/registers.rst): DC_CMD starts a whole D-cache invalidate,
// clean or flush; IC_CMD starts a whole I-cache invalidate; STATUS shows what runs. The
// sequencer runs one job at a time: a D-cache operation, an I-cache invalidate, or for
// fence.i (fencei_req_i, a level until fencei_done_o) a D-cache clean followed by an I-cache
// invalidate, then a one-cycle fencei_done_o. A D-cache walk stopped by the load-store unit's
// abort (dc_stopped_i) waits until the abort has dropped; then a register command requests
// it again (it resumes where it stopped), and fence.i does too if its request is still up,
// else the sequence ends unfinished. fence.i may be abandoned at any time but in its two done
// cycles (fencei_abandon_ok_o, registers): its running walk is then stopped at a line
// (dc_maint_abort_o) or set boundary (ic_maint_abort_o). While a fence.i has been abandoned
// since the last one completed, fence.i resumes both walks (dc_maint_resume_o,
// ic_maint_resume_o): each visits the sets its walk left and those dirtied or refilled since.
// Command written while a job runs, a write to STATUS, an unmapped offset, U-mode: err.
// Latency: register response in the cycle after the request. Handshakes: system-register
// bus (one-cycle request, response next cycle); maintenance ports valid/ready with done.
module ib_cache_ctrl #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t,
  parameter type maint_req_t = ib_if_pkg::ib_maint_req_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic        clk_i,              // core clock
  input  logic        rst_ni,             // asynchronous reset, active low
  // ---------------------------------------------------------------- system-register target
  input  logic        sysreg_req_valid_i,
  input  sysreg_req_t sysreg_req_i,
  output sysreg_rsp_t sysreg_rsp_o,       // valid in the cycle after the request
  // ---------------------------------------------------------------- fence.i
  input  logic        fencei_req_i,       // level until fencei_done_o
  output logic        fencei_done_o,      // pulse: D-cache clean, I-cache invalid
  output logic        fencei_abandon_ok_o, // fence.i may be abandoned now (registers)
  // ---------------------------------------------------------------- D-cache maintenance
  output logic        dc_maint_valid_o,
  output maint_req_t  dc_maint_req_o,
  output logic        dc_maint_resume_o,  // with the request: resume the last walk (register)
  input  logic        dc_maint_ready_i,
  input  logic        dc_maint_done_i,
  input  logic        dc_stopped_i,       // pulse: the walk stopped at a line boundary
  input  logic        dc_abort_i,         // the load-store unit's abort of the walk
  output logic        dc_maint_abort_o,   // dc_abort_i, or the walk's fence.i was abandoned
  input  logic        dc_busy_i,          // initialization or maintenance running
  // ---------------------------------------------------------------- I-cache maintenance
  output logic        ic_maint_valid_o,
  output maint_req_t  ic_maint_req_o,
  output logic        ic_maint_resume_o,  // with the request: resume the last walk (register)
  input  logic        ic_maint_ready_i,
  input  logic        ic_maint_done_i,
  output logic        ic_maint_abort_o,   // stop the walk of an abandoned fence.i (register)
  input  logic        ic_maint_stopped_i  // pulse: the walk stopped at a set boundary
);
  import ib_if_pkg::*;

  // Register offsets in the 4 KiB block
  localparam logic [11:0] OffDcCmd = 12'h000;
  localparam logic [11:0] OffIcCmd = 12'h004;
  localparam logic [11:0] OffStatus = 12'h008;
  // DC_CMD.OP encodings: those of ib_maint_op_e; 3 is reserved.
  localparam logic [1:0] DcOpReserved = 2'd3;

  typedef enum logic [2:0] {
    S_IDLE,
    S_DC_REQ,
    S_DC_WAIT,
    S_DC_PAUSE,  // a stopped walk waits for the abort to drop
    S_IC_REQ,
    S_IC_WAIT,
    S_FENCEI_DONE
  } state_e;

  if (Cfg.DcacheWays < 1) begin : g_bad_ways
    $fatal(1, "ib_cfg_t.DcacheWays must be at least 1, is %0d", Cfg.DcacheWays);
  end

  state_e       state_q;
  logic         do_ic_q;
  logic         fencei_q;
  ib_maint_op_e dc_op_q;
  logic         fencei_served_q;
  logic         fencei_lost_q;    // the running sequence's fence.i was abandoned
  logic         fencei_lost;      // ... or is abandoned now
  logic         dc_phase;         // fence.i's D-cache clean is requested or runs
  logic         dc_abort_q;       // stop that walk: its fence.i has been abandoned
  logic         ic_phase;
  logic         ic_end;           // the I-cache walk ends (done or stopped) in this cycle
  logic         ic_abort_q;       // stop the walk: its fence.i has been abandoned
  logic         fencei_abandoned_q; // a fence.i was abandoned since the last one completed
  logic         dc_resume_q;      // the D-cache request of this job resumes the walk
  logic         ic_resume_q;      // the I-cache request of this job resumes the walk
  sysreg_rsp_t  rsp_q;

  // ---------------------------------------------------------------- register decode
  logic [11:0] offset;
  logic        is_write;
  logic        hit_dc_cmd;
  logic        hit_ic_cmd;
  logic        hit_status;
  logic        busy;
  logic        req_err;
  logic        start_dc;
  logic        start_ic;
  logic        start_fencei;

  assign offset = sysreg_req_i.addr[11:0];
  assign is_write = sysreg_req_i.we;
  assign hit_dc_cmd = offset == OffDcCmd;
  assign hit_ic_cmd = offset == OffIcCmd;
  assign hit_status = offset == OffStatus;
  assign busy = state_q != S_IDLE;

  always_comb begin
    req_err = 1'b0;
    if (sysreg_req_i.user) begin
      req_err = 1'b1;
    end else if (!(hit_dc_cmd || hit_ic_cmd || hit_status)) begin
      req_err = 1'b1;
    end else if (is_write && hit_status) begin
      req_err = 1'b1;
    end else if (is_write && busy) begin
      req_err = 1'b1;
    end else if (is_write && hit_dc_cmd && sysreg_req_i.be[0] &&
                 sysreg_req_i.wdata[1:0] == DcOpReserved) begin
      req_err = 1'b1;
    end
  end

  // fence.i has priority over a command of the same cycle, which then answers err (busy).
  assign start_fencei = state_q == S_IDLE && fencei_req_i && !fencei_served_q;
  assign start_dc = sysreg_req_valid_i && !req_err && is_write && hit_dc_cmd &&
    sysreg_req_i.be[0] && !start_fencei;
  assign start_ic = sysreg_req_valid_i && !req_err && is_write && hit_ic_cmd &&
    sysreg_req_i.be[0] && sysreg_req_i.wdata[0] && !start_fencei;

  // ---------------------------------------------------------------- sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= S_IDLE;
      do_ic_q <= 1'b0;
      fencei_q <= 1'b0;
      dc_op_q <= MAINT_CLEAN;
    end else begin
      case (state_q)
        S_IDLE: begin
          if (start_fencei) begin
            state_q <= S_DC_REQ;
            do_ic_q <= 1'b1;
            fencei_q <= 1'b1;
            dc_op_q <= MAINT_CLEAN;
          end else if (start_dc) begin
            state_q <= S_DC_REQ;
            do_ic_q <= 1'b0;
            fencei_q <= 1'b0;
            dc_op_q <= ib_maint_op_e'(sysreg_req_i.wdata[1:0]);
          end else if (start_ic) begin
            state_q <= S_IC_REQ;
            do_ic_q <= 1'b1;
            fencei_q <= 1'b0;
          end
        end
        S_DC_REQ: if (dc_maint_ready_i) state_q <= S_DC_WAIT;
        S_DC_WAIT: begin
          if (dc_maint_done_i) begin
            state_q <= do_ic_q ? S_IC_REQ : (fencei_q ? S_FENCEI_DONE : S_IDLE);
          end else if (dc_stopped_i) begin
            state_q <= S_DC_PAUSE;
          end
        end
        S_DC_PAUSE: begin
          if (fencei_q && fencei_lost) begin
            state_q <= S_IDLE;
          end else if (!dc_abort_i) begin
            state_q <= S_DC_REQ;
          end
        end
        S_IC_REQ: if (ic_maint_ready_i) state_q <= S_IC_WAIT;
        S_IC_WAIT: begin
          if (ic_maint_done_i) begin
            state_q <= (fencei_q && !fencei_lost) ? S_FENCEI_DONE : S_IDLE;
          end else if (ic_maint_stopped_i) begin
            state_q <= S_IDLE;  // stopped only for an abandoned fence.i
          end
        end
        S_FENCEI_DONE: state_q <= S_IDLE;
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // Abandoned fence.i. The load-store unit abandons fence.i for an interrupt, NMI or halt in
  // any state of its sequence but the two cycles of its done (the I-cache's done, then
  // fencei_done_o), and while its sequence is not running. From the cycle after the request
  // dropped the running walk is stopped: the D-cache's clean at its next line boundary once
  // this attempt has finished a line (dc_abort_q; the D-cache takes no new request before),
  // the I-cache's invalidate after its current set (ic_abort_q); every attempt thereby
  // finishes at least one line or set. The sequence then ends without done. Each cache keeps
  // a record of its whole-cache walk, the sets still to visit, to which it adds every set it
  // makes dirty (D-cache) or refills (I-cache) meanwhile, whatever writes Memory. While a
  // fence.i has been abandoned since the last completed one (fencei_abandoned_q), the
  // fence.i executed again resumes both walks: each then leaves its cache as a fresh walk
  // would, and only the sets that the work between the attempts touched are visited again.
  // Every accepted invalidate discards the I-cache's line-fill buffers, so no refill issued
  // before it is written into the arrays.
  assign fencei_lost = fencei_lost_q || !fencei_req_i;
  assign dc_phase = (state_q == S_DC_REQ) || (state_q == S_DC_WAIT);
  assign ic_phase = (state_q == S_IC_REQ) || (state_q == S_IC_WAIT);
  assign ic_end = (state_q == S_IC_WAIT) && (ic_maint_done_i || ic_maint_stopped_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fencei_lost_q <= 1'b0;
    end else if (start_fencei) begin
      fencei_lost_q <= 1'b0;
    end else if (fencei_q && busy && !fencei_req_i) begin
      fencei_lost_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_abort_q <= 1'b0;
      ic_abort_q <= 1'b0;
    end else begin
      dc_abort_q <= fencei_q && dc_phase && fencei_lost &&
                    !((state_q == S_DC_WAIT) && (dc_maint_done_i || dc_stopped_i));
      ic_abort_q <= fencei_q && ic_phase && fencei_lost && !ic_end;
    end
  end

  assign dc_maint_abort_o = dc_abort_i || dc_abort_q;

  // The clean of fence.i has finished: its I-cache invalidate is requested next.
  logic fencei_ic_start;
  assign fencei_ic_start = (state_q == S_DC_WAIT) && dc_maint_done_i && do_ic_q && fencei_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fencei_abandoned_q <= 1'b0;
    end else if (state_q == S_FENCEI_DONE) begin
      fencei_abandoned_q <= 1'b0;
    end else if (fencei_q && busy && !fencei_req_i) begin
      fencei_abandoned_q <= 1'b1;
    end
  end

  // D-cache: a register job's or fence.i's walk requested again after the load-store unit's
  // abort stopped it resumes; so does the first request of fence.i after an abandoned one.
  // Decided when the request is raised and held with it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_resume_q <= 1'b0;
    end else if (start_fencei) begin
      dc_resume_q <= fencei_abandoned_q;
    end else if (start_dc) begin
      dc_resume_q <= 1'b0;
    end else if (state_q == S_DC_PAUSE && !(fencei_q && fencei_lost) && !dc_abort_i) begin
      dc_resume_q <= 1'b1;
    end
  end

  // I-cache: fence.i's invalidate resumes after an abandoned fence.i, decided when its clean
  // finishes and held with the request; an IC_CMD invalidate is always fresh.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ic_resume_q <= 1'b0;
    end else if (fencei_ic_start) begin
      ic_resume_q <= fencei_abandoned_q;
    end else if (state_q == S_IDLE) begin
      ic_resume_q <= 1'b0;
    end
  end

  // Not in the invalidate's done cycle, which already moves on to the done pulse, nor in
  // that pulse.
  assign fencei_abandon_ok_o = !(fencei_q && busy) || fencei_lost_q ||
                               !((state_q == S_FENCEI_DONE) ||
                                 ((state_q == S_IC_WAIT) && ic_maint_done_i));

  // A fence.i request is served once; the next one starts after the level has dropped.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fencei_served_q <= 1'b0;
    end else if (state_q == S_FENCEI_DONE) begin
      fencei_served_q <= 1'b1;
    end else if (!fencei_req_i) begin
      fencei_served_q <= 1'b0;
    end
  end

  assign fencei_done_o = state_q == S_FENCEI_DONE;
  assign dc_maint_valid_o = state_q == S_DC_REQ;
  assign dc_maint_req_o = '{op: dc_op_q, all: 1'b1, addr: '0};
  assign dc_maint_resume_o = dc_resume_q;
  assign ic_maint_valid_o = state_q == S_IC_REQ;
  assign ic_maint_req_o = '{op: MAINT_INVAL, all: 1'b1, addr: '0};
  assign ic_maint_resume_o = ic_resume_q;
  assign ic_maint_abort_o = ic_abort_q;

  // ---------------------------------------------------------------- register response
  logic [31:0] status;
  assign status = {
    28'b0,
    dc_busy_i,
    fencei_q && busy,
    state_q == S_IC_REQ || state_q == S_IC_WAIT,
    state_q inside {S_DC_REQ, S_DC_WAIT, S_DC_PAUSE}
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else if (sysreg_req_valid_i) begin
      rsp_q.err <= req_err;
      rsp_q.rdata <= (!req_err && !is_write && hit_status) ? status : '0;
    end else begin
      rsp_q <= '0;
    end
  end

  assign sysreg_rsp_o = rsp_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // Maintenance requests held until ready; the sequencer runs one job at a time.
  a_dc_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_maint_valid_o && !dc_maint_ready_i |=> dc_maint_valid_o && $stable(dc_maint_req_o) &&
                                              $stable(dc_maint_resume_o));
  a_ic_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ic_maint_valid_o && !ic_maint_ready_i |=> ic_maint_valid_o && $stable(ic_maint_req_o) &&
                                              $stable(ic_maint_resume_o));
  a_one_start : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0({start_fencei, start_dc, start_ic}));
  a_done_pulse : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fencei_done_o |=> !fencei_done_o);
  // A done pulse answers the fence.i whose sequence ran, never one that was abandoned.
  a_done_with_req : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fencei_done_o |-> fencei_req_i && !fencei_lost_q);
  // The I-cache walk is stopped only for an abandoned fence.i, and only fence.i resumes it.
  a_ic_stop_lost : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ic_maint_stopped_i |-> state_q == S_IC_WAIT && fencei_q && fencei_lost);
  a_ic_resume_fencei : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ic_maint_valid_o && ic_maint_resume_o |-> fencei_q);
  // A register job's first D-cache request is fresh; fence.i's first one resumes only after
  // an abandoned fence.i.
  a_dc_first_fresh : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_dc |=> !dc_maint_resume_o);
  a_dc_first_fencei : assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_fencei |=> dc_maint_resume_o == $past(fencei_abandoned_q));
  // The flag is clear after every completed fence.i.
  a_done_clears_flag : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fencei_done_o |=> !fencei_abandoned_q);
  // verilog_format: on
`endif

endmodule
