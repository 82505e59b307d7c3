// ib_irq_ctrl: prioritized, vectored interrupt controller with level and edge sources and a
// hardware nesting stack; block 0 of the system-register window (doc/irq.rst).
//
// Sources: irq_i is registered once (line); the pending bit of an edge source is set by a
// rising edge, of a level source it follows the line while the source is not in service; both
// take software set (ISP) and clear (IAR) and are cleared by the acknowledge. Selection: a
// registered two-stage tree (ib_irq_prio_tree) picks the eligible source of highest priority,
// lowest number among equals; the offer stage checks that winner against the registers of its
// own cycle (pending, enabled, not in service, same priority, above threshold and level) and
// registers it with its handler address. The machine timer and software interrupts have
// levels here (CPRIO) and are ranked against the offer in the core (ib_csr).
// Entry (irq_ack_i, any prioritized interrupt entry, with its kind, context and exception
// count) and pop (irq_mret_i) come from writeback and are registered here: each is applied in
// the cycle after the core's, and the offer is not valid in the cycle after a register write
// and in the two cycles after an entry or a pop (the core takes nothing in the first one).
// Latency: irq_i to the offer four cycles. Register port: one-cycle request, response
// registered in the next cycle; err for a U-mode access, an unmapped offset, a write to a
// read-only register or a write with partial byte enables (the write then has no effect).
module ib_irq_ctrl #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type sysreg_req_t = ib_if_pkg::ib_sysreg_req_t,
  parameter type sysreg_rsp_t = ib_if_pkg::ib_sysreg_rsp_t,
  parameter type irq_req_t = ib_if_pkg::ib_irq_req_t,
  parameter type irq_ctx_t = ib_if_pkg::ib_irq_ctx_t
) (
  // Clock and reset
  input  logic                      clk_i,
  input  logic                      rst_ni,
  // Interrupt sources (core clock domain)
  input  logic [Cfg.IrqSources-1:0] irq_i,
  // System-register target port (block 0)
  input  logic                      sysreg_req_valid_i,
  input  sysreg_req_t               sysreg_req_i,
  output sysreg_rsp_t               sysreg_rsp_o,
  // Core: offer, acknowledge with the interrupted context, mret and the top of the stack
  output logic                      irq_req_valid_o,
  output irq_req_t                  irq_req_o,
  input  logic                      irq_ack_i,            // prioritized interrupt entry
  input  logic [1:0]                irq_ack_kind_i,       // ib_irq_ctrl kinds, below
  input  irq_ctx_t                  irq_ack_ctx_i,
  input  logic [2:0]                irq_ack_exc_i,        // exceptions open at the entry
  input  logic                      irq_mret_i,           // the mret that pops retires
  output logic                      irq_ctx_top_valid_o,
  output irq_ctx_t                  irq_ctx_top_o,
  output logic [2:0]                irq_ctx_top_exc_o,
  // Core: current level, levels of the machine timer and software interrupts, entry guard
  output logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_level_o,
  output logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_timer_level_o,
  output logic [ib_if_pkg::IrqPrioMaxBits-1:0] irq_soft_level_o,
  output logic [3:0]                irq_uguard_o
);
  import ib_if_pkg::IrqIdBits;
  import ib_if_pkg::IrqPrioMaxBits;

  localparam int unsigned N = Cfg.IrqSources;
  localparam int unsigned P = Cfg.IrqPrioBits;
  localparam int unsigned Levels = (1 << P) - 1;
  localparam int unsigned LvlW = IrqPrioMaxBits;
  localparam int unsigned IdW = IrqIdBits;
  localparam int unsigned PrioWords = (N + 7) / 8;
  localparam int unsigned DepthW = $clog2(Levels + 1);
  // Kind of a prioritized entry (irq_ack_kind_i) and of the handler in service (IVR[9:8])
  localparam logic [1:0] KindSource = 2'd0;
  localparam logic [1:0] KindTimer = 2'd1;
  localparam logic [1:0] KindSoft = 2'd2;
  localparam int unsigned ExcW = 3;

  if (N < 1 || N > 64) begin : g_bad_sources
    $fatal(1, "ib_irq_ctrl: ib_cfg_t.IrqSources must be 1..64, is %0d", N);
  end
  if (P < 1 || P > LvlW) begin : g_bad_prio
    $fatal(1, "ib_irq_ctrl: ib_cfg_t.IrqPrioBits must be 1..%0d, is %0d", LvlW, P);
  end

  // Register word index (address bits [11:2]). Bitmap pairs: the low word has sources 0..31.
  localparam logic [9:0] RegIsr = 10'h000;
  localparam logic [9:0] RegIpr = 10'h002;
  localparam logic [9:0] RegIer = 10'h004;
  localparam logic [9:0] RegIar = 10'h006;
  localparam logic [9:0] RegSie = 10'h008;
  localparam logic [9:0] RegCie = 10'h00A;
  localparam logic [9:0] RegIsp = 10'h00C;
  localparam logic [9:0] RegTrig = 10'h00E;
  localparam logic [9:0] RegAct = 10'h010;
  localparam logic [9:0] RegIvr = 10'h012;
  localparam logic [9:0] RegMer = 10'h013;
  localparam logic [9:0] RegLevel = 10'h014;
  localparam logic [9:0] RegThresh = 10'h015;
  localparam logic [9:0] RegWin = 10'h016;
  localparam logic [9:0] RegCprio = 10'h018;
  localparam logic [9:0] RegUguard = 10'h019;
  localparam logic [9:0] RegPrio = 10'h020;
  localparam logic [9:0] RegVec = 10'h040;
  localparam int unsigned MerMe = 0;
  localparam int unsigned MerHie = 1;
  localparam int unsigned IvrIdle = 31;
  localparam int unsigned WinValid = 31;
  localparam int unsigned IvrKindLsb = 8;
  localparam int unsigned CprioSoftLsb = 8;
  localparam int unsigned UguardBits = 4;
  localparam logic [P-1:0] CprioReset = P'(1);
  localparam logic [UguardBits-1:0] UguardReset = UguardBits'(1);

  // ---------------------------------------------------------------------------------------------
  // Register request decode
  // ---------------------------------------------------------------------------------------------
  logic [9:0]  word;
  logic [9:0]  pair;         // word index with the half bit cleared
  logic        pair_reg;     // one of the bitmap pairs
  logic        prio_reg;
  logic        vec_reg;
  logic        known;
  logic        writable;
  logic        access_ok;
  logic        wr;
  logic [63:0] wbits;        // write data placed at the sources of the addressed half
  logic [63:0] whalf;        // the sources of the addressed half
  logic [5:0]  vec_index;
  logic [2:0]  prio_index;

  assign word = sysreg_req_i.addr[11:2];
  assign pair = {word[9:1], 1'b0};
  assign pair_reg = (word < RegIvr);
  assign prio_reg = (word >= RegPrio) && (word < RegPrio + 10'(PrioWords));
  assign vec_reg = (word >= RegVec) && (word < RegVec + 10'(N));
  assign vec_index = 6'(word - RegVec);
  assign prio_index = 3'(word - RegPrio);
  assign known = pair_reg || prio_reg || vec_reg || ((word >= RegIvr) && (word <= RegWin)) ||
                 (word == RegCprio) || (word == RegUguard);
  always_comb begin
    writable = 1'b1;
    if ((pair_reg && ((pair == RegIsr) || (pair == RegIpr) || (pair == RegAct))) ||
        (word == RegIvr) || (word == RegLevel) || (word == RegWin)) begin
      writable = 1'b0;
    end
  end
  assign access_ok = sysreg_req_valid_i && known && !sysreg_req_i.user &&
                     (!sysreg_req_i.we || (writable && (sysreg_req_i.be == 4'b1111)));
  assign wr = access_ok && sysreg_req_i.we;
  assign wbits = word[0] ? {sysreg_req_i.wdata, 32'd0} : {32'd0, sysreg_req_i.wdata};
  // The sources of the addressed half: a write of IER or TRIG leaves the other half alone.
  assign whalf = word[0] ? {32'hFFFF_FFFF, 32'd0} : {32'd0, 32'hFFFF_FFFF};

  logic wr_ier;
  logic wr_iar;
  logic wr_sie;
  logic wr_cie;
  logic wr_isp;
  logic wr_trig;
  logic wr_mer;
  logic wr_thresh;
  logic wr_prio;
  logic wr_vec;
  logic wr_cprio;
  logic wr_uguard;

  assign wr_ier = wr && pair_reg && (pair == RegIer);
  assign wr_iar = wr && pair_reg && (pair == RegIar);
  assign wr_sie = wr && pair_reg && (pair == RegSie);
  assign wr_cie = wr && pair_reg && (pair == RegCie);
  assign wr_isp = wr && pair_reg && (pair == RegIsp);
  assign wr_trig = wr && pair_reg && (pair == RegTrig);
  assign wr_mer = wr && (word == RegMer);
  assign wr_thresh = wr && (word == RegThresh);
  assign wr_prio = wr && prio_reg;
  assign wr_vec = wr && vec_reg;
  assign wr_cprio = wr && (word == RegCprio);
  assign wr_uguard = wr && (word == RegUguard);

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0]          line_q;      // irq_i registered
  logic [N-1:0]          ip_q;        // pending
  logic [N-1:0]          sw_q;        // pending bit set by software (ISP)
  logic [N-1:0]          ie_q;        // enable
  logic [N-1:0]          trig_q;      // 1: edge, 0: level
  logic [N-1:0]          act_q;       // in service
  logic [N-1:0][P-1:0]   prio_q;
  logic [N-1:0][31:1]    vec_q;
  logic                  me_q;
  logic                  hie_q;
  logic [P-1:0]          thresh_q;
  logic [LvlW-1:0]       cur_level_q; // level of the handler in service, 0 at base
  logic [IdW-1:0]        cur_id_q;    // source in service
  logic                  cur_valid_q; // a handler is in service
  logic [1:0]            cur_kind_q;  // its kind: a source, the timer or the software interrupt
  logic [P-1:0]          timer_level_q;
  logic [P-1:0]          soft_level_q;
  logic [UguardBits-1:0] uguard_q;

  // Entry and pop from writeback, registered: applied in the cycle after the core's
  logic                  ack_q;
  logic [1:0]            ack_kind_q;
  irq_ctx_t              ack_ctx_q;
  logic [ExcW-1:0]       ack_exc_q;
  logic [IdW-1:0]        ack_id_q;
  logic [LvlW-1:0]       ack_level_q;
  logic                  pop_q;

  // Offer register
  logic                  offer_valid_q;
  irq_req_t              offer_q;

  // ---------------------------------------------------------------------------------------------
  // Sources: pending, software marker, in service
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0] ack_hit;
  logic [N-1:0] done_hit;     // the handler of this source returns (pop)
  logic [N-1:0] ip_d;
  logic [N-1:0] sw_d;

  for (genvar i = 0; i < N; i++) begin : g_src
    assign ack_hit[i] = ack_q && (ack_kind_q == KindSource) && (ack_id_q == IdW'(i));
    assign done_hit[i] = pop_q && cur_valid_q && (cur_kind_q == KindSource) &&
                         (cur_id_q == IdW'(i));

    // sw_d records whether the pending bit was set by ISP, in either trigger mode, and is
    // cleared with the pending bit (and by IAR or the acknowledge, which end the software
    // request even when a rising edge of the same cycle keeps the bit set as a new request).
    // A TRIG write changes neither ip nor this record: the rules of the new mode apply to
    // both from the next cycle.
    always_comb begin
      ip_d[i] = ip_q[i];
      sw_d[i] = sw_q[i];
      if (trig_q[i]) begin
        // Edge: precedence ISP, rising edge, IAR, acknowledge: a rising edge in the cycle of
        // an IAR write or of the acknowledge is a new request and keeps the bit set.
        if (wr_isp && wbits[i]) begin
          ip_d[i] = 1'b1;
          sw_d[i] = 1'b1;
        end else if (irq_i[i] && !line_q[i]) begin
          ip_d[i] = 1'b1;
          if ((wr_iar && wbits[i]) || ack_hit[i]) begin
            sw_d[i] = 1'b0;
          end
        end else if (wr_iar && wbits[i]) begin
          ip_d[i] = 1'b0;
          sw_d[i] = 1'b0;
        end else if (ack_hit[i]) begin
          ip_d[i] = 1'b0;
          sw_d[i] = 1'b0;
        end
      end else begin
        // Level: precedence IAR, ISP, acknowledge, line high and not in service, line low
        // while the bit was not set by software.
        if (wr_iar && wbits[i]) begin
          ip_d[i] = 1'b0;
          sw_d[i] = 1'b0;
        end else if (wr_isp && wbits[i]) begin
          ip_d[i] = 1'b1;
          sw_d[i] = 1'b1;
        end else if (ack_hit[i]) begin
          ip_d[i] = 1'b0;
          sw_d[i] = 1'b0;
        end else if (irq_i[i] && !act_q[i]) begin
          ip_d[i] = 1'b1;
        end else if (!irq_i[i] && !sw_q[i]) begin
          ip_d[i] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
      ip_q <= '0;
      sw_q <= '0;
      act_q <= '0;
    end else begin
      line_q <= irq_i;
      ip_q <= ip_d;
      sw_q <= sw_d;
      act_q <= (act_q | ack_hit) & ~done_hit;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Configuration registers
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ie_q <= '0;
      trig_q <= '0;
      me_q <= 1'b0;
      hie_q <= 1'b0;
      thresh_q <= '0;
      prio_q <= '0;
      timer_level_q <= CprioReset;
      soft_level_q <= CprioReset;
      uguard_q <= UguardReset;
    end else begin
      if (wr_ier) begin
        ie_q <= (ie_q & ~whalf[N-1:0]) | wbits[N-1:0];
      end else if (wr_sie) begin
        ie_q <= ie_q | wbits[N-1:0];
      end else if (wr_cie) begin
        ie_q <= ie_q & ~wbits[N-1:0];
      end
      if (wr_trig) begin
        trig_q <= (trig_q & ~whalf[N-1:0]) | wbits[N-1:0];
      end
      if (wr_mer) begin
        me_q <= sysreg_req_i.wdata[MerMe];
        hie_q <= sysreg_req_i.wdata[MerHie];
      end
      if (wr_thresh) begin
        thresh_q <= sysreg_req_i.wdata[P-1:0];
      end
      if (wr_cprio) begin
        timer_level_q <= sysreg_req_i.wdata[P-1:0];
        soft_level_q <= sysreg_req_i.wdata[CprioSoftLsb+:P];
      end
      if (wr_uguard) begin
        uguard_q <= sysreg_req_i.wdata[UguardBits-1:0];
      end
      for (int unsigned i = 0; i < N; i++) begin
        if (wr_prio && (prio_index == 3'(i / 8))) begin
          prio_q[i] <= sysreg_req_i.wdata[4*(i%8)+:P];
        end
      end
    end
  end

  // Handler addresses, reset to 0 (a source entered before its VEC is written goes to 0)
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vec_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (wr_vec && (vec_index == 6'(i))) begin
          vec_q[i] <= sysreg_req_i.wdata[31:1];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Nesting stack and the level in service
  // ---------------------------------------------------------------------------------------------
  typedef struct packed {
    irq_ctx_t        ctx;
    logic [ExcW-1:0] exc;
    logic [LvlW-1:0] level;
    logic [IdW-1:0]  id;
    logic [1:0]      kind;
    logic            in_service;
  } stack_entry_t;

  stack_entry_t      push_entry;
  stack_entry_t      top;
  logic              top_valid;
  logic [DepthW-1:0] depth;

  assign push_entry.ctx = ack_ctx_q;
  assign push_entry.exc = ack_exc_q;
  assign push_entry.level = cur_level_q;
  assign push_entry.id = cur_id_q;
  assign push_entry.kind = cur_kind_q;
  assign push_entry.in_service = cur_valid_q;

  ib_irq_stack #(
    .Depth  (Levels),
    .entry_t(stack_entry_t)
  ) u_stack (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .push_i      (ack_q),
    .push_entry_i(push_entry),
    .pop_i       (pop_q),
    .top_valid_o (top_valid),
    .top_o       (top),
    .depth_o     (depth)
  );

  assign irq_ctx_top_valid_o = top_valid;
  assign irq_ctx_top_o = top.ctx;
  assign irq_ctx_top_exc_o = top.exc;

  // The entry's source and level are those of the cycle in which the core took it: the offer
  // register, or the timer's or software interrupt's level.
  logic [LvlW-1:0] ack_level;

  always_comb begin
    unique case (irq_ack_kind_i)
      KindTimer: ack_level = LvlW'(timer_level_q);
      KindSoft: ack_level = LvlW'(soft_level_q);
      default: ack_level = offer_q.level;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_q <= 1'b0;
      pop_q <= 1'b0;
    end else begin
      ack_q <= irq_ack_i;
      pop_q <= irq_mret_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (irq_ack_i) begin
      ack_kind_q <= irq_ack_kind_i;
      ack_ctx_q <= irq_ack_ctx_i;
      ack_exc_q <= irq_ack_exc_i;
      ack_id_q <= offer_q.id;
      ack_level_q <= ack_level;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_level_q <= '0;
      cur_id_q <= '0;
      cur_kind_q <= KindSource;
      cur_valid_q <= 1'b0;
    end else if (ack_q) begin
      cur_level_q <= ack_level_q;
      cur_id_q <= (ack_kind_q == KindSource) ? ack_id_q : '0;
      cur_kind_q <= ack_kind_q;
      cur_valid_q <= 1'b1;
    end else if (pop_q) begin
      cur_level_q <= top.level;
      cur_id_q <= top.id;
      cur_kind_q <= top.kind;
      cur_valid_q <= top.in_service;
    end
  end

  assign irq_level_o = cur_level_q;
  assign irq_timer_level_o = LvlW'(timer_level_q);
  assign irq_soft_level_o = LvlW'(soft_level_q);
  assign irq_uguard_o = uguard_q;

  // ---------------------------------------------------------------------------------------------
  // Selection: eligible keys, registered tree, offer stage
  // ---------------------------------------------------------------------------------------------
  logic [N-1:0][P-1:0] key;
  logic                win_valid;
  logic [IdW-1:0]      win_id;
  logic [P-1:0]        win_key;

  for (genvar i = 0; i < N; i++) begin : g_key
    assign key[i] = (ip_q[i] && ie_q[i] && !act_q[i] && (prio_q[i] > thresh_q)) ? prio_q[i] : '0;
  end

  ib_irq_prio_tree #(
    .Sources  (N),
    .KeyBits  (P),
    .IdBits   (IdW),
    .GroupSize(8)
  ) u_tree (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .key_i      (key),
    .win_valid_o(win_valid),
    .win_id_o   (win_id),
    .win_key_o  (win_key)
  );

  // Offer stage. The winner in WIN was computed from the state of two cycles earlier; it is
  // offered only if it is still eligible with the same priority under the registers of this
  // cycle, so a source disabled, cleared, reprioritized, masked by THRESH or entered since is
  // never offered. In a cycle with a register write, or with the entry or pop being applied,
  // nothing is registered as valid, so the offer never lags those changes.
  logic          offer_event;
  logic          win_still_ok;
  logic          offer_ok;
  logic [P-1:0]  win_prio_now;
  logic [63:0][31:1] vec_pad;
  logic [63:0]   ip_pad;
  logic [63:0]   ie_pad;
  logic [63:0]   act_pad;
  logic [63:0][P-1:0] prio_pad;

  for (genvar i = 0; i < 64; i++) begin : g_state_pad
    if (i < N) begin : g_src
      assign ip_pad[i] = ip_q[i];
      assign ie_pad[i] = ie_q[i];
      assign act_pad[i] = act_q[i];
      assign prio_pad[i] = prio_q[i];
    end else begin : g_none
      assign ip_pad[i] = 1'b0;
      assign ie_pad[i] = 1'b0;
      assign act_pad[i] = 1'b0;
      assign prio_pad[i] = '0;
    end
  end

  assign win_prio_now = prio_pad[win_id];
  assign win_still_ok = ip_pad[win_id] && ie_pad[win_id] && !act_pad[win_id] &&
                        (win_prio_now == win_key) && (win_key > thresh_q);
  assign offer_event = (sysreg_req_valid_i && sysreg_req_i.we) || ack_q || pop_q;
  assign offer_ok = me_q && hie_q && win_valid && win_still_ok &&
                    (LvlW'(win_key) > cur_level_q) && !offer_event;

  for (genvar i = 0; i < 64; i++) begin : g_vec_pad
    if (i < N) begin : g_vec
      assign vec_pad[i] = vec_q[i];
    end else begin : g_none
      assign vec_pad[i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
    end else begin
      offer_valid_q <= offer_ok;
    end
  end

  always_ff @(posedge clk_i) begin
    if (offer_ok) begin
      offer_q.id <= win_id;
      offer_q.level <= LvlW'(win_key);
      offer_q.vector <= {vec_pad[win_id], 1'b0};
    end
  end

  assign irq_req_valid_o = offer_valid_q;
  assign irq_req_o = offer_q;

  // ---------------------------------------------------------------------------------------------
  // Register read, response registered
  // ---------------------------------------------------------------------------------------------
  logic [63:0] line64;
  logic [63:0] ip64;
  logic [63:0] ie64;
  logic [63:0] trig64;
  logic [63:0] act64;
  logic [31:0] rdata;
  logic [7:0][3:0] prio_word;

  assign line64 = 64'(line_q);
  assign ip64 = 64'(ip_q);
  assign ie64 = 64'(ie_q);
  assign trig64 = 64'(trig_q);
  assign act64 = 64'(act_q);

  always_comb begin
    prio_word = '0;
    for (int unsigned j = 0; j < 8; j++) begin
      for (int unsigned i = 0; i < N; i++) begin
        if ((i % 8 == j) && (prio_index == 3'(i / 8))) begin
          prio_word[j] = 4'(prio_q[i]);
        end
      end
    end
  end

  always_comb begin
    rdata = '0;
    if (pair_reg) begin
      unique case (pair)
        RegIsr: rdata = word[0] ? line64[63:32] : line64[31:0];
        RegIpr: rdata = word[0] ? ip64[63:32] : ip64[31:0];
        RegIer: rdata = word[0] ? ie64[63:32] : ie64[31:0];
        RegTrig: rdata = word[0] ? trig64[63:32] : trig64[31:0];
        RegAct: rdata = word[0] ? act64[63:32] : act64[31:0];
        default: rdata = '0;  // write-only registers
      endcase
    end else if (prio_reg) begin
      rdata = prio_word;
    end else if (vec_reg) begin
      rdata = {vec_pad[vec_index], 1'b0};
    end else begin
      unique case (word)
        RegIvr: begin
          rdata[IvrIdle] = !cur_valid_q;
          rdata[IdW-1:0] = cur_id_q;
          rdata[IvrKindLsb+:2] = cur_valid_q ? cur_kind_q : KindSource;
        end
        RegMer: begin
          rdata[MerMe] = me_q;
          rdata[MerHie] = hie_q;
        end
        RegLevel: begin
          rdata[LvlW-1:0] = cur_level_q;
          rdata[8+:DepthW] = depth;
        end
        RegThresh: rdata[P-1:0] = thresh_q;
        RegWin: begin
          rdata[WinValid] = win_valid;
          rdata[IdW-1:0] = win_valid ? win_id : '0;
          rdata[8+:P] = win_key;
        end
        RegCprio: begin
          rdata[P-1:0] = timer_level_q;
          rdata[CprioSoftLsb+:P] = soft_level_q;
        end
        RegUguard: rdata[UguardBits-1:0] = uguard_q;
        default: rdata = '0;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sysreg_rsp_o <= '0;
    end else begin
      sysreg_rsp_o <= '0;
      if (sysreg_req_valid_i) begin
        sysreg_rsp_o.err <= !access_ok;
        if (access_ok && !sysreg_req_i.we) begin
          sysreg_rsp_o.rdata <= rdata;
        end
      end
    end
  end

  // Write-data bits of sources at or above IrqSources are ignored.
  logic unused_wbits;
  assign unused_wbits = ^{wbits, whalf};
  // Offset bits below the word and above the block are not decoded here.
  logic unused_addr;
  assign unused_addr = ^{sysreg_req_i.addr[15:12], sysreg_req_i.addr[1:0]};

`ifndef SYNTHESIS
  a_ack_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (irq_ack_i && (irq_ack_kind_i == KindSource)) |-> irq_req_valid_o)
  else $error("ib_irq_ctrl: acknowledge of a source without an offer");
  a_ack_kind_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_ack_i |-> (irq_ack_kind_i != 2'd3))
  else $error("ib_irq_ctrl: acknowledge of an unknown kind");
  a_ack_above_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_q |-> (ack_level_q > cur_level_q))
  else $error("ib_irq_ctrl: entry at or below the current level");
  a_mret_nested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_q |-> top_valid)
  else $error("ib_irq_ctrl: mret pop with an empty stack");
  a_ack_not_mret :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(irq_ack_i && irq_mret_i))
  else $error("ib_irq_ctrl: acknowledge and pop in one cycle");
  a_no_event_back_to_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (ack_q || pop_q) |-> !(irq_ack_i || irq_mret_i))
  else $error("ib_irq_ctrl: entry or pop in the cycle after an entry or pop");
  a_offer_above_level :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    irq_req_valid_o |-> (irq_req_o.level > cur_level_q) && (32'(irq_req_o.id) < N))
  else $error("ib_irq_ctrl: offer at or below the current level");
  a_offer_eligible :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (irq_req_valid_o && !ack_q && !pop_q) |-> ie_pad[irq_req_o.id] && !act_pad[irq_req_o.id])
  else $error("ib_irq_ctrl: offer of a disabled or in-service source");
  a_in_service_matches_stack :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_valid_q == top_valid)
  else $error("ib_irq_ctrl: in-service state and nesting stack disagree");
  a_ack_blanks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_q |=> !irq_req_valid_o)
  else $error("ib_irq_ctrl: offer valid in the cycle after an entry was applied");
  a_sw_record_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sw_q & ~ip_q) == '0)
  else $error("ib_irq_ctrl: software-set record of a source that is not pending");
  a_req_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sysreg_req_valid_i |-> !$isunknown(
    sysreg_req_i
  ))
  else $error("ib_irq_ctrl: register request with unknown payload");
`endif

endmodule
