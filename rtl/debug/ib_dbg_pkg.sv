// ib_dbg_pkg: register map of the debug module, the words of its clock-domain crossings and
// the debug CSRs of the core (doc/debug.rst).
package ib_dbg_pkg;

  // ---------------------------------------------------------------------------------------------
  // APB4 register addresses: the External Debug Support DMI register number times four
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] DbgAddrData0 = 12'h010;
  localparam logic [11:0] DbgAddrData1 = 12'h014;
  localparam logic [11:0] DbgAddrDmcontrol = 12'h040;
  localparam logic [11:0] DbgAddrDmstatus = 12'h044;
  localparam logic [11:0] DbgAddrHartinfo = 12'h048;
  localparam logic [11:0] DbgAddrAbstractcs = 12'h058;
  localparam logic [11:0] DbgAddrCommand = 12'h05C;
  localparam logic [11:0] DbgAddrSbcs = 12'h0E0;
  localparam logic [11:0] DbgAddrSbaddress0 = 12'h0E4;
  localparam logic [11:0] DbgAddrSbdata0 = 12'h0F0;
  localparam logic [11:0] DbgAddrHaltsum0 = 12'h100;

  // dmcontrol bits
  localparam int unsigned DmcHaltreq = 31;
  localparam int unsigned DmcResumereq = 30;
  localparam int unsigned DmcAckhavereset = 28;
  localparam int unsigned DmcSetresethaltreq = 3;
  localparam int unsigned DmcClrresethaltreq = 2;
  localparam int unsigned DmcNdmreset = 1;
  localparam int unsigned DmcDmactive = 0;

  // dmstatus constant fields
  localparam logic [3:0] DmVersion = 4'd3;  // External Debug Support 1.0
  localparam int unsigned DmsAllhavereset = 19;
  localparam int unsigned DmsAnyhavereset = 18;
  localparam int unsigned DmsAllresumeack = 17;
  localparam int unsigned DmsAnyresumeack = 16;
  localparam int unsigned DmsAllunavail = 13;
  localparam int unsigned DmsAnyunavail = 12;
  localparam int unsigned DmsAllrunning = 11;
  localparam int unsigned DmsAnyrunning = 10;
  localparam int unsigned DmsAllhalted = 9;
  localparam int unsigned DmsAnyhalted = 8;
  localparam int unsigned DmsAuthenticated = 7;
  localparam int unsigned DmsAuthbusy = 6;
  localparam int unsigned DmsHasresethaltreq = 5;

  // abstractcs
  localparam logic [3:0] DataCount = 4'd2;
  localparam int unsigned AcsBusy = 12;

  // abstract command (Access Register)
  localparam logic [7:0] CmdTypeAccessReg = 8'd0;
  localparam logic [2:0] AarSize32 = 3'd2;
  localparam logic [15:0] RegnoGprFirst = 16'h1000;
  localparam logic [15:0] RegnoGprLast = 16'h101F;
  localparam logic [15:0] RegnoCsrLast = 16'h0FFF;

  typedef enum logic [2:0] {
    CMDERR_NONE = 3'd0,
    CMDERR_BUSY = 3'd1,
    CMDERR_NOT_SUPPORTED = 3'd2,
    CMDERR_EXCEPTION = 3'd3,
    CMDERR_HALT_RESUME = 3'd4
  } cmderr_e;

  // sbcs
  localparam logic [2:0] SbVersion = 3'd1;
  localparam logic [6:0] SbAsize = 7'd32;
  localparam int unsigned SbcsBusyerror = 22;
  localparam int unsigned SbcsBusy = 21;
  localparam int unsigned SbcsReadonaddr = 20;
  localparam int unsigned SbcsAccessLsb = 17;
  localparam int unsigned SbcsAutoincrement = 16;
  localparam int unsigned SbcsReadondata = 15;
  localparam int unsigned SbcsErrorLsb = 12;

  typedef enum logic [2:0] {
    SBERR_NONE = 3'd0,
    SBERR_BAD_ADDRESS = 3'd2,
    SBERR_ALIGNMENT = 3'd3,
    SBERR_SIZE = 3'd4,
    SBERR_OTHER = 3'd7
  } sberror_e;

  // ---------------------------------------------------------------------------------------------
  // Crossing words between the debug domain and the core domain
  // ---------------------------------------------------------------------------------------------
  // Operation tag: counts operations and survives a debug reset (doc/debug.rst), so that an
  // answer still in flight from before a debug or module reset never matches a later operation.
  localparam int unsigned OpTagWidth = 3;
  typedef logic [OpTagWidth-1:0] op_tag_t;

  typedef struct packed {
    op_tag_t                tag;      // counts per operation; the answer carries it back
    logic                   is_mem;   // system-bus access, else abstract register access
    logic                   we;
    logic                   is_csr;   // register access: CSR (addr[11:0]), else GPR (addr[4:0])
    ib_if_pkg::ib_size_e    size;     // memory access size
    logic [31:0]            addr;
    logic [31:0]            wdata;
  } dbg_cdc_req_t;

  // Outcome of an operation in the core domain
  typedef enum logic [1:0] {
    DBG_RESULT_OK = 2'd0,
    DBG_RESULT_NOT_HALTED = 2'd1,
    DBG_RESULT_FAULT = 2'd2    // no such register, read-only CSR written, or access fault
  } dbg_result_e;

  typedef struct packed {
    op_tag_t     tag;                 // the tag of the operation answered
    logic [31:0] rdata;
    dbg_result_e result;
  } dbg_cdc_rsp_t;

  // Run-control status of the core, one word through a handshake crossing, so that the debug
  // domain never sees a mix of two states (halted and running at once, or neither while out
  // of reset), and sees the end of a resume in the same word as the state after it.
  typedef struct packed {
    logic halted;
    logic running;
    logic resumed;                    // toggles each time the core leaves debug mode
  } dbg_cdc_status_t;

  // ---------------------------------------------------------------------------------------------
  // Debug CSRs of the core
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] CsrDcsr = 12'h7B0;
  localparam logic [11:0] CsrDpc = 12'h7B1;
  localparam logic [11:0] CsrDscratch0 = 12'h7B2;
  localparam logic [11:0] CsrDscratch1 = 12'h7B3;
  localparam logic [11:0] CsrTselect = 12'h7A0;
  localparam logic [11:0] CsrTdata1 = 12'h7A1;
  localparam logic [11:0] CsrTdata2 = 12'h7A2;
  localparam logic [11:0] CsrTdata3 = 12'h7A3;
  localparam logic [11:0] CsrTinfo = 12'h7A4;

  localparam logic [3:0] DcsrDebugver = 4'd4;
  localparam int unsigned DcsrEbreakm = 15;
  localparam int unsigned DcsrEbreaku = 12;
  localparam int unsigned DcsrStepie = 11;
  localparam int unsigned DcsrStopcount = 10;
  localparam int unsigned DcsrStoptime = 9;
  localparam int unsigned DcsrCauseLsb = 6;
  localparam int unsigned DcsrNmip = 3;
  localparam int unsigned DcsrStep = 2;

  // dcsr.cause
  typedef enum logic [2:0] {
    DBG_CAUSE_EBREAK = 3'd1,
    DBG_CAUSE_TRIGGER = 3'd2,
    DBG_CAUSE_HALTREQ = 3'd3,
    DBG_CAUSE_STEP = 3'd4,
    DBG_CAUSE_RESETHALTREQ = 3'd5
  } dbg_cause_e;

  // Trigger CSR constants (mcontrol6)
  localparam logic [3:0] TrigTypeMcontrol6 = 4'd6;
  localparam logic [31:0] TinfoValue = 32'h0100_0040;

endpackage
