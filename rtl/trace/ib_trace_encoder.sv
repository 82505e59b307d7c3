// ib_trace_encoder: RISC-V Efficient Trace branch-trace encoder (te_inst formats 1, 2, 3).
//
// Runs the specification's reference compressed branch trace algorithm once per trace element,
// slot 0 then slot 1, so that the packets are those of a one-at-a-time encoder (doc/trace.rst,
// "Encoder"). A retired instruction H is held until the next element N is known: a start
// packet when H is first qualified or follows a trap sent with thaddr = 0; a trap packet
// (thaddr = 1) when a trap came before H; a start packet on a privilege change or a resync;
// format 2, or 1 with branches, after an updiscon, before a trap, a privilege change or an
// unqualified N, or with 31 branches. A trap followed at once by another trap, or an exception
// at an updiscon's target, is sent by the next element with thaddr = 0. When qualification
// ends (N unqualified after H or after a trap), the next step without a packet sends a support
// packet (qual_status ended). Formats 1 and 2 carry H minus the last address sent.
// Packets go into a FIFO of Depth entries, two writes a cycle; a cycle's packets that find
// fewer than two entries free are dropped and counted, and the first packet after that is a
// support packet (qual_status trace lost), followed by a start packet.
// Latency: one cycle from elem_i to the FIFO. Handshakes: desc_valid_o/desc_ready_i.
module ib_trace_encoder #(
  parameter int unsigned Depth = 8
) (
  // Clock and reset
  input  logic                           clk_i,
  input  logic                           rst_ni,
  // Trace elements from the ingress stage
  input  ib_trace_pkg::trace_elem_t [1:0] elem_i,
  input  logic [63:0]                    time_i,       // mtime, for the sync packets
  // Control from the registers
  input  logic                           tracing_i,    // encoder active, enabled, tracing
  input  logic [1:0]                     sync_mode_i,  // trTeInstSyncMode
  input  logic [3:0]                     sync_max_i,   // trTeInstSyncMax
  // Packet descriptors to the packer
  output logic                           desc_valid_o,
  output ib_trace_pkg::te_desc_t         desc_o,
  input  logic                           desc_ready_i,
  // Status
  output logic                           idle_o,       // nothing held, FIFO empty
  output logic [1:0]                     drop_o        // packets dropped this cycle
);
  import ib_trace_pkg::*;

  localparam int unsigned PtrBits = $clog2(Depth);
  localparam int unsigned CntBits = $clog2(Depth + 1);
  localparam int unsigned ResyncBits = 20;  // 2**(15+4) packets at most

  // ---------------------------------------------------------------------------------------------
  // Encoder state: the held instruction and what the decoder knows
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    logic                   hold;        // an instruction is held, waiting for the next
    trace_elem_t            h;           // the held instruction
    logic                   h_first;     // H is the first qualified instruction
    logic                   h_trap;      // a trap was taken just before H: H sends it
    logic                   h_restart;   // the trap before H went with thaddr = 0: H starts
    logic                   h_upd_prev;  // the instruction before H is an updiscon
    logic                   h_ppccd;     // H runs at another privilege than the one before
    logic                   trap_pend;   // a trap was taken after the last element
    logic                   t_live;      // the pending trap: taken while the trace ran
    logic                   t_updisc;    // the pending trap: exception at an updiscon target
    logic                   t_irq;       // the pending trap: interrupt
    logic [EcauseWidth-1:0] t_cause;     // the pending trap: cause
    logic [31:0]            t_tval;      // the pending trap: tval
    logic [31:0]            t_epc;       // the pending trap: address it was taken at
    logic [PrivWidth-1:0]   t_priv;      // the pending trap: privilege it was taken from
    logic                   first_pend;  // the next qualified instruction starts the trace
    logic                   lost;        // packets were dropped: a support packet is owed
    logic                   ended;       // qualification ended: a support packet is owed
    logic [31:0]            last_addr;   // last address sent
    logic [4:0]             bcount;      // branches not yet reported
    logic [BranchMapBits-1:0] bmap;      // their outcomes, 1 = not taken, oldest in bit 0
    logic                   resync;      // a resynchronization is due
  } enc_state_t;

  // ---------------------------------------------------------------------------------------------
  // The algorithm for one element: the state after it and the packet of the held instruction
  // ---------------------------------------------------------------------------------------------
  function automatic void step(input enc_state_t s, input trace_elem_t e, input logic [63:0] now,
                               output enc_state_t n, output logic pkt, output te_desc_t d);
    logic       decide;       // H is decided by this element
    logic       trap_now;     // the pending trap is sent now, with thaddr = 0
    logic       trap_unq;     // the pending trap's handler is not qualified
    logic       next_trap;
    logic       next_unq;
    logic       next_ppccd;
    logic       taken;
    logic [4:0] bcount;
    logic [BranchMapBits-1:0] bmap;
    logic       report_next;
    logic       sync_h;       // H is reported with a format 3 packet
    n = s;
    pkt = 1'b0;
    d = '0;
    d.qual_status = QualNoChange;
    d.priv = s.h.priv;
    d.address = s.h.pc;
    decide = e.valid && s.hold;
    next_trap = e.trap && e.qualified;
    next_unq = !e.qualified;
    next_ppccd = !e.trap && e.qualified && (e.priv != s.h.priv);
    // A pending trap of the running trace cannot wait for its handler's first instruction when
    // another trap follows at once, or when it is an exception at the target of an updiscon:
    // this element sends it with thaddr = 0. The address is an EPC: the trap's own when the
    // decoder cannot infer it (updiscon target), else that of the trap following it (the
    // address at which that one was taken, the first trap's handler), so that a decoder can
    // place both.
    trap_now = e.valid && s.trap_pend && s.t_live && next_trap;
    trap_now = trap_now || (e.valid && s.trap_pend && s.t_live && e.qualified && s.t_updisc);
    trap_unq = e.valid && s.trap_pend && s.t_live && next_unq;
    taken = (s.h.itype == ItypeBranch) && (e.pc != s.h.npc);
    // The held branch's outcome joins the map unless a format 3 packet carries it.
    bcount = s.bcount;
    bmap = s.bmap;
    if (s.h.itype == ItypeBranch) begin
      bmap[bcount] = !taken;
      bcount = bcount + 5'd1;
    end
    report_next = next_trap || next_unq || next_ppccd || (s.resync && bcount != '0);
    sync_h = s.h_first || s.h_trap || s.h_restart || s.h_ppccd || (s.resync && s.bcount == '0);
    d.branch = !taken;
    d.branch_map = bmap;
    d.branches = bcount;
    if (decide) begin
      n.hold = 1'b0;
      if (sync_h) begin
        pkt = 1'b1;
        d.format = FmtSync;
        d.subformat = s.h_trap && !s.h_first ? SubTrap : SubStart;
        d.irq = s.t_irq;
        d.thaddr = 1'b1;
        d.ecause = s.t_cause;
        d.tval = s.t_tval;
        n.bcount = '0;
        n.bmap = '0;
        n.last_addr = s.h.pc;
        n.resync = 1'b0;
      end else if (s.h_upd_prev || report_next || bcount == 5'd31) begin
        pkt = 1'b1;
        d.format = (bcount == '0) ? FmtAddr : FmtBranch;
        d.address = s.h.pc - s.last_addr;
        d.updiscon = s.h_upd_prev && report_next;
        // A full map with nothing else to report goes without an address (branches = 0).
        if (!s.h_upd_prev && !report_next) begin
          d.branches = '0;
        end else begin
          n.last_addr = s.h.pc;
        end
        n.bcount = '0;
        n.bmap = '0;
      end else begin
        n.bcount = bcount;
        n.bmap = bmap;
      end
    end else if (trap_now) begin
      // Nothing is held after a trap (the instruction before it was reported when the trap
      // came), so no branch is unreported here.
      pkt = 1'b1;
      d.format = FmtSync;
      d.subformat = SubTrap;
      d.branch = 1'b1;
      d.priv = s.t_priv;
      d.irq = s.t_irq;
      d.thaddr = 1'b0;
      d.ecause = s.t_cause;
      d.tval = s.t_tval;
      d.address = s.t_updisc ? s.t_epc : e.pc;
      n.last_addr = d.address;
    end
    // The end of qualification: a support packet (ended, last instruction reported) in the
    // first step after the report that makes no packet of its own (at the latest the step in
    // which the next qualified instruction is taken, so before its start packet). It ends the
    // trace too when a trap's handler is not qualified: the instruction before the trap was
    // the last one reported.
    if (!pkt && s.ended) begin
      pkt = 1'b1;
      d = '0;
      d.format = FmtSync;
      d.subformat = SubSupport;
      d.qual_status = QualEndedRep;
      n.ended = 1'b0;
    end
    if ((decide && next_unq) || trap_unq) begin
      n.ended = 1'b1;
    end
    // After lost packets the first packet is a support packet, and tracing restarts. (When
    // there is no room this cycle, it is dropped too and stays owed.)
    if (pkt && s.lost) begin
      d = '0;
      d.format = FmtSync;
      d.subformat = SubSupport;
      d.qual_status = QualTraceLost;
      n.lost = 1'b0;
      n.ended = 1'b0;
      n.first_pend = 1'b1;
    end
    // The element itself
    if (e.valid) begin
      if (!e.qualified) begin
        n.first_pend = 1'b1;
        n.trap_pend = 1'b0;
        n.bcount = '0;
        n.bmap = '0;
      end else if (e.trap) begin
        // A trap before the trace runs (or after lost packets) is not sent: the trace starts
        // at its handler.
        n.trap_pend = 1'b1;
        n.t_live = !n.first_pend;
        n.t_updisc = !e.irq && s.hold && (s.h.itype == ItypeUpdisc);
        n.t_irq = e.irq;
        n.t_cause = e.cause;
        n.t_tval = e.tval;
        n.t_epc = e.pc;
        n.t_priv = e.priv;
      end else begin
        n.hold = 1'b1;
        n.h = e;
        n.h_first = n.first_pend;
        n.h_trap = s.trap_pend && !s.t_updisc;
        n.h_restart = s.trap_pend && s.t_updisc;
        n.h_upd_prev = s.hold && (s.h.itype == ItypeUpdisc);
        n.h_ppccd = s.hold && (s.h.priv != e.priv);
        n.first_pend = 1'b0;
        n.trap_pend = 1'b0;
      end
    end
    // Time on sync packets (start and trap): the cycle the packet is made.
    if (pkt && d.format == FmtSync && d.subformat != SubSupport) begin
      d.time_stamp = now;
    end
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Two elements a cycle
  // ---------------------------------------------------------------------------------------------
  enc_state_t state_q;
  enc_state_t state_0;
  enc_state_t state_1;
  enc_state_t state_d;
  logic       pkt_0;
  logic       pkt_1;
  te_desc_t   desc_0;
  te_desc_t   desc_1;
  logic       room;           // at least two FIFO entries free at the start of the cycle
  logic [CntBits-1:0] count_q;
  logic       push_any;
  logic       drop;
  logic [ResyncBits-1:0] resync_cnt_q;
  logic [ResyncBits-1:0] resync_cnt_d;
  logic       resync_due;

  assign room = (count_q <= CntBits'(Depth - 2));

  always_comb begin
    step(state_q, elem_i[0], time_i, state_0, pkt_0, desc_0);
    step(state_0, elem_i[1], time_i, state_1, pkt_1, desc_1);
  end

  assign push_any = pkt_0 || pkt_1;
  assign drop = push_any && !room;

  // Resynchronization counter: packets sent since the last sync packet.
  always_comb begin
    resync_cnt_d = resync_cnt_q;
    resync_due = 1'b0;
    if (sync_mode_i == SyncModePackets) begin
      if ((pkt_0 && desc_0.format == FmtSync) || (pkt_1 && desc_1.format == FmtSync)) begin
        resync_cnt_d = '0;
      end else if (push_any && !drop) begin
        resync_cnt_d = resync_cnt_q + ResyncBits'(pkt_0) + ResyncBits'(pkt_1);
      end
      resync_due = resync_cnt_q >= (ResyncBits'(1) << ({1'b0, sync_max_i} + 5'd4));
    end
  end

  always_comb begin
    state_d = state_1;
    if (drop) begin
      state_d.lost = 1'b1;
    end
    if (resync_due) begin
      state_d.resync = 1'b1;
    end
    // Trace off: nothing is held or owed, and the next qualified instruction starts the trace.
    // (A trap of the running trace stays pending until the element after it ends the trace.)
    if (!tracing_i && !state_1.hold && !(state_1.trap_pend && state_1.t_live)) begin
      state_d.first_pend = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      state_q.first_pend <= 1'b1;
      resync_cnt_q <= '0;
    end else begin
      state_q <= state_d;
      resync_cnt_q <= resync_cnt_d;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Packet FIFO: two writes, one read a cycle
  // ---------------------------------------------------------------------------------------------
  te_desc_t           fifo_q[Depth];
  logic [PtrBits-1:0] wptr_q;
  logic [PtrBits-1:0] rptr_q;
  logic               pop;
  logic [1:0]         n_push;
  te_desc_t           wdata_0;   // first entry written this cycle
  te_desc_t           wdata_1;   // second entry written this cycle

  assign pop = desc_valid_o && desc_ready_i;
  assign n_push = drop ? 2'd0 : 2'(pkt_0) + 2'(pkt_1);
  assign wdata_0 = pkt_0 ? desc_0 : desc_1;
  assign wdata_1 = desc_1;

  function automatic logic [PtrBits-1:0] ptr_inc(logic [PtrBits-1:0] ptr, logic [1:0] by);
    logic [PtrBits:0] sum;
    sum = {1'b0, ptr} + (PtrBits + 1)'(by);
    if (sum >= (PtrBits + 1)'(Depth)) begin
      sum = sum - (PtrBits + 1)'(Depth);
    end
    return sum[PtrBits-1:0];
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wptr_q <= '0;
      rptr_q <= '0;
      count_q <= '0;
    end else begin
      wptr_q <= ptr_inc(wptr_q, n_push);
      rptr_q <= ptr_inc(rptr_q, 2'(pop));
      count_q <= count_q + CntBits'(n_push) - CntBits'(pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (n_push != 2'd0) begin
      fifo_q[wptr_q] <= wdata_0;
    end
    if (n_push == 2'd2) begin
      fifo_q[ptr_inc(wptr_q, 2'd1)] <= wdata_1;
    end
  end

  assign desc_valid_o = (count_q != '0);
  assign desc_o = fifo_q[rptr_q];
  assign idle_o = !state_q.hold && !(state_q.trap_pend && state_q.t_live) && !state_q.ended &&
                  (count_q == '0);
  assign drop_o = drop ? 2'(pkt_0) + 2'(pkt_1) : 2'd0;

`ifndef SYNTHESIS
  // FIFO bounds: never written past full, never read empty.
  a_fifo_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q + CntBits'(n_push)) <= CntBits'(Depth))
  else $error("ib_trace_encoder: packet FIFO overflow");
  a_desc_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      desc_valid_o && !desc_ready_i |=> desc_valid_o && $stable(
    desc_o
  ))
  else $error("ib_trace_encoder: packet withdrawn before it was taken");
  // After each element either an instruction is held or a trap is pending, never both.
  a_hold_or_trap :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(state_q.hold && state_q.trap_pend))
  else $error("ib_trace_encoder: an instruction held and a trap pending at once");
  a_known_push :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({pkt_0, pkt_1}))
  else $error("ib_trace_encoder: packet decision unknown");
`endif

endmodule
