// ib_test_trace: runs a program that traces itself with the instruction trace encoder and
// checks the trace with an independent decoder (doc/trace.rst, "Verification").
//
// The program (dv/tests/cases/trace_*.c) runs its trace sessions and copies each buffer, oldest
// word first, into DTCM with the driver's dump routine: ib_tr_words[k] words of session k into
// ib_tr_buf (IB_TRACE_BUF_BYTES per session). The test records every retire-port record, and at
// the end writes, under +trace_dir (default build/test/trace), <name>_<cfg>_s<k>.bin (each dump,
// read from the reference model's memory: the words the program loaded from the buffer) and
// <name>_<cfg>.retire (one line per record: "I <pc>" for a retired instruction, "T <cause>
// <irq> <pc>" for a trap). It then runs the decoder (+trace_decoder, the Rust program of
// dv/trace, with the encoder parameters of +trace_params) on each session with the program's
// ELF, telling it when the buffer wrapped (ib_tr_wp[k], the write pointer with its wrap flag);
// the test passes when the program passes and the decoder accepts every session (its
// reconstruction matches the retire log). +trace_decode_check=ended passes the decoder's check
// that every start packet after the first follows a support packet that ended the stretch.
class ib_test_trace extends ib_test_base;
  localparam int unsigned MaxSessions = 8;

  string            lines[$];
  bit               sampling;
  string            decode_base;  // <trace_dir>/<name>_<cfg>

  function new(ib_env env);
    super.new(env);
  endfunction

  virtual task run();
    bit ok;
    sampling = 1'b1;
    fork
      sample_retire();
    join_none
    start_program(ok);
    if (ok) wait_end();
    sampling = 1'b0;
    memory_check();
    check_end();
    if (!failed) decode();
    if (cfg.bench == "trace") bench_report();
    report();
  endtask

  // Every retire-port record, program order (slot 0 first).
  task sample_retire();
    while (sampling) begin
      ib_if_pkg::ib_retire_t [1:0] r;
      @(env.probe.cb);
      if (!env.probe.cb.core_rst_n) continue;
      r = env.probe.cb.retire;
      for (int s = 0; s < 2; s++) begin
        if (!r[s].valid) continue;
        if (r[s].trap || r[s].irq) begin
          lines.push_back($sformatf("T %0x %0d %08x", r[s].cause[5:0], r[s].irq, r[s].pc));
        end else begin
          lines.push_back($sformatf("I %08x", r[s].pc));
        end
      end
    end
  endtask

  function bit [31:0] symbol(string name);
    bit [31:0] addr;
    if (ib_model_symbol_prefix(name, 0, addr) == 0) begin
      fail($sformatf("the program has no symbol %s", name));
      return '0;
    end
    return addr;
  endfunction

  function bit [31:0] model_word(bit [31:0] addr);
    int unsigned value;
    void'(ib_model_read_word(addr, value));
    return value;
  endfunction

  task decode();
    string dir;
    string base;
    string decoder;
    string retire_file;
    string params;
    string check;
    int rejected;
    int fd;
    bit [31:0] wp_addr;
    bit [31:0] words_addr;
    bit [31:0] buf_addr;
    int unsigned sessions;
    int unsigned buf_words;
    dir = "build/test/trace";
    void'($value$plusargs("trace_dir=%s", dir));
    if (!$value$plusargs(
        "trace_decoder=%s", decoder
      ) || !$value$plusargs(
        "trace_params=%s", params
      )) begin
      fail("no decoder: +trace_decoder or +trace_params is not given");
      return;
    end
    if (!$value$plusargs("trace_sessions=%d", sessions)) sessions = 1;
    if (!$value$plusargs("trace_decode_check=%s", check)) check = "";
    rejected = -1;
    if (sessions > MaxSessions) begin
      fail($sformatf("+trace_sessions=%0d: at most %0d sessions", sessions, MaxSessions));
      return;
    end
    buf_words = (cfg.cfg_name == "channel") ? 256 : 1024;
    words_addr = symbol("ib_tr_words");
    buf_addr = symbol("ib_tr_buf");
    wp_addr = symbol("ib_tr_wp");
    if (failed) return;
    void'($system($sformatf("mkdir -p %s", dir)));
    base = $sformatf("%s/%s_%s", dir, cfg.run_name, cfg.cfg_name);
    decode_base = base;
    retire_file = {base, ".retire"};
    fd = $fopen(retire_file, "w");
    if (fd == 0) begin
      fail($sformatf("cannot write %s", retire_file));
      return;
    end
    foreach (lines[i]) $fdisplay(fd, "%s", lines[i]);
    $fclose(fd);
    for (int unsigned k = 0; k < sessions; k++) begin
      int unsigned n;
      string bin;
      string wrap_arg;
      string cmd;
      int status;
      n = model_word(words_addr + 4 * k);
      if (n == 0 || n > buf_words) begin
        fail($sformatf("session %0d: %0d words dumped", k, n));
        return;
      end
      bin = $sformatf("%s_s%0d.bin", base, k);
      fd = $fopen(bin, "wb");
      for (int unsigned i = 0; i < n; i++) begin
        bit [31:0] w;
        w = model_word(buf_addr + 4 * (k * buf_words + i));
        $fwrite(fd, "%c%c%c%c", w[7:0], w[15:8], w[23:16], w[31:24]);
      end
      $fclose(fd);
      // A buffer that wrapped (trRamWrap, bit 0 of the write pointer) starts inside a packet.
      wrap_arg = (model_word(wp_addr + 4 * k) & 32'd1) != 0 ? "wrap" : "";
      cmd = $sformatf("%s %s %s %s %s %s %s", decoder, params, cfg.elf, bin, retire_file, wrap_arg,
                      check);
      status = $system($sformatf("%s > %s_s%0d.decode 2>&1", cmd, base, k));
      $display("ib_tb: trace session %0d: %0d words, decoder exit %0d (%s_s%0d.decode)", k, n,
               status, base, k);
      // Every session is decoded; the first one the decoder rejects fails the test.
      if (status != 0 && rejected < 0) rejected = k;
    end
    if (rejected >= 0) begin
      fail($sformatf(
           "trace session %0d: the decoder rejects the trace (%s_s%0d.decode)",
           rejected,
           base,
           rejected
           ));
    end
  endtask
  // make bench: trace_bits_per_instr from the decoder's report of session 0 (bits of the dump
  // from its first sync packet on, per record traced and matched), trace_overflow_drops from
  // the drop counter the program read at the end (ib_tr_drops).
  function void bench_report();
    string line;
    string path;
    real bits;
    bit found;
    int fd;
    int unsigned drops;
    found = 1'b0;
    path = {decode_base, "_s0.decode"};
    fd = failed ? 0 : $fopen(path, "r");
    if (fd != 0) begin
      while ($fgets(
        line, fd
      ) != 0) begin
        if ($sscanf(line, "trace_bits_per_record: %f", bits) == 1) found = 1'b1;
      end
      $fclose(fd);
    end
    if (!found) begin
      ib_bench_stats::metric_line("trace_bits_per_instr", "not measured", "<= 1.0", 1'b0);
      ib_bench_stats::metric_line("trace_overflow_drops", "not measured", "0", 1'b0);
      fail("trace figures not measured");
      return;
    end
    drops = model_word(symbol("ib_tr_drops"));
    ib_bench_stats::metric_line("trace_bits_per_instr", $sformatf("%0.3f", bits), "<= 1.0",
                                bits <= 1.0);
    ib_bench_stats::metric_line("trace_overflow_drops", $sformatf("%0d", drops), "0", drops == 0);
  endfunction
endclass
