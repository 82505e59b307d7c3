// ib_dbg_triggers: the hardware triggers (Sdtrig mcontrol6, Cfg.DbgTriggers of them) and their
// CSRs tselect, tdata1, tdata2, tdata3, tinfo and tcontrol (doc/debug.rst, "Triggers").
//
// Matching is done on the instructions moving from memory to writeback (mem_*_i, taken when
// capture_i is high) and registered beside writeback's record: per slot fire_exc_o
// (breakpoint exception, with tval_o) or fire_dbg_o (enter debug mode). Execute triggers
// compare the PC; load and store triggers the address, or with select the store data (only a
// store-only trigger keeps select); an AMO is a load and a store, a cbo.* a store (address).
// A chain fires only when every trigger of it matches the same instruction; a dmode 0 trigger
// cannot chain into a dmode 1 one (chain written 0, a dmode write behind such a chain ignored).
// hit0 is set for the firing triggers of a slot when writeback takes its event (taken_i).
// mem_deny_o: a trigger fires on the memory-stage operation or on the older instruction of its
// pair; formed from the memory stage's registers in every cycle of the stage, beside the PMP
// check, so the load-store unit answers without an access before any side effect starts.
// tcontrol (native M-mode triggers): while mte is 0 no action 0 trigger fires in M-mode; a
// trap saves mte in mpte and clears it, mret restores it, so a breakpoint trigger does not
// fire again in its own handler; mte resets to 1. A dmode 1 trigger is written only in debug
// mode. CSR reads combine the CSR unit's result (base_*).
// Latency: match to writeback one cycle (registered). Handshakes: none.
module ib_dbg_triggers #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
) (
  // Clock and reset (core domain)
  input  logic                             clk_i,
  input  logic                             rst_ni,
  // State
  input  logic                             halted_i,       // debug mode
  input  ib_riscv_pkg::priv_e              priv_i,
  input  logic                             trap_i,         // trap entry into M-mode
  input  logic                             mret_i,         // mret retires
  // Instructions moving from memory to writeback
  input  logic                             capture_i,
  input  logic [1:0]                       mem_valid_i,
  input  logic [1:0][31:0]                 mem_pc_i,
  input  logic [1:0]                       mem_is_lsu_i,
  input  ib_if_pkg::ib_lsu_op_e            mem_op_i,
  input  ib_if_pkg::ib_size_e              mem_size_i,
  input  logic [31:0]                      mem_addr_i,
  input  logic [31:0]                      mem_wdata_i,
  // Writeback: per slot, a trigger fires
  output logic [1:0]                       fire_exc_o,
  output logic [1:0]                       fire_dbg_o,
  output logic [1:0][31:0]                 tval_o,
  output logic                             mem_deny_o,     // no access for the memory slot
  input  logic [1:0]                       taken_i,        // the slot's trigger event is taken
  // CSR read port: the CSR unit's result in, the combined result out
  input  logic [11:0]                      rd_addr_i,
  input  logic [31:0]                      base_rdata_i,
  input  logic                             base_illegal_i,
  output logic [31:0]                      rd_data_o,
  output logic                             rd_illegal_o,
  // CSR write port
  input  logic                             wr_en_i,
  input  logic [11:0]                      wr_addr_i,
  input  logic [31:0]                      wr_data_i
);
  import ib_if_pkg::*;
  import ib_riscv_pkg::*;
  import ib_dbg_pkg::*;

  localparam int unsigned N = Cfg.DbgTriggers;
  localparam int unsigned IdxBits = (N > 1) ? $clog2(N) : 1;
  localparam logic [11:0] CsrTcontrol = 12'h7A5;
  localparam int unsigned TcontrolMte = 3;
  localparam int unsigned TcontrolMpte = 7;

  if (N < 1 || N > 16) begin : g_bad_triggers
    $fatal(1, "ib_dbg_triggers: DbgTriggers must be 1..16, is %0d", N);
  end

  // mcontrol6 fields
  localparam int unsigned T1Dmode = 27;
  localparam int unsigned T1Hit0 = 22;
  localparam int unsigned T1Select = 21;
  localparam int unsigned T1ActionLsb = 12;
  localparam int unsigned T1Chain = 11;
  localparam int unsigned T1MatchLsb = 7;
  localparam int unsigned T1M = 6;
  localparam int unsigned T1U = 3;
  localparam int unsigned T1Execute = 2;
  localparam int unsigned T1Store = 1;
  localparam int unsigned T1Load = 0;

  typedef enum logic [1:0] {
    MATCH_EQ = 2'd0,
    MATCH_NAPOT = 2'd1,
    MATCH_GE = 2'd2,
    MATCH_LT = 2'd3
  } match_e;

  typedef struct packed {
    logic   dmode;
    logic   hit0;
    logic   select;
    logic   action;     // 1: enter debug mode
    logic   chain;
    match_e match;
    logic   m;
    logic   u;
    logic   execute;
    logic   store;
    logic   load;
  } trig_t;

  // ---------------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------------
  logic [IdxBits-1:0] tselect_q;
  trig_t [N-1:0]      trig_q;
  logic [N-1:0][31:0] tdata2_q;
  logic [N-1:0][31:0] care_q;      // NAPOT: bits of tdata2 that take part in the compare
  logic [1:0][N-1:0]  fired_q;     // triggers that fired, per slot in writeback
  logic [N-1:0]       action_vec;
  logic               mte_q;       // tcontrol.mte
  logic               mpte_q;      // tcontrol.mpte

  // ---------------------------------------------------------------------------------------------
  // CSR read
  // ---------------------------------------------------------------------------------------------
  trig_t       sel;
  logic [31:0] tdata1_val;
  logic        trig_csr;

  assign sel = trig_q[tselect_q];

  always_comb begin
    tdata1_val = '0;
    tdata1_val[31:28] = TrigTypeMcontrol6;
    tdata1_val[T1Dmode] = sel.dmode;
    tdata1_val[T1Hit0] = sel.hit0;
    tdata1_val[T1Select] = sel.select;
    tdata1_val[T1ActionLsb] = sel.action;
    tdata1_val[T1Chain] = sel.chain;
    tdata1_val[T1MatchLsb+:2] = sel.match;
    tdata1_val[T1M] = sel.m;
    tdata1_val[T1U] = sel.u;
    tdata1_val[T1Execute] = sel.execute;
    tdata1_val[T1Store] = sel.store;
    tdata1_val[T1Load] = sel.load;
  end

  assign trig_csr = (rd_addr_i == CsrTselect) || (rd_addr_i == CsrTdata1) ||
                    (rd_addr_i == CsrTdata2) || (rd_addr_i == CsrTdata3) ||
                    (rd_addr_i == CsrTinfo) || (rd_addr_i == CsrTcontrol);

  always_comb begin
    rd_data_o = base_rdata_i;
    rd_illegal_o = base_illegal_i;
    if (trig_csr) begin
      rd_illegal_o = (priv_i != PRIV_M);
      unique case (rd_addr_i)
        CsrTselect: rd_data_o = 32'(tselect_q);
        CsrTdata1: rd_data_o = tdata1_val;
        CsrTdata2: rd_data_o = tdata2_q[tselect_q];
        CsrTinfo: rd_data_o = TinfoValue;
        CsrTcontrol: begin
          rd_data_o = '0;
          rd_data_o[TcontrolMte] = mte_q;
          rd_data_o[TcontrolMpte] = mpte_q;
        end
        default: rd_data_o = '0;
      endcase
    end
  end

  // ---------------------------------------------------------------------------------------------
  // CSR write
  // ---------------------------------------------------------------------------------------------
  logic  wr_tselect;
  logic  wr_allowed;       // the selected trigger may be written now
  trig_t wr_trig;
  logic  new_dmode;

  assign wr_tselect = wr_en_i && (wr_addr_i == CsrTselect) && (wr_data_i < 32'(N));
  // Sdtrig: a write that would set dmode behind a trigger with dmode 0 and chain 1 is ignored.
  logic prev_chains_in;
  logic next_dmode;
  always_comb begin
    prev_chains_in = 1'b0;
    next_dmode = 1'b0;
    for (int unsigned t = 0; t < N; t++) begin
      if ((t + 1 == 32'(tselect_q)) && !trig_q[t].dmode && trig_q[t].chain) begin
        prev_chains_in = 1'b1;
      end
      if (t == 32'(tselect_q) + 1) begin
        next_dmode = trig_q[t].dmode;
      end
    end
  end

  assign new_dmode = wr_data_i[T1Dmode] && halted_i;
  assign wr_allowed = (!sel.dmode || halted_i) && !(new_dmode && prev_chains_in);

  // Legal values of a tdata1 write
  always_comb begin
    wr_trig = '0;
    wr_trig.dmode = new_dmode;
    wr_trig.hit0 = wr_data_i[T1Hit0];
    wr_trig.select = wr_data_i[T1Select] && wr_data_i[T1Store] && !wr_data_i[T1Load] &&
                     !wr_data_i[T1Execute];
    wr_trig.action = new_dmode && (wr_data_i[T1ActionLsb+:4] == 4'd1);
    wr_trig.chain = wr_data_i[T1Chain] && (32'(tselect_q) != 32'(N - 1)) &&
                    (new_dmode || !next_dmode);
    wr_trig.match = (wr_data_i[T1MatchLsb+:4] <= 4'd3) ? match_e'(wr_data_i[T1MatchLsb+:2]) :
                    MATCH_EQ;
    wr_trig.m = wr_data_i[T1M];
    wr_trig.u = wr_data_i[T1U];
    wr_trig.execute = wr_data_i[T1Execute];
    wr_trig.store = wr_data_i[T1Store];
    wr_trig.load = wr_data_i[T1Load];
  end

  // tcontrol: trap entry and mret never come with a CSR write in one cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mte_q <= 1'b1;
      mpte_q <= 1'b0;
    end else if (trap_i) begin
      mpte_q <= mte_q;
      mte_q <= 1'b0;
    end else if (mret_i) begin
      mte_q <= mpte_q;
    end else if (wr_en_i && (wr_addr_i == CsrTcontrol)) begin
      mte_q <= wr_data_i[TcontrolMte];
      mpte_q <= wr_data_i[TcontrolMpte];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tselect_q <= '0;
    end else if (wr_tselect) begin
      tselect_q <= wr_data_i[IdxBits-1:0];
    end
  end

  for (genvar t = 0; t < N; t++) begin : g_trig_csr
    logic this_sel;
    assign this_sel = (tselect_q == IdxBits'(t));
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        trig_q[t] <= '0;
        tdata2_q[t] <= '0;
        care_q[t] <= '0;
      end else begin
        if (wr_en_i && (wr_addr_i == CsrTdata1) && this_sel && wr_allowed) begin
          trig_q[t] <= wr_trig;
        end else if ((taken_i[0] && fired_q[0][t]) || (taken_i[1] && fired_q[1][t])) begin
          trig_q[t].hit0 <= 1'b1;
        end
        if (wr_en_i && (wr_addr_i == CsrTdata2) && this_sel && wr_allowed) begin
          tdata2_q[t] <= wr_data_i;
          care_q[t] <= ~(wr_data_i ^ (wr_data_i + 32'd1));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Matching, per slot of the pair entering writeback
  // ---------------------------------------------------------------------------------------------
  function automatic logic compare(match_e match, logic [31:0] value, logic [31:0] tdata2,
                                   logic [31:0] care);
    unique case (match)
      MATCH_EQ: return value == tdata2;
      MATCH_NAPOT: return ((value ^ tdata2) & care) == '0;
      MATCH_GE: return value >= tdata2;
      default: return value < tdata2;
    endcase
  endfunction

  logic        priv_ok_m;
  logic        is_load;
  logic        is_store;
  logic        is_cbo;
  logic [31:0] store_value;

  assign priv_ok_m = (priv_i == PRIV_M);
  assign is_load = (mem_op_i == LSU_LOAD) || (mem_op_i == LSU_LR) || (mem_op_i == LSU_AMO);
  assign is_cbo = (mem_op_i == LSU_CBO_CLEAN) || (mem_op_i == LSU_CBO_FLUSH) ||
                  (mem_op_i == LSU_CBO_INVAL);
  assign is_store = (mem_op_i == LSU_STORE) || (mem_op_i == LSU_SC) || (mem_op_i == LSU_AMO) ||
                    is_cbo;

  always_comb begin
    unique case (mem_size_i)
      SIZE_BYTE: store_value = {24'd0, mem_wdata_i[7:0]};
      SIZE_HALF: store_value = {16'd0, mem_wdata_i[15:0]};
      default: store_value = mem_wdata_i;
    endcase
  end

  logic [1:0][N-1:0] fired_d;
  logic [1:0]        exc_d;
  logic [1:0]        dbg_d;
  logic [1:0]        exec_hit_d;    // a firing trigger matched the instruction's address
  logic [1:0]        exc_q;
  logic [1:0]        dbg_q;
  logic [1:0]        exec_hit_q;
  logic [1:0][31:0]  pc_q;
  logic [31:0]       addr_q;

  for (genvar s = 0; s < 2; s++) begin : g_slot
    logic [N-1:0] match;
    logic [N-1:0] exec_match;
    logic [N-1:0] chain_ok;
    logic         mem_slot;
    assign mem_slot = mem_is_lsu_i[s];
    for (genvar t = 0; t < N; t++) begin : g_match
      logic priv_ok;
      logic exec_m;
      logic load_m;
      logic store_m;
      assign priv_ok = priv_ok_m ? (trig_q[t].m && (mte_q || trig_q[t].action)) : trig_q[t].u;
      assign exec_m = trig_q[t].execute && !trig_q[t].select &&
                      compare(trig_q[t].match, mem_pc_i[s], tdata2_q[t], care_q[t]);
      assign load_m = trig_q[t].load && !trig_q[t].select && mem_slot && is_load &&
                      compare(trig_q[t].match, mem_addr_i, tdata2_q[t], care_q[t]);
      assign store_m = trig_q[t].store && mem_slot && is_store && !(is_cbo && trig_q[t].select) &&
                       compare(trig_q[t].match, trig_q[t].select ? store_value : mem_addr_i,
                               tdata2_q[t], care_q[t]);
      assign match[t] = mem_valid_i[s] && priv_ok && !halted_i && (exec_m || load_m || store_m);
      assign exec_match[t] = exec_m;
      if (t == 0) begin : g_first
        assign chain_ok[t] = match[t];
      end else begin : g_next
        assign chain_ok[t] = match[t] && (!trig_q[t-1].chain || chain_ok[t-1]);
      end
      assign fired_d[s][t] = chain_ok[t] && !trig_q[t].chain;
    end
    assign exc_d[s] = |(fired_d[s] & ~action_vec);
    assign dbg_d[s] = |(fired_d[s] & action_vec);
    assign exec_hit_d[s] = |(fired_d[s] & exec_match);
  end

  // Slot 0 firing stops both slots; slot 1 firing stops its own memory operation only.
  assign mem_deny_o = (|fired_d[0]) || (mem_is_lsu_i[1] && (|fired_d[1]));

  for (genvar t = 0; t < N; t++) begin : g_action
    assign action_vec[t] = trig_q[t].action;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exc_q <= '0;
      dbg_q <= '0;
      fired_q <= '0;
    end else if (capture_i) begin
      exc_q <= exc_d;
      dbg_q <= dbg_d;
      fired_q <= fired_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      exec_hit_q <= exec_hit_d;
      pc_q <= mem_pc_i;
      addr_q <= mem_addr_i;
    end
  end

  assign fire_exc_o = exc_q;
  assign fire_dbg_o = dbg_q;
  for (genvar s = 0; s < 2; s++) begin : g_tval
    assign tval_o[s] = exec_hit_q[s] ? pc_q[s] : addr_q;
  end

`ifndef SYNTHESIS
  a_taken_fired :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    taken_i[0] |-> (fire_exc_o[0] || fire_dbg_o[0]))
  else $error("ib_dbg_triggers: trigger event taken without a firing trigger");
  a_tselect_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(tselect_q) < 32'(N))
  else $error("ib_dbg_triggers: tselect out of range");
`endif

endmodule
