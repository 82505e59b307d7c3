// tcm_err_checker: error events of both TCMs against the injected errors.
//
// Expected events, from the specification: a port access that reads a word with an injected
// error (core read, fetch read, AXI-side read of an enabled word, or the read of a partial
// write's read-modify-write) reports it on that port's event source: corrected for a
// single-bit error (once: the word is then written back corrected), uncorrected for a
// double-bit error (every access), with the word's byte address, the source code of that
// TCM and port, and the syndrome of the flipped bits. Every expected event must appear within
// 40 cycles. Other events are accepted only for words that carry an injected error (or lost
// it in the last 64 cycles), such as the scrubber's. After a corrected event the SRAM
// codeword must be the clean one again within 24 cycles, unless the word was written. A
// scrubber's corrected event also clears the word's error, and then a port need not report it.
class tcm_err_checker;
  typedef struct {
    int unsigned tcm;
    int unsigned src;
    int unsigned w;
    bit          corrected;
    logic [6:0]  syndrome;
    int unsigned deadline;
  } exp_event_t;

  typedef struct {
    int unsigned tcm;
    int unsigned w;
    int unsigned due;
    int unsigned seq;
    int unsigned writes;
  } clean_check_t;

  tcm_mem_image          img[2];
  virtual tb_tcm_port_if vif[2];
  exp_event_t            exp_q[$];
  clean_check_t          clean_q[$];

  int unsigned n_events;
  int unsigned n_corrected;
  int unsigned n_uncorrected;
  int unsigned n_fatal;
  int unsigned n_matched;
  int unsigned n_scrub;
  int unsigned n_written_back;

  function new(tcm_mem_image itcm, tcm_mem_image dtcm, virtual tb_tcm_port_if itcm_vif,
               virtual tb_tcm_port_if dtcm_vif);
    img[TcmItcm] = itcm;
    img[TcmDtcm] = dtcm;
    vif[TcmItcm] = itcm_vif;
    vif[TcmDtcm] = dtcm_vif;
  endfunction

  function void reset_state();
    exp_q.delete();
    clean_q.delete();
  endfunction

  static function ib_if_pkg::ib_err_src_e src_code(int unsigned tcm, int unsigned src);
    if (tcm == TcmItcm) begin
      case (src)
        SrcFetch: return ib_if_pkg::ERR_SRC_ITCM_FETCH;
        SrcCore:  return ib_if_pkg::ERR_SRC_ITCM_CORE;
        SrcAxi:   return ib_if_pkg::ERR_SRC_ITCM_AXI;
        default:  return ib_if_pkg::ERR_SRC_ITCM_SCRUB;
      endcase
    end
    case (src)
      SrcCore: return ib_if_pkg::ERR_SRC_DTCM_CORE;
      SrcAxi:  return ib_if_pkg::ERR_SRC_DTCM_AXI;
      default: return ib_if_pkg::ERR_SRC_DTCM_SCRUB;
    endcase
  endfunction

  function void schedule_clean_check(int unsigned tcm, int unsigned w, int unsigned now);
    clean_check_t c;
    c.tcm = tcm;
    c.w = w;
    c.due = now + 24;
    c.seq = img[tcm].inject_seq[w];
    c.writes = img[tcm].writes_of(w);
    clean_q.push_back(c);
  endfunction

  // A port access of word w that reads it (read, or the read of a read-modify-write).
  function void on_access(int unsigned tcm, int unsigned src, int unsigned w, int unsigned now);
    exp_event_t e;
    tcm_mem_image::err_e err = img[tcm].err_of(w);
    if (err == tcm_mem_image::ERR_NONE) return;
    if (err == tcm_mem_image::ERR_SINGLE) begin
      if (img[tcm].port_reported[w]) return;
      img[tcm].port_reported[w] = 1;
      schedule_clean_check(tcm, w, now);
    end
    e.tcm = tcm;
    e.src = src;
    e.w = w;
    e.corrected = (err == tcm_mem_image::ERR_SINGLE);
    e.syndrome = img[tcm].syndrome[w];
    e.deadline = now + 40;
    exp_q.push_back(e);
  endfunction

  function void check_event(int unsigned tcm, int unsigned src, ib_if_pkg::ib_err_event_t ev,
                            int unsigned now);
    int unsigned w;
    int          found = -1;
    n_events++;
    if (ev.corrected) n_corrected++;
    if (ev.uncorrected) n_uncorrected++;
    if (ev.fatal) n_fatal++;
    if (src == SrcScrub) n_scrub++;
    tcm_log::check(!(ev.corrected && ev.uncorrected), $sformatf(
                   "%s event both corrected and uncorrected", img[tcm].name));
    // A core partial write lost to a double error is a fatal ERR_SRC_TCM_RMW event with the
    // write's byte enables (neither 0 nor all four).
    if (ev.fatal) begin
      tcm_log::check(
        src == SrcCore && ev.uncorrected && ev.src == ib_if_pkg::ERR_SRC_TCM_RMW &&
                     ev.be != 4'h0 && ev.be != 4'hF,
        $sformatf(
        "%s fatal event on index %0d: source %0d, be %h", img[tcm].name, src, ev.src, ev.be));
    end else
      tcm_log::check(ev.src == src_code(tcm, src), $sformatf(
                     "%s event source %0d on index %0d, expected %0d",
                     img[tcm].name,
                     ev.src,
                     src,
                     src_code(
                       tcm, src
                     )
                     ));
    if (!img[tcm].contains(ev.addr) || ev.addr[1:0] != 2'b00) begin
      tcm_log::error($sformatf(
                     "%s event address %h outside the TCM or not a word", img[tcm].name, ev.addr));
      return;
    end
    w = img[tcm].index(ev.addr);
    foreach (exp_q[i]) begin
      if (exp_q[i].tcm == tcm && exp_q[i].src == src && exp_q[i].w == w &&
          exp_q[i].corrected == ev.corrected) begin
        found = i;
        break;
      end
    end
    if (found >= 0) begin
      n_matched++;
      tcm_log::check(ev.syndrome == exp_q[found].syndrome, $sformatf(
                     "%s event at %h syndrome %h, expected %h",
                     img[tcm].name,
                     ev.addr,
                     ev.syndrome,
                     exp_q[found].syndrome
                     ));
      exp_q.delete(found);
    end else if (img[tcm].event_allowed(w, now)) begin
      if (img[tcm].syndrome.exists(w)) begin
        tcm_log::check(ev.syndrome == img[tcm].syndrome[w], $sformatf(
                       "%s event at %h syndrome %h, expected %h",
                       img[tcm].name,
                       ev.addr,
                       ev.syndrome,
                       img[tcm].syndrome[w]
                       ));
      end
      if (img[tcm].err_of(w) == tcm_mem_image::ERR_SINGLE) begin
        tcm_log::check(ev.corrected, $sformatf(
                       "%s uncorrected event at %h, a single-bit error", img[tcm].name, ev.addr));
        if (src == SrcScrub) begin
          // The scrubber corrected it: a port read around now may see it or not.
          schedule_clean_check(tcm, w, now);
          for (int i = exp_q.size() - 1; i >= 0; i--) begin
            if (exp_q[i].tcm == tcm && exp_q[i].w == w && exp_q[i].corrected) exp_q.delete(i);
          end
          img[tcm].error_cleared(w, now);
        end
      end
      if (img[tcm].err_of(w) == tcm_mem_image::ERR_DOUBLE) begin
        tcm_log::check(ev.uncorrected, $sformatf(
                       "%s corrected event at %h, a double-bit error", img[tcm].name, ev.addr));
      end
    end else begin
      tcm_log::error($sformatf(
                     "%s unexpected error event: source %0d %s at %h",
                     img[tcm].name,
                     src,
                     ev.corrected ? "corrected" : "uncorrected",
                     ev.addr
                     ));
    end
  endfunction

  function void sample (int unsigned now);
    for (int unsigned t = 0; t < 2; t++) begin
      for (int unsigned s = 0; s < 4; s++) begin
        ib_if_pkg::ib_err_event_t ev = vif[t].err_event[s];
        if (ev.corrected || ev.uncorrected) check_event(t, s, ev, now);
      end
    end
    while (exp_q.size() > 0 && exp_q[0].deadline < now) begin
      tcm_log::error($sformatf(
                     "%s: no %s error event from source %0d for word %h",
                     img[exp_q[0].tcm].name,
                     exp_q[0].corrected ? "corrected" : "uncorrected",
                     exp_q[0].src,
                     img[exp_q[0].tcm].base + 32'(4 * exp_q[0].w)
                     ));
      void'(exp_q.pop_front());
    end
  endfunction

  task automatic bd_read(int unsigned tcm, int unsigned w, output logic [38:0] code);
    vif[tcm].bd_row = w / Banks;
    #1;
    code = vif[tcm].bd_rdata[w%Banks];
  endtask

  // Written back corrected: the SRAM holds the codeword from before the injection again.
  task automatic clean_checks(int unsigned now);
    int unsigned n = 0;
    // At most three backdoor reads a cycle (they take time between the clock edges).
    while (clean_q.size() > 0 && clean_q[0].due <= now && n < 3) begin
      clean_check_t c;
      logic [38:0]  code;
      n++;
      c = clean_q.pop_front();
      if (img[c.tcm].inject_seq[c.w] != c.seq || img[c.tcm].writes_of(c.w) != c.writes) begin
        continue;
      end
      bd_read(c.tcm, c.w, code);
      if (code == img[c.tcm].clean_code[c.w]) begin
        n_written_back++;
        img[c.tcm].error_cleared(c.w, now);
      end else begin
        tcm_log::error($sformatf(
                       "%s word %h: single-bit error not written back corrected (%h, clean %h)",
                       img[c.tcm].name,
                       img[c.tcm].base + 32'(4 * c.w),
                       code,
                       img[c.tcm].clean_code[c.w]
                       ));
        img[c.tcm].error_cleared(c.w, now);
      end
    end
  endtask

  function void final_check();
    foreach (exp_q[i]) begin
      tcm_log::error($sformatf(
                     "%s: error event never reported from source %0d for word %h",
                     img[exp_q[i].tcm].name,
                     exp_q[i].src,
                     img[exp_q[i].tcm].base + 32'(4 * exp_q[i].w)
                     ));
    end
  endfunction
endclass
