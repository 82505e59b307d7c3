// ib_fault_pkg: register map, encodings and internal structs of the fault collector.
//
// Offsets are byte offsets inside system-register block 2 (doc/fault.rst, "Register map").
package ib_fault_pkg;

  // ---------------------------------------------------------------------------------------------
  // Register offsets (bits [11:0] of the system-register address)
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] RegStatus = 12'h000;
  localparam logic [11:0] RegCtrl = 12'h004;
  localparam logic [11:0] RegNmiEn = 12'h008;
  localparam logic [11:0] RegSafeEn = 12'h00C;
  localparam logic [11:0] RegCntCorr = 12'h010;
  localparam logic [11:0] RegCntUnc = 12'h014;
  localparam logic [11:0] RegCntFatal = 12'h018;
  localparam logic [11:0] RegCntOvf = 12'h01C;
  localparam logic [11:0] RegLogInfo = 12'h020;
  localparam logic [11:0] RegLogAddr = 12'h024;
  localparam logic [11:0] RegLogTime = 12'h028;
  localparam logic [11:0] RegLogCtrl = 12'h02C;
  localparam logic [11:0] RegTime = 12'h030;
  localparam logic [11:0] RegAxiTmoI = 12'h040;
  localparam logic [11:0] RegAxiTmoD = 12'h044;
  localparam logic [11:0] RegPpTmo = 12'h048;
  localparam logic [11:0] RegRwdtLimit = 12'h04C;
  localparam logic [11:0] RegWdtCtrl = 12'h050;
  localparam logic [11:0] RegWdtTimeout = 12'h054;
  localparam logic [11:0] RegWdtWindow = 12'h058;
  localparam logic [11:0] RegWdtRefresh = 12'h05C;
  localparam logic [11:0] RegWdtStatus = 12'h060;
  localparam logic [11:0] RegInjAxi = 12'h070;
  localparam logic [11:0] RegInjPp = 12'h074;
  localparam logic [11:0] RegInjMemCtrl = 12'h078;
  localparam logic [11:0] RegInjMemAddr = 12'h07C;
  localparam logic [11:0] RegInjMemBits = 12'h080;
  localparam logic [11:0] RegScrubIntvl = 12'h084;
  localparam logic [11:0] RegFirstInfo = 12'h090;
  localparam logic [11:0] RegFirstAddr = 12'h094;
  localparam logic [11:0] RegFirstTime = 12'h098;
  localparam logic [11:0] RegNmiAck = 12'h09C;
  localparam logic [11:0] RegEscCtrl = 12'h0A0;
  localparam logic [11:0] RegEscTimeout = 12'h0A4;
  localparam logic [11:0] RegClassThresh = 12'h0A8;
  localparam logic [11:0] RegDropCnt = 12'h0AC;
  localparam logic [11:0] RegRstReq = 12'h0B0;
  localparam logic [11:0] RegWdtBark = 12'h0B4;
  localparam logic [11:0] RegWdtLock = 12'h0B8;
  // AXI master adapters (0x0C0 to 0x0DF)
  localparam logic [11:0] RegAxiIso = 12'h0C0;
  localparam logic [11:0] RegAxiQuarI = 12'h0C4;
  localparam logic [11:0] RegAxiQuarD = 12'h0C8;
  localparam logic [11:0] RegAxiLate = 12'h0CC;
  localparam logic [11:0] RegAxiHsTmo = 12'h0D0;

  // Reset values
  // The NMI on uncorrected and fatal events (and the windowed watchdog's) is on at reset;
  // software may mask UNC and FATAL, not set them again before the next core reset.
  localparam logic [3:0] NmiEnReset = 4'b1110;
  localparam logic [2:0] SafeEnReset = 3'b100;  // FATAL
  localparam logic [15:0] AxiTmoReset = 16'd1024;
  localparam logic [15:0] PpTmoReset = 16'd256;
  localparam logic [15:0] AxiHsTmoReset = 16'd1024;
  localparam logic [23:0] WdtTimeoutReset = 24'd50_000;  // 1 ms of the 50 MHz watchdog clock
  localparam logic [23:0] EscTimeoutReset = 24'h01_0000;  // 154 us of the core clock
  localparam logic [1:0] EscCtrlReset = 2'b10;  // timer off, reset request on

  // Enable bits of NMI_EN and SAFE_EN
  localparam int unsigned EnCorr = 0;
  localparam int unsigned EnUnc = 1;
  localparam int unsigned EnFatal = 2;
  localparam int unsigned EnWdt = 3;

  // ESC_CTRL bits
  localparam int unsigned EscTmrEn = 0;
  localparam int unsigned EscRstEn = 1;

  // Event classes as indices of per-class vectors
  localparam int unsigned ClsCorr = 0;
  localparam int unsigned ClsUnc = 1;
  localparam int unsigned ClsFatal = 2;
  localparam int unsigned Classes = 3;

  // RST_REQ.CAUSE bits (register bits 8 + index)
  localparam int unsigned CauseEscTimeout = 0;
  localparam int unsigned CauseThreshCorr = 1;  // CauseThreshCorr + class index
  localparam int unsigned CauseWdtBite = 4;
  localparam int unsigned CauseSoftware = 5;
  localparam int unsigned Causes = 6;
  localparam int unsigned CauseLsb = 8;
  localparam int unsigned RstReqSwBit = 31;

  // Watchdog refresh keys, written in this order
  localparam logic [31:0] WdtKey1 = 32'h5555_AAAA;
  localparam logic [31:0] WdtKey2 = 32'hAAAA_5555;

  // ---------------------------------------------------------------------------------------------
  // Widths
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned TmoBits = 16;  // AXI and peripheral limits
  localparam int unsigned RwdtBits = 24;  // retire-watchdog limit
  localparam int unsigned WdtBits = 24;  // windowed-watchdog counter
  localparam int unsigned ScrubBits = 16;  // scrubber interval
  localparam int unsigned FaultSources = 16;  // event inputs of the collector
  localparam int unsigned EscBits = 24;  // escalation timer
  localparam int unsigned ThreshBits = 8;  // per-class accumulation threshold

  // Event inputs of the collector (doc/fault.rst, "Event sources")
  localparam int unsigned SrcItcm = 0;  // 0..3: fetch, core, AXI, scrubber
  localparam int unsigned SrcDtcm = 4;  // 4..7
  localparam int unsigned SrcIcache = 8;
  localparam int unsigned SrcDcache = 9;
  localparam int unsigned SrcLsu = 10;
  localparam int unsigned SrcAxiI = 11;
  localparam int unsigned SrcAxiD = 12;
  localparam int unsigned SrcPeriph = 13;
  localparam int unsigned SrcRetireWdt = 14;
  localparam int unsigned SrcWindowWdt = 15;

  // ---------------------------------------------------------------------------------------------
  // Encodings
  // ---------------------------------------------------------------------------------------------
  // INJ_AXI field per master
  typedef enum logic [1:0] {
    AXI_INJ_NONE   = 2'd0,
    AXI_INJ_SLVERR = 2'd1,
    AXI_INJ_DECERR = 2'd2,
    AXI_INJ_DROP   = 2'd3   // missing response: the address never reaches the port
  } axi_inj_e;

  // INJ_PP
  typedef enum logic [1:0] {
    PP_INJ_NONE    = 2'd0,
    PP_INJ_ERROR   = 2'd1,
    PP_INJ_TIMEOUT = 2'd2,
    PP_INJ_RSVD    = 2'd3   // as none
  } pp_inj_e;

  // Log entry class
  typedef enum logic [1:0] {
    CLASS_NONE        = 2'd0,
    CLASS_CORRECTED   = 2'd1,
    CLASS_UNCORRECTED = 2'd2,
    CLASS_FATAL       = 2'd3
  } fault_class_e;

  // AXI event syndrome bits
  localparam int unsigned AxiSynInjected = 2;
  localparam int unsigned AxiSynStray = 3;
  localparam int unsigned AxiSynNoAddr = 4;  // not accepted (timeout) or never sent (refused)
  localparam int unsigned AxiSynWrite = 5;  // timeout: of a write
  localparam int unsigned AxiSynWChan = 6;  // timeout: a W beat was not accepted
  localparam int unsigned AxiSynBurst = 6;  // read: RLAST early or late; write: cut by reset

  // Peripheral event syndrome
  localparam logic [1:0] PpSynTimeout = 2'd1;
  localparam logic [1:0] PpSynError = 2'd2;
  localparam int unsigned PpSynInjected = 2;
  localparam int unsigned PpSynWrite = 3;

  // Windowed-watchdog event syndrome
  localparam int unsigned WdtSynExpired = 0;  // the counter reached the bark or bite threshold
  localparam int unsigned WdtSynEarly = 1;
  localparam int unsigned WdtSynBadKey = 2;
  localparam int unsigned WdtSynBite = 3;  // fatal: the counter reached WDT_TIMEOUT

  // Memory injection targets (INJ_MEM_CTRL.TARGET)
  localparam int unsigned InjTargets = 6;
  localparam logic [2:0] InjItcm = 3'd0;
  localparam logic [2:0] InjDtcm = 3'd1;
  localparam logic [2:0] InjIcacheData = 3'd2;
  localparam logic [2:0] InjIcacheTag = 3'd3;
  localparam logic [2:0] InjDcacheData = 3'd4;
  localparam logic [2:0] InjDcacheTag = 3'd5;

  // ---------------------------------------------------------------------------------------------
  // Internal structs
  // ---------------------------------------------------------------------------------------------
  // Windowed-watchdog configuration, sent whole into the watchdog domain.
  typedef struct packed {
    logic               en;
    logic [WdtBits-1:0] timeout;  // bite threshold
    logic [WdtBits-1:0] window;
    logic [WdtBits-1:0] bark;     // 0: no bark
  } wdt_cfg_t;

  // One refresh into the watchdog domain.
  typedef struct packed {
    logic bad_key;  // wrong key: a fault
  } wdt_refresh_t;

  // One fault out of the watchdog domain.
  typedef struct packed {
    logic [3:0] syndrome;  // WdtSyn* bits
  } wdt_fault_t;

  // Control of one AXI master adapter from the registers 0x0C0 to 0x0DF.
  typedef struct packed {
    logic [TmoBits-1:0] hs_limit;      // AXI_HS_TMO
    logic               iso_release;   // pulse: AXI_ISO written with this master's bit
    logic [15:0]        quar_release;  // pulse: AXI_QUAR_x written, bits to release
    logic               late_clear;    // pulse: AXI_LATE written
  } axi_mst_ctrl_t;

  // State of one AXI master adapter shown in those registers.
  typedef struct packed {
    logic        iso;    // isolated
    logic        held;   // an address or a W beat is presented and not accepted
    logic [15:0] quar;   // quarantined pin IDs
    logic [15:0] late;   // late responses dropped, saturating
  } axi_mst_status_t;

  // One stored log entry.
  typedef struct packed {
    fault_class_e           cls;
    ib_if_pkg::ib_err_src_e src;
    logic [31:0]            addr;
    logic [6:0]             syndrome;
    logic [1:0]             way;
    logic [3:0]             id;
    logic [3:0]             be;
    logic                   master;
    logic [31:0]            time_stamp;
  } log_entry_t;

  // Class of an event: the highest flag set.
  function automatic fault_class_e event_class(logic fatal, logic uncorrected, logic corrected);
    if (fatal) return CLASS_FATAL;
    if (uncorrected) return CLASS_UNCORRECTED;
    if (corrected) return CLASS_CORRECTED;
    return CLASS_NONE;
  endfunction

endpackage
