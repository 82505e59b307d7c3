// tcm_test_ecc_guard: a core read that finds a single-bit error loads the bank's correction
// register; a core write of the same word that follows must keep the register's old word
// from being written back over it (doc/tcm.rst, "Single errors: correction write-back").
//
// For words in every bank of both TCMs, with a single-bit error injected first, the core
// port issues back to back (each request granted in the cycle after the previous one):
// - read, full write: the write is granted in the read's decode cycle, as the register loads;
// - read, byte write: the write's read-modify-write writes the row in the cycle after;
// - read, full write of a word in another bank, urgent full write: the urgent write beats the
//   pending write-back (no plain read is decoded on the bank), so the register is occupied
//   when the write is granted;
// - read, full write in another bank, urgent byte write: likewise for a read-modify-write.
// Then, after the bank has settled, the core reads the word again: the scoreboard compares it
// with the image, which holds the written data. tb_tcm_top's a_wb_latest checks every
// write-back against the last data written to its row; the error checker checks that the
// injected error is reported once by the first read.
class tcm_test_ecc_guard extends tcm_test_base;
  localparam int unsigned Seqs = 4;

  function new(string name, virtual tb_tcm_ctrl_if ctrl, virtual tb_tcm_axi_if axi_vif,
               virtual tb_tcm_port_if itcm_vif, virtual tb_tcm_port_if dtcm_vif);
    super.new(name, ctrl, axi_vif, itcm_vif, dtcm_vif);
  endfunction

  virtual function void configure();
    cfg.win_bytes = 1024;
    cfg.axi_enable = 0;
    cfg.core_enable = '{0, 0};
    cfg.fetch_enable = 0;
    cfg.axi_bad_pct = 0;
  endfunction

  task wait_idle();
    int unsigned n = 0;
    while (!env.idle() && n < 20000) begin
      @(negedge ctrl.clk);
      n++;
    end
    tcm_log::check(env.idle(), "directed traffic did not complete");
    repeat (20) @(negedge ctrl.clk);
  endtask

  task inject(int unsigned t, int unsigned w);
    @(negedge ctrl.clk);
    #6;
    tcm_log::check(env.inj.can_inject(t, w, tcm_log::cycle), $sformatf(
                   "cannot inject into word %0d of TCM %0d", w, t));
    env.inj.inject(t, w, 1'b0, tcm_log::cycle);
  endtask

  function ib_if_pkg::ib_tcm_req_t core_req(int unsigned t, int unsigned w, bit we, logic [3:0] be,
                                            bit urgent);
    ib_if_pkg::ib_tcm_req_t r = '0;
    r.addr = env.img[t].base + 32'(4 * w);
    r.we = we;
    r.be = we ? be : 4'hF;
    r.wdata = $urandom;
    r.urgent = urgent;
    return r;
  endfunction

  // One sequence on word w of TCM t (s: 0..Seqs-1, as listed above).
  task guard_seq(int unsigned t, int unsigned w, int unsigned s);
    int unsigned other;
    logic [3:0]  be;
    other = (w % Banks == Banks - 1) ? w - 1 : w + 1;  // same row region, another bank
    be = (s % 2 == 0) ? 4'hF : 4'b0001 << $urandom_range(0, 3);
    inject(t, w);
    env.core[t].directed_q.push_back(core_req(t, w, 1'b0, 4'hF, 1'b0));
    if (s >= 2) env.core[t].directed_q.push_back(core_req(t, other, 1'b1, 4'hF, 1'b0));
    env.core[t].directed_q.push_back(core_req(t, w, 1'b1, be, s >= 2));
    wait_idle();
    env.core[t].directed_q.push_back(core_req(t, w, 1'b0, 4'hF, 1'b0));
    wait_idle();
  endtask

  // Writes the windows of both TCMs through the AXI slave, so the image knows every word.
  task preload_windows();
    logic [31:0] base[2] = '{ib_pkg::ItcmBase, ib_pkg::DtcmBase};
    for (int t = 0; t < 2; t++) begin
      for (int k = 0; k < cfg.win_bytes / (16 * BusBytes); k++) begin
        env.axi.push(env.axi.make(
                     1, base[t] + 32'(16 * BusBytes * k), 15, MaxSize, ib_if_pkg::AXI_BURST_INCR));
      end
    end
    wait_idle();
  endtask

  virtual task body();
    env.wait_init();
    preload_windows();
    for (int t = 0; t < 2; t++) begin
      for (int unsigned s = 0; s < Seqs; s++) begin
        for (int unsigned b = 0; b < Banks; b++) begin
          guard_seq(t, 16 * (s + 1) + b, s);
        end
      end
    end
  endtask
endclass
