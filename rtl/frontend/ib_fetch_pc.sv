// ib_fetch_pc: F1 fetch PC, next-PC selection, fetch requests and the outstanding-fetch queue.
//
// The fetch PC is a halfword address; its block (bits [31:3]) is requested, 8-byte aligned,
// from the ITCM port when it lies in ITCM and from the I-cache port otherwise. Fetch starts
// at boot_addr_i (any halfword address) in the cycle after fetch_enable_i is first seen high,
// and pauses while fetch_enable_i is low. A block is sent when the outstanding-fetch queue has
// a free entry, an ITCM block fits the realignment buffer (fetch_room_i) and no block waits for
// its grant (registers only, never the port's ready); only one port has fetches outstanding at
// a time, so responses return in order. A block not granted is held in a replay register and
// requested again until granted (its address changes only on a redirect). Next PC, highest
// priority first: the backend redirect, the frontend refetch, the predictor's next PC. The
// queue holds each granted block's prediction summary until its data is written: the ITCM
// answers one cycle after the grant, the I-cache in order at any latency. A redirect or
// refetch empties the queue and the replay register, drops the responses still due (an ITCM
// response arriving with an empty queue is ignored) and raises icache_kill_o in the same
// cycle: the I-cache must drop every request it accepted up to and including that cycle.
// I-cache requests carry a tag that every kill advances; a response with another one is
// dropped.
module ib_fetch_pc #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type fetch_req_t = ib_if_pkg::ib_fetch_req_t,
  parameter type fetch_rsp_t = ib_if_pkg::ib_fetch_rsp_t,
  parameter type ic_req_t = ib_if_pkg::ib_ic_req_t,
  parameter type ic_rsp_t = ib_if_pkg::ib_ic_rsp_t
) (
  // Clock and reset
  input  logic                             clk_i,
  input  logic                             rst_ni,
  // Boot control
  input  logic                             fetch_enable_i,
  input  logic [31:0]                      boot_addr_i,
  input  logic                             fetch_user_i,
  // ITCM fetch port
  output logic                             itcm_req_valid_o,
  output fetch_req_t                       itcm_req_o,
  input  logic                             itcm_req_ready_i,
  input  logic                             itcm_rsp_valid_i,
  input  fetch_rsp_t                       itcm_rsp_i,
  // I-cache fetch port
  output logic                             icache_req_valid_o,
  output ic_req_t                          icache_req_o,
  input  logic                             icache_req_ready_i,
  input  logic                             icache_rsp_valid_i,
  input  ic_rsp_t                          icache_rsp_i,
  output logic                             icache_kill_o,
  // Redirects
  input  logic                             redirect_valid_i,   // from the backend
  input  logic [31:0]                      redirect_pc_i,
  input  logic                             refetch_valid_i,    // from the realignment buffer
  input  ib_frontend_pkg::half_addr_t      refetch_pc_i,
  // Predictor (F1)
  output ib_frontend_pkg::half_addr_t      fetch_pc_o,
  output ib_frontend_pkg::block_addr_t     fetch_next_blk_o,
  output logic                             fetch_fire_o,       // block sent this cycle
  output logic                             fetch_advance_o,    // sent, no redirect or refetch
  output ib_frontend_pkg::block_addr_t     fetch_blk_hold_o,   // next block unless advancing
  input  ib_frontend_pkg::ib_fetch_block_t block_i,            // its prediction summary
  input  ib_frontend_pkg::half_addr_t      next_pc_i,          // fetch PC after the block
  // Realignment buffer: room for the block at the fetch PC
  output ib_frontend_pkg::hw_count_t       fetch_hw_o,         // halfwords it brings at most
  output ib_frontend_pkg::resv_count_t     resv_hw_o,          // halfwords of queued fetches
  output ib_frontend_pkg::hw_count_t       arrive_hw_o,        // of those, arriving this cycle
  input  logic                             fetch_room_i,
  // Response of the oldest queued block
  output logic                             rsp_valid_o,
  output ib_frontend_pkg::ib_fetch_block_t rsp_block_o,
  output logic [63:0]                      rsp_data_o,
  output ib_frontend_pkg::slot_mask_t      rsp_fault_o,        // per slot
  input  logic                             rsp_fits_i          // the head block fits now
);
  import ib_pkg::*;
  import ib_if_pkg::IcTagBits;
  import ib_frontend_pkg::*;

  localparam int unsigned QueueDepth = FetchQueueDepth;
  localparam int unsigned CountBits = $clog2(QueueDepth + 1);

  // ---------------------------------------------------------------------------------------------
  // Fetch PC and start
  // ---------------------------------------------------------------------------------------------
  logic        started_q;
  half_addr_t  pc_q;
  half_addr_t  pc_d;
  block_addr_t blk;
  block_addr_t next_blk;
  logic [31:0] fetch_addr;
  logic        fetch_itcm;
  logic        kill;

  assign blk = pc_q[HalfBits-1:SlotBits];
  assign next_blk = blk + block_addr_t'(1);
  assign fetch_addr = {blk, 3'b000};
  assign fetch_itcm = in_itcm(Cfg, fetch_addr);
  assign kill = redirect_valid_i || refetch_valid_i;

  assign fetch_pc_o = pc_q;
  assign fetch_next_blk_o = next_blk;

  // ---------------------------------------------------------------------------------------------
  // Outstanding-fetch queue
  // ---------------------------------------------------------------------------------------------
  logic            queue_ready;
  logic            queue_valid;
  ib_fetch_block_t queue_in;
  ib_fetch_block_t queue_head;
  logic [CountBits-1:0] queue_count;
  logic            last_icache_q;   // port of the queued fetches (all on one port)
  logic            head_rsp_valid;
  logic            rsp_pop;

  // ---------------------------------------------------------------------------------------------
  // Send and grant. F1 sends its block (the predictor advances) on registered conditions only:
  // the port's ready never reaches the PC, history, return-stack or select registers. A block
  // sent but not granted waits in the replay register, which requests it again in the next
  // cycles while F1 holds the following block; a granted block enters the queue.
  // ---------------------------------------------------------------------------------------------
  logic            replay_valid_q;
  ib_fetch_block_t replay_q;
  ib_fetch_block_t send_block;     // the block on the ports this cycle
  logic            send_valid;
  logic            send_itcm;
  logic            grant;
  logic            f1_send;

  always_comb begin
    queue_in = block_i;
    queue_in.icache = !fetch_itcm;
  end

  assign send_block = replay_valid_q ? replay_q : queue_in;
  assign send_itcm = !send_block.icache;
  assign send_valid = (replay_valid_q && fetch_enable_i) || f1_send;
  assign grant = send_valid && (send_itcm ? itcm_req_ready_i : icache_req_ready_i);

  ib_fifo #(
    .data_t     (ib_fetch_block_t),
    .Depth      (QueueDepth),
    .FallThrough(1'b0)
  ) u_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (kill),
    .in_valid_i (grant),
    .in_ready_o (queue_ready),
    .in_data_i  (send_block),
    .out_valid_o(queue_valid),
    .out_ready_i(rsp_pop),
    .out_data_o (queue_head),
    .count_o    (queue_count)
  );

  // An I-cache response counts only with the current tag: one that is stale after a redirect
  // is never taken as the new path's block.
  logic [IcTagBits-1:0] tag_q;
  logic                 icache_rsp_current;

  assign icache_rsp_current = icache_rsp_valid_i && icache_rsp_i.tag == tag_q;

  // I-cache response FIFO, one entry per queue entry: the queue entries are the credits of the
  // I-cache port (a block is requested only with a free queue entry, and its entry is freed
  // only when its data leaves this FIFO), so the FIFO never overflows and responses need no
  // ready. The head block goes into the realignment buffer when it fits after this cycle's
  // consumption; an empty FIFO passes a fitting response through in its cycle, so a hit is
  // written in the cycle after its request as from the ITCM. Buffer space is thus not
  // reserved per outstanding I-cache block, and any latency up to the queue depth keeps one
  // block a cycle.
  typedef struct packed {
    logic [63:0] data;
    logic [1:0]  bus_err;
  } ic_data_t;

  ic_data_t             ic_in;
  ic_data_t             ic_head;
  logic                 ic_valid;
  logic                 ic_pop;
  logic [CountBits-1:0] ic_count;

  assign ic_in = '{data: icache_rsp_i.data, bus_err: icache_rsp_i.bus_err};
  assign ic_pop = queue_valid && queue_head.icache && rsp_fits_i;

  ib_fifo #(
    .data_t     (ic_data_t),
    .Depth      (QueueDepth),
    .FallThrough(1'b1)
  ) u_ic_rsp_fifo (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .flush_i    (kill),
    .in_valid_i (icache_rsp_current),
    .in_ready_o (),
    .in_data_i  (ic_in),
    .out_valid_o(ic_valid),
    .out_ready_i(ic_pop),
    .out_data_o (ic_head),
    .count_o    (ic_count)
  );

  assign head_rsp_valid = queue_head.icache ? ic_valid && rsp_fits_i : itcm_rsp_valid_i;
  assign rsp_pop = queue_valid && head_rsp_valid;

  // ---------------------------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------------------------
  logic        port_free;
  logic [31:0] send_addr;

  assign port_free = (queue_count == '0) || (last_icache_q == !fetch_itcm);
  // ITCM blocks need room reserved in the realignment buffer; I-cache blocks need a credit.
  assign f1_send = started_q && fetch_enable_i && !replay_valid_q && queue_ready && port_free &&
                   (fetch_room_i || !fetch_itcm);
  assign fetch_fire_o = f1_send;

  assign send_addr = {send_block.blk, 3'b000};
  assign itcm_req_valid_o = send_valid && send_itcm;
  assign icache_req_valid_o = send_valid && !send_itcm;
  assign icache_kill_o = kill;

  always_comb begin
    itcm_req_o = '0;
    itcm_req_o.addr = send_addr;
    icache_req_o = '0;
    icache_req_o.addr = send_addr;
    icache_req_o.tag = tag_q;
    icache_req_o.user = fetch_user_i;
  end

  // ---------------------------------------------------------------------------------------------
  // Next PC. The prediction arrives last: the PC for every other case is chosen first, and a
  // block sent without a redirect selects the predictor's next PC in the last level (a sent
  // block implies started_q).
  // ---------------------------------------------------------------------------------------------
  half_addr_t pc_other;
  logic       advance;

  always_comb begin
    pc_other = pc_q;
    if (!started_q) begin
      pc_other = boot_addr_i[31:1];
    end else if (redirect_valid_i) begin
      pc_other = redirect_pc_i[31:1];
    end else if (refetch_valid_i) begin
      pc_other = refetch_pc_i;
    end
  end

  assign advance = fetch_fire_o && !kill;
  assign pc_d = advance ? next_pc_i : pc_other;
  assign fetch_advance_o = advance;
  assign fetch_blk_hold_o = pc_other[HalfBits-1:SlotBits];

  // ---------------------------------------------------------------------------------------------
  // Reserved buffer space: halfwords of every queued block
  // ---------------------------------------------------------------------------------------------
  resv_count_t resv_q;
  resv_count_t resv_d;
  hw_count_t   block_hw;
  hw_count_t   head_hw;

  assign block_hw = hw_count_t'(send_block.last_slot) - hw_count_t'(send_block.first_slot) +
                    hw_count_t'(1);
  assign head_hw = hw_count_t'(queue_head.last_slot) - hw_count_t'(queue_head.first_slot) +
                   hw_count_t'(1);

  always_comb begin
    resv_d = resv_q;
    if (grant && send_itcm) begin
      resv_d = resv_d + ResvBits'(block_hw);
    end
    if (rsp_pop && !queue_head.icache) begin
      resv_d = resv_d - ResvBits'(head_hw);
    end
    if (kill) begin
      resv_d = '0;
    end
  end

  assign fetch_hw_o = hw_count_t'(FetchHalfwords) - hw_count_t'(pc_q[SlotBits-1:0]);
  assign resv_hw_o = resv_q;
  // An ITCM block sent in one cycle arrives in the next; registered so that the room decision
  // of F1 starts from flops.
  hw_count_t arrive_q;
  assign arrive_hw_o = arrive_q;

  // ---------------------------------------------------------------------------------------------
  // Response to the realignment buffer
  // ---------------------------------------------------------------------------------------------
  assign rsp_valid_o = rsp_pop;
  assign rsp_block_o = queue_head;
  assign rsp_data_o = queue_head.icache ? ic_head.data : itcm_rsp_i.data;

  always_comb begin
    for (int unsigned s = 0; s < FetchHalfwords; s++) begin
      rsp_fault_o[s] = queue_head.icache ? ic_head.bus_err[s/2]
                                         : itcm_rsp_i.bus_err || itcm_rsp_i.ecc_err[s/2];
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
      pc_q <= '0;
      last_icache_q <= 1'b0;
      resv_q <= '0;
      arrive_q <= '0;
      tag_q <= '0;
      replay_valid_q <= 1'b0;
    end else begin
      if (kill) begin
        tag_q <= tag_q + IcTagBits'(1);
      end
      if (fetch_enable_i) begin
        started_q <= 1'b1;
      end
      pc_q <= pc_d;
      if (grant) begin
        last_icache_q <= !send_itcm;
      end
      resv_q <= resv_d;
      arrive_q <= (grant && send_itcm && !kill) ? block_hw : hw_count_t'(0);
      if (kill || grant) begin
        replay_valid_q <= 1'b0;
      end else if (f1_send) begin
        replay_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (f1_send && !grant) begin
      replay_q <= queue_in;
    end
  end

  // Fetch addresses are halfword aligned.
  logic unused_addr_bit0;
  assign unused_addr_bit0 = boot_addr_i[0] ^ redirect_pc_i[0];

`ifndef SYNTHESIS
  logic itcm_granted_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      itcm_granted_q <= 1'b0;
    end else begin
      itcm_granted_q <= itcm_req_valid_o && itcm_req_ready_i;
    end
  end

  // The ITCM answers exactly one cycle after each grant, and only then.
  a_itcm_rsp_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) itcm_rsp_valid_i == itcm_granted_q);
  // Requests go to one port at a time; a queued ITCM block is answered in the next cycle.
  a_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                !(itcm_req_valid_o && icache_req_valid_o));
  a_itcm_head_answered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                          queue_valid && !queue_head.icache |-> itcm_rsp_valid_i);
  // The reservation covers at least the queued blocks and never wraps.
  a_resv_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  resv_q <= ResvBits'(QueueDepth * FetchHalfwords));
  a_arrive_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   arrive_q == ((queue_valid && !queue_head.icache) ? head_hw
                                                                                    : '0));
  // A block not granted is kept, unchanged, in the replay register until granted or killed
  // (requested again whenever fetch_enable_i is high); F1 waits meanwhile.
  a_replay_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   send_valid && !grant && !kill |=> replay_valid_q && replay_q == $past(
    send_block
  ));
  a_replay_stalls_f1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) replay_valid_q |-> !f1_send);
  a_resv_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_count == '0 |-> resv_q == '0);
  // I-cache blocks reserve no buffer space.
  a_resv_itcm_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_icache_q |-> resv_q == '0);
  // An I-cache response arrives only while a request is outstanding: queued and not answered.
  a_icache_rsp_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   icache_rsp_valid_i |-> queue_valid && last_icache_q && queue_count > ic_count);
  // Responses of the ITCM and the I-cache never meet; the FIFO only holds I-cache blocks.
  a_ic_fifo_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ic_count != '0 |-> queue_valid && queue_head.icache);
`endif

endmodule
