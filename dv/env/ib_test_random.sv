// ib_test_random: a constrained-random instruction stream (ib_instr_gen) run on the core with
// every retirement of both slots checked against the reference model.
//
// Plusargs: +mix=<alu|branchy|mem|memdma|dcache|muldiv|traps|icache|any> (knob set, default
// any; memdma is mem with DMA; dcache: Memory and Uncached accesses over the D-cache; icache is
// for a program in Memory, +boot_addr), +dma (continuous host DMA into the DMA window at the top
// of DTCM), +seed=<n>
// (generator seed, default 1; memdma adds 1000 so that it does not repeat mem's program),
// +no_init_wait (a program in Memory starts without waiting for the TCM initializers),
// +instrs=<n> (static body size, default 3000, 1400 for an ITCM
// below 32 KiB), +knob_<name>=<n> (sets one knob of ib_instr_gen_cfg after the mix is drawn,
// e.g. +knob_rvc_pct=100), +random_out=<prefix> (<prefix>.elf: the image the model and the
// loader read; <prefix>.S: the same program as ".insn" lines with a .tohost section for the GNU
// assembler and Spike). The program ends with a store of 1 to the tohost word at the DTCM
// base. The run is the one of ib_test_prog: load through the AXI slave port with the core held,
// random back-pressure, the checker on every record, the watchdog (+timeout, default 400000
// cycles here). Coverage of the issue stage's pairing (ib_cov_issue), the forwarding sources
// (ib_cov_fwd) and the hazard distances of the retire stream (ib_cov_hazard) is sampled at
// every core clock edge; the retire-port coverage (ib_cov_retire) runs in every test.
class ib_test_random extends ib_test_base;
  localparam int unsigned DefaultInstrs = 3000;
  localparam int unsigned SmallItcmInstrs = 1400;
  localparam longint unsigned DefaultTimeout = 400000;
  localparam bit [31:0] EtExec = 2;
  localparam bit [31:0] EmRiscv = 243;
  localparam int unsigned ElfHeaderBytes = 52;
  localparam int unsigned PhdrBytes = 32;

  ib_instr_gen_cfg gen_cfg;
  ib_instr_gen     gen;
  ib_cov_issue     cov_issue;
  ib_cov_fwd       cov_fwd;
  ib_cov_hazard    cov_hazard;
  string           mix;
  int unsigned     seed;
  string           out_prefix;
  bit              dma;

  function new(ib_env env);
    super.new(env);
    cov_issue = new();
    cov_fwd = new();
    cov_hazard = new();
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------------------------
  // The generator seed: +seed, made distinct for memdma, whose knobs are those of mem, so that
  // random_memdma_N and random_mem_N run different programs.
  localparam int unsigned MemdmaSeedOffset = 1000;
  function int unsigned gen_seed();
    return (mix == "memdma") ? seed + MemdmaSeedOffset : seed;
  endfunction

  // Draws the knob set of the mix; returns 0 for an unknown mix or a failed randomize().
  function bit draw_knobs();
    int ok;
    gen_cfg.srandom(gen_seed());
    case (mix)
      "alu": begin  // ALU-heavy, short hazard distances, few branches
        ok = gen_cfg.randomize() with {
          w_alu inside {[60 : 100]};
          w_bitmanip inside {[20 : 60]};
          w_zicond inside {[5 : 20]};
          w_mul == 0;
          w_div == 0;
          w_load inside {[0 : 10]};
          w_store inside {[0 : 10]};
          w_csr == 0;
          branch_density_pct inside {[2 : 6]};
          hazard_pct inside {[70 : 100]};
          w_hazard_dist[0] inside {[6 : 10]};
          w_hazard_dist[1] inside {[3 : 6]};
          w_hazard_dist[3] inside {[0 : 2]};
          rvc_pct inside {[20 : 40]};
          loop_pct inside {[2 : 4]};
        };
      end
      "branchy": begin  // dense control transfers, mostly compressed
        ok = gen_cfg.randomize() with {
          branch_density_pct inside {[25 : 30]};
          w_branch inside {[40 : 80]};
          w_jump inside {[20 : 60]};
          rvc_pct inside {[70 : 100]};
          loop_pct inside {[4 : 8]};
          w_div inside {[0 : 5]};
          w_csr inside {[0 : 2]};
        };
      end
      "mem", "memdma": begin  // loads, stores and atomics aliasing in a 64-byte region
        ok = gen_cfg.randomize() with {
          w_load inside {[60 : 100]};
          w_store inside {[60 : 100]};
          w_alu inside {[10 : 30]};
          w_bitmanip inside {[0 : 10]};
          w_mul inside {[0 : 5]};
          w_div inside {[0 : 5]};
          w_csr == 0;
          mem_region_bytes == 64;
          mem_stride == 0;
          misaligned_pct == 0;
          hazard_pct inside {[50 : 80]};
          branch_density_pct inside {[3 : 8]};
          rvc_pct inside {[30 : 50]};
        };
        gen_cfg.w_amo = 10;
        gen_cfg.w_itcm_load = 5;
        gen_cfg.w_periph = 5;
        gen_cfg.w_mem_hazard = 10;
      end
      "dcache": begin  // Memory and Uncached accesses: conflicting lines, atomics, cbo
        ok = gen_cfg.randomize() with {
          w_load inside {[10 : 30]};
          w_store inside {[10 : 30]};
          w_alu inside {[10 : 30]};
          w_bitmanip inside {[0 : 10]};
          w_mul inside {[0 : 5]};
          w_div inside {[0 : 3]};
          w_csr == 0;
          mem_region_bytes == 64;
          mem_stride == 0;
          misaligned_pct == 0;
          hazard_pct inside {[50 : 80]};
          branch_density_pct inside {[3 : 8]};
          rvc_pct inside {[20 : 50]};
        };
        gen_cfg.w_axi_mem = 120;
        gen_cfg.w_amo = 5;
        gen_cfg.w_periph = 2;
      end
      "muldiv": begin  // multiply and divide with dependent operands and special divisions
        ok = gen_cfg.randomize() with {
          w_mul inside {[40 : 50]};
          w_div inside {[20 : 30]};
          w_alu inside {[20 : 40]};
          w_load inside {[0 : 10]};
          w_store inside {[0 : 10]};
          div_special_pct inside {[20 : 40]};
          hazard_pct inside {[60 : 100]};
          w_hazard_dist[0] inside {[5 : 10]};
          branch_density_pct inside {[3 : 10]};
        };
      end
      "traps": begin  // misaligned accesses, illegal encodings, ecall/ebreak, fences
        ok = gen_cfg.randomize() with {
          w_load inside {[20 : 40]};
          w_store inside {[20 : 40]};
          w_csr inside {[5 : 10]};
          branch_density_pct inside {[5 : 10]};
        };
        gen_cfg.misaligned_pct = 15;
        gen_cfg.w_trap = 15;
        gen_cfg.w_fence = 3;
        gen_cfg.w_smc = 2;
      end
      "icache": begin  // code in Memory (+boot_addr): dense control transfers, self-modifying
        // code with fence.i, loads of the code, compressed code
        ok = gen_cfg.randomize() with {
          branch_density_pct inside {[10 : 25]};
          w_branch inside {[30 : 80]};
          w_jump inside {[10 : 40]};
          rvc_pct inside {[30 : 70]};
          loop_pct inside {[3 : 8]};
          w_div inside {[0 : 5]};
          w_csr inside {[0 : 2]};
        };
        gen_cfg.w_smc = 4;
        gen_cfg.w_itcm_load = 4;
        gen_cfg.w_fence = 2;
      end
      "any": begin  // every knob drawn, the weights that randomize() leaves at zero too
        ok = gen_cfg.randomize();
        gen_cfg.w_trap = $urandom % 4;
        gen_cfg.w_fence = $urandom % 3;
        gen_cfg.w_amo = $urandom % 6;
        gen_cfg.w_itcm_load = $urandom % 6;
        gen_cfg.w_periph = $urandom % 6;
        gen_cfg.w_smc = $urandom % 3;
        gen_cfg.w_mem_hazard = $urandom % 6;
      end
      default: begin
        fail(
          $sformatf(
          "unknown mix +mix=%s (alu, branchy, mem, memdma, dcache, muldiv, traps, icache, any)", mix
          ));
        return 1'b0;
      end
    endcase
    if (ok == 0) begin
      fail($sformatf("randomize() of the knobs of mix %s failed", mix));
      return 1'b0;
    end
    return apply_knob_plusargs();
  endfunction

  // +knob_<name>=<n> overrides; returns 0 if a value is out of its range.
  function bit apply_knob_plusargs();
    int unsigned v;
    if ($value$plusargs("knob_w_alu=%d", v)) gen_cfg.w_alu = v;
    if ($value$plusargs("knob_w_bitmanip=%d", v)) gen_cfg.w_bitmanip = v;
    if ($value$plusargs("knob_w_zicond=%d", v)) gen_cfg.w_zicond = v;
    if ($value$plusargs("knob_w_mul=%d", v)) gen_cfg.w_mul = v;
    if ($value$plusargs("knob_w_div=%d", v)) gen_cfg.w_div = v;
    if ($value$plusargs("knob_w_load=%d", v)) gen_cfg.w_load = v;
    if ($value$plusargs("knob_w_store=%d", v)) gen_cfg.w_store = v;
    if ($value$plusargs("knob_w_csr=%d", v)) gen_cfg.w_csr = v;
    if ($value$plusargs("knob_w_trap=%d", v)) gen_cfg.w_trap = v;
    if ($value$plusargs("knob_w_fence=%d", v)) gen_cfg.w_fence = v;
    if ($value$plusargs("knob_w_amo=%d", v)) gen_cfg.w_amo = v;
    if ($value$plusargs("knob_w_itcm_load=%d", v)) gen_cfg.w_itcm_load = v;
    if ($value$plusargs("knob_w_periph=%d", v)) gen_cfg.w_periph = v;
    if ($value$plusargs("knob_periph_err_pct=%d", v)) gen_cfg.periph_err_pct = v;
    if ($value$plusargs("knob_w_smc=%d", v)) gen_cfg.w_smc = v;
    if ($value$plusargs("knob_w_mem_hazard=%d", v)) gen_cfg.w_mem_hazard = v;
    if ($value$plusargs("knob_w_axi_mem=%d", v)) gen_cfg.w_axi_mem = v;
    if ($value$plusargs("knob_branch_density_pct=%d", v)) gen_cfg.branch_density_pct = v;
    if ($value$plusargs("knob_w_branch=%d", v)) gen_cfg.w_branch = v;
    if ($value$plusargs("knob_w_jump=%d", v)) gen_cfg.w_jump = v;
    if ($value$plusargs("knob_branch_max_skip=%d", v)) gen_cfg.branch_max_skip = v;
    if ($value$plusargs("knob_hazard_pct=%d", v)) gen_cfg.hazard_pct = v;
    if ($value$plusargs("knob_rvc_pct=%d", v)) gen_cfg.rvc_pct = v;
    if ($value$plusargs("knob_mem_stride=%d", v)) gen_cfg.mem_stride = v;
    if ($value$plusargs("knob_misaligned_pct=%d", v)) gen_cfg.misaligned_pct = v;
    if ($value$plusargs("knob_div_special_pct=%d", v)) gen_cfg.div_special_pct = v;
    if ($value$plusargs("knob_loop_pct=%d", v)) gen_cfg.loop_pct = v;
    if ($value$plusargs("knob_loop_max_iter=%d", v)) gen_cfg.loop_max_iter = v;
    if (gen_cfg.branch_density_pct > 100 || gen_cfg.hazard_pct > 100 || gen_cfg.rvc_pct > 100 ||
        gen_cfg.misaligned_pct > 100 || gen_cfg.div_special_pct > 100 ||
        gen_cfg.loop_pct > 100) begin
      fail("a +knob_*_pct value is above 100");
      return 1'b0;
    end
    if (gen_cfg.branch_max_skip == 0 || gen_cfg.loop_max_iter < 2 || gen_cfg.w_branch == 0 ||
        gen_cfg.w_alu + gen_cfg.w_bitmanip + gen_cfg.w_load + gen_cfg.w_store == 0) begin
      fail({
           "+knob_ values: branch_max_skip >= 1, loop_max_iter >= 2, w_branch >= 1 and one of",
           " w_alu, w_bitmanip, w_load, w_store non-zero are needed"
           });
      return 1'b0;
    end
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Program image
  // ---------------------------------------------------------------------------------------------
  protected byte unsigned elf[$];

  protected function void put32(int unsigned at, bit [31:0] v);
    for (int i = 0; i < 4; i++) elf[at+i] = v[8*i+:8];
  endfunction

  protected function void put16(int unsigned at, bit [15:0] v);
    elf[at] = v[7:0];
    elf[at+1] = v[15:8];
  endfunction

  // An ELF32 executable (RISC-V, little-endian) with one loadable segment: words at base.
  function bit write_elf(string path, bit [31:0] base, logic [31:0] words[$]);
    int          fd;
    int unsigned ph = ElfHeaderBytes;
    int unsigned data_off = ElfHeaderBytes + PhdrBytes;
    int unsigned data_bytes = 4 * words.size();
    elf.delete();
    repeat (data_off) elf.push_back(8'h00);
    elf[0] = 8'h7f;
    elf[1] = 8'h45;  // "ELF"
    elf[2] = 8'h4c;
    elf[3] = 8'h46;
    elf[4] = 8'd1;  // ELFCLASS32
    elf[5] = 8'd1;  // little-endian
    elf[6] = 8'd1;  // EV_CURRENT
    put16(16, EtExec[15:0]);
    put16(18, EmRiscv[15:0]);
    put32(20, 32'd1);  // e_version
    put32(24, base);  // e_entry
    put32(28, ph);  // e_phoff
    put16(40, ph[15:0]);  // e_ehsize
    put16(42, 16'd32);  // e_phentsize
    put16(44, 16'd1);  // e_phnum
    put16(46, 16'd40);  // e_shentsize (no sections)
    put32(ph + 0, 32'd1);  // PT_LOAD
    put32(ph + 4, data_off);  // p_offset
    put32(ph + 8, base);  // p_vaddr
    put32(ph + 12, base);  // p_paddr
    put32(ph + 16, data_bytes);  // p_filesz
    put32(ph + 20, data_bytes);  // p_memsz
    put32(ph + 24, 32'd5);  // PF_R | PF_X
    put32(ph + 28, 32'd4);  // p_align
    foreach (words[i]) for (int b = 0; b < 4; b++) elf.push_back(words[i][8*b+:8]);
    fd = $fopen(path, "wb");
    if (fd == 0) return 1'b0;
    foreach (elf[i]) $fwrite(fd, "%c", elf[i]);
    $fclose(fd);
    return 1'b1;
  endfunction

  // Builds the program and writes it; returns 0 on failure (the test has failed then).
  function bit build_program();
    logic [31:0] words[$];
    int unsigned instrs;
    // The program must fit the ITCM: about 3.6 bytes an instruction, 1.3 KiB of prologue.
    if (!$value$plusargs("instrs=%d", instrs)) begin
      instrs = (cfg.itcm_bytes >= 32 * 1024) ? DefaultInstrs : SmallItcmInstrs;
    end
    // The scratch region stays below the DMA window (the top of DTCM).
    gen_cfg = new(ib_tb_cfg::DtcmBase, cfg.dma_base - ib_tb_cfg::DtcmBase, cfg.tohost_addr, instrs);
    // The knobs (randomize() and $urandom) and the stream ($urandom) come from the generator
    // seed alone.
    void'($urandom(gen_seed()));
    if (!draw_knobs()) return 1'b0;
    gen = new(gen_cfg, cfg.boot_addr);
    gen.build();
    gen.get_words(words);
    $display("ib_tb: random mix %s seed %0d: %s", mix, seed, gen_cfg.sprint());
    $display("ib_tb: random program: %0d instructions, %0d bytes at 0x%08x", gen.instrs.size(),
             4 * words.size(), cfg.boot_addr);
    if (cfg.in_itcm(cfg.boot_addr) && 4 * words.size() > cfg.itcm_bytes) begin
      fail($sformatf(
           "the program (%0d bytes) does not fit the ITCM (%0d bytes)",
           4 * words.size(),
           cfg.itcm_bytes
           ));
      return 1'b0;
    end
    if (!write_elf({out_prefix, ".elf"}, cfg.boot_addr, words)) begin
      fail($sformatf("cannot write %s.elf", out_prefix));
      return 1'b0;
    end
    gen.write_asm({out_prefix, ".S"}, 1'b1);
    cfg.elf = {out_prefix, ".elf"};
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------------------------
  task sample_coverage();
    forever begin
      @(env.probe.cb);
      cov_issue.sample(env.probe);
      cov_fwd.sample(env.probe);
      if (env.probe.cb.core_rst_n) begin
        cov_hazard.sample(env.probe.cb.retire[0], env.probe.cb.retire[1]);
      end
    end
  endtask

  // Reset, load, then (with DMA) continuous random host bursts into the DMA window, which the
  // model treats as volatile, and the core start.
  task start_with_dma(output bit ok);
    env.reset_dut(8);
    env.load_program(ok);
    if (!ok) begin
      fail($sformatf("program load: %s", env.load_error));
      return;
    end
    // A program in Memory loads nothing through the slave port, whose wait covers the TCM
    // initializers' walk: wait for it here (a word a cycle per bank at the least), unless
    // +no_init_wait (the core then starts while the DTCM initializer runs, and its first
    // stores wait for it: doc/known-issues.rst).
    if (!cfg.in_tcm(cfg.boot_addr) && !$test$plusargs("no_init_wait")) begin
      repeat (cfg.dtcm_bytes / 4) @(env.ctrl.cb);
    end
    if (dma) begin
      ib_model_add_volatile(cfg.dma_base, cfg.dma_bytes);
      env.host.dma_base = cfg.dma_base;
      env.host.dma_bytes = cfg.dma_bytes;
      env.host.full_rate = 1'b0;
      env.host.dma_outstanding = 4;
      env.host.dma_error_pct = 3;
      env.host.dma_on = 1'b1;
      env.dtcm_mon.enabled = 1'b1;
    end
    env.start_core();
  endtask

  task drain_dma();
    longint unsigned limit;
    limit = env.cycle() + 20000;
    while (!env.host.idle() && env.cycle() < limit) @(env.ctrl.cb);
    if (!env.host.idle()) fail("DMA bursts still outstanding 20000 cycles after the last one");
    env.dtcm_mon.enabled = 1'b0;
    $display("ib_tb: DMA: %0d writes, %0d reads; core DTCM accesses %0d, %0d waited, %s %0d",
             env.host.writes_done, env.host.reads_done, env.dtcm_mon.accesses,
             env.dtcm_mon.waited_accesses, "longest wait", env.dtcm_mon.max_wait);
  endtask

  virtual task run();
    bit ok;
    if (!$value$plusargs("mix=%s", mix)) mix = "any";
    dma = (mix == "memdma") || $test$plusargs("dma");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random_out=%s", out_prefix)) out_prefix = {"random_", mix};
    if (!$test$plusargs("timeout=")) cfg.timeout_cycles = DefaultTimeout;
    if (build_program()) begin
      fork
        sample_coverage();
      join_none
      start_with_dma(ok);
      if (ok) wait_end();
      if (dma) begin
        env.host.dma_on = 1'b0;
        drain_dma();
      end
      memory_check();
      check_end();
      if (cov_issue.unexplained != 0) begin
        fail($sformatf(
             "%0d issue decisions split slot 1 with no pairing rule applying", cov_issue.unexplained
             ));
      end
      if (cov_issue.forbidden != 0) begin
        fail($sformatf(
             "%0d pairs issued together that the pairing rules forbid", cov_issue.forbidden));
      end
      if (cov_fwd.bad_selects != 0) begin
        fail($sformatf("%0d operand selects in execute were not one-hot", cov_fwd.bad_selects));
      end
      $display("ib_tb: coverage samples: %0d issue decisions, %0d pairs, %0d hazards",
               cov_issue.decisions, cov_issue.pairs, cov_hazard.samples);
    end
    report();
  endtask
endclass
