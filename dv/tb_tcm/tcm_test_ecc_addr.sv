// tcm_test_ecc_addr: the word address and the invalid codewords of the TCMs' code, and the
// error-injection port (doc/tcm.rst, "SECDED code and word address", "Error injection").
//
// In both TCMs, after the windows are written through the AXI slave:
// - two pairs of rows of one bank swapped through the backdoor (rows one and two address bits
//   apart: a stuck address line and a wrong row): core reads and an AXI read of each word
//   answer ecc_err / SLVERR with an uncorrected event whose syndrome is that of the address
//   difference; full-word writes repair them;
// - an all-zero and an all-one codeword stored through the backdoor: core reads answer
//   ecc_err; a byte write into the all-one word is lost and reported as a fatal
//   ERR_SRC_TCM_RMW event with its byte enable; full-word writes repair them;
// - the injection port: a single-bit flip on the next read (corrected data and event, the word
//   stays clean), a double-bit flip on the next read (ecc_err), a single-bit flip on the next
//   write (stored flipped: the next read corrects and reports it); each gives one
//   inject_done pulse.
// Expected syndromes come from the code's definition (tcm_err_injector::check_of), the
// expected responses and events from the image, the monitors and the error checker.
// It takes the knobs, wait_idle, core_req and preload_windows of tcm_test_ecc_guard.
class tcm_test_ecc_addr extends tcm_test_ecc_guard;
  int unsigned done_count[2];

  function new(string name, virtual tb_tcm_ctrl_if ctrl, virtual tb_tcm_axi_if axi_vif,
               virtual tb_tcm_port_if itcm_vif, virtual tb_tcm_port_if dtcm_vif);
    super.new(name, ctrl, axi_vif, itcm_vif, dtcm_vif);
  endfunction

  // Between two clock edges, after the monitors sampled.
  task between_edges();
    @(negedge ctrl.clk);
    #6;
  endtask

  task bd_read(int unsigned t, int unsigned w, output logic [38:0] code);
    env.port_vif[t].bd_row = w / Banks;
    #1;
    code = env.port_vif[t].bd_rdata[w%Banks];
  endtask

  task bd_write(int unsigned t, int unsigned w, logic [38:0] code);
    env.port_vif[t].bd_row = w / Banks;
    env.port_vif[t].bd_bank = w % Banks;
    env.port_vif[t].bd_wdata = code;
    env.port_vif[t].bd_wr_count++;
    #1;
  endtask

  // Record in the image the error that word w now carries.
  function void mark(int unsigned t, int unsigned w, tcm_mem_image::err_e err, logic [6:0] syndrome,
                     logic [38:0] clean_code);
    env.img[t].err[w] = err;
    env.img[t].syndrome[w] = syndrome;
    env.img[t].clean_code[w] = clean_code;
    env.inj.seq++;
    env.img[t].inject_seq[w] = env.inj.seq;
    env.img[t].port_reported[w] = 0;
  endfunction

  function ib_if_pkg::ib_tcm_req_t core_req_data(int unsigned t, int unsigned w, bit we,
                                                 logic [3:0] be, logic [31:0] wdata);
    ib_if_pkg::ib_tcm_req_t r = core_req(t, w, we, be, 1'b0);
    r.wdata = wdata;
    return r;
  endfunction

  task core_read(int unsigned t, int unsigned w);
    env.core[t].directed_q.push_back(core_req(t, w, 0, 4'hF, 1'b0));
  endtask

  task core_write(int unsigned t, int unsigned w, logic [3:0] be);
    env.core[t].directed_q.push_back(core_req(t, w, 1, be, 1'b0));
  endtask

  // Swap the codewords of words wa and wb (same bank) and expect both to read uncorrectable.
  task swap_rows(int unsigned t, int unsigned wa, int unsigned wb);
    logic [38:0] ca;
    logic [38:0] cb;
    logic [6:0]  s;
    between_edges();
    bd_read(t, wa, ca);
    bd_read(t, wb, cb);
    s = tcm_err_injector::addr_check(wa) ^ tcm_err_injector::addr_check(wb);
    tcm_log::check(s != '0 && $countones(s) % 2 == 0, $sformatf(
                   "rows of words %0d and %0d give syndrome %h", wa, wb, s));
    tcm_log::check(tcm_err_injector::syndrome_of(wa, cb) == s, "syndrome of the swapped word");
    bd_write(t, wa, cb);
    bd_write(t, wb, ca);
    mark(t, wa, tcm_mem_image::ERR_DOUBLE, s, ca);
    mark(t, wb, tcm_mem_image::ERR_DOUBLE, s, cb);
    core_read(t, wa);
    core_read(t, wb);
    wait_idle();
    env.axi.push(env.axi.make(0, env.img[t].base + 32'(4 * wa), 0, 2, ib_if_pkg::AXI_BURST_INCR));
    wait_idle();
    core_write(t, wa, 4'hF);
    core_write(t, wb, 4'hF);
    core_read(t, wa);
    core_read(t, wb);
    wait_idle();
  endtask

  // Store the all-zero (ones = 0) or all-one codeword at word w and expect it uncorrectable.
  task invalid_word(int unsigned t, int unsigned w, bit ones);
    logic [38:0] clean;
    logic [38:0] code;
    between_edges();
    bd_read(t, w, clean);
    code = ones ? '1 : '0;
    bd_write(t, w, code);
    mark(t, w, tcm_mem_image::ERR_DOUBLE, tcm_err_injector::syndrome_of(w, code), clean);
    tcm_log::check(tcm_err_injector::syndrome_of(w, code) != '0, "invalid word's syndrome");
    core_read(t, w);
    wait_idle();
    if (ones) begin
      core_write(t, w, 4'b0100);
      wait_idle();
    end
    core_write(t, w, 4'hF);
    core_read(t, w);
    wait_idle();
  endtask

  // Arm the injection port of TCM t for word w; wait for its done pulse, then disarm.
  task arm(int unsigned t, int unsigned w, bit on_write, int unsigned b0, int signed b1);
    ib_if_pkg::ib_err_inject_t inj = '0;
    inj.armed = 1'b1;
    inj.on_write = on_write;
    inj.addr = env.img[t].base + 32'(4 * w);
    inj.mask = 39'(1) << b0;
    if (b1 >= 0) inj.mask = inj.mask | (39'(1) << b1);
    between_edges();
    env.port_vif[t].inject = inj;
  endtask

  task disarm(int unsigned t, int unsigned expected_done);
    int unsigned n = 0;
    while (done_count[t] < expected_done && n < 2000) begin
      @(negedge ctrl.clk);
      n++;
    end
    tcm_log::check(
      done_count[t] == expected_done, $sformatf(
      "%s: %0d injection done pulses, expected %0d", env.img[t].name, done_count[t], expected_done
      ));
    env.port_vif[t].inject = '0;
  endtask

  task injection_port(int unsigned t);
    logic [38:0] code;
    logic [31:0] data;
    int unsigned w;
    // Single-bit flip on the next read: corrected, the stored word stays clean.
    w = 41;
    between_edges();
    bd_read(t, w, code);
    mark(t, w, tcm_mem_image::ERR_SINGLE, tcm_err_injector::column(5), code);
    arm(t, w, 1'b0, 5, -1);
    core_read(t, w);
    wait_idle();
    disarm(t, 1);
    core_read(t, w);
    wait_idle();
    // Double-bit flip on the next read: ecc_err; then a full write clears the image's error.
    w = 42;
    between_edges();
    bd_read(t, w, code);
    mark(t, w, tcm_mem_image::ERR_DOUBLE, tcm_err_injector::column(3) ^ tcm_err_injector::column(36
         ), code);
    arm(t, w, 1'b0, 3, 36);
    core_read(t, w);
    wait_idle();
    disarm(t, 2);
    core_write(t, w, 4'hF);
    core_read(t, w);
    wait_idle();
    // Single-bit flip on the next write: the write stores it, the next read corrects it.
    w = 43;
    data = $urandom;
    arm(t, w, 1'b1, 35, -1);
    env.core[t].directed_q.push_back(core_req_data(t, w, 1, 4'hF, data));
    wait_idle();
    disarm(t, 3);
    between_edges();
    bd_read(t, w, code);
    tcm_log::check(code == ({tcm_err_injector::check_of(w, data), data} ^ (39'(1) << 35)),
                   $sformatf(
                   "%s word %0d stores %h after the write injection", env.img[t].name, w, code));
    mark(t, w, tcm_mem_image::ERR_SINGLE, tcm_err_injector::column(35), {
         tcm_err_injector::check_of(w, data), data});
    core_read(t, w);
    wait_idle();
  endtask

  virtual task body();
    int unsigned fatal_before;
    done_count = '{0, 0};
    fork
      forever begin
        @(posedge ctrl.clk);
        for (int t = 0; t < 2; t++) if (env.port_vif[t].inject_done === 1'b1) done_count[t]++;
      end
    join_none
    env.wait_init();
    preload_windows();
    for (int t = 0; t < 2; t++) begin
      // Rows 2 and 3 of bank 1 (one address bit apart), rows 4 and 7 (two bits apart).
      swap_rows(t, 2 * Banks + 1, 3 * Banks + 1);
      swap_rows(t, 4 * Banks + 1, 7 * Banks + 1);
      fatal_before = env.ec.n_fatal;
      invalid_word(t, 9 * Banks, 1'b0);
      invalid_word(t, 10 * Banks + 1, 1'b1);
      tcm_log::check(
        env.ec.n_fatal == fatal_before + 1, $sformatf(
        "%s: %0d fatal RMW events, expected 1", env.img[t].name, env.ec.n_fatal - fatal_before));
      injection_port(t);
    end
  endtask
endclass
