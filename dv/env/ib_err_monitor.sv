// ib_err_monitor: checks every error event of both TCMs against the errors injected.
//
// Sampled at each core clock edge (sample()): err_event_o[0..3] of ITCM and DTCM (fetch, core,
// AXI side, scrubber; doc/tcm.rst, "Error events"). Every event must
// * flag either a corrected or an uncorrected error, not both;
// * carry the source of its port (ITCM: ERR_SRC_ITCM_FETCH/CORE/AXI/SCRUB; DTCM:
//   ERR_SRC_DTCM_CORE/AXI/SCRUB; the DTCM has no fetch port, so its port 0 stays idle), or,
//   on a core port, be a fatal ERR_SRC_TCM_RMW event (a partial store lost to a double-bit
//   error, with its byte enables; counted as the core port's uncorrected event);
// * name, as a word-aligned byte address, a word in which an error was injected;
// * carry the syndrome of the injected bits and the kind of the injection (one bit flipped:
//   corrected; two: uncorrected).
// A single-bit error is reported exactly once, whatever port reads it: a second corrected
// event for the same injection is an error. Double-bit errors are reported by every access
// and only counted. check_word() compares one word's counts from one source (or from all)
// with the counts a program expects and, for a reported single-bit error, that the stored
// codeword is clean again (the correction was written back). pair_seen() tells whether the
// corrected event of a word came in the same cycle as an uncorrected event of another source.
class ib_err_monitor;
  localparam int unsigned Ports = 4;
  localparam int unsigned Sources = 16;
  localparam int unsigned AllSources = 255;  // check_word: the sum over every source
  // A read can find an error whose word is overwritten in the next cycle, before its event
  // appears (two cycles after the read's grant, later from a queue): after a re-injection the
  // replaced injection's report is accepted for this many cycles.
  localparam longint unsigned LateEventCycles = 8;

  typedef struct {
    bit [31:0]       addr;
    bit              dbl;
    bit [6:0]        syndrome;
    bit [38:0]       clean_code;
    longint unsigned inject_cycle;
    int unsigned     n_corr[Sources];
    int unsigned     n_uncorr[Sources];
    int unsigned     n_corr_total;
    longint unsigned corr_cycle;
    bit              checked;
    // The injection this one replaced, while its report may still be on the way
    bit              prev_pending;
    bit [6:0]        prev_syndrome;
  } word_t;

  virtual ib_probe_if vif;
  ib_tb_cfg           cfg;
  ib_ecc_injector     inj;
  // Random injection (ib_test_ecc_random): a word may be injected again once its error was
  // reported or overwritten; the caller keeps the injections far enough apart.
  bit                 allow_reinject;
  word_t              words[bit [31:0]];
  // Sources with an uncorrected event, per cycle
  bit [Sources-1:0]   uncorr_srcs[longint unsigned];
  longint unsigned    n_events;
  longint unsigned    n_corrected;
  longint unsigned    n_uncorrected;
  longint unsigned    n_late;         // reports of replaced injections (see LateEventCycles)
  longint unsigned    n_fatal;        // partial stores lost to a double-bit error
  int unsigned        errors;
  string              first_error;

  function new(virtual ib_probe_if vif, ib_tb_cfg cfg, ib_ecc_injector inj);
    this.vif = vif;
    this.cfg = cfg;
    this.inj = inj;
    allow_reinject = 1'b0;
    n_events = 0;
    n_corrected = 0;
    n_uncorrected = 0;
    n_late = 0;
    n_fatal = 0;
    errors = 0;
    first_error = "";
  endfunction

  function void error(string msg);
    errors++;
    if (errors == 1) first_error = $sformatf("error events: %s", msg);
    $display("[%0t] err_monitor: ERROR %s", $time, msg);
  endfunction

  static function string src_name(int unsigned src);
    ib_if_pkg::ib_err_src_e e;
    e = ib_if_pkg::ib_err_src_e'(src);
    return e.name();
  endfunction

  // Source that port p of the ITCM (itcm = 1) or DTCM must report.
  static function int expected_src(bit itcm, int unsigned p);
    if (itcm) return int'(p);  // ERR_SRC_ITCM_FETCH + p
    if (p == 0) return -1;  // the DTCM has no fetch port
    return int'(ib_if_pkg::ERR_SRC_DTCM_CORE) + int'(p) - 1;
  endfunction

  // A new injection: events for the word are expected from now on.
  function void add_word(bit [31:0] addr, bit dbl, bit [6:0] syndrome, bit [38:0] clean_code,
                         longint unsigned cycle);
    word_t w;
    if (!allow_reinject && words.exists(
        addr
      ) && !words[addr].dbl && words[addr].n_corr_total == 0) begin
      error($sformatf("word 0x%08x injected again before its single-bit error was reported", addr));
    end
    w.addr = addr;
    w.dbl = dbl;
    w.syndrome = syndrome;
    w.clean_code = clean_code;
    w.inject_cycle = cycle;
    foreach (w.n_corr[s]) begin
      w.n_corr[s] = 0;
      w.n_uncorr[s] = 0;
    end
    w.n_corr_total = 0;
    w.corr_cycle = 0;
    w.checked = 1'b0;
    w.prev_pending = words.exists(addr) && !words[addr].dbl && words[addr].n_corr_total == 0;
    w.prev_syndrome = words.exists(addr) ? words[addr].syndrome : '0;
    words[addr] = w;
  endfunction

  function void sample (longint unsigned cycle);
    ib_if_pkg::ib_err_event_t ev;
    if (!vif.cb.core_rst_n) return;
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned p = 0; p < Ports; p++) begin
        ev = (t == 1) ? vif.cb.itcm_err_event[p] : vif.cb.dtcm_err_event[p];
        if ($isunknown({ev.corrected, ev.uncorrected})) begin
          error($sformatf(
                "%s event port %0d: valid flags unknown at cycle %0d",
                (t == 1) ? "ITCM" : "DTCM",
                p,
                cycle
                ));
          continue;
        end
        if (ev.corrected || ev.uncorrected) check_event(t == 1, p, ev, cycle);
      end
    end
  endfunction

  function void check_event(bit itcm, int unsigned p, ib_if_pkg::ib_err_event_t ev,
                            longint unsigned cycle);
    string where;
    int    src;
    where = $sformatf(
      "%s port %0d at cycle %0d (addr 0x%08x, src %0d, syndrome 0x%02x, %s)",
      itcm ? "ITCM" : "DTCM",
      p,
      cycle,
      ev.addr,
      ev.src,
      ev.syndrome,
      ev.corrected ? "corrected" : "uncorrected"
    );
    n_events++;
    if (ev.corrected) n_corrected++;
    else n_uncorrected++;
    if (ev.corrected && ev.uncorrected) begin
      error({"event flags both a corrected and an uncorrected error: ", where});
      return;
    end
    src = expected_src(itcm, p);
    if (src < 0) begin
      error({"event on the DTCM's fetch port, which does not exist: ", where});
      return;
    end
    if (ev.fatal) begin
      if (p != 1 || ev.src != ib_if_pkg::ERR_SRC_TCM_RMW || !ev.uncorrected || ev.be == 4'h0 ||
          ev.be == 4'hF) begin
        error($sformatf(
              "fatal event of source %s, byte enables %h: %s", src_name(int'(ev.src)), ev.be, where
              ));
        return;
      end
      if (words.exists(ev.addr) && !words[ev.addr].dbl) begin
        error({"a partial store lost to a single-bit error: ", where});
        return;
      end
      n_fatal++;
    end else if (int'(ev.src) != src) begin
      error($sformatf("source %s, expected %s: %s", src_name(int'(ev.src)), src_name(src), where));
      return;
    end
    if (ev.addr[1:0] != 2'b00 || (itcm ? !cfg.in_itcm(ev.addr) : !cfg.in_dtcm(ev.addr))) begin
      error({"address is not a word of this TCM: ", where});
      return;
    end
    if (!words.exists(ev.addr)) begin
      error({"event for a word with no injected error: ", where});
      return;
    end
    if (ev.syndrome != words[ev.addr].syndrome && ev.corrected && words[ev.addr].prev_pending &&
        ev.syndrome == words[ev.addr].prev_syndrome &&
        cycle <= words[ev.addr].inject_cycle + LateEventCycles) begin
      // The report of the replaced injection, read just before it was overwritten.
      words[ev.addr].prev_pending = 1'b0;
      n_late++;
      return;
    end
    if (ev.syndrome != words[ev.addr].syndrome) begin
      error($sformatf(
            "syndrome 0x%02x, the injected bits give 0x%02x: %s",
            ev.syndrome,
            words[ev.addr].syndrome,
            where
            ));
      return;
    end
    if (words[ev.addr].dbl) begin
      if (ev.corrected) begin
        error({"a double-bit error reported as corrected: ", where});
        return;
      end
      words[ev.addr].n_uncorr[src]++;
      uncorr_srcs[cycle][src] = 1'b1;
    end else begin
      if (ev.uncorrected) begin
        error({"a single-bit error reported as uncorrected: ", where});
        return;
      end
      words[ev.addr].n_corr[src]++;
      words[ev.addr].n_corr_total++;
      if (words[ev.addr].n_corr_total > 1) begin
        error({"a single-bit error reported a second time: ", where});
        return;
      end
      words[ev.addr].corr_cycle = cycle;
    end
  endfunction

  // Compares the events of the word at addr from source src with the expected counts
  // (n_uncorr_min: at least that many uncorrected events when at_least is set, else exactly).
  // A single-bit word must also be clean in the SRAM again. Returns "" or the first mismatch.
  task check_word(bit [31:0] addr, int unsigned src, int unsigned n_corr, int unsigned n_uncorr,
                  bit at_least, output string msg);
    bit [38:0]   code;
    int unsigned corr;
    int unsigned uncorr;
    string       name;
    msg = "";
    if (!words.exists(addr)) begin
      msg = $sformatf("no error was injected at 0x%08x", addr);
      return;
    end
    if (src >= Sources && src != AllSources) begin
      msg = $sformatf("source %0d out of range", src);
      return;
    end
    words[addr].checked = 1'b1;
    corr = 0;
    uncorr = 0;
    for (int unsigned s = 0; s < Sources; s++) begin
      if (src == AllSources || s == src) begin
        corr += words[addr].n_corr[s];
        uncorr += words[addr].n_uncorr[s];
      end
    end
    name = (src == AllSources) ? "all sources" : src_name(src);
    if (corr != n_corr) begin
      msg = $sformatf("word 0x%08x: %0d corrected events from %s, expected %0d", addr, corr, name,
                      n_corr);
      return;
    end
    if (at_least ? uncorr < n_uncorr : uncorr != n_uncorr) begin
      msg = $sformatf(
        "word 0x%08x: %0d uncorrected events from %s, expected %s%0d",
        addr,
        uncorr,
        name,
        at_least ? "at least " : "",
        n_uncorr
      );
      return;
    end
    if (!words[addr].dbl && words[addr].n_corr_total == 1) begin
      // Written back: a clean codeword again (the injected one, or the merge of a later
      // partial write, whose data the program checks with a load).
      inj.read_code(addr, code);
      if ($isunknown(code) || inj.syndrome_of(addr, code) != 0) begin
        msg = $sformatf(
          "word 0x%08x: corrected and reported, but the SRAM holds 0x%010x %s",
          addr,
          code,
          "(not a clean codeword)"
        );
        return;
      end
    end
  endtask

  // The data of a word injected with a single-bit error, as it was before the injection.
  function bit single_data(bit [31:0] addr, output bit [31:0] data);
    data = '0;
    if (!words.exists(addr) || words[addr].dbl) return 1'b0;
    data = words[addr].clean_code[31:0];
    return 1'b1;
  endfunction

  // The word's checks are done by the caller (a race may or may not report the error).
  function void mark_checked(bit [31:0] addr);
    if (words.exists(addr)) words[addr].checked = 1'b1;
  endfunction

  // Events of the word at addr from source src so far.
  function int unsigned events_of(bit [31:0] addr, int unsigned src);
    if (!words.exists(addr) || src >= Sources) return 0;
    return words[addr].n_corr[src] + words[addr].n_uncorr[src];
  endfunction

  // 1 when the corrected event of the word at addr came in a cycle in which src reported an
  // uncorrected error.
  function bit pair_seen(bit [31:0] addr, int unsigned src);
    longint unsigned c;
    if (!words.exists(addr) || words[addr].dbl || words[addr].n_corr_total != 1) return 1'b0;
    c = words[addr].corr_cycle;
    return uncorr_srcs.exists(c) && uncorr_srcs[c][src];
  endfunction

  // Cycle of the last injection or corrected event of the word (0 if none).
  function longint unsigned last_activity(bit [31:0] addr);
    if (!words.exists(addr)) return 0;
    return (words[addr].corr_cycle > words[addr].inject_cycle) ? words[addr].corr_cycle :
        words[addr].inject_cycle;
  endfunction

  // Words injected but never checked by the program.
  function string unchecked();
    foreach (words[a]) begin
      if (!words[a].checked) return $sformatf("0x%08x", a);
    end
    return "";
  endfunction
endclass
