// tb_instr_gen: self-checking test of the random instruction-stream generator (dv/env).
//
// Generates NumPrograms programs on the fixed seed, with a random configuration and four
// with extreme knobs (all compressed and dense control transfers; no compressed, misaligned
// accesses and special divisions; loops, memory traffic and back-to-back hazards; atomics,
// ITCM loads, code written at run time, fences and CSR accesses), and
// writes each as prog_<k>.hex and prog_<k>.s under +work=<dir>. Each program is assembled with
// the GNU assembler for the project's ISA string and disassembled with
// riscv64-unknown-elf-objdump -d -M no-aliases: every instruction must disassemble to the
// mnemonic and bits the generator meant (never ".insn", i.e. unknown). Each program then runs
// on Spike (+spike=<path>; linked at 0x8000_0000, its code being position independent, as
// Spike's UART sits at the ITCM address): it must end by its tohost store within the time-out,
// and its only exceptions must be the deliberate misaligned accesses. ib_cov_retire is fed
// the program as retire records to check that it builds and samples. A missing tool fails.
// Prints PASS tb_instr_gen or FAIL tb_instr_gen as its last line.
module tb_instr_gen;
  import "DPI-C" function void exit(int code);  // non-zero exit status of a failing run

  `include "ib_instr_gen_enc.sv"
  `include "ib_instr_gen_cfg.sv"
  `include "ib_instr_gen_base.sv"
  `include "ib_instr_gen_ops.sv"
  `include "ib_instr_gen_flow.sv"
  `include "ib_instr_gen.sv"
  `include "ib_cov_retire.sv"

  localparam int unsigned NumPrograms = 5;
  localparam bit [31:0] ItcmStart = 32'h1000_0000;
  localparam bit [31:0] SpikeStart = 32'h8000_0000;
  localparam string Isa = "rv32imac_zicsr_zifencei_zba_zbb_zbs_zbkb_zicond_smrnmi";

  string       work;
  string       spike;
  string       prefix;
  int unsigned errors;

  task automatic error(string what);
    errors++;
    if (errors <= 30) $display("tb_instr_gen: %s", what);
  endtask

  function automatic bit tool_ok(string tool);
    return $system($sformatf("command -v %s > /dev/null 2>&1", tool)) == 0;
  endfunction

  // Every disassembled instruction against the generator's own list.
  task automatic check_disassembly(ib_instr_gen gen, string path);
    int          fd;
    string       line;
    string       mn;
    logic [31:0] addr;
    logic [31:0] bits;
    int          idx = 0;
    int          seen = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("no disassembly %s", path));
      return;
    end
    while ($fgets(
      line, fd
    ) != 0) begin
      if ($sscanf(line, " %h: %h %s", addr, bits, mn) != 3) continue;
      while (idx < gen.instrs.size() && gen.instrs[idx].len == 0) idx++;
      seen++;
      if (idx >= gen.instrs.size()) begin
        error($sformatf("%s: extra instruction at %h", path, addr));
        break;
      end
      if (mn == ".insn" || mn == ".word" || mn == "unknown") begin
        error($sformatf(
              "%s: %h at %h is unknown to the disassembler (meant %s)",
              path,
              bits,
              addr,
              gen.instrs[idx].mnemonic
              ));
      end else if (mn != gen.instrs[idx].mnemonic) begin
        error($sformatf(
              "%s: %h at %h disassembles to %s, meant %s",
              path,
              bits,
              addr,
              mn,
              gen.instrs[idx].mnemonic
              ));
      end
      if (addr != gen.instr_pc[idx] - gen.start_addr ||
          bits != (gen.instrs[idx].len == 2 ? {16'h0, gen.instrs[idx].bits[15:0]} :
                   gen.instrs[idx].bits)) begin
        error($sformatf(
              "%s: %h at %h, expected %h at %h",
              path,
              bits,
              addr,
              gen.instrs[idx].bits,
              gen.instr_pc[idx] - gen.start_addr
              ));
      end
      idx++;
    end
    $fclose(fd);
    while (idx < gen.instrs.size() && gen.instrs[idx].len == 0) idx++;
    if (idx != gen.instrs.size())
      error($sformatf("%s: %0d instructions missing", path, gen.instrs.size() - idx));
    $display("tb_instr_gen: %s: %0d instructions disassembled", path, seen);
  endtask

  // Spike's instruction log: only misaligned load and store exceptions may appear.
  task automatic check_spike_log(string path, bit misaligned_allowed);
    int    fd;
    string line;
    string word[6];
    int    traps = 0;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      error($sformatf("no Spike log %s", path));
      return;
    end
    while ($fgets(
      line, fd
    ) != 0) begin
      if ($sscanf(
          line, "%s %s %s %s", word[0], word[1], word[2], word[3]
        ) == 4 && word[2] == "exception") begin
        traps++;
        if (!misaligned_allowed || (word[3] != "trap_load_address_misaligned," &&
                                    word[3] != "trap_store_address_misaligned,")) begin
          error($sformatf("%s: unexpected %s", path, line));
        end
      end
    end
    $fclose(fd);
    $display("tb_instr_gen: %s: %0d misaligned-access traps", path, traps);
  endtask

  task automatic run_program(int k);
    ib_instr_gen_cfg cfg;
    ib_instr_gen     gen;
    string           base = $sformatf("%s/prog_%0d", work, k);
    int              ok;
    cfg = new();
    case (k)
      0: ok = cfg.randomize();
      1: ok = cfg.randomize() with {rvc_pct == 100; branch_density_pct == 30;};
      2: ok = cfg.randomize() with {rvc_pct == 0; misaligned_pct == 5; div_special_pct == 40;
                                    w_div == 30;};
      3: ok = cfg.randomize() with {loop_pct == 8; w_load == 100; w_store == 100;
                                    mem_stride == 4; hazard_pct == 100;};
      default: begin  // atomics, ITCM loads, code written at run time, fences, CSRs
        ok = cfg.randomize() with {w_csr == 10; hazard_pct == 50;};
        cfg.w_amo = 30;
        cfg.w_itcm_load = 10;
        cfg.w_smc = 10;
        cfg.w_fence = 5;
      end
    endcase
    if (ok == 0) begin
      error($sformatf("program %0d: randomize() failed", k));
      return;
    end
    $display("tb_instr_gen: program %0d: %s", k, cfg.sprint());
    gen = new(cfg, ItcmStart);
    gen.build();
    gen.write_hex({base, ".hex"});
    gen.write_asm({base, ".s"}, 1'b1);
    // Disassembly.
    if ($system(
        $sformatf("%sas -march=%s -mabi=ilp32 %s.s -o %s.o", prefix, Isa, base, base)
      ) != 0) begin
      error($sformatf("program %0d: the assembler failed", k));
      return;
    end
    if ($system(
        $sformatf(
          "%sobjdump -d -z -M no-aliases,numeric -j .text %s.o > %s.dis", prefix, base, base
        )
      ) != 0) begin
      error($sformatf("program %0d: objdump failed", k));
      return;
    end
    check_disassembly(gen, {base, ".dis"});
    // Spike.
    if ($system(
        $sformatf(
          {"%sld -N -m elf32lriscv -Ttext=0x%08h --section-start=.tohost=0x%08h",
                           " -e _start %s.o -o %s.elf 2> %s.ld.log"},
          prefix,
          SpikeStart,
          cfg.tohost_addr,
          base,
          base,
          base
        )
      ) != 0) begin
      error($sformatf("program %0d: the linker failed", k));
      return;
    end
    if ($system(
        $sformatf(
          {"timeout 60 %s --isa=%s --priv=mu -m0x%08h:0x20000,0x%08h:0x%0h",
                           " -l %s.elf > %s.spike.out 2> %s.spike.log"},
          spike,
          Isa,
          SpikeStart,
          cfg.dtcm_base,
          cfg.dtcm_bytes,
          base,
          base,
          base
        )
      ) != 0) begin
      error($sformatf("program %0d: Spike did not end with tohost = 1 (see %s.spike.log)", k, base
            ));
    end
    check_spike_log({base, ".spike.log"}, cfg.misaligned_pct != 0);
    sample_coverage(gen);
  endtask

  // The program's instructions as retire records in pairs; every tenth a trap in slot 1.
  task automatic sample_coverage(ib_instr_gen gen);
    ib_cov_retire          cov = new();
    ib_if_pkg::ib_retire_t r[2];
    for (int i = 0; i + 1 < gen.instrs.size(); i += 2) begin
      for (int s = 0; s < 2; s++) begin
        r[s] = '0;
        r[s].valid = gen.instrs[i+s].len != 0;
        r[s].pc = gen.instr_pc[i+s];
        r[s].raw = gen.instrs[i+s].bits;
        r[s].rvc = gen.instrs[i+s].len == 2;
      end
      if (i % 20 == 0) begin
        r[1].trap = 1'b1;
        r[1].cause = 32'd4;
      end
      cov.sample(r[0], r[1], ($urandom % 2) == 0);
      if (ib_cov_retire::classify(
          r[0].raw, r[0].rvc
        ) == ib_cov_retire::ClsOther && r[0].valid) begin
        error($sformatf("coverage classifies %h as no class", r[0].raw));
      end
    end
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("work=%s", work)) work = ".";
    if (!$value$plusargs("spike=%s", spike)) spike = "spike";
    if (!$value$plusargs("riscv_prefix=%s", prefix)) prefix = "riscv64-unknown-elf-";
    if (!tool_ok({prefix, "objdump"}) || !tool_ok({prefix, "as"}) || !tool_ok({prefix, "ld"})) begin
      error($sformatf(
            "%sas, %sld or %sobjdump is not installed: the check cannot run", prefix, prefix, prefix
            ));
    end else if (!tool_ok(spike)) begin
      error($sformatf("Spike (%s) is not installed: the check cannot run", spike));
    end else begin
      for (int k = 0; k < NumPrograms; k++) run_program(k);
    end
    if (errors == 0) begin
      $display("PASS tb_instr_gen");
      $finish;
    end else begin
      $display("FAIL tb_instr_gen (%0d errors)", errors);
      exit(1);
    end
  end

endmodule
