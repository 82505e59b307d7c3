// ib_jtag_dtm: test-bench JTAG TAP and debug transport module (DTM) of the RISC-V External
// Debug Support specification (version 0.13, "JTAG Debug Transport Module"), in front of the
// APB4 debug port. Not product RTL: the test bench's model of the probe side of the port.
//
// TAP: IEEE 1149.1 state machine on tck_i (trst_ni asynchronous), 5-bit IR (reset IDCODE):
// 0x01 IDCODE, 0x10 dtmcs, 0x11 dmi, 0x1F and every other value BYPASS. TDO changes on the
// falling edge of TCK. dtmcs: version 1, abits AddrBits, idle IdleHint, dmistat, dmireset and
// dmihardreset (both clear the sticky status). dmi: {address, data[31:0], op[1:0]}.
// DMI: Update-DR with op 1 (read) or 2 (write) starts one APB4 transfer at address * 4 (the
// debug module's register map). The access crosses into the debug clock domain by a toggle
// request and acknowledge (two-flop synchronizers each way). A Capture-DR while the access is
// in flight reports op 3 (busy) and makes it sticky, and an Update-DR while sticky is ignored,
// as the specification defines. The debug module reports its errors in its registers (cmderr,
// sberror, sbbusyerror): PSLVERR is counted (pslverr_count) but is not a DMI failure, so op 2
// never occurs.
module ib_jtag_dtm #(
  parameter int unsigned AddrBits = 7,
  parameter logic [31:0] IdCode = 32'h1000_1001,
  parameter int unsigned IdleHint = 4
) (
  // JTAG
  input  logic        tck_i,
  input  logic        tms_i,
  input  logic        tdi_i,
  input  logic        trst_ni,
  output logic        tdo_o,
  // APB4 master (debug clock domain)
  input  logic        clk_i,
  input  logic        rst_ni,
  output logic        psel_o,
  output logic        penable_o,
  output logic        pwrite_o,
  output logic [11:0] paddr_o,
  output logic [31:0] pwdata_o,
  output logic [3:0]  pstrb_o,
  output logic [2:0]  pprot_o,
  input  logic        pready_i,
  input  logic [31:0] prdata_i,
  input  logic        pslverr_i
);
  localparam int unsigned IrBits = 5;
  localparam int unsigned DmiBits = AddrBits + 34;
  localparam logic [IrBits-1:0] IrIdcode = 5'h01;
  localparam logic [IrBits-1:0] IrDtmcs = 5'h10;
  localparam logic [IrBits-1:0] IrDmi = 5'h11;
  localparam logic [1:0] OpRead = 2'd1;
  localparam logic [1:0] OpWrite = 2'd2;
  localparam logic [1:0] OpBusy = 2'd3;
  localparam logic [3:0] DtmVersion = 4'd1;

  if (AddrBits < 7 || AddrBits > 10) begin : g_bad_abits
    $fatal(1, "ib_jtag_dtm: AddrBits must be 7..10 for the 12-bit APB address");
  end

  typedef enum logic [3:0] {
    TEST_LOGIC_RESET,
    RUN_TEST_IDLE,
    SELECT_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SELECT_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  // ---------------------------------------------------------------------------------------------
  // TAP (TCK domain)
  // ---------------------------------------------------------------------------------------------
  tap_state_e                tap_q;
  tap_state_e                tap_d;
  logic       [IrBits-1:0]   ir_q;
  logic       [IrBits-1:0]   ir_shift_q;
  logic       [DmiBits-1:0]  dr_q;
  logic       [1:0]          sticky_q;      // 0 or OpBusy
  logic       [AddrBits-1:0] dmi_addr_q;
  logic       [31:0]         dmi_wdata_q;
  logic                      dmi_write_q;
  logic                      req_tgl_q;     // toggles per DMI access
  logic       [1:0]          ack_sync_q;    // acknowledge toggle synchronized into TCK
  logic                      busy;
  logic       [31:0]         rsp_data_q;    // debug domain: read data of the last access

  always_comb begin
    tap_d = tap_q;
    unique case (tap_q)
      TEST_LOGIC_RESET: tap_d = tms_i ? TEST_LOGIC_RESET : RUN_TEST_IDLE;
      RUN_TEST_IDLE: tap_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_DR: tap_d = tms_i ? SELECT_IR : CAPTURE_DR;
      CAPTURE_DR: tap_d = tms_i ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR: tap_d = tms_i ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR: tap_d = tms_i ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR: tap_d = tms_i ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR: tap_d = tms_i ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR: tap_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;
      SELECT_IR: tap_d = tms_i ? TEST_LOGIC_RESET : CAPTURE_IR;
      CAPTURE_IR: tap_d = tms_i ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR: tap_d = tms_i ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR: tap_d = tms_i ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR: tap_d = tms_i ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR: tap_d = tms_i ? UPDATE_IR : SHIFT_IR;
      default: tap_d = tms_i ? SELECT_DR : RUN_TEST_IDLE;  // UPDATE_IR
    endcase
  end

  assign busy = req_tgl_q != ack_sync_q[1];

  // Length of the selected data register, for the bit shifted in at its top.
  int unsigned dr_len;
  always_comb begin
    unique case (ir_q)
      IrIdcode, IrDtmcs: dr_len = 32;
      IrDmi: dr_len = DmiBits;
      default: dr_len = 1;
    endcase
  end

  logic [31:0] dtmcs_val;
  assign dtmcs_val = {14'd0, 2'b00, 1'b0, 3'(IdleHint), sticky_q, 6'(AddrBits), DtmVersion};

  logic [DmiBits-1:0] dr_shifted;
  always_comb begin
    dr_shifted = dr_q >> 1;
    dr_shifted[dr_len-1] = tdi_i;
  end

  always_ff @(posedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tap_q <= TEST_LOGIC_RESET;
      ir_q <= IrIdcode;
      ir_shift_q <= '0;
      dr_q <= '0;
      sticky_q <= 2'd0;
      dmi_addr_q <= '0;
      dmi_wdata_q <= '0;
      dmi_write_q <= 1'b0;
      req_tgl_q <= 1'b0;
      ack_sync_q <= '0;
    end else begin
      tap_q <= tap_d;
      ack_sync_q <= {ack_sync_q[0], ack_tgl_q};
      unique case (tap_q)
        TEST_LOGIC_RESET: begin
          ir_q <= IrIdcode;
          sticky_q <= 2'd0;
        end
        CAPTURE_IR: ir_shift_q <= 5'b00001;
        SHIFT_IR: ir_shift_q <= {tdi_i, ir_shift_q[IrBits-1:1]};
        UPDATE_IR: ir_q <= ir_shift_q;
        CAPTURE_DR: begin
          unique case (ir_q)
            IrIdcode: dr_q <= DmiBits'(IdCode);
            IrDtmcs: dr_q <= DmiBits'(dtmcs_val);
            IrDmi: begin
              // An access still in flight: busy, sticky until dmireset.
              if (busy) sticky_q <= OpBusy;
              dr_q <= {dmi_addr_q, (dmi_write_q ? dmi_wdata_q : rsp_data_q),
                       (busy ? OpBusy : sticky_q)};
            end
            default: dr_q <= '0;
          endcase
        end
        SHIFT_DR: dr_q <= dr_shifted;
        UPDATE_DR: begin
          if (ir_q == IrDtmcs && (dr_q[16] || dr_q[17])) begin
            sticky_q <= 2'd0;
          end else if (ir_q == IrDmi && sticky_q == 2'd0 && !busy &&
                       (dr_q[1:0] == OpRead || dr_q[1:0] == OpWrite)) begin
            dmi_addr_q <= dr_q[DmiBits-1:34];
            dmi_wdata_q <= dr_q[33:2];
            dmi_write_q <= dr_q[1:0] == OpWrite;
            req_tgl_q <= !req_tgl_q;
          end
        end
        default: ;
      endcase
    end
  end

  always_ff @(negedge tck_i or negedge trst_ni) begin
    if (!trst_ni) begin
      tdo_o <= 1'b0;
    end else if (tap_q == SHIFT_DR) begin
      tdo_o <= dr_q[0];
    end else if (tap_q == SHIFT_IR) begin
      tdo_o <= ir_shift_q[0];
    end else begin
      tdo_o <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // APB4 master (debug clock domain)
  // ---------------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_SETUP,
    APB_ACCESS,
    APB_DONE
  } apb_state_e;

  apb_state_e      apb_q;
  logic      [1:0] req_sync_q;
  logic            ack_tgl_q;
  int unsigned     pslverr_count;
  int unsigned     access_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_q <= APB_IDLE;
      req_sync_q <= '0;
      ack_tgl_q <= 1'b0;
      rsp_data_q <= '0;
      pslverr_count <= 0;
      access_count <= 0;
    end else begin
      req_sync_q <= {req_sync_q[0], req_tgl_q};
      unique case (apb_q)
        APB_IDLE: if (req_sync_q[1] != ack_tgl_q) apb_q <= APB_SETUP;
        APB_SETUP: apb_q <= APB_ACCESS;
        APB_ACCESS: begin
          if (pready_i) begin
            if (!dmi_write_q) rsp_data_q <= prdata_i;
            if (pslverr_i) pslverr_count <= pslverr_count + 1;
            access_count <= access_count + 1;
            apb_q <= APB_DONE;
          end
        end
        default: begin
          ack_tgl_q <= !ack_tgl_q;
          apb_q <= APB_IDLE;
        end
      endcase
    end
  end

  // The request registers of the TCK domain are stable from the request toggle to the
  // acknowledge, so the debug clock domain reads them directly.
  assign psel_o = (apb_q == APB_SETUP) || (apb_q == APB_ACCESS);
  assign penable_o = (apb_q == APB_ACCESS);
  assign pwrite_o = dmi_write_q;
  assign paddr_o = 12'({dmi_addr_q, 2'b00});
  assign pwdata_o = dmi_wdata_q;
  assign pstrb_o = dmi_write_q ? 4'b1111 : 4'b0000;
  assign pprot_o = 3'b000;

endmodule
