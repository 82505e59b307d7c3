// tb_exec_ref_pkg: reference results of the execute units, written from the RISC-V
// unprivileged specification (RV32I, M, Zba, Zbb, Zbs, Zbkb, Zicond chapters) in plain
// behavioural style, independent of the RTL's structure: bit loops, 64-bit arithmetic and
// the language's / and % operators. Also the operand corner values shared by the tests.
package tb_exec_ref_pkg;
  import ib_if_pkg::*;

  localparam int unsigned XLEN = 32;

  // Operand corner values: 0, 1, -1, the extremes and values around byte/half boundaries
  localparam int unsigned NumCorners = 16;
  localparam logic [31:0] Corners[NumCorners] = '{
    32'h0000_0000,
    32'h0000_0001,
    32'hFFFF_FFFF,
    32'h8000_0000,
    32'h7FFF_FFFF,
    32'h0000_0002,
    32'hFFFF_FFFE,
    32'h8000_0001,
    32'h0000_FFFF,
    32'hFFFF_0000,
    32'h0000_8000,
    32'h0000_0080,
    32'h0000_001F,
    32'h0000_0020,
    32'h5555_5555,
    32'hAAAA_AAAA
  };

  // A random operand: uniform, small, a corner, or one set bit, so that the early-out paths,
  // the all-zero and the sign corners are all reached.
  function automatic logic [31:0] rand_operand();
    int unsigned kind;
    kind = $urandom_range(0, 9);
    unique case (kind)
      0, 1, 2, 3: return $urandom();
      4: return $urandom_range(0, 255);
      5: return -$urandom_range(0, 255);
      6: return Corners[$urandom_range(0, NumCorners - 1)];
      7: return 32'd1 << $urandom_range(0, 31);
      8: return $urandom() >> $urandom_range(0, 31);
      default: return ~($urandom() >> $urandom_range(0, 31));
    endcase
  endfunction

  // ---------------------------------------------------------------------------------------------
  // ALU
  // ---------------------------------------------------------------------------------------------
  function automatic logic [31:0] ref_alu(ib_alu_op_e op, logic [31:0] a, logic [31:0] b);
    logic [31:0] r;
    int unsigned sh;
    int unsigned n;
    sh = b & 32'd31;
    r = '0;
    case (op)
      ALU_ADD: r = a + b;
      ALU_SUB: r = a - b;
      ALU_SLL: r = a << sh;
      ALU_SLT: r = ($signed(a) < $signed(b)) ? 32'd1 : 32'd0;
      ALU_SLTU: r = (a < b) ? 32'd1 : 32'd0;
      ALU_XOR: r = a ^ b;
      ALU_SRL: r = a >> sh;
      ALU_SRA: r = $unsigned($signed(a) >>> sh);
      ALU_OR: r = a | b;
      ALU_AND: r = a & b;
      ALU_SH1ADD: r = b + (a << 1);
      ALU_SH2ADD: r = b + (a << 2);
      ALU_SH3ADD: r = b + (a << 3);
      ALU_ANDN: r = a & ~b;
      ALU_ORN: r = a | ~b;
      ALU_XNOR: r = ~(a ^ b);
      ALU_CLZ: begin
        n = 0;
        for (int i = XLEN - 1; i >= 0; i--) begin
          if (a[i]) break;
          n++;
        end
        r = n;
      end
      ALU_CTZ: begin
        n = 0;
        for (int i = 0; i < XLEN; i++) begin
          if (a[i]) break;
          n++;
        end
        r = n;
      end
      ALU_CPOP: begin
        n = 0;
        for (int i = 0; i < XLEN; i++) begin
          if (a[i]) n++;
        end
        r = n;
      end
      ALU_MAX: r = ($signed(a) < $signed(b)) ? b : a;
      ALU_MAXU: r = (a < b) ? b : a;
      ALU_MIN: r = ($signed(a) < $signed(b)) ? a : b;
      ALU_MINU: r = (a < b) ? a : b;
      ALU_SEXTB: r = {{24{a[7]}}, a[7:0]};
      ALU_SEXTH: r = {{16{a[15]}}, a[15:0]};
      ALU_ZEXTH: r = {16'b0, a[15:0]};
      ALU_ROL: r = (a << sh) | (a >> ((XLEN - sh) % XLEN));
      ALU_ROR: r = (a >> sh) | (a << ((XLEN - sh) % XLEN));
      ALU_ORCB: begin
        for (int i = 0; i < XLEN; i += 8) begin
          r[i+:8] = (a[i+:8] != 8'h00) ? 8'hFF : 8'h00;
        end
      end
      ALU_REV8: begin
        for (int i = 0; i < XLEN; i += 8) begin
          r[i+:8] = a[XLEN-8-i+:8];
        end
      end
      ALU_BCLR: r = a & ~(32'd1 << sh);
      ALU_BEXT: r = (a >> sh) & 32'd1;
      ALU_BINV: r = a ^ (32'd1 << sh);
      ALU_BSET: r = a | (32'd1 << sh);
      ALU_PACK: r = {b[15:0], a[15:0]};
      ALU_PACKH: r = {16'b0, b[7:0], a[7:0]};
      ALU_BREV8: begin
        for (int i = 0; i < XLEN; i += 8) begin
          for (int j = 0; j < 8; j++) begin
            r[i+j] = a[i+7-j];
          end
        end
      end
      ALU_ZIP: begin
        for (int i = 0; i < XLEN / 2; i++) begin
          r[2*i] = a[i];
          r[2*i+1] = a[i+XLEN/2];
        end
      end
      ALU_UNZIP: begin
        for (int i = 0; i < XLEN / 2; i++) begin
          r[i] = a[2*i];
          r[i+XLEN/2] = a[2*i+1];
        end
      end
      ALU_CZERO_EQZ: r = (b == 0) ? 32'd0 : a;
      ALU_CZERO_NEZ: r = (b != 0) ? 32'd0 : a;
      default: r = 32'hDEAD_BEEF;
    endcase
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Branch unit
  // ---------------------------------------------------------------------------------------------
  function automatic bit ref_br_taken(ib_br_op_e op, logic [31:0] a, logic [31:0] b);
    case (op)
      BR_EQ: return a == b;
      BR_NE: return a != b;
      BR_LT: return $signed(a) < $signed(b);
      BR_GE: return $signed(a) >= $signed(b);
      BR_LTU: return a < b;
      BR_GEU: return a >= b;
      BR_JAL, BR_JALR: return 1'b1;
      default: return 1'bx;
    endcase
  endfunction

  function automatic logic [31:0] ref_br_target(ib_br_op_e op, logic [31:0] pc, logic [31:0] rs1,
                                                logic [31:0] imm);
    if (op == BR_JALR) return (rs1 + imm) & ~32'd1;
    return pc + imm;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Multiplier: 64-bit products of the sign- or zero-extended operands
  // ---------------------------------------------------------------------------------------------
  function automatic logic [31:0] ref_mul(ib_mul_op_e op, logic [31:0] a, logic [31:0] b);
    longint sa;
    longint sb;
    longint unsigned ua;
    longint unsigned ub;
    logic [63:0] p;
    sa = longint'($signed(a));
    sb = longint'($signed(b));
    ua = longint'(a);
    ub = longint'(b);
    case (op)
      MUL_MUL: p = ua * ub;
      MUL_MULH: p = sa * sb;
      MUL_MULHSU: p = sa * $signed(ub);
      MUL_MULHU: p = ua * ub;
      default: p = 'x;
    endcase
    return (op == MUL_MUL) ? p[31:0] : p[63:32];
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Divider: the ISA's results, division by zero and signed overflow included
  // ---------------------------------------------------------------------------------------------
  function automatic logic [31:0] ref_div(ib_div_op_e op, logic [31:0] a, logic [31:0] b);
    longint sa;
    longint sb;
    longint unsigned ua;
    longint unsigned ub;
    logic [63:0] r;
    sa = longint'($signed(a));
    sb = longint'($signed(b));
    ua = longint'(a);
    ub = longint'(b);
    case (op)
      DIV_DIV: begin
        if (b == 0) r = '1;
        else r = sa / sb;  // -2**31 / -1 = 2**31, whose low word is -2**31
      end
      DIV_DIVU: begin
        if (b == 0) r = '1;
        else r = ua / ub;
      end
      DIV_REM: begin
        if (b == 0) r = sa;
        else r = sa % sb;  // sign of the dividend, as in the specification
      end
      DIV_REMU: begin
        if (b == 0) r = ua;
        else r = ua % ub;
      end
      default: r = 'x;
    endcase
    return r[31:0];
  endfunction

  // Number of significant bits of a word (0 for 0)
  function automatic int unsigned sig_bits(logic [31:0] x);
    for (int i = XLEN - 1; i >= 0; i--) begin
      if (x[i]) return i + 1;
    end
    return 0;
  endfunction

  // The iterative multiplier's stated latency: 18 cycles from the start cycle to the first
  // cycle of done, one more for mulh with a negative rs2 (its sign correction).
  function automatic int unsigned ref_mul_iter_cycles(ib_mul_op_e op, logic [31:0] b);
    return ((op == MUL_MULH) && b[31]) ? 19 : 18;
  endfunction

  // The divider's stated latency: cycles from the start cycle to the first cycle of done, for
  // bits_per_iter quotient bits a cycle (2: radix 4, 1: radix 2).
  function automatic int unsigned ref_div_cycles(ib_div_op_e op, logic [31:0] a, logic [31:0] b,
                                                 int unsigned bits_per_iter = 2);
    bit          is_signed;
    bit          is_rem;
    bit          a_neg;
    bit          b_neg;
    logic [31:0] mag_a;
    logic [31:0] mag_b;
    int          bits_q;
    int unsigned cycles;
    is_signed = (op == DIV_DIV) || (op == DIV_REM);
    is_rem = (op == DIV_REM) || (op == DIV_REMU);
    if (b == 0) return 1;
    if (is_signed && (a == 32'h8000_0000) && (b == 32'hFFFF_FFFF)) return 1;
    a_neg = is_signed && a[31];
    b_neg = is_signed && b[31];
    mag_a = a_neg ? -a : a;
    mag_b = b_neg ? -b : b;
    // quotient bits that can be non-zero: significant bits of |a| minus those of |b|, plus one
    bits_q = int'(sig_bits(mag_a)) - int'(sig_bits(mag_b)) + 1;
    cycles = 2;
    if (a_neg || b_neg) cycles++;
    if (bits_q > 0) cycles += (bits_q + int'(bits_per_iter) - 1) / int'(bits_per_iter);
    if (is_rem ? a_neg : (a_neg != b_neg)) cycles++;
    return cycles;
  endfunction

endpackage
