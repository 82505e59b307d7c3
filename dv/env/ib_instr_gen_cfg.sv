// ib_instr_gen_cfg: knobs of the random instruction-stream generator (ib_instr_gen).
//
// One randomize() call draws a whole configuration (randomize is slow: about 100 calls a
// second); the generator then draws each instruction with $urandom. Knobs: relative weights of
// the non-control instruction classes; the share of control transfers (branch density) and
// their split into conditional branches and jumps; the hazard distance distribution (how
// often, and how many instructions back, a source reads a recent destination); the share of
// compressed encodings; the DTCM scratch region (base, size, stride of the access pattern);
// the share of deliberately misaligned accesses (they trap and are skipped); the share of
// divisions by zero and of the signed overflow case; bounded loops. A test may fix any knob
// with randomize() with { ... } or set it after randomize(). Six weights are not drawn and
// default to zero (set them after randomize()): w_trap (illegal encodings, ecall, ebreak, all
// taken by the program's trap handler), w_fence (fence, fence.i), w_amo (AMOs, LR/SC),
// w_itcm_load (loads from the ITCM), w_periph (peripheral-port loads and stores, a load of a
// word just written among them), w_smc (an instruction written into the ITCM, fence.i, then
// executed), w_mem_hazard (a base register set in the item, a store through it and loads of
// the same bytes through x8 and through it) and w_axi_mem (loads and stores in Memory and
// Uncached memory over the AXI data master; keep it at 0 until the D-cache and its uncached
// path are built: the accesses fault until then).
class ib_instr_gen_cfg;
  // ---------------------------------------------------------------- instruction mix
  rand int unsigned w_alu;             // relative weights of the non-control classes
  rand int unsigned w_bitmanip;        // Zba, Zbb, Zbs, Zbkb
  rand int unsigned w_zicond;
  rand int unsigned w_mul;
  rand int unsigned w_div;
  rand int unsigned w_load;
  rand int unsigned w_store;
  rand int unsigned w_csr;
  int unsigned      w_trap;            // illegal encodings, ecall, ebreak (not drawn)
  int unsigned      w_fence;           // fence, fence.i (not drawn)
  int unsigned      w_amo;             // AMOs, LR/SC in the scratch region (not drawn)
  int unsigned      w_itcm_load;       // loads from the ITCM (not drawn)
  int unsigned      w_periph;          // peripheral-port loads and stores (not drawn)
  int unsigned      periph_err_pct;    // of the peripheral stores: into the error words
  int unsigned      w_smc;             // code written at run time (not drawn)
  int unsigned      w_mem_hazard;      // store and loads of the same bytes, two bases (not drawn)
  int unsigned      w_axi_mem;         // Memory and Uncached memory accesses (not drawn, off)
  rand int unsigned branch_density_pct;  // instructions that transfer control, %
  rand int unsigned w_branch;          // of those: conditional branches
  rand int unsigned w_jump;            // of those: jal, jalr, calls with returns
  rand int unsigned branch_max_skip;   // a forward transfer skips up to this many items
  // ---------------------------------------------------------------- hazards
  rand int unsigned hazard_pct;        // a source reads one of the last 4 destinations, %
  rand int unsigned w_hazard_dist[4];  // weights of distances 1, 2, 3 and 4
  // ---------------------------------------------------------------- encodings
  rand int unsigned rvc_pct;           // compressed encoding where one exists, %
  // ---------------------------------------------------------------- memory pattern
  rand int unsigned mem_offset;        // scratch region: offset in DTCM, 8-byte aligned
  bit [31:0]        mem_base;          // dtcm_base + mem_offset (post_randomize)
  rand int unsigned mem_region_bytes;  // 64..1024, initialized by the program's prologue
  rand int unsigned mem_stride;        // 0: random offsets; else the offset steps by this
  rand int unsigned misaligned_pct;    // misaligned halfword/word accesses that trap, %
  // ---------------------------------------------------------------- division and loops
  rand int unsigned div_special_pct;   // divisor zero or signed overflow (INT_MIN / -1), %
  rand int unsigned loop_pct;          // a bounded loop starts at an item, %
  rand int unsigned loop_max_iter;     // iterations of a loop, 2..loop_max_iter
  // ---------------------------------------------------------------- fixed by the test
  int unsigned      num_instrs;        // instructions in the random body
  bit [31:0]        dtcm_base;         // DTCM of the configuration
  int unsigned      dtcm_bytes;
  bit [31:0]        tohost_addr;       // the end-of-test store goes here; kept out of the region
  int unsigned      tohost_offset;     // tohost_addr - dtcm_base

  constraint c_mix {
    w_alu inside {[0 : 100]};
    w_bitmanip inside {[0 : 100]};
    w_zicond inside {[0 : 30]};
    w_mul inside {[0 : 50]};
    w_div inside {[0 : 30]};
    w_load inside {[0 : 100]};
    w_store inside {[0 : 100]};
    w_csr inside {[0 : 10]};
    w_alu + w_bitmanip + w_load + w_store > 0;
    branch_density_pct inside {[0 : 30]};
    w_branch inside {[1 : 100]};
    w_jump inside {[0 : 100]};
    branch_max_skip inside {[1 : 8]};
  }

  constraint c_hazard {
    hazard_pct inside {[0 : 100]};
    w_hazard_dist[0] inside {[0 : 10]};
    w_hazard_dist[1] inside {[0 : 10]};
    w_hazard_dist[2] inside {[0 : 10]};
    w_hazard_dist[3] inside {[0 : 10]};
    w_hazard_dist[0] + w_hazard_dist[1] + w_hazard_dist[2] + w_hazard_dist[3] > 0;
  }

  constraint c_rvc {rvc_pct inside {[0 : 100]};}

  constraint c_mem {
    mem_region_bytes inside {64, 128, 256, 512, 1024};
    mem_offset % 8 == 0;
    mem_offset <= dtcm_bytes - mem_region_bytes;
    // Offsets are small: no 32-bit wrap. tohost keeps 8 bytes of distance from the region.
    tohost_offset + 8 <= mem_offset || mem_offset + mem_region_bytes + 8 <= tohost_offset;
    mem_stride inside {0, 1, 2, 4, 8, 12, 64};
    misaligned_pct inside {[0 : 5]};
  }

  constraint c_div_loop {
    div_special_pct inside {[0 : 40]};
    loop_pct inside {[0 : 8]};
    loop_max_iter inside {[2 : 5]};
  }

  // Defaults: the smallest configuration's DTCM (8 KiB), tohost in its last 16 bytes.
  function new(bit [31:0] dtcm_base_addr = 32'h2000_0000, int unsigned dtcm_size = 8 * 1024,
               bit [31:0] tohost = 32'h2000_1ff0, int unsigned body_instrs = 400);
    dtcm_base = dtcm_base_addr;
    dtcm_bytes = dtcm_size;
    tohost_addr = tohost;
    num_instrs = body_instrs;
    w_trap = 0;
    w_fence = 0;
    w_amo = 0;
    w_itcm_load = 0;
    w_periph = 0;
    periph_err_pct = 0;
    w_smc = 0;
    w_mem_hazard = 0;
    w_axi_mem = 0;
    tohost_offset = tohost - dtcm_base_addr;
    mem_base = dtcm_base + 32'h100;
  endfunction

  function void pre_randomize();
    tohost_offset = tohost_addr - dtcm_base;
  endfunction

  function void post_randomize();
    mem_base = dtcm_base + mem_offset;
  endfunction

  function string sprint();
    return $sformatf(
      {
        "mix alu %0d bitmanip %0d zicond %0d mul %0d div %0d load %0d store %0d",
        " csr %0d trap %0d fence %0d amo %0d itcm load %0d periph %0d smc %0d",
        " mem hazard %0d axi mem %0d;",
        " control %0d%% (branch %0d jump %0d, skip <= %0d); hazards",
        " %0d%% (%0d/%0d/%0d/%0d); rvc %0d%%; region 0x%08h +%0d stride %0d,",
        " misaligned %0d%%; div special %0d%%; loops %0d%% x%0d; %0d instrs"
      },
      w_alu,
      w_bitmanip,
      w_zicond,
      w_mul,
      w_div,
      w_load,
      w_store,
      w_csr,
      w_trap,
      w_fence,
      w_amo,
      w_itcm_load,
      w_periph,
      w_smc,
      w_mem_hazard,
      w_axi_mem,
      branch_density_pct,
      w_branch,
      w_jump,
      branch_max_skip,
      hazard_pct,
      w_hazard_dist[0],
      w_hazard_dist[1],
      w_hazard_dist[2],
      w_hazard_dist[3],
      rvc_pct,
      mem_base,
      mem_region_bytes,
      mem_stride,
      misaligned_pct,
      div_special_pct,
      loop_pct,
      loop_max_iter,
      num_instrs
    );
  endfunction

endclass
