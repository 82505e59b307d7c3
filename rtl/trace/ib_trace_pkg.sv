// ib_trace_pkg: definitions of the instruction trace encoder (RISC-V Efficient Trace, branch
// trace) and its trace buffer (doc/trace.rst).
//
// The encoder parameters of the Efficient Trace specification ("Parameters and discovery")
// that a decoder needs are fixed here; the register map is the RISC-V trace control
// interface's (doc/registers.rst, "Trace").
package ib_trace_pkg;

  // ---------------------------------------------------------------------------------------------
  // Encoder parameters (Efficient Trace): a decoder is configured with these values
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned IaddressWidth = 32;  // iaddress_width_p
  localparam int unsigned IaddressLsb = 1;  // iaddress_lsb_p: compressed instructions
  localparam int unsigned EcauseWidth = 6;  // ecause_width_p
  localparam int unsigned PrivWidth = 2;  // privilege_width_p
  localparam int unsigned TimeWidth = 64;  // time_width_p (notime_p = 0): mtime
  localparam int unsigned AddrBits = IaddressWidth - IaddressLsb;  // address field, 31 bits
  localparam int unsigned BranchMapBits = 31;  // the longest branch map of format 1

  // ---------------------------------------------------------------------------------------------
  // te_inst formats and subformats, qual_status (Efficient Trace, "Instruction trace payload")
  // ---------------------------------------------------------------------------------------------
  localparam logic [1:0] FmtBranch = 2'd1;  // format 1: branch map, differential address
  localparam logic [1:0] FmtAddr = 2'd2;  // format 2: differential address only
  localparam logic [1:0] FmtSync = 2'd3;  // format 3: synchronization
  localparam logic [1:0] SubStart = 2'd0;  // format 3 subformat 0: start of tracing
  localparam logic [1:0] SubTrap = 2'd1;  // format 3 subformat 1: trap
  localparam logic [1:0] SubSupport = 2'd3;  // format 3 subformat 3: support
  localparam logic [1:0] QualNoChange = 2'd0;  // qual_status: no change
  localparam logic [1:0] QualEndedRep = 2'd1;  // qual_status: ended, last instruction reported
  localparam logic [1:0] QualTraceLost = 2'd2;  // qual_status: packets were lost

  // Longest payload: format 3 subformat 1 with tval (143 bits), rounded up to whole bytes.
  localparam int unsigned PayloadBits = 144;
  localparam int unsigned PayloadBytes = PayloadBits / 8;  // 18
  localparam int unsigned PacketBytes = PayloadBytes + 1;  // encapsulation header + payload
  localparam int unsigned LenBits = 5;  // byte count of a packet, 1..19

  // ---------------------------------------------------------------------------------------------
  // Instruction types as the encoder sees them (decoded from the retired instruction bits)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    ItypeOther  = 2'd0,  // no control transfer, or one the decoder infers (jal, c.j, c.jal)
    ItypeBranch = 2'd1,  // conditional branch
    ItypeUpdisc = 2'd2   // uninferable discontinuity: jalr, c.jr, c.jalr, mret, mnret, dret
  } itype_e;

  // One element of the retirement stream: a retired instruction, or a trap taken before the
  // instruction at pc (a synchronous exception of that instruction, or an interrupt).
  typedef struct packed {
    logic        valid;
    logic        trap;       // trap record (exception or interrupt), no instruction retired
    logic        irq;        // the trap is an interrupt (or the NMI)
    logic [31:0] pc;         // instruction address; for a trap, the address it was taken at
    logic [31:0] npc;        // address of the next instruction in sequence (pc + 2 or 4)
    itype_e      itype;
    logic        rvc;        // 16-bit instruction
    logic [1:0]  priv;       // privilege the instruction ran in (trap: interrupted)
    logic [EcauseWidth-1:0] cause;
    logic [31:0] tval;
    logic        qualified;  // passes the filters while tracing is enabled
  } trace_elem_t;

  // One te_inst packet, before it is serialized (fields of the Efficient Trace payload).
  typedef struct packed {
    logic [1:0]             format;
    logic [1:0]             subformat;   // format 3
    logic                   branch;      // format 3: 0 if the instruction is a taken branch
    logic [PrivWidth-1:0]   priv;        // format 3
    logic [TimeWidth-1:0]   time_stamp;  // format 3 subformats 0 and 1: mtime
    logic                   irq;         // format 3 subformat 1: interrupt
    logic                   thaddr;      // format 3 subformat 1: address is the handler's
    logic [EcauseWidth-1:0] ecause;      // format 3 subformat 1
    logic [31:0]            tval;        // format 3 subformat 1, exceptions only
    logic [31:0]            address;     // formats 3: full; formats 1, 2: differential
    logic [4:0]             branches;    // format 1: branch count (0: 31, no address)
    logic [BranchMapBits-1:0] branch_map; // format 1: 1 = not taken, oldest in bit 0
    logic                   updiscon;    // formats 1, 2: the instruction precedes a format 3
    logic [1:0]             qual_status; // format 3 subformat 3
  } te_desc_t;

  // ---------------------------------------------------------------------------------------------
  // Register map (RISC-V trace control interface): the encoder at offset 0x000 of the trace
  // block, the RAM sink at offset 0x800 (doc/registers.rst)
  // ---------------------------------------------------------------------------------------------
  localparam logic [11:0] RegTeControl = 12'h000;  // trTeControl
  localparam logic [11:0] RegTeImpl = 12'h004;  // trTeImpl
  localparam logic [11:0] RegTeInstFeatures = 12'h008;  // trTeInstFeatures
  localparam logic [11:0] RegTeInstFilters = 12'h00C;  // trTeInstFilters
  localparam logic [11:0] RegTeDropCount = 12'h0F0;  // implementation: packets dropped
  localparam logic [11:0] RegTeFilter0Control = 12'h400;  // filter 0 control
  localparam logic [11:0] RegTeFilter0AddrLow = 12'h408;  // filter 0: lowest address
  localparam logic [11:0] RegTeFilter0AddrHigh = 12'h410;  // filter 0: highest address
  localparam logic [11:0] RegRamControl = 12'h800;  // trRamControl
  localparam logic [11:0] RegRamImpl = 12'h804;  // trRamImpl
  localparam logic [11:0] RegRamStartLow = 12'h810;  // trRamStartLow
  localparam logic [11:0] RegRamStartHigh = 12'h814;  // trRamStartHigh
  localparam logic [11:0] RegRamLimitLow = 12'h818;  // trRamLimitLow
  localparam logic [11:0] RegRamLimitHigh = 12'h81C;  // trRamLimitHigh
  localparam logic [11:0] RegRamWpLow = 12'h820;  // trRamWPLow: bit 0 is trRamWrap
  localparam logic [11:0] RegRamWpHigh = 12'h824;  // trRamWPHigh
  localparam logic [11:0] RegRamRpLow = 12'h828;  // trRamRPLow
  localparam logic [11:0] RegRamRpHigh = 12'h82C;  // trRamRPHigh
  localparam logic [11:0] RegRamData = 12'h840;  // trRamData: word at RP, RP advances

  // trTeControl fields
  localparam int unsigned TeCtlActive = 0;
  localparam int unsigned TeCtlEnable = 1;
  localparam int unsigned TeCtlInstTracing = 2;
  localparam int unsigned TeCtlEmpty = 3;
  localparam int unsigned TeCtlInstModeLsb = 4;  // [6:4]
  localparam int unsigned TeCtlOverflow = 12;  // trTeInstStallOrOverflow, write 1 to clear
  localparam int unsigned TeCtlSyncModeLsb = 16;  // [17:16] trTeInstSyncMode
  localparam int unsigned TeCtlSyncMaxLsb = 20;  // [23:20] trTeInstSyncMax
  localparam logic [2:0] InstModeBranch = 3'd3;  // trTeInstMode: E-Trace branch trace
  localparam logic [1:0] SyncModeOff = 2'd0;
  localparam logic [1:0] SyncModePackets = 2'd1;  // count te_inst packets
  // trRamControl fields
  localparam int unsigned RamCtlActive = 0;
  localparam int unsigned RamCtlEnable = 1;
  localparam int unsigned RamCtlEmpty = 3;
  localparam int unsigned RamCtlStopOnWrap = 8;
  // Filter 0 control fields
  localparam int unsigned FltCtlEnable = 0;
  localparam int unsigned FltCtlMatchPriv = 1;  // match privilege against the mask
  localparam int unsigned FltCtlMatchAddr = 2;  // match pc in [AddrLow, AddrHigh]
  localparam int unsigned FltCtlPrivMaskLsb = 8;  // [11:8]: bit p admits privilege p

endpackage
