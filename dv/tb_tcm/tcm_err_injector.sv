// tcm_err_injector: single- and double-bit errors in the SRAM models' codewords.
//
// Flips one or two bits of a word's 39-bit codeword in the mem array of its bank's RAM model
// (bank = word index mod TcmBanks, row = word index / TcmBanks), through the backdoor of the
// testbench top, between two clock edges. Only words whose data the image knows, that carry
// no error and that no port was granted in the last two cycles are chosen. Before flipping
// it checks that the codeword's data bits hold the image's data. It records the error in the
// image with the syndrome the specification's code gives (doc/tcm.rst, "SECDED code and word
// address"): the parity-check column of each flipped bit (data bit j: the j-th weight-three
// vector of seven bits in ascending order without 7'h07, 7'h19 and 7'h62; check bit k: the
// unit vector k), added. check_of gives a word's clean check bits from the same definition.
class tcm_err_injector;
  tcm_cfg                cfg;
  tcm_mem_image          img[2];
  virtual tb_tcm_port_if vif[2];
  tcm_port_monitor       mon[2];
  int unsigned           seq;
  int unsigned           n_single;
  int unsigned           n_double;

  function new(tcm_cfg cfg, tcm_mem_image img[2], virtual tb_tcm_port_if vif[2],
               tcm_port_monitor mon[2]);
    this.cfg = cfg;
    this.img = img;
    this.vif = vif;
    this.mon = mon;
  endfunction

  localparam logic [6:0] Invert = 7'h41;

  // Column of codeword bit bit_index: the data columns in ascending order, then the units.
  static function logic [6:0] column(int unsigned bit_index);
    int unsigned n = 0;
    if (bit_index >= 32) return 7'(1 << (bit_index - 32));
    for (int unsigned v = 0; v < 128; v++) begin
      if ($countones(7'(v)) == 3 && v != 'h07 && v != 'h19 && v != 'h62) begin
        if (n == bit_index) return 7'(v);
        n++;
      end
    end
    return '0;
  endfunction

  // Column of word-address bit k: the k-th nonzero even-weight vector with bit 6 clear.
  static function logic [6:0] addr_column(int unsigned k);
    int unsigned n = 0;
    for (int unsigned v = 1; v < 64; v++) begin
      if ($countones(7'(v)) % 2 == 0) begin
        if (n == k) return 7'(v);
        n++;
      end
    end
    return '0;
  endfunction

  // Address part of the check bits of word w (its offset in the TCM / 4).
  static function logic [6:0] addr_check(int unsigned w);
    logic [6:0] c = Invert;
    for (int unsigned k = 0; k < 16; k++) if (w[k]) c ^= addr_column(k);
    return c;
  endfunction

  // Clean check bits of data at word w.
  static function logic [6:0] check_of(int unsigned w, logic [31:0] data);
    logic [6:0] c = addr_check(w);
    for (int unsigned j = 0; j < 32; j++) if (data[j]) c ^= column(j);
    return c;
  endfunction

  // Syndrome of codeword code read at word w.
  static function logic [6:0] syndrome_of(int unsigned w, logic [38:0] code);
    return check_of(w, code[31:0]) ^ code[38:32];
  endfunction

  function bit can_inject(int unsigned t, int unsigned w, int unsigned now);
    return img[t].known_of(w) == 4'b1111 && !img[t].event_allowed(w, now) &&
      !mon[t].recently_granted(w, now);
  endfunction

  task automatic inject(int unsigned t, int unsigned w, bit dbl, int unsigned now);
    logic [38:0] code;
    int unsigned b0 = $urandom_range(0, CodeBits - 1);
    int unsigned b1 = $urandom_range(0, CodeBits - 2);
    if (b1 >= b0) b1++;
    vif[t].bd_row = w / Banks;
    #1;
    code = vif[t].bd_rdata[w%Banks];
    tcm_log::check(code[31:0] == img[t].data_of(w), $sformatf(
                   "%s SRAM word %h holds data %h, the image %h",
                   img[t].name,
                   img[t].base + 32'(4 * w),
                   code[31:0],
                   img[t].data_of(
                     w
                   )
                   ));
    tcm_log::check(syndrome_of(w, code) == '0, $sformatf(
                   "%s SRAM word %h holds codeword %h, not a clean codeword of the code",
                   img[t].name,
                   img[t].base + 32'(4 * w),
                   code
                   ));
    img[t].clean_code[w] = code;
    code[b0] = ~code[b0];
    img[t].syndrome[w] = column(b0);
    if (dbl) begin
      code[b1] = ~code[b1];
      img[t].syndrome[w] = column(b0) ^ column(b1);
      img[t].err[w] = tcm_mem_image::ERR_DOUBLE;
      n_double++;
    end else begin
      img[t].err[w] = tcm_mem_image::ERR_SINGLE;
      n_single++;
    end
    seq++;
    img[t].inject_seq[w] = seq;
    img[t].port_reported[w] = 0;
    vif[t].bd_bank = w % Banks;
    vif[t].bd_wdata = code;
    vif[t].bd_wr_count++;
    #1;
  endtask

  task automatic maybe_inject(int unsigned now);
    int unsigned t;
    int unsigned w;
    if (cfg.inject_pct == 0 || $urandom_range(0, 99) >= cfg.inject_pct) return;
    t = $urandom_range(0, 1);
    w = $urandom_range(0, cfg.win_bytes / 4 - 1);
    if (!can_inject(t, w, now)) return;
    inject(t, w, $urandom_range(0, 99) < cfg.inject_double_pct, now);
  endtask
endclass
