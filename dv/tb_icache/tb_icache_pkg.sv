// tb_icache_pkg: the independent memory image of the I-cache smoke bench.
//
// Every 32-bit word of memory is a hash of its address and of an image version; the version
// changes when the bench rewrites the code (before a fence.i-style invalidate-all).
package tb_icache_pkg;

  function automatic logic [31:0] image_word(logic [31:0] addr, int unsigned version);
    logic [31:0] x;
    x = {addr[31:2], 2'b00} ^ (32'h5bd1_e995 * (version + 1));
    x = x ^ (x >> 15);
    x = x * 32'h2c1b_3c6d;
    x = x ^ (x >> 12);
    return x;
  endfunction

endpackage
