// ib_mem_compare: the end-of-test comparison of every memory of the test bench with the
// reference model's memory, so that a lost store or write-back, or a DMA write at the wrong
// place, fails the test. Both TCMs are read word by word through the SRAM backdoor
// (ib_probe_if): each codeword's data bits, corrected when the code (doc/common.rst, as
// ib_ecc_injector computes it) shows a single-bit error, must equal the model's word; a word
// the model marks as uncorrectable is skipped, any other uncorrectable or unknown codeword
// fails. The AXI masters' memory image (ib_mem_image) is compared with the model over every
// word either of them holds in Memory and Uncached memory; Memory only when compare_cached is
// set (a program that ends without its final cache flush leaves dirty lines in the D-cache).
class ib_mem_compare;
  localparam int unsigned MaxReported = 4;

  virtual ib_probe_if vif;
  ib_tb_cfg           cfg;
  ib_mem_image        image;
  ib_ecc_injector     code;
  bit                 compare_tcm;
  bit                 compare_cached;
  int unsigned        mismatches;
  string              first_error;
  longint unsigned    words_compared;

  function new(virtual ib_probe_if vif, ib_tb_cfg cfg, ib_mem_image image);
    this.vif = vif;
    this.cfg = cfg;
    this.image = image;
    code = new(vif, cfg);
    compare_tcm = 1'b1;
    compare_cached = 1'b1;
    mismatches = 0;
    first_error = "";
    words_compared = 0;
  endfunction

  function void mismatch(string msg);
    mismatches++;
    if (mismatches == 1) first_error = msg;
    if (mismatches <= MaxReported) $display("[%0t] memory compare: ERROR %s", $time, msg);
  endfunction

  // The data of a codeword: corrected for one flipped bit; ok = 0 when it is not a codeword
  // with at most one error.
  function bit [31:0] data_of(bit [31:0] addr, bit [38:0] cw, output bit ok);
    bit [6:0] s;
    bit [38:0] fixed;
    ok = 1'b0;
    if ($isunknown(cw)) return '0;
    s = code.syndrome_of(addr, cw);
    fixed = cw;
    if (s != 0) begin
      int hit;
      hit = -1;
      for (int unsigned j = 0; j < 39; j++) if (code.column[j] == s) hit = int'(j);
      if (hit < 0) return '0;
      fixed[hit] = ~fixed[hit];
    end
    ok = 1'b1;
    return fixed[31:0];
  endfunction

  // One TCM word through the backdoor (between clock edges); ok = 0 unless it is a codeword
  // with at most one flipped bit.
  task tcm_word(bit [31:0] addr, output bit [31:0] data, output bit ok);
    bit          itcm;
    int unsigned index;
    bit [38:0]   cw;
    itcm = addr < ib_tb_cfg::DtcmBase;
    index = (addr - (itcm ? ib_tb_cfg::ItcmBase : ib_tb_cfg::DtcmBase)) / 4;
    vif.bd_itcm = itcm;
    vif.bd_row = index / vif.bd_banks;
    #1;
    cw = itcm ? vif.bd_itcm_rdata[index % vif.bd_banks] : vif.bd_dtcm_rdata[index % vif.bd_banks];
    data = data_of(addr, cw, ok);
  endtask

  // One TCM through the backdoor, row by row (between clock edges).
  task compare_one_tcm(bit itcm);
    bit [31:0] base;
    int unsigned bytes;
    int unsigned banks;
    base = itcm ? ib_tb_cfg::ItcmBase : ib_tb_cfg::DtcmBase;
    bytes = itcm ? cfg.itcm_bytes : cfg.dtcm_bytes;
    banks = vif.bd_banks;
    for (int unsigned row = 0; row < bytes / 4 / banks; row++) begin
      vif.bd_itcm = itcm;
      vif.bd_row = row;
      #1;
      for (int unsigned b = 0; b < banks; b++) begin
        bit [31:0] addr;
        bit [38:0] cw;
        bit [31:0] rtl;
        bit [31:0] model;
        bit ok;
        addr = base + 4 * (row * banks + b);
        cw = itcm ? vif.bd_itcm_rdata[b] : vif.bd_dtcm_rdata[b];
        if (ib_model_is_poisoned(addr) != 0) continue;
        rtl = data_of(addr, cw, ok);
        void'(ib_model_read_word(addr, model));
        words_compared++;
        if (!ok) begin
          mismatch($sformatf(
                   "%s word 0x%08x holds codeword 0x%010x, uncorrectable, model 0x%08x",
                   itcm ? "ITCM" : "DTCM",
                   addr,
                   cw,
                   model
                   ));
        end else if (rtl != model) begin
          mismatch(
            $sformatf(
            "%s word 0x%08x holds 0x%08x, model 0x%08x", itcm ? "ITCM" : "DTCM", addr, rtl, model));
        end
      end
    end
  endtask

  function void compare_word(bit [31:0] addr);
    bit [31:0] model;
    bit [31:0] rtl;
    if (image.in_mem(addr) && !compare_cached) return;
    // A word of a bus-error window of the test keeps nothing that is stored there.
    if (ib_model_is_poisoned(addr) != 0) return;
    rtl = image.read_word(addr);
    void'(ib_model_read_word(addr, model));
    words_compared++;
    if (rtl != model) begin
      mismatch($sformatf(
               "%s word 0x%08x holds 0x%08x, model 0x%08x",
               image.in_mem(
                 addr
               ) ? "Memory" : "Uncached memory",
               addr,
               rtl,
               model
               ));
    end
  endfunction

  // Every comparison; returns the first mismatch or "".
  task compare(output string err);
    bit [31:0] list[$];
    bit [31:0] page;
    int unsigned idx;
    mismatches = 0;
    first_error = "";
    words_compared = 0;
    if (compare_tcm) begin
      compare_one_tcm(1'b1);
      compare_one_tcm(1'b0);
    end
    image.words(list);
    foreach (list[i]) compare_word(list[i]);
    idx = 0;
    while (ib_model_page(
      idx, page
    ) != 0) begin
      for (int unsigned off = 0; off < 4096; off += 4) begin
        if (!image.mem.exists(
            page + off
          ) && !image.mem.exists(
            page + off + 1
          ) && !image.mem.exists(
            page + off + 2
          ) && !image.mem.exists(
            page + off + 3
          )) begin
          compare_word(page + off);
        end
      end
      idx++;
    end
    $display("ib_tb: memory compare: %0d words, %0d mismatches%s", words_compared, mismatches,
             compare_tcm ? "" : " (TCMs not compared)");
    err = mismatches == 0 ? "" : $sformatf(
      "memory compare: %0d words differ from the model, first: %s", mismatches, first_error);
  endtask
endclass
