// ib_lsu: load-store unit of the memory slot: alignment, address decode, ITCM and DTCM data
// ports, D-cache port, store buffer with load forwarding, peripheral and system-register
// ports, LR/SC reservation of DTCM, AMOs in DTCM, fences and fence.i.
// Execute: while lsu_req_i.live, a load whose address has the ITCM or DTCM top nibble reads
// that TCM speculatively, and an aligned load of Memory the D-cache port, from registers and
// the address alone; a read granted as the load moves to memory (lsu_req_valid_i) returns its
// word in the memory stage, else the memory stage requests it until granted. Memory:
// lsu_rsp_valid_o when the operation is done. Loads take the memory's word, or the youngest
// buffered store that covers them; a partial overlap waits for that store to drain. Stores
// enter the store buffer, are committed by lsu_commit_i and drain in order to their TCM or to
// the D-cache port. Peripheral and system-register accesses (ib_lsu_io; a peripheral store is
// posted), device loads, D-cache LR, SC, AMO and cbo wait for an empty store buffer and
// lsu_nonspec_i; uncached loads request from the memory stage. fence waits for an empty
// buffer; fence.i then holds fencei_req_o until fencei_done_i. SC and AMOs in DTCM bypass it.
// Latency: a TCM load or D-cache hit answers in the cycle after execute, a TCM word with an
// error one cycle later. Handshakes: TCM and D-cache ports valid/ready (TCM read one cycle
// after the grant, D-cache in order, any latency); a request not granted is held, except a
// speculative read, a TCM drain and an SC write in DTCM. lsu_flush_i kills the memory-stage
// operation (dcache_kill_o drops its D-cache response) and every uncommitted store-buffer
// entry; pmp_deny_i, trig_deny_i: an access fault, no access. lsu_side_effect_o: started.
module ib_lsu #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type lsu_req_t = ib_if_pkg::ib_lsu_req_t,
  parameter type lsu_rsp_t = ib_if_pkg::ib_lsu_rsp_t,
  parameter type tcm_req_t = ib_if_pkg::ib_tcm_req_t,
  parameter type tcm_rsp_t = ib_if_pkg::ib_tcm_rsp_t,
  parameter type periph_req_t = ib_if_pkg::ib_periph_req_t,
  parameter type periph_rsp_t = ib_if_pkg::ib_periph_rsp_t,
  parameter type dc_req_t = ib_if_pkg::ib_dc_req_t,
  parameter type dc_rsp_t = ib_if_pkg::ib_dc_rsp_t,
  parameter type sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t,
  parameter type err_event_t = ib_if_pkg::ib_err_event_t
) (
  // ---------------------------------------------------------------- clock and reset
  input  logic        clk_i,               // core clock
  input  logic        rst_ni,              // asynchronous reset, active low
  input  logic        tcm_init_done_i,     // both TCMs initialized: wait bounds apply
  // ---------------------------------------------------------------- backend: execute
  input  logic        lsu_req_valid_i,     // memory-slot operation moves to memory
  input  lsu_req_t    lsu_req_i,
  // ---------------------------------------------------------------- backend: memory
  output logic        lsu_rsp_valid_o,     // operation in memory done, taken this cycle
  output lsu_rsp_t    lsu_rsp_o,
  input  logic        lsu_nonspec_i,       // nothing older can trap: side effects may start
  input  logic        lsu_user_i,          // effective privilege of data accesses is U
  input  logic        pmp_deny_i,          // the PMP denies the memory-stage operation
  input  logic        trig_deny_i,         // a debug trigger fires on it: no access either
  // ---------------------------------------------------------------- backend: writeback
  input  logic        lsu_commit_i,        // the memory operation in writeback retires
  input  logic        lsu_flush_i,         // kill memory stage and uncommitted stores
  output logic        lsu_side_effect_o,   // memory-stage access started, cannot be undone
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
  // ---------------------------------------------------------------- D-cache port
  output logic        dcache_req_valid_o,
  output dc_req_t     dcache_req_o,
  input  logic        dcache_req_ready_i,
  input  logic        dcache_rsp_valid_i,  // one response per request except stores, in order
  input  dc_rsp_t     dcache_rsp_i,
  output logic        dcache_kill_o,       // drop the response of the flushed load
  // ---------------------------------------------------------------- fence.i
  output logic        fencei_req_o,        // store buffer drained: clean D-cache, invalidate I
  input  logic        fencei_done_i,       // pulse: the caches are done
  // ---------------------------------------------------------------- peripheral port
  output periph_req_t periph_req_o,        // rd or wr from a register, held until ready
  input  periph_rsp_t periph_rsp_i,        // ready, read data and err, a cycle or more later
  // ---------------------------------------------------------------- system-register port
  output logic        sysreg_req_valid_o,  // one cycle per access
  output sysreg_req_t sysreg_req_o,
  input  sysreg_rsp_t sysreg_rsp_i,        // rdata and err in the next cycle
  // ---------------------------------------------------------------- error events
  output err_event_t  lsu_err_event_o      // a posted peripheral store completed with err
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
    MEM_LOAD_FIX,      // load or LR: the word had an error; answer its corrected word
    MEM_LOAD_WAIT,     // load overlaps a buffered store it cannot take: wait for its drain
    MEM_STORE,         // store: enter the store buffer when it has room
    MEM_IO_WAIT,       // peripheral or system-register access: wait for an empty store
                       // buffer, nonspec and a free port
    MEM_IO_RSP,        // peripheral or system-register access: wait for its answer
    MEM_FENCE,         // fence or fence.i: wait for an empty store buffer
    MEM_RESPOND,       // answer from registers (exception, SC result, AMO old value)
    MEM_SC_WAIT,       // SC with a reservation: wait for an empty store buffer
    MEM_SC_WRITE,      // SC: write DTCM while the reservation holds
    MEM_AMO_WAIT,      // AMO: wait for an empty store buffer and nonspec
    MEM_AMO_READ,      // AMO: read the word, locking its DTCM bank
    MEM_AMO_RSP,       // AMO: the old word arrives
    MEM_AMO_CALC,      // AMO: compute the new word
    MEM_AMO_WRITE,     // AMO: write the new word (the bank's lock ends with this grant)
    MEM_DC_WAIT,       // D-cache LR, SC, AMO, cbo, device load: wait for empty buffer, nonspec
    MEM_DC_REQ,        // D-cache: request the port until granted
    MEM_DC_RSP,        // D-cache: wait for the response
    MEM_FENCEI         // fence.i: fencei_req_o until fencei_done_i
  } mem_state_e;

  // ---------------------------------------------------------------------------------------------
  // Execute stage: decode of the request (alignment, region, exception, byte enables, lanes)
  // ---------------------------------------------------------------------------------------------
  logic        ex_load_like;    // load or LR: may request a TCM in this cycle
  ib_size_e    ex_size;
  logic        ex_misaligned;
  logic        ex_in_periph;
  logic        ex_in_sysreg;
  logic        ex_in_device;
  logic        ex_in_dcache;    // Memory or Uncached
  ib_pma_e     ex_pma;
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
    .in_sysreg_o  (ex_in_sysreg),
    .in_device_o  (ex_in_device),
    .in_dcache_o  (ex_in_dcache),
    .pma_o        (ex_pma),
    .cbo_o        (),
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
  logic        mem_dc_q;         // the access goes to the D-cache port
  ib_pma_e     mem_pma_q;
  logic        mem_user_q;       // U-mode access
  logic        mem_sysreg_q;     // the access goes to the system-register port
  logic        exc_q;            // answer of MEM_RESPOND
  logic        exc_d;
  exc_cause_e  cause_q;
  exc_cause_e  cause_d;
  logic [31:0] result_q;
  logic [31:0] result_d;
  logic [31:0] amo_new_q;
  logic [31:0] amo_new;
  logic [31:0] amo_old;          // a D-cache AMO's old word in its response, else result_q

  assign capture = lsu_req_valid_i && !lsu_flush_i;

  // ---------------------------------------------------------------------------------------------
  // PMP and trigger denial. pmp_deny_i and trig_deny_i are valid in every cycle of the memory
  // stage and arrive late in the cycle (region compare and priority), so they reach only
  // register inputs, enables and the response's exception fields, never lsu_rsp_valid_o: the
  // backend's memory-stage hold and advance stay free of them. In a state that answers anyway
  // (a TCM word without a fault, a corrected word, a store with room in the buffer, a D-cache
  // load's response) the denial turns the answer into an access fault and gates the store
  // buffer's enqueue. In any other state of deny_state the denial gates every start of the
  // cycle (store-buffer entry, peripheral, system-register, device, SC, AMO, cbo or D-cache
  // request) and moves the operation to MEM_RESPOND, which answers the fault in the next cycle
  // from registers. A TCM load already granted finishes its read and ignores the word; a TCM
  // read still waiting is held until granted (TCM requests stay stable), then denied. A D-cache
  // load denied before its response withdraws its request, or drops its response with
  // dcache_kill_o from dc_deny_kill_q in its MEM_RESPOND cycle.
  // ---------------------------------------------------------------------------------------------
  logic deny_now;
  logic deny_state;  // a state in which a denial takes effect
  logic deny_wait;   // denied and not answered in this cycle: answer from MEM_RESPOND next

  always_comb begin
    unique case (mem_state_q)
      MEM_LOAD_RSP, MEM_LOAD_FIX, MEM_LOAD_WAIT, MEM_STORE, MEM_IO_WAIT, MEM_DC_WAIT,
      MEM_SC_WAIT, MEM_AMO_WAIT: deny_state = 1'b1;
      MEM_DC_REQ, MEM_DC_RSP: deny_state = (mem_op_q == LSU_LOAD);
      default: deny_state = 1'b0;
    endcase
  end

  assign deny_now = (pmp_deny_i || trig_deny_i) && deny_state;
  assign deny_wait = deny_now && !mem_fire && !lsu_flush_i;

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
  logic        sb_drain_dcache;
  logic        sb_drain_user;
  logic [29:0] sb_drain_word;
  logic [3:0]  sb_drain_be;
  logic [31:0] sb_drain_data;
  logic        sb_drain_tcm_ready;
  logic        sb_drain_dc_ready;
  logic        sb_empty;
  logic        wb_store_q;       // the operation in writeback is a buffered store

  assign sb_enq_valid = (mem_state_q == MEM_STORE) && !lsu_flush_i && !deny_now;
  assign sb_commit = lsu_commit_i && wb_store_q;

  ib_store_buffer #(
    .Depth(SbDepth)
  ) u_store_buffer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enq_valid_i   (sb_enq_valid),
    .enq_ready_o   (sb_enq_ready),
    .enq_itcm_i    (!mem_port_dtcm_q),
    .enq_dcache_i  (mem_dc_q),
    .enq_user_i    (mem_user_q),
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
    .drain_dcache_o(sb_drain_dcache),
    .drain_user_o  (sb_drain_user),
    .drain_word_o  (sb_drain_word),
    .drain_be_o    (sb_drain_be),
    .drain_data_o  (sb_drain_data),
    .drain_ready_i (sb_drain_tcm_ready || sb_drain_dc_ready),
    .empty_o       (sb_empty),
    .full_o        ()
  );

  // A store leaves the memory stage into writeback; lsu_commit_i or lsu_flush_i ends it there.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_store_q <= 1'b0;
    end else if ((mem_state_q == MEM_STORE) && mem_fire && !lsu_flush_i && !deny_now) begin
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
  logic        snoop_fix_q;       // it hit in the cycle before an LR's corrected answer
  logic        lr_state;          // an LR's word arrives or is answered now
  logic        lr_done;           // the LR answers without a fault now
  logic        mem_granted;       // the memory-stage request was granted this cycle

  assign resv_ok = resv_valid_q && (resv_word_q == mem_addr_q[31:2]);
  assign snoop_hit_resv = dtcm_snoop_valid_i &&
                          (dtcm_snoop_addr_i[31:3] == resv_word_q[29:1]);
  assign snoop_hit_mem = dtcm_snoop_valid_i && (dtcm_snoop_addr_i[31:3] == mem_addr_q[31:3]);

  // The word register follows an LR's address from registers alone (not from its answer):
  // the LR either answers and sets the reservation, or faults or is flushed, which clears it.
  assign lr_state = ((mem_state_q == MEM_LOAD_RSP) || (mem_state_q == MEM_LOAD_FIX)) &&
                    (mem_op_q == LSU_LR);
  assign lr_done = mem_fire && lr_state && !lsu_rsp_o.exc && !lsu_flush_i;
  assign resv_word_d = lr_state ? mem_addr_q[31:2] : resv_word_q;

  always_comb begin
    resv_valid_d = resv_valid_q;
    if (lr_done) begin
      // An AXI write accepted in the cycle of the LR's word comes after the LR's read in the
      // TCM's order; so does one accepted in the cycle before its corrected answer.
      resv_valid_d = !snoop_hit_mem && !((mem_state_q == MEM_LOAD_FIX) && snoop_fix_q);
    end else if (lsu_flush_i || snoop_hit_resv ||
                 (mem_fire && (mem_op_q == LSU_SC)) ||
                 ((mem_fire || deny_wait) && (mem_state_q == MEM_STORE) && resv_ok) ||
                 ((mem_state_q == MEM_AMO_WRITE) && mem_granted && resv_ok)) begin
      resv_valid_d = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_valid_q <= 1'b0;
      snoop_fix_q <= 1'b0;
    end else begin
      resv_valid_q <= resv_valid_d;
      snoop_fix_q <= snoop_hit_mem;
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

  // SC and AMO writes are side effects that cannot be undone. An SC write is presented only
  // in a cycle with lsu_nonspec_i while the reservation holds; the DTCM reports an AXI write
  // up to one cycle after its grant, so a snoop of the word in the current cycle also holds
  // the SC back (that AXI write is ahead of any write granted now). An AMO is a locked
  // read-modify-write: it reads only after lsu_nonspec_i (it can no longer be flushed), its
  // read locks the DTCM bank against the AXI side and the scrubber, and its write, presented
  // two cycles after the read's response, ends the lock, so no other writer comes between
  // them and no retry is needed.
  assign mem_read_state = (mem_state_q == MEM_LOAD_REQ) || (mem_state_q == MEM_AMO_READ);
  assign mem_write_state = (mem_state_q == MEM_SC_WRITE) || (mem_state_q == MEM_AMO_WRITE);
  assign mem_write_ok = ((mem_state_q == MEM_SC_WRITE) && lsu_nonspec_i && !snoop_hit_mem &&
                         resv_ok) || (mem_state_q == MEM_AMO_WRITE);
  assign mem_wdata = (mem_state_q == MEM_SC_WRITE) ? mem_operand_q : amo_new_q;

  // The execute-stage load is presented from registers and the address alone: lsu_req_i.live
  // and the memory-stage state (registers), not lsu_req_valid_i, which carries the stall and
  // flush terms of the pipeline. A read has no side effect: whether its word is used is decided
  // by the capture below. No load is presented while the memory stage holds an operation that
  // cannot finish in this cycle (the load would not leave execute), nor during an SC or AMO,
  // whose lock and write must not meet another grant of the port.
  logic ex_spec_state;   // the memory-stage state lets an execute-stage load be presented
  logic ex_live;         // a load or LR is in execute and may be presented
  logic ex_spec_valid;   // and it is aligned

  always_comb begin
    unique case (mem_state_q)
      MEM_IDLE, MEM_LOAD_RSP, MEM_STORE, MEM_FENCE, MEM_RESPOND, MEM_IO_RSP, MEM_DC_RSP,
      MEM_FENCEI: ex_spec_state = 1'b1;
      default: ex_spec_state = 1'b0;
    endcase
  end

  assign ex_live = lsu_req_i.live && ex_load_like && ex_spec_state;
  assign ex_spec_valid = ex_live && !ex_misaligned;

  ib_lsu_port_sel #(
    .Cfg      (Cfg),
    .tcm_req_t(tcm_req_t)
  ) u_port_sel (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .tcm_init_done_i (tcm_init_done_i),
    .flush_i         (lsu_flush_i),
    .ex_live_i       (ex_live),
    .ex_valid_i      (ex_spec_valid),
    .ex_move_i       (capture),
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
    .mem_lock_i      (mem_state_q == MEM_AMO_READ),
    .mem_granted_o   (mem_granted),
    .drain_valid_i   (sb_drain_valid && !sb_drain_dcache),
    .drain_itcm_i    (sb_drain_itcm),
    .drain_word_i    (sb_drain_word),
    .drain_be_i      (sb_drain_be),
    .drain_data_i    (sb_drain_data),
    .drain_ready_o   (sb_drain_tcm_ready),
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
  // D-cache port (ib_lsu_dc_sel): the memory-stage operation, the execute-stage load (aligned,
  // Memory or Uncached: address bit 31 selects them, no exception is possible) and the drain of
  // a committed store to Memory, Uncached or Device. No store drains to the D-cache while a
  // D-cache load of the memory stage waits for its response, so that the forwarding match of
  // that load stays exact (an entry that left would be missing from the word it reads).
  // ---------------------------------------------------------------------------------------------
  function automatic ib_pma_e pma_of(logic [31:0] addr);
    if (in_device(addr)) begin
      return PMA_DEVICE;
    end
    return addr[30] ? PMA_UNCACHED : PMA_CACHED;
  endfunction

  function automatic ib_size_e size_of_be(logic [3:0] be);
    unique case (be)
      4'b0001, 4'b0010, 4'b0100, 4'b1000: return SIZE_BYTE;
      4'b0011, 4'b1100:                   return SIZE_HALF;
      default:                            return SIZE_WORD;
    endcase
  endfunction

  logic    dc_ex_valid;
  logic    dc_ex_granted;
  dc_req_t dc_ex_req;
  logic    dc_mem_valid;
  dc_req_t dc_mem_req;
  logic    dc_mem_granted;
  logic    dc_drain_valid;
  dc_req_t dc_drain_req;
  logic    dc_kill;
  ib_dc_op_e mem_dc_op;

  // The execute-stage load of Memory is presented like a TCM read, from registers and the
  // address alone (bit 31 set, bit 30 clear), while no D-cache operation of the memory stage
  // owes a response; one that is granted and does not leave execute in that cycle has its
  // response dropped by the kill of the next cycle, which then owes no other response.
  // Uncached loads are requested from the memory stage: a bus read is not made speculatively.
  logic dc_ex_live;       // a load is in execute and may be presented
  logic dc_spec_drop_q;   // the execute-stage load granted last cycle did not leave execute

  assign dc_ex_live = lsu_req_i.live && (lsu_req_i.op == LSU_LOAD) && ex_spec_state &&
                      (mem_state_q != MEM_DC_RSP);
  assign dc_ex_valid = dc_ex_live && lsu_req_i.addr[31] && !lsu_req_i.addr[30] && !ex_misaligned;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_spec_drop_q <= 1'b0;
    end else begin
      dc_spec_drop_q <= dc_ex_granted && !capture;
    end
  end
  assign dc_mem_valid = (mem_state_q == MEM_DC_REQ) ||
                        ((mem_state_q == MEM_DC_WAIT) && sb_empty && lsu_nonspec_i);
  assign dc_drain_valid = sb_drain_valid && sb_drain_dcache && (mem_state_q != MEM_DC_RSP);
  assign dc_kill = lsu_flush_i || deny_now;

  // A D-cache load denied in MEM_DC_RSP before its response still owes that response: the
  // kill that drops it is registered and given in the load's MEM_RESPOND cycle, so the
  // D-cache's ready and response valid do not depend on the denial in its own cycle.
  logic dc_deny_kill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dc_deny_kill_q <= 1'b0;
    end else begin
      dc_deny_kill_q <= deny_wait && (mem_state_q == MEM_DC_RSP) && !dcache_rsp_valid_i;
    end
  end

  always_comb begin
    unique case (mem_op_q)
      LSU_LR:        mem_dc_op = DC_LR;
      LSU_SC:        mem_dc_op = DC_SC;
      LSU_AMO:       mem_dc_op = DC_AMO;
      LSU_CBO_CLEAN: mem_dc_op = DC_CBO_CLEAN;
      LSU_CBO_FLUSH: mem_dc_op = DC_CBO_FLUSH;
      LSU_CBO_INVAL: mem_dc_op = DC_CBO_INVAL;
      default:       mem_dc_op = DC_LOAD;
    endcase
  end

  // The execute-stage load and its memory-stage retry carry the same payload.
  always_comb begin
    dc_ex_req = '0;
    dc_ex_req.op = DC_LOAD;
    dc_ex_req.amo_op = lsu_req_i.amo_op;
    dc_ex_req.size = ex_size;
    dc_ex_req.pma = ex_pma;
    dc_ex_req.user = lsu_user_i;
    dc_ex_req.addr = lsu_req_i.addr;
    dc_ex_req.be = ex_be;

    dc_mem_req = '0;
    dc_mem_req.op = mem_dc_op;
    dc_mem_req.amo_op = mem_amo_op_q;
    dc_mem_req.size = mem_size_q;
    dc_mem_req.pma = mem_pma_q;
    dc_mem_req.user = mem_user_q;
    dc_mem_req.addr = mem_addr_q;
    dc_mem_req.be = mem_be_q;
    dc_mem_req.wdata = ((mem_op_q == LSU_SC) || (mem_op_q == LSU_AMO)) ? mem_operand_q : '0;

    dc_drain_req = '0;
    dc_drain_req.op = DC_STORE;
    dc_drain_req.amo_op = AMO_SWAP;
    dc_drain_req.size = size_of_be(sb_drain_be);
    dc_drain_req.pma = pma_of({sb_drain_word, 2'b00});
    dc_drain_req.user = sb_drain_user;
    dc_drain_req.addr = {sb_drain_word, 2'b00};
    dc_drain_req.be = sb_drain_be;
    dc_drain_req.wdata = sb_drain_data;
  end

  ib_lsu_dc_sel #(
    .dc_req_t(dc_req_t)
  ) u_dc_sel (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .kill_i        (dc_kill),
    .ex_live_i     (dc_ex_live),
    .ex_valid_i    (dc_ex_valid),
    .ex_req_i      (dc_ex_req),
    .ex_presented_o(),
    .ex_granted_o  (dc_ex_granted),
    .mem_valid_i   (dc_mem_valid),
    .mem_req_i     (dc_mem_req),
    .mem_granted_o (dc_mem_granted),
    .drain_valid_i (dc_drain_valid),
    .drain_req_i   (dc_drain_req),
    .drain_ready_o (sb_drain_dc_ready),
    .dc_valid_o    (dcache_req_valid_o),
    .dc_req_o      (dcache_req_o),
    .dc_ready_i    (dcache_req_ready_i)
  );

  // Only a load (cached or uncached) can be flushed or denied while its response is
  // outstanding: every other D-cache operation was presented with lsu_nonspec_i, after its
  // first memory-stage cycle. A flush kills in its own cycle, a denial one cycle later. An
  // execute-stage load that was granted and stayed in execute is killed in the next cycle.
  assign dcache_kill_o = (lsu_flush_i && (mem_state_q == MEM_DC_RSP)) || dc_deny_kill_q ||
                         dc_spec_drop_q;

  // fence.i: the D-cache cleans and the I-cache invalidates once the buffer has drained.
  assign fencei_req_o = (mem_state_q == MEM_FENCEI);

  // ---------------------------------------------------------------------------------------------
  // Peripheral and system-register ports (ib_lsu_io): the access is decided in the memory stage
  // with an empty store buffer and lsu_nonspec_i, and leaves from registers one cycle later.
  // A posted peripheral store still occupies the port; the next access, and a fence, wait.
  // ---------------------------------------------------------------------------------------------
  logic        io_issue;
  logic        io_busy;
  logic        io_done;
  logic [31:0] io_rdata;
  logic        io_err;

  assign io_issue = (mem_state_q == MEM_IO_WAIT) && sb_empty && lsu_nonspec_i && !io_busy &&
                    !lsu_flush_i && !deny_now;

  ib_lsu_io #(
    .periph_req_t(periph_req_t),
    .periph_rsp_t(periph_rsp_t),
    .sysreg_req_t(sysreg_req_t),
    .sysreg_rsp_t(sysreg_rsp_t),
    .err_event_t (err_event_t)
  ) u_io (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .issue_i           (io_issue),
    .sysreg_i          (mem_sysreg_q),
    .we_i              (mem_op_q == LSU_STORE),
    .addr_i            (mem_addr_q[31:2]),
    .be_i              (mem_be_q),
    .wdata_i           (mem_lane_data_q),
    .user_i            (mem_user_q),
    .busy_o            (io_busy),
    .done_o            (io_done),
    .rdata_o           (io_rdata),
    .err_o             (io_err),
    .periph_req_o      (periph_req_o),
    .periph_rsp_i      (periph_rsp_i),
    .sysreg_req_valid_o(sysreg_req_valid_o),
    .sysreg_req_o      (sysreg_req_o),
    .sysreg_rsp_i      (sysreg_rsp_i),
    .err_event_o       (lsu_err_event_o)
  );

  // ---------------------------------------------------------------------------------------------
  // Response. Valid comes from the registered state, the TCM and D-cache response valids and
  // the store buffer's registered status and forwarding match; never from a denial.
  // ---------------------------------------------------------------------------------------------
  logic        fwd_partial;
  logic [31:0] load_word;
  logic        mem_load_like;    // load or LR in the memory stage
  logic        dc_rsp_use;       // the D-cache response answers the operation
  logic        load_fix;         // the TCM word has an error: answer it corrected next cycle

  assign mem_load_like = (mem_op_q == LSU_LOAD) || (mem_op_q == LSU_LR);
  assign dc_rsp_use = dcache_rsp_valid_i && !(mem_load_like && fwd_partial);

  assign fwd_partial = sb_fwd_hit && !sb_fwd_full;

  // A TCM word with an error (mem_rsp.err, the syndrome ahead of the correction) is answered
  // in MEM_LOAD_FIX from the corrected word registered here, unless a buffered store covers
  // the load; so the answer of this cycle takes the word as read.
  assign load_fix = mem_rsp_valid && mem_rsp.err && !sb_fwd_full && !fwd_partial;

  always_comb begin
    unique case (mem_state_q)
      MEM_LOAD_RSP:   lsu_rsp_valid_o = mem_rsp_valid && !fwd_partial && !load_fix;
      MEM_LOAD_FIX:   lsu_rsp_valid_o = 1'b1;
      MEM_STORE:      lsu_rsp_valid_o = sb_enq_ready;
      MEM_FENCE:      lsu_rsp_valid_o = sb_empty && !io_busy && (mem_op_q == LSU_FENCE);
      MEM_FENCEI:     lsu_rsp_valid_o = fencei_done_i;
      MEM_DC_RSP:     lsu_rsp_valid_o = dc_rsp_use;
      MEM_IO_RSP:     lsu_rsp_valid_o = io_done;
      MEM_RESPOND:    lsu_rsp_valid_o = 1'b1;
      default:        lsu_rsp_valid_o = 1'b0;
    endcase
  end

  assign mem_fire = lsu_rsp_valid_o;

  // Side effect started: from the issue of a peripheral or system-register access, the grant
  // of a memory-stage D-cache request (device load, LR, SC, AMO, cbo), of a DTCM SC write or
  // of a DTCM AMO's locked read (the bank is held for its write from then on), and during the
  // fence.i cache sequence, until the operation answers. The backend
  // takes no interrupt or NMI while it is set, so such an operation always retires. Each of
  // these starts only with lsu_nonspec_i, which is low in a cycle that takes a trap, so the
  // registered flag is never late.
  logic side_effect_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_effect_q <= 1'b0;
    end else if (lsu_flush_i || mem_fire) begin
      side_effect_q <= 1'b0;
    end else if (io_issue || dc_mem_granted ||
                 (mem_granted && (mem_write_state || (mem_state_q == MEM_AMO_READ)))) begin
      side_effect_q <= 1'b1;
    end
  end

  // An AMO in DTCM enters its locked read only once nothing older can trap; from then on it
  // always completes, so it blocks interrupts and halts through its write.
  assign lsu_side_effect_o = side_effect_q || (mem_state_q == MEM_FENCEI) ||
                             (mem_state_q == MEM_AMO_READ) || (mem_state_q == MEM_AMO_RSP) ||
                             (mem_state_q == MEM_AMO_CALC) || (mem_state_q == MEM_AMO_WRITE);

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
    if (mem_state_q == MEM_IO_RSP) begin
      load_word = io_rdata;
    end else if (sb_fwd_full) begin
      load_word = sb_fwd_data;
    end else if (mem_state_q == MEM_DC_RSP) begin
      load_word = dcache_rsp_i.rdata;
    end else begin
      load_word = mem_rsp.rdata;
    end
  end

  // The write of the access as this unit performs it (the retire record reports it): a store's
  // lanes, an SC's word, an AMO's new word. A DTCM AMO's word is registered before its write; a
  // D-cache AMO's is formed from the old word in its response cycle (the D-cache performs the
  // write) by the same AMO unit.
  logic [31:0] rsp_wdata;

  always_comb begin
    unique case (mem_op_q)
      LSU_STORE: begin
        rsp_wdata = mem_lane_data_q & {{8{mem_be_q[3]}}, {8{mem_be_q[2]}}, {8{mem_be_q[1]}},
                                       {8{mem_be_q[0]}}};
      end
      LSU_SC:  rsp_wdata = mem_operand_q;
      LSU_AMO: rsp_wdata = (mem_state_q == MEM_DC_RSP) ? amo_new : amo_new_q;
      default: rsp_wdata = '0;
    endcase
  end

  always_comb begin
    lsu_rsp_o = '0;
    lsu_rsp_o.exc_tval = mem_addr_q;
    if (mem_state_q == MEM_LOAD_RSP) begin
      // Answered only without an error in the word or with a buffered store covering it.
      lsu_rsp_o.rdata = load_extend(load_word, mem_addr_q[1:0], mem_size_q, mem_unsigned_q);
      lsu_rsp_o.exc = 1'b0;
      lsu_rsp_o.exc_cause = EXC_LOAD_ACCESS;
    end else if (mem_state_q == MEM_LOAD_FIX) begin
      // A double-bit error faults: the load uses the TCM word.
      lsu_rsp_o.rdata = load_extend(result_q, mem_addr_q[1:0], mem_size_q, mem_unsigned_q);
      lsu_rsp_o.exc = exc_q;
      lsu_rsp_o.exc_cause = EXC_LOAD_ACCESS;
    end else if (mem_state_q == MEM_IO_RSP) begin
      lsu_rsp_o.rdata = (mem_op_q == LSU_STORE) ? '0 :
                        load_extend(load_word, mem_addr_q[1:0], mem_size_q, mem_unsigned_q);
      lsu_rsp_o.exc = io_err;
      lsu_rsp_o.exc_cause = (mem_op_q == LSU_STORE) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    end else if (mem_state_q == MEM_DC_RSP) begin
      // A bus or double-bit error faults unless the load takes a buffered store's bytes.
      lsu_rsp_o.rdata = mem_load_like ?
                        load_extend(load_word, mem_addr_q[1:0], mem_size_q, mem_unsigned_q) :
                        dcache_rsp_i.rdata;
      lsu_rsp_o.exc = (dcache_rsp_i.bus_err || dcache_rsp_i.ecc_err) &&
                      !(mem_load_like && sb_fwd_full);
      lsu_rsp_o.exc_cause = mem_load_like ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    end else begin
      lsu_rsp_o.rdata = result_q;
      lsu_rsp_o.exc = exc_q && (mem_state_q == MEM_RESPOND);
      lsu_rsp_o.exc_cause = cause_q;
    end
    if (deny_now) begin
      lsu_rsp_o.rdata = '0;
      lsu_rsp_o.exc = 1'b1;
      lsu_rsp_o.exc_cause = mem_load_like ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
    end
    lsu_rsp_o.be = mem_be_q;
    lsu_rsp_o.wdata = rsp_wdata;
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
        end else if (ex_in_periph || ex_in_sysreg) begin
          ex_state = MEM_IO_WAIT;
        end else if (ex_in_device || (ex_in_dcache && (lsu_req_i.op == LSU_LR))) begin
          ex_state = MEM_DC_WAIT;
        end else if (ex_in_dcache) begin
          ex_state = dc_ex_granted ? MEM_DC_RSP : MEM_DC_REQ;
        end else begin
          ex_state = ex_granted ? MEM_LOAD_RSP : MEM_LOAD_REQ;
        end
      end
      LSU_STORE: begin
        if (ex_exc) begin
          ex_state = MEM_RESPOND;
        end else if (ex_in_periph || ex_in_sysreg) begin
          ex_state = MEM_IO_WAIT;
        end else begin
          ex_state = MEM_STORE;
        end
      end
      LSU_SC:  ex_state = ex_exc ? MEM_RESPOND : (ex_in_dcache ? MEM_DC_WAIT : MEM_SC_WAIT);
      LSU_AMO: ex_state = ex_exc ? MEM_RESPOND : (ex_in_dcache ? MEM_DC_WAIT : MEM_AMO_WAIT);
      LSU_CBO_CLEAN, LSU_CBO_FLUSH, LSU_CBO_INVAL: begin
        ex_state = ex_exc ? MEM_RESPOND : MEM_DC_WAIT;
      end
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
        end else if (load_fix) begin
          mem_state_d = MEM_LOAD_FIX;
        end
      end
      MEM_LOAD_WAIT: begin
        if (!sb_fwd_hit) begin
          mem_state_d = mem_dc_q ? MEM_DC_REQ : MEM_LOAD_REQ;
        end
      end
      MEM_DC_WAIT: begin
        if (dc_mem_granted) begin
          mem_state_d = MEM_DC_RSP;
        end else if (dc_mem_valid) begin
          mem_state_d = MEM_DC_REQ;
        end
      end
      MEM_DC_REQ: begin
        if (dc_mem_granted) begin
          mem_state_d = MEM_DC_RSP;
        end
      end
      MEM_DC_RSP: begin
        if (dcache_rsp_valid_i && mem_load_like && fwd_partial) begin
          mem_state_d = MEM_LOAD_WAIT;
        end
      end
      MEM_FENCE: begin
        // fence.i asks the caches only once nothing older can trap: it is not flushed then.
        if (sb_empty && !io_busy && (mem_op_q == LSU_FENCE_I) && lsu_nonspec_i) begin
          mem_state_d = MEM_FENCEI;
        end
      end
      MEM_IO_WAIT: begin
        if (io_issue) begin
          mem_state_d = MEM_IO_RSP;
        end
      end
      MEM_SC_WAIT: begin
        if (!resv_ok) begin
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
        if (sb_empty && lsu_nonspec_i) begin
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
        end
      end
      default: ;
    endcase
    if (mem_fire || (mem_state_q == MEM_IDLE)) begin
      mem_state_d = capture ? ex_state : MEM_IDLE;
    end
    if (deny_wait) begin
      mem_state_d = MEM_RESPOND;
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
        MEM_LOAD_RSP: begin
          // The corrected word and its fault, for MEM_LOAD_FIX (registers after the
          // correction logic). exc_q keeps the execute-stage fault otherwise (MEM_LOAD_REQ).
          if (load_fix) begin
            result_d = mem_rsp.rdata_corr;
            exc_d = mem_rsp.ecc_err;
            cause_d = EXC_LOAD_ACCESS;
          end
        end
        MEM_AMO_RSP: begin
          if (mem_rsp_valid) begin
            result_d = mem_rsp.rdata_corr;
            exc_d = mem_rsp.ecc_err;
            cause_d = EXC_STORE_ACCESS;
          end
        end
        default: ;
      endcase
      // A denial not answered now is answered from these registers in MEM_RESPOND.
      if (deny_wait) begin
        result_d = '0;
        exc_d = 1'b1;
        cause_d = mem_load_like ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
      end
    end
  end

  assign amo_old = (mem_state_q == MEM_DC_RSP) ? dcache_rsp_i.rdata : result_q;

  ib_lsu_amo u_amo (
    .amo_op_i (mem_amo_op_q),
    .old_i    (amo_old),
    .operand_i(mem_operand_q),
    .new_o    (amo_new)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_state_q <= MEM_IDLE;
      exc_q <= 1'b0;
      cause_q <= EXC_LOAD_ACCESS;
    end else begin
      mem_state_q <= mem_state_d;
      exc_q <= exc_d;
      cause_q <= cause_d;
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
      mem_dc_q <= ex_in_dcache || ex_in_device;
      mem_pma_q <= ex_pma;
      mem_user_q <= lsu_user_i;
      mem_sysreg_q <= ex_in_sysreg;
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
  // cycle, also when it gives its port to a forced drain (both are then urgent). The bound
  // applies to initialized TCMs: while an initializer runs every request waits (doc/tcm.rst).
  localparam int unsigned LoadWaitMax = Cfg.TcmStarveLimit + 1;
  int unsigned load_wait_q;  // cycles the load from execute has not been granted

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_wait_q <= 0;
    end else if (lsu_flush_i || !tcm_init_done_i) begin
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

  // A peripheral or system-register access starts only with an empty store buffer, after
  // every older store; its port rules are checked in ib_lsu_io.
  // A denied operation performs no access, and answers an access fault in its cycle or, from
  // MEM_RESPOND, in the next.
  a_deny_no_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deny_now |-> !sb_enq_valid && !io_issue && !dc_mem_granted && lsu_rsp_o.exc);
  a_deny_answer_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deny_wait |=> (mem_state_q == MEM_RESPOND) && lsu_rsp_valid_o && lsu_rsp_o.exc);
  a_deny_no_start_next :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    deny_wait |=> !io_issue && !dc_mem_granted && !mem_granted && !sb_enq_valid);
  a_deny_kill_in_respond :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    dc_deny_kill_q |-> (mem_state_q == MEM_RESPOND));
  a_io_after_drain :
  assert property (@(posedge clk_i) disable iff (!rst_ni) io_issue |-> sb_empty && lsu_nonspec_i);

  // SC and AMO writes happen only when nothing older can trap.
  a_atomic_write_nonspec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    mem_granted && (mem_state_q == MEM_SC_WRITE) |-> lsu_nonspec_i);
  a_amo_read_nonspec :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_state_q == MEM_AMO_WAIT) && (mem_state_d == MEM_AMO_READ) |-> lsu_nonspec_i);
  // A locked read-modify-write is never abandoned between its read and its write.
  a_amo_not_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (mem_state_q == MEM_AMO_READ) || (mem_state_q == MEM_AMO_RSP) ||
    (mem_state_q == MEM_AMO_CALC) || (mem_state_q == MEM_AMO_WRITE) |-> !lsu_flush_i);
  // A store-buffer entry is committed only for a buffered store in writeback.
  a_commit_store :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sb_commit |-> !sb_empty);
`endif

endmodule
