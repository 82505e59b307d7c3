// ib_ecc_injector: single- and double-bit errors in the stored codewords of ITCM and DTCM.
//
// A TCM word at byte address a (word index w = (a - base) / 4) lives in bank w mod TcmBanks,
// row w / TcmBanks, as one 39-bit codeword of the bank's ib_ram_1p behavioral model; the
// harness gives the backdoor to those arrays through ib_probe_if (bd_*). inject() reads the
// codeword between two clock edges, requires it to be a clean codeword of the code, flips one
// or two distinct bits and writes it back, then reads it again. The code is worked out here
// as doc/tcm.rst ("SECDED code and word address") defines it, not from the design's package:
// H = [D | I7], the data columns the weight-three 7-bit vectors in ascending order without
// 7'h07, 7'h19 and 7'h62; the check bits also take, per word-address bit k (the word's offset
// in its TCM / 4), the k-th nonzero even-weight vector with bit 6 clear, and 7'h41. The
// syndrome of a set of flipped bits is the XOR of their columns. A double-bit word is
// reported to the reference model (ib_model_poison).
class ib_ecc_injector;
  localparam int unsigned CodeBits = 39;
  localparam int unsigned DataBits = 32;
  localparam int unsigned CheckBits = 7;
  localparam int unsigned BackdoorDelayPs = 100;

  virtual ib_probe_if vif;
  ib_tb_cfg           cfg;
  localparam int unsigned AddrBits = 16;
  localparam bit [6:0] Invert = 7'h41;

  bit [6:0]           column[CodeBits];
  bit [6:0]           addr_column[AddrBits];
  int unsigned        n_single;
  int unsigned        n_double;
  string              last_error;

  function new(virtual ib_probe_if vif, ib_tb_cfg cfg);
    int unsigned j;
    this.vif = vif;
    this.cfg = cfg;
    n_single = 0;
    n_double = 0;
    last_error = "";
    j = 0;
    for (int unsigned v = 0; v < 128; v++) begin
      if ($countones(7'(v)) == 3 && v != 'h07 && v != 'h19 && v != 'h62) begin
        column[j] = 7'(v);
        j++;
      end
    end
    for (int unsigned k = 0; k < CheckBits; k++) column[DataBits+k] = 7'(1 << k);
    j = 0;
    for (int unsigned v = 1; v < 64 && j < AddrBits; v++) begin
      if ($countones(7'(v)) % 2 == 0) begin
        addr_column[j] = 7'(v);
        j++;
      end
    end
  endfunction

  // Syndrome of the codeword of the TCM word at byte address addr: the check bits recomputed
  // from its data bits and its word address, XOR its check bits.
  function bit [6:0] syndrome_of(bit [31:0] addr, bit [CodeBits-1:0] code);
    bit [6:0] s;
    bit [31:0] w;
    w = word_index(addr);
    s = code[CodeBits-1:DataBits] ^ Invert;
    for (int unsigned j = 0; j < DataBits; j++) begin
      if (code[j]) s = s ^ column[j];
    end
    for (int unsigned k = 0; k < AddrBits; k++) begin
      if (w[k]) s = s ^ addr_column[k];
    end
    return s;
  endfunction

  // Check bits of a data word at addr (the clean codeword is {check_of(addr, d), d}).
  function bit [6:0] check_of(bit [31:0] addr, bit [31:0] data);
    return syndrome_of(addr, {7'h00, data});
  endfunction

  function int unsigned banks();
    return vif.bd_banks;
  endfunction

  function bit [31:0] word_index(bit [31:0] addr);
    return (addr - (cfg.in_itcm(addr) ? ib_tb_cfg::ItcmBase : ib_tb_cfg::DtcmBase)) >> 2;
  endfunction

  // Codeword of the TCM word at addr, through the backdoor (called between clock edges).
  task read_code(bit [31:0] addr, output bit [CodeBits-1:0] code);
    bit [31:0] w;
    w = word_index(addr);
    vif.bd_itcm = cfg.in_itcm(addr);
    vif.bd_row = w / banks();
    #1;
    code = cfg.in_itcm(addr) ? vif.bd_itcm_rdata[w%banks()] : vif.bd_dtcm_rdata[w%banks()];
  endtask

  task write_code(bit [31:0] addr, bit [CodeBits-1:0] code);
    bit [31:0] w;
    w = word_index(addr);
    vif.bd_itcm = cfg.in_itcm(addr);
    vif.bd_row = w / banks();
    vif.bd_bank = w % banks();
    vif.bd_wdata = code;
    vif.bd_wr_count = vif.bd_wr_count + 1;
    #1;
  endtask

  // Flips bit_count (1 or 2) distinct random bits of the codeword of the word at addr (word
  // aligned, inside a TCM). Returns 0 with last_error set when the word cannot be injected.
  task inject(bit [31:0] addr, int unsigned bit_count, output bit ok, output bit [6:0] syndrome,
              output bit [CodeBits-1:0] clean_code, output int unsigned b0, output int unsigned b1);
    bit [CodeBits-1:0] code;
    bit [CodeBits-1:0] check;
    ok = 1'b0;
    syndrome = '0;
    clean_code = '0;
    b0 = 0;
    b1 = 0;
    if (!cfg.in_tcm(addr) || addr[1:0] != 2'b00 || !(bit_count inside {1, 2})) begin
      last_error = $sformatf("cannot inject %0d bits at 0x%08x", bit_count, addr);
      return;
    end
    // Between edges: after the edge's updates, well before the next edge.
    #(BackdoorDelayPs);
    read_code(addr, code);
    if ($isunknown(code) || syndrome_of(addr, code) != 0) begin
      last_error = $sformatf(
        "word 0x%08x holds codeword 0x%010x (syndrome 0x%02x) before the injection",
        addr,
        code,
        syndrome_of(
          addr, code
        )
      );
      return;
    end
    clean_code = code;
    b0 = $urandom_range(CodeBits - 1, 0);
    b1 = $urandom_range(CodeBits - 2, 0);
    if (b1 >= b0) b1++;
    code[b0] = ~code[b0];
    syndrome = column[b0];
    if (bit_count == 2) begin
      code[b1] = ~code[b1];
      syndrome = column[b0] ^ column[b1];
    end
    write_code(addr, code);
    read_code(addr, check);
    if (check != code) begin
      last_error =
        $sformatf("backdoor write of word 0x%08x did not take (reads 0x%010x)", addr, check);
      return;
    end
    if (bit_count == 2) begin
      ib_model_poison(addr, 1'b1);
      n_double++;
    end else begin
      n_single++;
    end
    ok = 1'b1;
  endtask
endclass
