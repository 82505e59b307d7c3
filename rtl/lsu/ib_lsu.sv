// ib_lsu: load-store unit of the memory slot: alignment, address decode, ITCM and DTCM data
// ports, store buffer with load forwarding, peripheral port, LR/SC reservation and AMOs.
//
// Execute: lsu_req_valid_i with the operation as it moves to memory. A load whose address has
// the ITCM or DTCM top nibble requests that TCM in this cycle, so a grant returns the word in
// the memory stage; else the memory stage requests it until granted. Memory: lsu_rsp_valid_o
// when the operation is done (the backend takes it in that cycle). Loads take TCM data, or the
// youngest buffered store that covers them; a partial overlap waits for that store to drain.
// Stores enter the store buffer (they wait while it is full), are committed by lsu_commit_i
// and drain in order in cycles without a load on their port, or before execute-stage loads
// once the head has waited 4 x (TcmStarveLimit + 1) cycles. Peripheral loads and stores wait
// for an empty store buffer and lsu_nonspec_i, then use the port: request one cycle later
// from a register, read data one cycle after. fence and fence.i wait for an empty buffer.
// LR/SC and AMOs work on DTCM only; SC and AMO writes bypass the buffer after it drains.
// Latency: a TCM load hit answers in the cycle after execute; a store in that cycle when the
// buffer has room. Handshakes: TCM ports valid/ready, response one cycle after the grant; a
// request not granted is held, except a drain (a load may take its port) and an SC or AMO
// write (withdrawn when it may not happen).
// lsu_flush_i kills the memory-stage operation and every uncommitted store-buffer entry.
// PMP: pmp_deny_i (valid in every cycle of the operation in memory) makes a load or LR answer
// a load access fault and a store, SC or AMO a store access fault, with no store-buffer
// entry, no peripheral access and no SC or AMO write; an operation that waits answers from
// the deny registered one cycle earlier. A TCM read already started from execute is not
// undone (it has no side effect). lsu_user_i (data privilege U) is not used yet.
module ib_lsu #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type lsu_req_t = ib_if_pkg::ib_lsu_req_t,
  parameter type lsu_rsp_t = ib_if_pkg::ib_lsu_rsp_t,
  parameter type tcm_req_t = ib_if_pkg::ib_tcm_req_t,
  parameter type tcm_rsp_t = ib_if_pkg::ib_tcm_rsp_t,
  parameter type periph_req_t = ib_if_pkg::ib_periph_req_t,
  parameter type periph_rsp_t = ib_if_pkg::ib_periph_rsp_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic        clk_i,               // core clock
  input  logic        rst_ni,              // asynchronous reset, active low
  // ---------------------------------------------------------------- backend: execute
  input  logic        lsu_req_valid_i,     // memory-slot operation moves to memory
  input  lsu_req_t    lsu_req_i,
  // ---------------------------------------------------------------- backend: memory
  output logic        lsu_rsp_valid_o,     // operation in memory done, taken this cycle
  output lsu_rsp_t    lsu_rsp_o,
  input  logic        lsu_nonspec_i,       // nothing older can trap: side effects may start
  // ---------------------------------------------------------------- backend: writeback
  input  logic        lsu_commit_i,        // the memory operation in writeback retires
  input  logic        lsu_flush_i,         // kill memory stage and uncommitted stores
  // ---------------------------------------------------------------- PMP (memory stage)
  input  logic        pmp_deny_i,          // the operation in memory is denied
  input  logic        lsu_user_i,          // effective privilege of data accesses is U
  // ---------------------------------------------------------------- ITCM data port
  output logic        itcm_req_valid_o,
  output tcm_req_t    itcm_req_o,
  input  logic        itcm_req_ready_i,
  input  logic        itcm_rsp_valid_i,    // one cycle after the grant of a read
  input  tcm_rsp_t    itcm_rsp_i,
  // ---------------------------------------------------------------- DTCM data port
  output logic        dtcm_req_valid_o,
  output tcm_req_t    dtcm_req_o,
  input  logic        dtcm_req_ready_i,
  input  logic        dtcm_rsp_valid_i,    // one cycle after the grant of a read
  input  tcm_rsp_t    dtcm_rsp_i,
  // ---------------------------------------------------------------- DTCM write snoop
  input  logic        dtcm_snoop_valid_i,  // an AXI-slave write to DTCM, granted now or last cycle
  input  logic [31:0] dtcm_snoop_addr_i,   // 8-byte aligned address of that write
  // ---------------------------------------------------------------- peripheral port
  output periph_req_t periph_req_o,        // one-cycle rd or wr, from a register
  input  periph_rsp_t periph_rsp_i         // read data, one cycle after rd
);
  import ib_pkg::*;
  import ib_if_pkg::*;
  import ib_riscv_pkg::*;

  // ---------------------------------------------------------------------------------------------
  // Elaboration checks. The execute-stage request decodes a TCM from the top address nibble
  // only, so each TCM must lie in its own nibble; the full decode runs in parallel.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned SbDepth = Cfg.StoreBufDepth;
  localparam logic [3:0] ItcmNibble = ItcmBase[31:28];
  localparam logic [3:0] DtcmNibble = DtcmBase[31:28];

  if (SbDepth < 1 || SbDepth > 8) begin : g_bad_store_buf
    $fatal(1, "ib_lsu: ib_cfg_t.StoreBufDepth must be 1..8, is %0d", SbDepth);
  end
  if (ItcmNibble == DtcmNibble) begin : g_bad_tcm_nibbles
    $fatal(1, "ib_lsu: ITCM and DTCM must differ in address bits [31:28]");
  end
  if (Cfg.ItcmBytes > 32'h1000_0000 || Cfg.DtcmBytes > 32'h1000_0000) begin : g_bad_tcm_size
    $fatal(1, "ib_lsu: ib_cfg_t.ItcmBytes and DtcmBytes must be at most 256 MiB");
  end

  // TCM ports, by index
  localparam int unsigned NumPorts = 2;
  localparam int unsigned PortItcm = 0;
  localparam int unsigned PortDtcm = 1;

  // Memory-stage state of the operation
  typedef enum logic [4:0] {
    MEM_IDLE,          // no operation
    MEM_LOAD_REQ,      // load or LR: request the TCM until granted
    MEM_LOAD_RSP,      // load or LR: TCM word arrives (granted last cycle)
    MEM_LOAD_WAIT,     // load overlaps a buffered store it cannot take: wait for its drain
    MEM_STORE,         // store: enter the store buffer when it has room
    MEM_PERIPH_WAIT,   // peripheral access: wait for an empty store buffer and nonspec
    MEM_PERIPH_REQ,    // peripheral read on the port
    MEM_PERIPH_RSP,    // peripheral read data on the port
    MEM_FENCE,         // fence or fence.i: wait for an empty store buffer
    MEM_RESPOND,       // answer from registers (exception, SC result, AMO old value)
    MEM_SC_WAIT,       // SC with a reservation: wait for an empty store buffer
    MEM_SC_WRITE,      // SC: write DTCM while the reservation holds
    MEM_AMO_WAIT,      // AMO: wait for an empty store buffer
    MEM_AMO_READ,      // AMO: read the word
    MEM_AMO_RSP,       // AMO: the old word arrives
    MEM_AMO_CALC,      // AMO: compute the new word
    MEM_AMO_WRITE      // AMO: write the new word unless the AXI slave wrote it meanwhile
  } mem_state_e;

  // ---------------------------------------------------------------------------------------------
  // Execute stage: decode of the request (alignment, region, exception, byte enables, lanes)
  // ---------------------------------------------------------------------------------------------
  logic        ex_load_like;    // load or LR: may request a TCM in this cycle
  ib_size_e    ex_size;
  logic        ex_misaligned;
  logic        ex_in_periph;
  logic        ex_nibble_itcm;  // fast region decode of the TCM request
  logic        ex_nibble_dtcm;
  logic        ex_exc;
  exc_cause_e  ex_cause;
  logic [3:0]  ex_be;
  logic [31:0] ex_lane_data;

  ib_lsu_decode #(
    .Cfg      (Cfg),
    .lsu_req_t(lsu_req_t)
  ) u_decode (
    .req_i        (lsu_req_i),
    .load_like_o  (ex_load_like),
    .size_o       (ex_size),
    .misaligned_o (ex_misaligned),
    .in_periph_o  (ex_in_periph),
    .nibble_itcm_o(ex_nibble_itcm),
    .nibble_dtcm_o(ex_nibble_dtcm),
    .exc_o        (ex_exc),
    .cause_o      (ex_cause),
    .be_o         (ex_be),
    .lane_data_o  (ex_lane_data)
  );

  // ---------------------------------------------------------------------------------------------
  // Memory-stage registers
  // ---------------------------------------------------------------------------------------------
  mem_state_e  mem_state_q;
  mem_state_e  mem_state_d;
  mem_state_e  ex_state;         // memory state of the operation entering from execute
  logic        capture;          // an operation enters the memory stage
  logic        mem_fire;         // the memory-stage operation answers

  ib_lsu_op_e  mem_op_q;
  ib_amo_op_e  mem_amo_op_q;
  ib_size_e    mem_size_q;
  logic        mem_unsigned_q;
  logic [31:0] mem_addr_q;
  logic [31:0] mem_operand_q;    // rs2: SC data, AMO operand
  logic [31:0] mem_lane_data_q;  // lane-replicated store data
  logic [3:0]  mem_be_q;
  logic        mem_port_dtcm_q;  // TCM port of the access: DTCM, else ITCM
  logic        exc_q;            // answer of MEM_RESPOND
  logic        exc_d;
  exc_cause_e  cause_q;
  exc_cause_e  cause_d;
  logic [31:0] result_q;
  logic [31:0] result_d;
  logic [31:0] amo_new_q;
  logic [31:0] amo_new;
  logic        amo_conflict_q;   // the AXI slave wrote the AMO word since its read
  logic        amo_conflict_d;

  assign capture = lsu_req_valid_i && !lsu_flush_i;

  // ---------------------------------------------------------------------------------------------
  // Store buffer
  // ---------------------------------------------------------------------------------------------
  logic        sb_enq_valid;
  logic        sb_enq_ready;
  logic        sb_commit;
  logic        sb_fwd_hit;
  logic        sb_fwd_full;
  logic [31:0] sb_fwd_data;
  logic        sb_drain_valid;
  logic        sb_drain_itcm;
  logic [29:0] sb_drain_word;
  logic [3:0]  sb_drain_be;
  logic [31:0] sb_drain_data;
  logic        sb_drain_ready;
  logic        sb_empty;
  logic        wb_store_q;       // the operation in writeback is a buffered store

  assign sb_enq_valid = (mem_state_q == MEM_STORE) && !lsu_flush_i && !pmp_deny_i;
  assign sb_commit = lsu_commit_i && wb_store_q;

  ib_store_buffer #(
    .Depth(SbDepth)
  ) u_store_buffer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enq_valid_i   (sb_enq_valid),
    .enq_ready_o   (sb_enq_ready),
    .enq_itcm_i    (!mem_port_dtcm_q),
    .enq_word_i    (mem_addr_q[31:2]),
    .enq_be_i      (mem_be_q),
    .enq_data_i    (mem_lane_data_q),
    .commit_i      (sb_commit),
    .flush_i       (lsu_flush_i),
    .lookup_en_i   (capture && ex_load_like),
    .lookup_word_i (lsu_req_i.addr[31:2]),
    .fwd_be_i      (mem_be_q),
    .fwd_hit_o     (sb_fwd_hit),
    .fwd_full_o    (sb_fwd_full),
    .fwd_data_o    (sb_fwd_data),
    .drain_valid_o (sb_drain_valid),
    .drain_itcm_o  (sb_drain_itcm),
    .drain_word_o  (sb_drain_word),
    .drain_be_o    (sb_drain_be),
    .drain_data_o  (sb_drain_data),
    .drain_ready_i (sb_drain_ready),
    .empty_o       (sb_empty),
    .full_o        ()
  );

  // A store leaves the memory stage into writeback; lsu_commit_i or lsu_flush_i ends it there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_store_q <= 1'b0;
    end else if ((mem_state_q == MEM_STORE) && mem_fire && !lsu_flush_i) begin
      wb_store_q <= 1'b1;
    end else if (lsu_commit_i || lsu_flush_i) begin
      wb_store_q <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // LR reservation on a DTCM word. Set by LR; cleared by SC, by a core store or AMO to the
  // word, by an AXI-slave write to its 8-byte block (the snoop's granule) and by lsu_flush_i.
  // ---------------------------------------------------------------------------------------------
  logic        resv_valid_q;
  logic        resv_valid_d;
  logic [29:0] resv_word_q;
  logic [29:0] resv_word_d;
  logic        resv_ok;           // the reservation is on the memory-stage word
  logic        snoop_hit_resv;
  logic        snoop_hit_mem;     // the snoop hits the memory-stage word's block
  logic        mem_granted;       // the memory-stage request was granted this cycle

  assign resv_ok = resv_valid_q && (resv_word_q == mem_addr_q[31:2]);
  assign snoop_hit_resv = dtcm_snoop_valid_i &&
                          (dtcm_snoop_addr_i[31:3] == resv_word_q[29:1]);
  assign snoop_hit_mem = dtcm_snoop_valid_i && (dtcm_snoop_addr_i[31:3] == mem_addr_q[31:3]);

  always_comb begin
    resv_valid_d = resv_valid_q;
    resv_word_d = resv_word_q;
    if (mem_fire && (mem_state_q == MEM_LOAD_RSP) && (mem_op_q == LSU_LR) &&
        !lsu_rsp_o.exc && !lsu_flush_i) begin
      // An AXI write accepted in this cycle comes after the LR's read in the TCM's order.
      resv_valid_d = !snoop_hit_mem;
      resv_word_d = mem_addr_q[31:2];
    end else if (lsu_flush_i || snoop_hit_resv ||
                 (mem_fire && (mem_op_q == LSU_SC)) ||
                 (mem_fire && (mem_state_q == MEM_STORE) && resv_ok) ||
                 ((mem_state_q == MEM_AMO_WRITE) && mem_granted && resv_ok)) begin
      resv_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q <= 1'b0;
    end else begin
      resv_valid_q <= resv_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    resv_word_q <= resv_word_d;
  end

  // ---------------------------------------------------------------------------------------------
  // TCM ports (ib_lsu_port_sel). Loads come before the store-buffer drain; a counter of the
  // committed head's wait forces the drain under a long run of loads, and the load that gives
  // its port to a forced drain retries as an urgent request. SC and AMO states never meet a
  // drain: they start with an empty store buffer, and no store can enter while they hold the
  // memory stage.
  // ---------------------------------------------------------------------------------------------
  logic [NumPorts-1:0] port_valid;
  logic [NumPorts-1:0] port_ready;
  logic [NumPorts-1:0] port_rsp_valid;
  tcm_req_t [NumPorts-1:0] port_req;
  tcm_rsp_t [NumPorts-1:0] port_rsp;
  logic                mem_read_state;
  logic                mem_write_ok;   // an SC or AMO write may be performed now
  logic                mem_write_state;
  logic [31:0]         mem_wdata;      // SC data or new AMO word
  logic                mem_urgent_q;   // the load gave its port to a forced drain
  logic                ex_presented;   // the execute-stage load requested a TCM
  logic                ex_granted;     // and was granted
  logic                ex_drain_first; // its port went to a forced drain

  assign port_ready = {dtcm_req_ready_i, itcm_req_ready_i};
  assign port_rsp_valid = {dtcm_rsp_valid_i, itcm_rsp_valid_i};
  assign port_rsp[PortItcm] = itcm_rsp_i;
  assign port_rsp[PortDtcm] = dtcm_rsp_i;
  assign itcm_req_valid_o = port_valid[PortItcm];
  assign itcm_req_o = port_req[PortItcm];
  assign dtcm_req_valid_o = port_valid[PortDtcm];
  assign dtcm_req_o = port_req[PortDtcm];

  // SC and AMO writes are side effects that cannot be undone: they are presented only in a
  // cycle with lsu_nonspec_i, and only while the reservation holds (SC) or no AXI write hit
  // the word since the read (AMO). The DTCM reports an AXI write up to one cycle after its
  // grant, so a snoop of the word in the current cycle also holds the write back: that AXI
  // write is ahead of any write granted now.
  assign mem_read_state = (mem_state_q == MEM_LOAD_REQ) || (mem_state_q == MEM_AMO_READ);
  assign mem_write_state = (mem_state_q == MEM_SC_WRITE) || (mem_state_q == MEM_AMO_WRITE);
  assign mem_write_ok = lsu_nonspec_i && !snoop_hit_mem &&
                        (((mem_state_q == MEM_SC_WRITE) && resv_ok) ||
                         ((mem_state_q == MEM_AMO_WRITE) && !amo_conflict_q));
  assign mem_wdata = (mem_state_q == MEM_SC_WRITE) ? mem_operand_q : amo_new_q;

  ib_lsu_port_sel #(
    .Cfg      (Cfg),
    .tcm_req_t(tcm_req_t)
  ) u_port_sel (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .flush_i         (lsu_flush_i),
    .ex_valid_i      (lsu_req_valid_i && ex_load_like && !ex_misaligned),
    .ex_nibble_i     ({ex_nibble_dtcm, ex_nibble_itcm}),
    .ex_word_i       (lsu_req_i.addr[31:2]),
    .ex_presented_o  (ex_presented),
    .ex_granted_o    (ex_granted),
    .ex_drain_first_o(ex_drain_first),
    .mem_read_i      (mem_read_state),
    .mem_write_i     (mem_write_state),
    .mem_write_ok_i  (mem_write_ok),
    .mem_dtcm_i      (mem_port_dtcm_q),
    .mem_word_i      (mem_addr_q[31:2]),
    .mem_wdata_i     (mem_wdata),
    .mem_urgent_i    (mem_urgent_q),
    .mem_granted_o   (mem_granted),
    .drain_valid_i   (sb_drain_valid),
    .drain_itcm_i    (sb_drain_itcm),
    .drain_word_i    (sb_drain_word),
    .drain_be_i      (sb_drain_be),
    .drain_data_i    (sb_drain_data),
    .drain_ready_o   (sb_drain_ready),
    .port_valid_o    (port_valid),
    .port_req_o      (port_req),
    .port_ready_i    (port_ready)
  );

  // A load that gave its port to a forced drain is urgent until its grant.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_urgent_q <= 1'b0;
    end else if (capture && (mem_fire || (mem_state_q == MEM_IDLE))) begin
      mem_urgent_q <= ex_drain_first;
    end else if (mem_granted) begin
      mem_urgent_q <= 1'b0;
    end
  end

  // Read response of the memory-stage port
  logic        mem_rsp_valid;
  tcm_rsp_t    mem_rsp;

  assign mem_rsp_valid = port_rsp_valid[mem_port_dtcm_q ? PortDtcm : PortItcm];
  assign mem_rsp = port_rsp[mem_port_dtcm_q ? PortDtcm : PortItcm];

  // ---------------------------------------------------------------------------------------------
  // Peripheral port: the request leaves from a register one cycle after the decision
  // ---------------------------------------------------------------------------------------------
  logic        periph_issue;
  logic        periph_rd_q;
  logic        periph_wr_q;
  logic [31:0] periph_addr_q;
  logic [3:0]  periph_be_q;
  logic [31:0] periph_wdata_q;

  assign periph_issue = (mem_state_q == MEM_PERIPH_WAIT) && sb_empty && lsu_nonspec_i &&
                        !lsu_flush_i && !pmp_deny_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      periph_rd_q <= 1'b0;
      periph_wr_q <= 1'b0;
    end else begin
      periph_rd_q <= periph_issue && (mem_op_q != LSU_STORE);
      periph_wr_q <= periph_issue && (mem_op_q == LSU_STORE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (periph_issue) begin
      periph_addr_q <= {mem_addr_q[31:2], 2'b00};
      periph_be_q <= mem_be_q;
      periph_wdata_q <= mem_lane_data_q;
    end
  end

  always_comb begin
    periph_req_o = '0;
    periph_req_o.rd = periph_rd_q;
    periph_req_o.wr = periph_wr_q;
    periph_req_o.addr = periph_addr_q;
    periph_req_o.be = periph_be_q;
    periph_req_o.wdata = periph_wdata_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Response. Valid comes from the registered state, the TCM response valid and the store
  // buffer's registered status and forwarding match.
  // ---------------------------------------------------------------------------------------------
  logic        fwd_partial;
  logic [31:0] load_word;
  logic        deny_q;           // pmp_deny_i of the previous cycle
  logic        deny_same_q;      // and the operation then was the one in memory now
  logic        deny_seen;        // the operation in memory is denied, from registers
  logic        deny_store;       // its fault is a store access fault

  assign fwd_partial = sb_fwd_hit && !sb_fwd_full;
  assign deny_seen = deny_q && deny_same_q;
  assign deny_store = (mem_op_q == LSU_STORE) || (mem_op_q == LSU_SC) || (mem_op_q == LSU_AMO);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deny_q <= 1'b0;
      deny_same_q <= 1'b0;
    end else begin
      deny_q <= pmp_deny_i;
      deny_same_q <= (mem_state_q != MEM_IDLE) && !mem_fire && !lsu_flush_i;
    end
  end

  always_comb begin
    unique case (mem_state_q)
      MEM_LOAD_RSP:    lsu_rsp_valid_o = mem_rsp_valid && !fwd_partial;
      MEM_STORE:       lsu_rsp_valid_o = sb_enq_ready || deny_seen;
      MEM_FENCE:       lsu_rsp_valid_o = sb_empty;
      MEM_PERIPH_RSP:  lsu_rsp_valid_o = 1'b1;
      MEM_RESPOND:     lsu_rsp_valid_o = 1'b1;
      MEM_PERIPH_WAIT,
      MEM_SC_WAIT,
      MEM_AMO_WAIT:    lsu_rsp_valid_o = deny_seen;
      default:         lsu_rsp_valid_o = 1'b0;
    endcase
  end

  assign mem_fire = lsu_rsp_valid_o;

  function automatic logic [31:0] load_extend(logic [31:0] word, logic [1:0] offset, ib_size_e size,
                                              logic zero_extend);
    logic [7:0]  byte_value;
    logic [15:0] half_value;
    byte_value = word[8*offset+:8];
    half_value = offset[1] ? word[31:16] : word[15:0];
    unique case (size)
      SIZE_BYTE: return {{24{!zero_extend && byte_value[7]}}, byte_value};
      SIZE_HALF: return {{16{!zero_extend && half_value[15]}}, half_value};
      default:   return word;
    endcase
  endfunction

  always_comb begin
    if (mem_state_q == MEM_PERIPH_RSP) begin
      load_word = periph_rsp_i.rdata;
    end else if (sb_fwd_full) begin
      load_word = sb_fwd_data;
    end else begin
      load_word = mem_rsp.rdata;
    end
  end

  always_comb begin
    lsu_rsp_o = '0;
    lsu_rsp_o.exc_tval = mem_addr_q;
    if ((mem_state_q == MEM_LOAD_RSP) || (mem_state_q == MEM_PERIPH_RSP)) begin
      lsu_rsp_o.rdata = load_extend(load_word, mem_addr_q[1:0], mem_size_q, mem_unsigned_q);
      // A double-bit error faults only when the load uses the TCM word.
      lsu_rsp_o.exc = (mem_state_q == MEM_LOAD_RSP) &&
                      ((mem_rsp.ecc_err && !sb_fwd_full) || pmp_deny_i);
      lsu_rsp_o.exc_cause = EXC_LOAD_ACCESS;
    end else if ((mem_state_q == MEM_STORE) || (mem_state_q == MEM_PERIPH_WAIT) ||
                 (mem_state_q == MEM_SC_WAIT) || (mem_state_q == MEM_AMO_WAIT)) begin
      lsu_rsp_o.rdata = result_q;
      lsu_rsp_o.exc = pmp_deny_i;
      lsu_rsp_o.exc_cause = deny_store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    end else begin
      lsu_rsp_o.rdata = result_q;
      lsu_rsp_o.exc = exc_q && (mem_state_q == MEM_RESPOND);
      lsu_rsp_o.exc_cause = cause_q;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Memory-stage state machine
  // ---------------------------------------------------------------------------------------------
  // State of an operation entering from execute
  always_comb begin
    unique case (lsu_req_i.op)
      LSU_LOAD, LSU_LR: begin
        if (ex_exc) begin
          // A faulting load whose request went out is held until granted (requests stay
          // stable), then answers with its exception.
          ex_state = (ex_presented && !ex_granted) ? MEM_LOAD_REQ : MEM_RESPOND;
        end else if (ex_in_periph) begin
          ex_state = MEM_PERIPH_WAIT;
        end else begin
          ex_state = ex_granted ? MEM_LOAD_RSP : MEM_LOAD_REQ;
        end
      end
      LSU_STORE: begin
        if (ex_exc) begin
          ex_state = MEM_RESPOND;
        end else if (ex_in_periph) begin
          ex_state = MEM_PERIPH_WAIT;
        end else begin
          ex_state = MEM_STORE;
        end
      end
      LSU_SC:  ex_state = ex_exc ? MEM_RESPOND : MEM_SC_WAIT;
      LSU_AMO: ex_state = ex_exc ? MEM_RESPOND : MEM_AMO_WAIT;
      default: ex_state = MEM_FENCE;
    endcase
  end

  // Progress of the operation in the memory stage
  always_comb begin
    mem_state_d = mem_state_q;
    unique case (mem_state_q)
      MEM_LOAD_REQ: begin
        if (mem_granted) begin
          mem_state_d = exc_q ? MEM_RESPOND : MEM_LOAD_RSP;
        end
      end
      MEM_LOAD_RSP: begin
        if (mem_rsp_valid && fwd_partial) begin
          mem_state_d = MEM_LOAD_WAIT;
        end
      end
      MEM_LOAD_WAIT: begin
        if (!sb_fwd_hit) begin
          mem_state_d = MEM_LOAD_REQ;
        end
      end
      MEM_PERIPH_WAIT: begin
        if (periph_issue) begin
          mem_state_d = (mem_op_q == LSU_STORE) ? MEM_RESPOND : MEM_PERIPH_REQ;
        end
      end
      MEM_PERIPH_REQ: mem_state_d = MEM_PERIPH_RSP;
      MEM_SC_WAIT: begin
        if (pmp_deny_i) begin
          mem_state_d = MEM_SC_WAIT;  // answers the fault from deny_seen
        end else if (!resv_ok) begin
          mem_state_d = MEM_RESPOND;
        end else if (sb_empty) begin
          mem_state_d = MEM_SC_WRITE;
        end
      end
      MEM_SC_WRITE: begin
        if (mem_granted || !resv_ok) begin
          mem_state_d = MEM_RESPOND;
        end
      end
      MEM_AMO_WAIT: begin
        if (sb_empty && !pmp_deny_i) begin
          mem_state_d = MEM_AMO_READ;
        end
      end
      MEM_AMO_READ: begin
        if (mem_granted) begin
          mem_state_d = MEM_AMO_RSP;
        end
      end
      MEM_AMO_RSP: begin
        if (mem_rsp_valid) begin
          mem_state_d = mem_rsp.ecc_err ? MEM_RESPOND : MEM_AMO_CALC;
        end
      end
      MEM_AMO_CALC: mem_state_d = MEM_AMO_WRITE;
      MEM_AMO_WRITE: begin
        if (mem_granted) begin
          mem_state_d = MEM_RESPOND;
        end else if (amo_conflict_q) begin
          mem_state_d = MEM_AMO_READ;
        end
      end
      default: ;
    endcase
    if (mem_fire || (mem_state_q == MEM_IDLE)) begin
      mem_state_d = capture ? ex_state : MEM_IDLE;
    end
    if (lsu_flush_i) begin
      mem_state_d = MEM_IDLE;
    end
  end

  // Answer registers of MEM_RESPOND and the AMO's words
  always_comb begin
    exc_d = exc_q;
    cause_d = cause_q;
    result_d = result_q;
    if (capture && (mem_fire || (mem_state_q == MEM_IDLE))) begin
      exc_d = ex_exc;
      cause_d = ex_cause;
      result_d = '0;
    end else begin
      unique case (mem_state_q)
        MEM_SC_WAIT: begin
          result_d = 32'd1;
        end
        MEM_SC_WRITE: begin
          result_d = mem_granted ? 32'd0 : 32'd1;
        end
        MEM_AMO_RSP: begin
          if (mem_rsp_valid) begin
            result_d = mem_rsp.rdata;
            exc_d = mem_rsp.ecc_err;
            cause_d = EXC_STORE_ACCESS;
          end
        end
        default: ;
      endcase
    end
  end

  ib_lsu_amo u_amo (
    .amo_op_i (mem_amo_op_q),
    .old_i    (result_q),
    .operand_i(mem_operand_q),
    .new_o    (amo_new)
  );

  // AXI-slave writes to the AMO word between its read grant and its write grant
  always_comb begin
    unique case (mem_state_q)
      MEM_AMO_READ:  amo_conflict_d = mem_granted && snoop_hit_mem;
      MEM_AMO_RSP,
      MEM_AMO_CALC:  amo_conflict_d = amo_conflict_q || snoop_hit_mem;
      MEM_AMO_WRITE: amo_conflict_d = amo_conflict_q || (snoop_hit_mem && !mem_granted);
      default:       amo_conflict_d = 1'b0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_state_q <= MEM_IDLE;
      exc_q <= 1'b0;
      cause_q <= EXC_LOAD_ACCESS;
      amo_conflict_q <= 1'b0;
    end else begin
      mem_state_q <= mem_state_d;
      exc_q <= exc_d;
      cause_q <= cause_d;
      amo_conflict_q <= amo_conflict_d;
    end
  end

  // Operation registers: loaded when an operation enters the memory stage
  always_ff @(posedge clk_i) begin
    if (capture && (mem_fire || (mem_state_q == MEM_IDLE))) begin
      mem_op_q <= lsu_req_i.op;
      mem_amo_op_q <= lsu_req_i.amo_op;
      mem_size_q <= ex_size;
      mem_unsigned_q <= lsu_req_i.unsigned_load;
      mem_addr_q <= lsu_req_i.addr;
      mem_operand_q <= lsu_req_i.wdata;
      mem_lane_data_q <= ex_lane_data;
      mem_be_q <= ex_be;
      mem_port_dtcm_q <= ex_nibble_dtcm;
    end
  end

  always_ff @(posedge clk_i) begin
    result_q <= result_d;
    if (mem_state_q == MEM_AMO_CALC) begin
      amo_new_q <= amo_new;
    end
  end

  // The request's PC is for error logging in the memory system; the load-store unit does not
  // need it.
  logic unused_pc;
  assign unused_pc = ^lsu_req_i.pc;
  // The snoop address is 8-byte aligned.
  logic unused_snoop_offset;
  assign unused_snoop_offset = ^dtcm_snoop_addr_i[2:0];

  // The data privilege is for the system-register bus and the D-cache, not built here yet.
  logic unused_user;
  assign unused_user = lsu_user_i;

  // The peripheral port's ready and err are not used yet: every access completes in one cycle.
  logic unused_periph_status;
  assign unused_periph_status = periph_rsp_i.ready ^ periph_rsp_i.err;

`ifndef SYNTHESIS
  // ---------------------------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------------------------
  // The backend moves an operation into the memory stage only when the stage is free.
  a_req_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_req_valid_i && !lsu_flush_i |-> (mem_state_q == MEM_IDLE) || lsu_rsp_valid_o);
  a_rsp_has_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_rsp_valid_o |-> (mem_state_q != MEM_IDLE));
  a_rsp_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lsu_rsp_valid_o |-> !$isunknown(
    {lsu_rsp_o.exc, lsu_rsp_o.exc_cause}
  ));

  // The TCM answers a read exactly one cycle after the grant.
  a_tcm_rsp_after_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_state_q == MEM_LOAD_RSP) || (mem_state_q == MEM_AMO_RSP) |-> mem_rsp_valid);

  // Port requests, their stability and the drain's bounds are checked in ib_lsu_port_sel.
  // A load from execute waits at most the TCM's bound for its grant, counted from its execute
  // cycle, also when it gives its port to a forced drain (both are then urgent).
  localparam int unsigned LoadWaitMax = Cfg.TcmStarveLimit + 1;
  int unsigned load_wait_q;  // cycles the load from execute has not been granted

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_wait_q <= 0;
    end else if (lsu_flush_i) begin
      load_wait_q <= 0;
    end else if (capture && (mem_fire || (mem_state_q == MEM_IDLE))) begin
      load_wait_q <= (ex_state == MEM_LOAD_REQ) ? 1 : 0;
    end else if ((mem_state_q == MEM_LOAD_REQ) && (load_wait_q != 0) && !mem_granted) begin
      load_wait_q <= load_wait_q + 1;
    end else begin
      load_wait_q <= 0;
    end
  end

  a_load_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_wait_q <= LoadWaitMax);

  // One peripheral access per cycle, never in two consecutive cycles, only with an empty
  // store buffer.
  a_periph_one_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(periph_req_o.rd && periph_req_o.wr));
  a_periph_spaced :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    periph_req_o.rd || periph_req_o.wr |=> !(periph_req_o.rd || periph_req_o.wr));
  a_periph_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    periph_req_o.rd || periph_req_o.wr |-> sb_empty);

  // SC and AMO writes happen only when nothing older can trap.
  a_atomic_write_nonspec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_granted && mem_write_state |-> lsu_nonspec_i);
  // A denied operation answers with an access fault and enters nothing.
  a_deny_no_enqueue :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pmp_deny_i |-> !sb_enq_valid && !periph_issue)
  else $error("ib_lsu: a denied operation entered the store buffer or the peripheral port");
  a_deny_faults :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lsu_rsp_valid_o && pmp_deny_i && (mem_state_q != MEM_RESPOND) && (mem_state_q != MEM_FENCE)
    |-> lsu_rsp_o.exc)
  else $error("ib_lsu: a denied operation answered without a fault");
  // A store-buffer entry is committed only for a buffered store in writeback.
  a_commit_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_commit |-> !sb_empty);
`endif

endmodule
