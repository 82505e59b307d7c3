// ib_trace_packer: serializes te_inst packets into 32-bit words for the trace buffer.
//
// Each packet descriptor becomes an Efficient Trace payload (fields in the order of the
// specification's packet formats, least significant bit first), shortened to the fewest bytes
// whose most significant bit, sign-extended, gives back the dropped upper bits (the
// specification's compression of trailing bits), and is framed as an encapsulation packet of
// the RISC-V unformatted trace packet encapsulation: a header byte with the payload length
// [4:0], flow 0 [6:5] and no timestamp [7], then the payload bytes. Packets are packed back to
// back into words, byte 0 in bits [7:0]. When flush_i is high and no packet is in flight, a
// partial word is padded with zero bytes (null packets of the encapsulation) and written.
// Latency: two cycles from a descriptor to the accumulator, a word once four bytes are there.
// Handshakes: desc_valid_i/desc_ready_o in, word_valid_o/word_ready_i out.
module ib_trace_packer (
  // Clock and reset
  input  logic                   clk_i,
  input  logic                   rst_ni,
  // Packet descriptors from the encoder
  input  logic                   desc_valid_i,
  input  ib_trace_pkg::te_desc_t desc_i,
  output logic                   desc_ready_o,
  // Pad and write a partial word (tracing is off)
  input  logic                   flush_i,
  // Words to the trace buffer
  output logic                   word_valid_o,
  output logic [31:0]            word_o,
  input  logic                   word_ready_i,
  // Status
  output logic                   idle_o          // no packet and no byte in flight
);
  import ib_trace_pkg::*;

  localparam int unsigned AccBytes = 24;  // 3 bytes left over plus the longest packet, 19
  localparam int unsigned AccCntBits = $clog2(AccBytes + 1);
  localparam int unsigned PktBits = 8 * PacketBytes;

  // ---------------------------------------------------------------------------------------------
  // Payload of a descriptor and its length in bits
  // ---------------------------------------------------------------------------------------------
  function automatic logic [PayloadBits-1:0] payload_of(te_desc_t d, output int unsigned bits);
    logic [PayloadBits-1:0] p;
    logic [AddrBits-1:0]    addr;
    logic                   notify;
    logic                   updiscon;
    int unsigned            map_len;
    logic [BranchMapBits-1:0] map;
    logic [AddrBits+2:0]    tail;
    p = '0;
    addr = d.address[IaddressWidth-1:IaddressLsb];
    notify = addr[AddrBits-1];  // equal to the address MSB: no notification
    updiscon = notify ^ d.updiscon;
    bits = 2;
    p[1:0] = d.format;
    if (d.format == FmtSync) begin
      p[3:2] = d.subformat;
      if (d.subformat == SubSupport) begin
        // ienable, encoder_mode 0, qual_status, ioptions 0 (delta addresses, no optional
        // mode), denable 0, dloss 0
        p[4] = 1'b1;
        p[7:6] = d.qual_status;
        bits = 15;
      end else begin
        p[4] = d.branch;
        p[6:5] = d.priv;
        p[70:7] = d.time_stamp;
        if (d.subformat == SubTrap) begin
          p[76:71] = d.ecause;
          p[77] = d.irq;
          p[78] = d.thaddr;
          p[109:79] = addr;
          p[141:110] = d.tval;
          bits = d.irq ? 110 : 142;
        end else begin
          p[101:71] = addr;
          bits = 102;
        end
      end
    end else if (d.format == FmtAddr) begin
      p[32:2] = addr;
      p[33] = notify;
      p[34] = updiscon;
      p[35] = updiscon;  // irreport: no implicit return
      bits = 36;
    end else begin
      p[6:2] = d.branches;
      if (d.branches == '0) begin
        p[37:7] = d.branch_map;
        bits = 38;
      end else begin
        map_len = (d.branches >= 5'd16) ? 31 : (d.branches >= 5'd8) ? 15 :
                  (d.branches >= 5'd4) ? 7 : (d.branches >= 5'd2) ? 3 : 1;
        map = d.branch_map & ~({BranchMapBits{1'b1}} << map_len);
        tail = {updiscon, updiscon, notify, addr};  // irreport, updiscon, notify, address
        p = p | (PayloadBits'(map) << 7) | (PayloadBits'(tail) << (7 + map_len));
        bits = 10 + map_len + AddrBits;
      end
    end
    return p;
  endfunction

  // Bytes needed: the upper bits the decoder sign-extends from the last byte's MSB are left out.
  function automatic logic [LenBits-1:0] bytes_of(logic [PayloadBits-1:0] p, int unsigned bits);
    logic [PayloadBits-1:0] ext;
    logic                   sign;
    int unsigned            top;  // highest bit that differs from the bit above it, plus one
    sign = p[bits-1];
    for (int unsigned i = 0; i < PayloadBits; i++) begin
      ext[i] = (i < bits) ? p[i] : sign;
    end
    top = 0;
    for (int unsigned i = 0; i < PayloadBits - 1; i++) begin
      if (ext[i] != ext[i+1]) begin
        top = i + 1;
      end
    end
    // The last byte must hold bit top and one bit above it (its MSB is the sign).
    return LenBits'((top + 8) >> 3);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Stage 1: the framed packet
  // ---------------------------------------------------------------------------------------------
  logic                   pkt_valid_q;
  logic [PktBits-1:0]     pkt_q;       // header in byte 0, payload from byte 1
  logic [LenBits-1:0]     pkt_len_q;   // bytes, header included
  logic                   pkt_take;    // the accumulator takes the packet this cycle
  logic [PayloadBits-1:0] payload;
  int unsigned            payload_bits;
  logic [LenBits-1:0]     payload_bytes;

  logic [PayloadBits-1:0] payload_kept;  // the payload bytes sent, the rest zero

  always_comb begin
    payload = payload_of(desc_i, payload_bits);
    payload_bytes = bytes_of(payload, payload_bits);
    for (int unsigned i = 0; i < PayloadBytes; i++) begin
      payload_kept[8*i+:8] = (i < payload_bytes) ? payload[8*i+:8] : 8'h00;
    end
  end

  assign desc_ready_o = !pkt_valid_q || pkt_take;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pkt_valid_q <= 1'b0;
    end else if (desc_ready_o) begin
      pkt_valid_q <= desc_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (desc_ready_o && desc_valid_i) begin
      pkt_q <= {payload_kept, 3'b000, payload_bytes};
      pkt_len_q <= payload_bytes + LenBits'(1);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stage 2: byte accumulator, one word out a cycle
  // ---------------------------------------------------------------------------------------------
  logic [8*AccBytes-1:0]  acc_q;
  logic [AccCntBits-1:0]  acc_cnt_q;
  logic                   word_take;
  logic                   pad;
  logic [8*AccBytes-1:0]  acc_shifted;
  logic [AccCntBits-1:0]  cnt_shifted;

  assign pad = flush_i && !pkt_valid_q && !desc_valid_i && (acc_cnt_q != '0) &&
      (acc_cnt_q < AccCntBits'(4));
  assign word_valid_o = (acc_cnt_q >= AccCntBits'(4)) || pad;
  assign word_o = acc_q[31:0];
  assign word_take = word_valid_o && word_ready_i;
  assign acc_shifted = word_take ? (acc_q >> 32) : acc_q;
  assign cnt_shifted = word_take ? ((acc_cnt_q >= AccCntBits'(4)) ? acc_cnt_q - AccCntBits'(4) :
                                    '0) : acc_cnt_q;
  assign pkt_take = pkt_valid_q &&
      ((AccCntBits + 1)'(cnt_shifted) + (AccCntBits + 1)'(pkt_len_q) <=
       (AccCntBits + 1)'(AccBytes));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_cnt_q <= '0;
      acc_q <= '0;
    end else begin
      acc_cnt_q <= pkt_take ? cnt_shifted + AccCntBits'(pkt_len_q) : cnt_shifted;
      // Bytes above the count are zero, so that a padded word carries null packets.
      acc_q <= pkt_take ? acc_shifted | ((8 * AccBytes)'(pkt_q) << (8 * cnt_shifted)) :
          acc_shifted;
    end
  end

  assign idle_o = !pkt_valid_q && (acc_cnt_q == '0);

`ifndef SYNTHESIS
  a_word_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      word_valid_o && !word_ready_i && !pad |=> word_valid_o && $stable(
    word_o
  ))
  else $error("ib_trace_packer: word withdrawn before it was written");
  a_len_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pkt_valid_q |-> pkt_len_q >= LenBits'(2) && pkt_len_q <= LenBits'(PacketBytes))
  else $error("ib_trace_packer: packet length out of range");
  a_acc_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni) acc_cnt_q <= AccCntBits'(AccBytes))
  else $error("ib_trace_packer: accumulator overflow");
`endif

endmodule
