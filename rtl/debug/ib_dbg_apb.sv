// ib_dbg_apb: APB4 completer and registers of the debug module, debug clock domain.
//
// Registers (doc/debug.rst): data0/1, dmcontrol, dmstatus, hartinfo, abstractcs, command,
// sbcs, sbaddress0, sbdata0, haltsum0. The core state arrives synchronized as one word
// (halted_i, running_i, resumed_i: toggles per resume) and alive_i; the run-control requests
// leave as levels (haltreq_o, resethaltreq_o, ndmreset_o) and a pulse (resume_o). An abstract
// command or a system-bus access is one operation in the core domain: op_valid_o/op_ready_i
// (held until taken) and one answer rsp_valid_i (always taken). One operation at a time; each
// carries the next value of a tag counter that a debug reset does not reset (tag_rst_ni), and
// an answer whose tag is not the pending operation's (the late answer of an operation that a
// core, debug or module reset ended) is dropped. A module reset (dmactive 0) abandons the
// pending operation. A resume request ends when the status word shows the core resumed, or
// the core is in reset (alive_i low). locked_i (debug disabled, or not authenticated) holds
// the module in its reset state and refuses every access but a read of dmstatus.
// APB4: PREADY high in the first access cycle, except for a transfer that starts an
// operation: it waits until the answer, at most WaitLimit access cycles, then completes and
// the operation stays busy. PSLVERR: unmapped address, partial PSTRB on a write, an access
// while dmactive is 0 (except to dmcontrol), an access while locked (except a dmstatus read),
// a refused or failed operation, data0/1 accessed while a command is busy. PPROT unused.
// Latency: a register access completes in its first access cycle. Handshakes: APB4, op
// valid/ready.
module ib_dbg_apb #(
  parameter type         apb_req_t = ib_if_pkg::ib_apb_req_t,
  parameter type         apb_rsp_t = ib_if_pkg::ib_apb_rsp_t,
  parameter type         op_req_t = ib_dbg_pkg::dbg_cdc_req_t,
  parameter type         op_rsp_t = ib_dbg_pkg::dbg_cdc_rsp_t,
  parameter int unsigned WaitLimit = 12
) (
  // Clock and reset (debug domain)
  input  logic     clk_i,
  input  logic     rst_ni,
  input  logic     tag_rst_ni,     // reset of the operation tag only: power-on reset
  // APB4 completer
  input  apb_req_t apb_req_i,
  output apb_rsp_t apb_rsp_o,
  // Core state, synchronized into this domain
  input  logic     halted_i,
  input  logic     running_i,
  input  logic     alive_i,        // the core domain is out of reset
  input  logic     resumed_i,      // toggles when the core leaves debug mode
  input  logic     locked_i,       // debug disabled or not authenticated (synchronized)
  // Run control towards the core domain
  output logic     haltreq_o,
  output logic     resethaltreq_o,
  output logic     ndmreset_o,
  output logic     resume_o,       // pulse
  // Operation towards the core domain and its answer
  output logic     op_valid_o,
  input  logic     op_ready_i,
  output op_req_t  op_o,
  input  logic     rsp_valid_i,
  input  op_rsp_t  rsp_i
);
  import ib_if_pkg::*;
  import ib_dbg_pkg::*;

  if (WaitLimit < 3 || WaitLimit > 255) begin : g_bad_wait_limit
    $fatal(1, "ib_dbg_apb: WaitLimit must be 3..255, is %0d", WaitLimit);
  end

  localparam logic [3:0] FullStrobe = 4'b1111;
  localparam logic [2:0] SbAccessMax = 3'd2;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic        dmactive_q;
  logic        ndmreset_q;
  logic        haltreq_q;
  logic        resethaltreq_q;
  logic        havereset_q;
  logic        resumeack_q;
  logic        resume_wait_q;
  logic        resume_tgl_q;  // resumed_i when the resume request was made
  logic [31:0] data0_q;
  logic [31:0] data1_q;
  cmderr_e     cmderr_q;
  logic        sbreadonaddr_q;
  logic [2:0]  sbaccess_q;
  logic        sbautoinc_q;
  logic        sbreadondata_q;
  sberror_e    sberror_q;
  logic        sbbusyerror_q;
  logic [31:0] sbaddress_q;
  logic [31:0] sbdata_q;
  // Operation in the core domain
  logic        op_pending_q;
  logic        op_launch_q;
  logic        op_is_sb_q;
  op_req_t     op_q;
  logic        op_fail_q;     // the last operation ended with an error
  op_tag_t     op_tag_q;      // tag of the last operation started
  // APB transfer that waits for an operation
  logic        acc_wait_q;
  logic [7:0]  wait_cnt_q;
  logic [31:0] prdata_q;

  // ---------------------------------------------------------------------------------------------
  // Transfer decode (first access cycle)
  // ---------------------------------------------------------------------------------------------
  logic        access;
  logic        acc_first;
  logic        wr;
  logic        rd;
  logic [11:0] addr;
  logic [31:0] wdata;
  logic        known;

  assign access = apb_req_i.psel && apb_req_i.penable;
  assign acc_first = access && !acc_wait_q;
  assign wr = acc_first && apb_req_i.pwrite;
  assign rd = acc_first && !apb_req_i.pwrite;
  assign addr = {apb_req_i.paddr[11:2], 2'b00};
  assign wdata = apb_req_i.pwdata;

  always_comb begin
    unique case (addr)
      DbgAddrData0, DbgAddrData1, DbgAddrDmcontrol, DbgAddrDmstatus, DbgAddrHartinfo,
      DbgAddrAbstractcs, DbgAddrCommand, DbgAddrSbcs, DbgAddrSbaddress0, DbgAddrSbdata0,
      DbgAddrHaltsum0:
      known = 1'b1;
      default: known = 1'b0;
    endcase
  end

  // Transfers refused before any register is looked at
  logic base_err;
  logic ok_wr;
  logic ok_rd;

  // dmcontrol is read and written whatever dmactive (a debugger's first access); while locked
  // (dmactive is then 0) only dmstatus is read.
  logic dmstatus_rd;

  assign dmstatus_rd = !apb_req_i.pwrite && (addr == DbgAddrDmstatus);
  assign base_err = !known || (apb_req_i.pwrite && (apb_req_i.pstrb != FullStrobe)) ||
                    (locked_i ? !dmstatus_rd : (!dmactive_q && (addr != DbgAddrDmcontrol)));
  assign ok_wr = wr && !base_err;
  assign ok_rd = rd && !base_err;

  // ---------------------------------------------------------------------------------------------
  // Abstract command decode
  // ---------------------------------------------------------------------------------------------
  logic        op_busy;        // an operation is pending or still waits for the crossing
  logic        cmd_wr;
  logic        cmd_unsupported;
  logic        cmd_gpr;
  logic        cmd_csr;
  logic        cmd_start;
  logic        cmd_refused;    // the write gets PSLVERR without starting
  cmderr_e     cmd_err;        // error code to record when refused
  logic [15:0] regno;

  logic        cmd_busy;       // abstractcs.busy
  logic        data_busy_acc;  // data0/1 accessed, or abstractcs written, while cmd_busy

  assign op_busy = op_pending_q || op_launch_q;
  assign cmd_busy = op_busy && !op_is_sb_q;
  assign data_busy_acc = cmd_busy && ((ok_wr || ok_rd) && ((addr == DbgAddrData0) ||
                         (addr == DbgAddrData1)) || (ok_wr && (addr == DbgAddrAbstractcs)));
  assign cmd_wr = ok_wr && (addr == DbgAddrCommand);
  assign regno = wdata[15:0];
  assign cmd_unsupported = (wdata[31:24] != CmdTypeAccessReg) || (wdata[22:20] != AarSize32) ||
                           wdata[19] || wdata[18];
  assign cmd_gpr = (regno >= RegnoGprFirst) && (regno <= RegnoGprLast);
  assign cmd_csr = (regno <= RegnoCsrLast);

  always_comb begin
    cmd_start = 1'b0;
    cmd_refused = 1'b1;
    cmd_err = CMDERR_NONE;
    if (op_busy) begin
      cmd_err = CMDERR_BUSY;
    end else if (cmderr_q != CMDERR_NONE) begin
      cmd_err = cmderr_q;
    end else if (cmd_unsupported) begin
      cmd_err = CMDERR_NOT_SUPPORTED;
    end else if (!wdata[17]) begin
      cmd_refused = 1'b0;  // no transfer: succeeds at once
    end else if (!cmd_gpr && !cmd_csr) begin
      cmd_err = CMDERR_EXCEPTION;
    end else if (!alive_i) begin
      cmd_err = CMDERR_HALT_RESUME;
    end else begin
      cmd_refused = 1'b0;
      cmd_start = cmd_wr;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // System-bus access decode
  // ---------------------------------------------------------------------------------------------
  logic        sb_trigger;     // this transfer asks for a bus access
  logic        sb_we;
  logic [31:0] sb_addr;
  logic        sb_start;
  logic        sb_refused;
  logic        sb_set_busyerror;
  sberror_e    sb_err;
  logic        sb_misaligned;

  assign sb_we = (addr == DbgAddrSbdata0) && apb_req_i.pwrite;
  assign sb_addr = ((addr == DbgAddrSbaddress0) && apb_req_i.pwrite) ? wdata : sbaddress_q;
  assign sb_trigger = (ok_wr && (addr == DbgAddrSbdata0)) ||
                      (ok_wr && (addr == DbgAddrSbaddress0) && sbreadonaddr_q) ||
                      (ok_rd && (addr == DbgAddrSbdata0) && sbreadondata_q);
  assign sb_misaligned = ((sbaccess_q == 3'd1) && sb_addr[0]) ||
                         ((sbaccess_q == 3'd2) && (sb_addr[1:0] != 2'b00));

  always_comb begin
    sb_start = 1'b0;
    sb_refused = 1'b0;
    sb_set_busyerror = 1'b0;
    sb_err = SBERR_NONE;
    if ((ok_wr && ((addr == DbgAddrSbdata0) || (addr == DbgAddrSbaddress0)) ||
         (ok_rd && (addr == DbgAddrSbdata0))) && op_busy) begin
      sb_refused = 1'b1;
      sb_set_busyerror = 1'b1;
    end else if (sb_trigger) begin
      sb_refused = 1'b1;
      if ((sberror_q != SBERR_NONE) || sbbusyerror_q) begin
        sb_err = sberror_q;
      end else if (sbaccess_q > SbAccessMax) begin
        sb_err = SBERR_SIZE;
      end else if (sb_misaligned) begin
        sb_err = SBERR_ALIGNMENT;
      end else if (!alive_i) begin
        sb_err = SBERR_OTHER;
      end else begin
        sb_refused = 1'b0;
        sb_start = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Operation engine
  // ---------------------------------------------------------------------------------------------
  logic    op_start;
  logic    op_done;        // answer arrived, or the core domain went into reset
  logic    op_ok;
  op_req_t op_d;

  assign op_start = cmd_start || sb_start;
  logic rsp_match;

  assign rsp_match = rsp_valid_i && (rsp_i.tag == op_tag_q);
  logic dm_clear;  // module reset: dmactive written 0, or locked
  assign op_done = op_pending_q && (rsp_match || !alive_i);
  assign op_ok = rsp_match && alive_i && (rsp_i.result == DBG_RESULT_OK);

  always_comb begin
    op_d = '0;
    op_d.tag = op_tag_q + op_tag_t'(1);
    if (cmd_start) begin
      op_d.is_mem = 1'b0;
      op_d.we = wdata[16];
      op_d.is_csr = !cmd_gpr;
      op_d.addr = {20'd0, regno[11:0]};
      op_d.wdata = data0_q;
    end else begin
      op_d.is_mem = 1'b1;
      op_d.we = sb_we;
      op_d.size = ib_size_e'(sbaccess_q[1:0]);
      op_d.addr = sb_addr;
      op_d.wdata = wdata;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_pending_q <= 1'b0;
      op_launch_q <= 1'b0;
      op_is_sb_q <= 1'b0;
      op_fail_q <= 1'b0;
    end else begin
      if (op_start) begin
        op_pending_q <= 1'b1;
        op_launch_q <= 1'b1;
        op_is_sb_q <= sb_start;
      end else begin
        // An operation that a core reset ends is withdrawn if it has not crossed yet; the
        // reset-tolerant crossing drops one that is crossing. A module reset abandons the
        // pending operation: its answer will match no tag. A request still offered to the
        // crossing stays offered until taken (the handshake is never cut).
        if (op_done) begin
          op_pending_q <= 1'b0;
          op_launch_q <= 1'b0;
          op_fail_q <= !op_ok;
        end else begin
          if (dm_clear) begin
            op_pending_q <= 1'b0;
            op_fail_q <= 1'b0;
          end
          if (op_valid_o && op_ready_i) begin
            op_launch_q <= 1'b0;
          end
        end
      end
    end
  end

  // The tag lives on the power-on reset: after a debug reset the next operation's tag still
  // differs from that of an operation whose answer may be in flight.
  always_ff @(posedge clk_i or negedge tag_rst_ni) begin
    if (!tag_rst_ni) begin
      op_tag_q <= '0;
    end else if (op_start) begin
      op_tag_q <= op_tag_q + op_tag_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_start) begin
      op_q <= op_d;
    end
  end

  assign op_valid_o = op_launch_q;
  assign op_o = op_q;

  // ---------------------------------------------------------------------------------------------
  // APB4 response
  // ---------------------------------------------------------------------------------------------
  logic [31:0] dmcontrol_val;
  logic [31:0] dmstatus_val;
  logic [31:0] abstractcs_val;
  logic [31:0] sbcs_val;
  logic [31:0] read_val;
  logic        imm_err;
  logic        wait_done;

  always_comb begin
    dmcontrol_val = '0;
    dmcontrol_val[DmcNdmreset] = ndmreset_q;
    dmcontrol_val[DmcDmactive] = dmactive_q;
    dmstatus_val = '0;
    dmstatus_val[DmsAllhavereset] = havereset_q;
    dmstatus_val[DmsAnyhavereset] = havereset_q;
    dmstatus_val[DmsAllresumeack] = resumeack_q;
    dmstatus_val[DmsAnyresumeack] = resumeack_q;
    dmstatus_val[DmsAllunavail] = !alive_i;
    dmstatus_val[DmsAnyunavail] = !alive_i;
    dmstatus_val[DmsAllrunning] = running_i;
    dmstatus_val[DmsAnyrunning] = running_i;
    dmstatus_val[DmsAllhalted] = halted_i;
    dmstatus_val[DmsAnyhalted] = halted_i;
    dmstatus_val[DmsAuthenticated] = !locked_i;
    dmstatus_val[DmsHasresethaltreq] = 1'b1;
    dmstatus_val[3:0] = DmVersion;
    abstractcs_val = '0;
    abstractcs_val[AcsBusy] = cmd_busy;
    abstractcs_val[10:8] = cmderr_q;
    abstractcs_val[3:0] = DataCount;
    sbcs_val = '0;
    sbcs_val[31:29] = SbVersion;
    sbcs_val[SbcsBusyerror] = sbbusyerror_q;
    sbcs_val[SbcsBusy] = op_busy && op_is_sb_q;
    sbcs_val[SbcsReadonaddr] = sbreadonaddr_q;
    sbcs_val[SbcsAccessLsb+:3] = sbaccess_q;
    sbcs_val[SbcsAutoincrement] = sbautoinc_q;
    sbcs_val[SbcsReadondata] = sbreadondata_q;
    sbcs_val[SbcsErrorLsb+:3] = sberror_q;
    sbcs_val[11:5] = SbAsize;
    sbcs_val[2:0] = 3'b111;
  end

  always_comb begin
    unique case (addr)
      DbgAddrData0: read_val = data0_q;
      DbgAddrData1: read_val = data1_q;
      DbgAddrDmcontrol: read_val = dmcontrol_val;
      DbgAddrDmstatus: read_val = dmstatus_val;
      DbgAddrAbstractcs: read_val = abstractcs_val;
      DbgAddrSbcs: read_val = sbcs_val;
      DbgAddrSbaddress0: read_val = sbaddress_q;
      DbgAddrSbdata0: read_val = sbdata_q;
      DbgAddrHaltsum0: read_val = {31'd0, halted_i};
      default: read_val = '0;
    endcase
  end

  assign imm_err = base_err || (cmd_wr && cmd_refused) || sb_refused || data_busy_acc;
  assign wait_done = !op_pending_q || (wait_cnt_q == 8'(WaitLimit - 2));

  always_comb begin
    apb_rsp_o.pready = 1'b1;
    apb_rsp_o.pslverr = 1'b0;
    apb_rsp_o.prdata = read_val;
    if (acc_wait_q) begin
      apb_rsp_o.pready = wait_done;
      apb_rsp_o.pslverr = !op_pending_q && op_fail_q;
      apb_rsp_o.prdata = prdata_q;
    end else if (acc_first) begin
      apb_rsp_o.pready = !op_start;
      apb_rsp_o.pslverr = imm_err;
    end
    if (!rd && !(acc_wait_q && !apb_req_i.pwrite)) begin
      apb_rsp_o.prdata = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_wait_q <= 1'b0;
      wait_cnt_q <= '0;
    end else begin
      if (acc_first && op_start) begin
        acc_wait_q <= 1'b1;
        wait_cnt_q <= '0;
      end else if (acc_wait_q && wait_done) begin
        acc_wait_q <= 1'b0;
      end else if (acc_wait_q) begin
        wait_cnt_q <= wait_cnt_q + 8'd1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_first) begin
      prdata_q <= read_val;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Run control
  // ---------------------------------------------------------------------------------------------
  logic dmc_wr;
  logic resume_go;

  assign dmc_wr = ok_wr && (addr == DbgAddrDmcontrol);
  assign dm_clear = (dmc_wr && !wdata[DmcDmactive]) || locked_i;
  assign resume_go = dmc_wr && dmactive_q && wdata[DmcDmactive] && wdata[DmcResumereq] &&
                     !wdata[DmcHaltreq] && halted_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dmactive_q <= 1'b0;
      ndmreset_q <= 1'b0;
      haltreq_q <= 1'b0;
      resethaltreq_q <= 1'b0;
      resumeack_q <= 1'b0;
      resume_wait_q <= 1'b0;
      resume_tgl_q <= 1'b0;
    end else if (dm_clear) begin
      dmactive_q <= 1'b0;
      ndmreset_q <= 1'b0;
      haltreq_q <= 1'b0;
      resethaltreq_q <= 1'b0;
      resumeack_q <= 1'b0;
      resume_wait_q <= 1'b0;
    end else if (dmc_wr && !dmactive_q) begin
      dmactive_q <= 1'b1;
    end else begin
      if (dmc_wr) begin
        ndmreset_q <= wdata[DmcNdmreset];
        haltreq_q <= wdata[DmcHaltreq];
        if (wdata[DmcSetresethaltreq]) begin
          resethaltreq_q <= 1'b1;
        end else if (wdata[DmcClrresethaltreq]) begin
          resethaltreq_q <= 1'b0;
        end
      end
      if (resume_go) begin
        resumeack_q <= 1'b0;
        resume_wait_q <= 1'b1;
        resume_tgl_q <= resumed_i;
      end else if (resume_wait_q && ((resumed_i != resume_tgl_q) || !alive_i)) begin
        // A core reset also takes the core out of debug mode; the resume crossing drops a
        // resume that the reset met, so the request ends here.
        resumeack_q <= 1'b1;
        resume_wait_q <= 1'b0;
      end
    end
  end

  // havereset: set while the core domain is in reset, and by a debug reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      havereset_q <= 1'b1;
    end else if (!alive_i) begin
      havereset_q <= 1'b1;
    end else if (dmc_wr && dmactive_q && wdata[DmcAckhavereset]) begin
      havereset_q <= 1'b0;
    end
  end

  assign haltreq_o = haltreq_q;
  assign resethaltreq_o = resethaltreq_q;
  assign ndmreset_o = ndmreset_q;
  assign resume_o = resume_go;

  // ---------------------------------------------------------------------------------------------
  // Abstract-command registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data0_q <= '0;
      data1_q <= '0;
      cmderr_q <= CMDERR_NONE;
    end else if (dm_clear) begin
      data0_q <= '0;
      data1_q <= '0;
      cmderr_q <= CMDERR_NONE;
    end else begin
      if (ok_wr && (addr == DbgAddrData0) && !cmd_busy) begin
        data0_q <= wdata;
      end else if (op_done && !op_is_sb_q && op_ok && !op_q.we) begin
        data0_q <= rsp_i.rdata;
      end
      if (ok_wr && (addr == DbgAddrData1) && !cmd_busy) begin
        data1_q <= wdata;
      end
      if (cmd_wr && cmd_refused && (cmderr_q == CMDERR_NONE)) begin
        cmderr_q <= cmd_err;
      end else if (op_done && !op_is_sb_q && !op_ok) begin
        cmderr_q <= (alive_i && (rsp_i.result == DBG_RESULT_FAULT)) ? CMDERR_EXCEPTION :
                    CMDERR_HALT_RESUME;
      end else if (data_busy_acc) begin
        if (cmderr_q == CMDERR_NONE) cmderr_q <= CMDERR_BUSY;
      end else if (ok_wr && (addr == DbgAddrAbstractcs)) begin
        cmderr_q <= cmderr_e'(cmderr_q & ~wdata[10:8]);
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // System-bus registers
  // ---------------------------------------------------------------------------------------------
  logic        sbcs_wr;
  logic [31:0] sb_incr;

  assign sbcs_wr = ok_wr && (addr == DbgAddrSbcs);
  assign sb_incr = 32'd1 << sbaccess_q[1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sbreadonaddr_q <= 1'b0;
      sbaccess_q <= 3'd2;
      sbautoinc_q <= 1'b0;
      sbreadondata_q <= 1'b0;
      sberror_q <= SBERR_NONE;
      sbbusyerror_q <= 1'b0;
      sbaddress_q <= '0;
      sbdata_q <= '0;
    end else if (dm_clear) begin
      sbreadonaddr_q <= 1'b0;
      sbaccess_q <= 3'd2;
      sbautoinc_q <= 1'b0;
      sbreadondata_q <= 1'b0;
      sberror_q <= SBERR_NONE;
      sbbusyerror_q <= 1'b0;
      sbaddress_q <= '0;
      sbdata_q <= '0;
    end else begin
      if (sbcs_wr) begin
        sbreadonaddr_q <= wdata[SbcsReadonaddr];
        sbaccess_q <= wdata[SbcsAccessLsb+:3];
        sbautoinc_q <= wdata[SbcsAutoincrement];
        sbreadondata_q <= wdata[SbcsReadondata];
      end
      if (sb_set_busyerror) begin
        sbbusyerror_q <= 1'b1;
      end else if (sbcs_wr && wdata[SbcsBusyerror]) begin
        sbbusyerror_q <= 1'b0;
      end
      if (sb_refused && (sb_err != SBERR_NONE) && (sberror_q == SBERR_NONE)) begin
        sberror_q <= sb_err;
      end else if (op_done && op_is_sb_q && !op_ok) begin
        sberror_q <= (alive_i && (rsp_i.result == DBG_RESULT_FAULT)) ? SBERR_BAD_ADDRESS :
                     SBERR_OTHER;
      end else if (sbcs_wr) begin
        sberror_q <= sberror_e'(sberror_q & ~wdata[SbcsErrorLsb+:3]);
      end
      if (ok_wr && (addr == DbgAddrSbaddress0) && !op_busy) begin
        sbaddress_q <= wdata;
      end else if (op_done && op_is_sb_q && op_ok && sbautoinc_q) begin
        sbaddress_q <= op_q.addr + sb_incr;
      end
      if (ok_wr && (addr == DbgAddrSbdata0) && !op_busy) begin
        sbdata_q <= wdata;
      end else if (op_done && op_is_sb_q && op_ok && !op_q.we) begin
        sbdata_q <= rsp_i.rdata;
      end
    end
  end

  logic unused_apb;
  assign unused_apb = ^{apb_req_i.pprot, apb_req_i.paddr[1:0]};

`ifndef SYNTHESIS
  a_op_valid_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid_o && !op_ready_i && alive_i |=> !alive_i || (op_valid_o && $stable(
    op_o
  )))
  else $error("ib_dbg_apb: operation withdrawn or changed before it was taken");
  a_one_op :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_start |-> !op_busy)
  else $error("ib_dbg_apb: operation started while one is pending");
  a_apb_setup :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable)
  else $error("ib_dbg_apb: APB setup phase not followed by the access phase");
  a_apb_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    access && !apb_rsp_o.pready |=> access && $stable(
    apb_req_i.paddr
  ) && $stable(
    apb_req_i.pwrite
  ) && $stable(
    apb_req_i.pwdata
  ))
  else $error("ib_dbg_apb: APB access phase changed while PREADY was low");
`endif

endmodule
