// ib_test_ecc: a program (dv/tests/cases/ecc_*.S) injects TCM errors and drives slave-port
// accesses through a mailbox in the peripheral window, while every retirement is checked by
// the reference model and every TCM error event by ib_err_monitor.
//
// Mailbox (words of the peripheral model, dv/tests/cases/ecc_mailbox.h): the program writes
// the arguments to ARG0..ARG2 and then CMD = (sequence << 8) | operation; the test performs
// the operation, writes RESULT and then ACK = sequence, which the program polls. Operations:
//   INJECT      ARG0 address, ARG1 bits (1 or 2): flip random bits of the stored codeword
//               (ib_ecc_injector; a double-bit word is reported to the model); RESULT 0
//   CHECK       ARG0 address, ARG1 source (ib_err_src_e, or 255 for the sum of all), ARG2 =
//               corrected count [7:0], uncorrected count [15:8], "at least" for the
//               uncorrected count [16]: checked SettleCycles after the command
//               (ib_err_monitor::check_word); RESULT 0
//   AXI_READ    ARG0 address, ARG1 expected RRESP, ARG2 expected word at ARG0 (for OKAY):
//               one beat of the bus width through the slave port; RESULT 0
//   STREAM_ON   ARG0 address, ARG1 expected RRESP, ARG2 expected word (for OKAY): back-to-back
//               one-beat reads of that word, up to StreamOutstanding in flight with the host
//               at full rate, until STREAM_OFF; RESULT 0
//   STREAM_OFF  waits for the outstanding reads; RESULT the number of reads completed
//   PAIR        ARG0 address of a single-bit word, ARG1 source: RESULT 1 when the word's
//               corrected event came in a cycle with an uncorrected event of that source
//   DMA_WRITE   ARG0 address, ARG1 data, ARG2 byte enables: one slave-port write of that word,
//               expecting OKAY, passed to the model when it completes; RESULT 0
//   WRITE_ERR   as DMA_WRITE, expecting SLVERR (a partial write into a double-bit word: the
//               read-modify-write writes nothing, and the model is not told); RESULT 0
//   AXI_BURST   ARG0 address (bus-width aligned), ARG1 beats (1..16), ARG2 expected RRESP of
//               every beat: one INCR read burst of the bus width; each word of it that holds
//               an injected single-bit error must read as the word before the injection
//   BURST_WRITE ARG0 address (bus-width aligned), ARG1 beats (1..16), ARG2 = byte enables of
//               every word [3:0], expected BRESP [9:8]: one INCR write burst of the bus width,
//               word at address a = a ^ 0x5a5a_a5a5. When BRESP is as expected every word is
//               passed to the model, OKAY or not (the model drops a partial write into a
//               double-bit word itself, doc/model.rst); RESULT 0
//   RACE        ARG0 address of a single-bit word, ARG1 new word, ARG2 = delay in cycles [7:0],
//               write first [8]: a one-beat slave read of the word and a one-beat full write
//               of the new word, the second queued ARG2 cycles after the first, the host at
//               full rate. The read must give the old (corrected) or the new word, and the
//               SRAM must then hold the clean codeword of the new word: a correction written
//               back after the write would bring the old word back. RESULT 0
//   WAIT_EVENT  ARG0 address, ARG1 source, ARG2 cycles: waits until the word has an event from
//               that source (the background scrubber reaches it); RESULT 0, or a failure when
//               none came within ARG2 cycles
// Operation numbers are those of ecc_mailbox.h. A failed operation fails the test with its
// reason (RESULT is then 1). The test passes when the program passes, the model agrees, no
// agent or the error monitor reports an error, every injected word was checked (by a CHECK
// or a RACE) and at least one operation ran.
class ib_test_ecc extends ib_test_base;
  localparam bit [31:0] MbBase = 32'h4000_0E00;
  localparam bit [31:0] MbCmd = MbBase + 32'h00;
  localparam bit [31:0] MbArg0 = MbBase + 32'h04;
  localparam bit [31:0] MbArg1 = MbBase + 32'h08;
  localparam bit [31:0] MbArg2 = MbBase + 32'h0C;
  localparam bit [31:0] MbAck = MbBase + 32'h10;
  localparam bit [31:0] MbResult = MbBase + 32'h14;
  localparam bit [7:0] OpInject = 8'd1;
  localparam bit [7:0] OpCheck = 8'd2;
  localparam bit [7:0] OpAxiRead = 8'd3;
  localparam bit [7:0] OpStreamOn = 8'd4;
  localparam bit [7:0] OpStreamOff = 8'd5;
  localparam bit [7:0] OpPair = 8'd6;
  localparam bit [7:0] OpDmaWrite = 8'd7;
  localparam bit [7:0] OpWriteErr = 8'd8;
  localparam bit [7:0] OpWaitEvent = 8'd9;
  localparam bit [7:0] OpAxiBurst = 8'd10;
  localparam bit [7:0] OpRace = 8'd11;
  localparam bit [7:0] OpBurstWrite = 8'd12;
  localparam bit [31:0] BurstDataXor = 32'h5a5a_a5a5;
  // Cycles between a CHECK and its evaluation: events appear two cycles after the access's
  // grant, later when the 64-bit ports' event queues hold older events.
  localparam int unsigned SettleCycles = 16;
  localparam int unsigned StreamOutstanding = 8;
  localparam longint unsigned OpBudgetCycles = 20000;

  ib_ecc_injector  inj;
  ib_err_monitor   errmon;
  bit [31:0]       last_cmd;
  int unsigned     ops_done;
  bit              ops_required;  // the program must run a mailbox operation
  int unsigned     ops_of[bit [7:0]];
  bit              stream_on;
  bit [31:0]       stream_addr;
  int unsigned     stream_reads;
  bit              stream_full_rate_was;
  bit [1:0]        stream_resp;
  bit [31:0]       stream_word;
  ib_axi_txn       stream_q[$];
  bit              mailbox_stop;

  function new(ib_env env);
    super.new(env);
    inj = new(env.probe, cfg);
    errmon = new(env.probe, cfg, inj);
    last_cmd = '0;
    ops_done = 0;
    ops_required = 1'b1;
    stream_on = 1'b0;
    stream_addr = '0;
    stream_reads = 0;
    mailbox_stop = 1'b0;
  endfunction

  virtual task run();
    bit ok;
    start_program(ok);
    if (ok) begin
      fork
        monitor_thread();
        mailbox_thread();
      join_none
      wait_end();
      mailbox_stop = 1'b1;
    end
    memory_check();
    check_end();
    // The test's own end checks once the program has passed (else its code is the reason).
    if (ok && !failed) end_checks();
    ecc_report();
    report();
  endtask

  // Events of both TCMs at every core clock edge.
  task monitor_thread();
    forever begin
      @(env.probe.cb);
      errmon.sample(env.cycle());
      if (errmon.errors != 0) fail(errmon.first_error);
    end
  endtask

  function bit [31:0] mb_read(bit [31:0] addr);
    return env.periph.regs.exists(addr) ? env.periph.regs[addr] : 32'h0;
  endfunction

  task mailbox_thread();
    while (!mailbox_stop) begin
      bit [31:0] cmd;
      @(env.ctrl.cb);
      stream_step();
      cmd = mb_read(MbCmd);
      if (cmd != last_cmd && cmd != 0) begin
        bit [31:0] result;
        last_cmd = cmd;
        operation(cmd[7:0], mb_read(MbArg0), mb_read(MbArg1), mb_read(MbArg2), result);
        ops_done++;
        if (ops_of.exists(cmd[7:0])) ops_of[cmd[7:0]]++;
        else ops_of[cmd[7:0]] = 1;
        $display("[%0t] ecc: cycle %0d: operation %0d (0x%08x, 0x%08x, 0x%08x): result %0d", $time,
                 env.cycle(), cmd[7:0], mb_read(MbArg0), mb_read(MbArg1), mb_read(MbArg2), result);
        env.periph.regs[MbResult] = result;
        env.periph.regs[MbAck] = {8'h00, cmd[31:8]};
      end
    end
  endtask

  virtual task operation(bit [7:0] op, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                         output bit [31:0] result);
    string msg;
    result = 0;
    case (op)
      OpInject: op_inject(arg0, arg1, msg);
      OpCheck: begin
        repeat (SettleCycles) begin
          @(env.ctrl.cb);
          stream_step();
        end
        errmon.check_word(arg0, arg1, 32'(arg2[7:0]), 32'(arg2[15:8]), arg2[16], msg);
      end
      OpAxiRead: op_axi_read(arg0, arg1[1:0], arg2, msg);
      OpStreamOn: begin
        stream_addr = arg0;
        stream_resp = arg1[1:0];
        stream_word = arg2;
        stream_reads = 0;
        stream_on = 1'b1;
        // No valid gaps and no read back-pressure: a read of the word about every cycle.
        stream_full_rate_was = env.host.full_rate;
        env.host.full_rate = 1'b1;
        msg = "";
      end
      OpStreamOff: begin
        stream_off(msg);
        result = stream_reads;
      end
      OpPair: begin
        result = 32'(errmon.pair_seen(arg0, arg1));
        msg = "";
      end
      OpDmaWrite: op_dma_write(arg0, arg1, arg2[3:0], ib_axi_txn::RespOkay, msg);
      OpWriteErr: op_dma_write(arg0, arg1, arg2[3:0], ib_axi_txn::RespSlvErr, msg);
      OpWaitEvent: op_wait_event(arg0, arg1, arg2, msg);
      OpAxiBurst: op_axi_burst(arg0, arg1, arg2[1:0], msg);
      OpBurstWrite: op_burst_write(arg0, arg1, arg2[3:0], arg2[9:8], msg);
      OpRace: op_race(arg0, arg1, 32'(arg2[7:0]), arg2[8], msg);
      default: msg = $sformatf("unknown mailbox operation %0d", op);
    endcase
    if (msg != "") begin
      fail($sformatf("mailbox operation %0d (0x%08x, 0x%08x, 0x%08x): %s", op, arg0, arg1, arg2, msg
           ));
      result = 1;
    end
  endtask

  task op_inject(bit [31:0] addr, bit [31:0] bits, output string msg);
    bit              ok;
    bit [6:0]        syndrome;
    bit [38:0]       clean;
    int unsigned     b0;
    int unsigned     b1;
    msg = "";
    inj.inject(addr, bits, ok, syndrome, clean, b0, b1);
    if (!ok) begin
      msg = inj.last_error;
      return;
    end
    errmon.add_word(addr, bits == 2, syndrome, clean, env.cycle());
    if (bits == 2) begin
      $display("[%0t] ecc: word 0x%08x: bits %0d and %0d flipped (syndrome 0x%02x)", $time, addr,
               b0, b1, syndrome);
    end else begin
      $display("[%0t] ecc: word 0x%08x: bit %0d flipped (syndrome 0x%02x)", $time, addr, b0,
               syndrome);
    end
  endtask

  // One beat of the bus width that holds the word at addr.
  function ib_axi_txn beat_of(bit write, bit [31:0] addr);
    ib_axi_txn t;
    t = new(cfg.axi_data_bytes);
    t.write = write;
    t.id = 4'($urandom);
    t.addr = addr & ~(cfg.axi_data_bytes - 1);
    t.len = 8'd0;
    t.burst = ib_axi_txn::BurstIncr;
    return t;
  endfunction

  task wait_txn(ib_axi_txn t, output bit ok);
    longint unsigned limit;
    limit = env.cycle() + OpBudgetCycles;
    while (!t.done && env.cycle() < limit) begin
      @(env.ctrl.cb);
      stream_step();
    end
    ok = t.done;
  endtask

  task op_axi_read(bit [31:0] addr, bit [1:0] resp, bit [31:0] word, output string msg);
    ib_axi_txn t;
    bit        ok;
    bit [63:0] beat;
    int unsigned lane;
    msg = "";
    t = beat_of(1'b0, addr);
    t.expected_resp = resp;
    lane = (addr - t.addr) / 4;
    beat = '0;
    beat[32*lane+:32] = word;
    if (resp == ib_axi_txn::RespOkay) begin
      // Only the word asked for is compared: the other word of a 64-bit beat is not known.
      t.check_data = 1'b0;
    end
    env.host.queue(t);
    wait_txn(t, ok);
    if (!ok) begin
      msg = $sformatf("slave read of 0x%08x not answered in %0d cycles", addr, OpBudgetCycles);
      return;
    end
    if (t.resp.size() != 1 || t.resp[0] != resp) begin
      msg = $sformatf(
        "slave read of 0x%08x answered %0d, expected %0d",
        addr,
        (t.resp.size() > 0) ? t.resp[0] : 2'bxx,
        resp
      );
      return;
    end
    if (resp == ib_axi_txn::RespOkay && t.data[0][32*lane+:32] != word) begin
      msg = $sformatf("slave read of 0x%08x gave 0x%08x, expected 0x%08x", addr,
                      t.data[0][32*lane+:32], word);
    end
  endtask

  task op_axi_burst(bit [31:0] addr, int unsigned beats, bit [1:0] resp, output string msg);
    ib_axi_txn t;
    bit        ok;
    msg = "";
    if (beats < 1 || beats > 16 || (addr & (cfg.axi_data_bytes - 1)) != 0) begin
      msg = "burst of 1..16 beats from a bus-aligned address expected";
      return;
    end
    t = beat_of(1'b0, addr);
    t.len = 8'(beats - 1);
    t.expected_resp = resp;
    env.host.queue(t);
    wait_txn(t, ok);
    if (!ok) begin
      msg =
        $sformatf("slave burst read of 0x%08x not answered in %0d cycles", addr, OpBudgetCycles);
      return;
    end
    if (t.data.size() != beats) begin
      msg = $sformatf("slave burst read of 0x%08x: %0d beats", addr, t.data.size());
      return;
    end
    for (int unsigned n = 0; n < beats; n++) begin
      for (int unsigned w = 0; w < cfg.axi_data_bytes / 4; w++) begin
        bit [31:0] a;
        bit [31:0] expected;
        a = addr + n * cfg.axi_data_bytes + 4 * w;
        if (t.resp[n] != resp) begin
          msg = $sformatf("slave burst read: beat %0d answered %0d", n, t.resp[n]);
          return;
        end
        if (resp == ib_axi_txn::RespOkay && errmon.single_data(
            a, expected
          ) && t.data[n][32*w+:32] != expected) begin
          msg = $sformatf(
            "slave burst read: word 0x%08x read 0x%08x, expected 0x%08x",
            a,
            t.data[n][32*w+:32],
            expected
          );
          return;
        end
      end
    end
  endtask

  task op_burst_write(bit [31:0] addr, int unsigned beats, bit [3:0] be, bit [1:0] resp,
                      output string msg);
    ib_axi_txn t;
    bit        ok;
    int unsigned words;
    msg = "";
    if (beats < 1 || beats > 16 || (addr & (cfg.axi_data_bytes - 1)) != 0) begin
      msg = "burst of 1..16 beats from a bus-aligned address expected";
      return;
    end
    words = cfg.axi_data_bytes / 4;
    t = beat_of(1'b1, addr);
    t.len = 8'(beats - 1);
    for (int unsigned n = 0; n < beats; n++) begin
      bit [63:0] data;
      bit [7:0]  strb;
      data = '0;
      strb = '0;
      for (int unsigned w = 0; w < words; w++) begin
        data[32*w+:32] = (addr + 4 * (n * words + w)) ^ BurstDataXor;
        strb[4*w+:4] = be;
      end
      t.data.push_back(data);
      t.strb.push_back(strb);
    end
    t.expected_resp = resp;
    t.notify_model = 1'b0;
    env.host.queue(t);
    wait_txn(t, ok);
    if (!ok) begin
      msg =
        $sformatf("slave burst write of 0x%08x not answered in %0d cycles", addr, OpBudgetCycles);
      return;
    end
    if (t.resp.size() != 1 || t.resp[0] != resp) begin
      msg = $sformatf("slave burst write of 0x%08x not answered %0d", addr, resp);
      return;
    end
    for (int unsigned k = 0; k < beats * words; k++) begin
      ib_model_mem_write(addr + 4 * k, (addr + 4 * k) ^ BurstDataXor, 32'(be));
    end
  endtask

  task op_race(bit [31:0] addr, bit [31:0] new_word, int unsigned delay, bit write_first,
               output string msg);
    ib_axi_txn   rd;
    ib_axi_txn   wr;
    bit          ok_rd;
    bit          ok_wr;
    bit          was_full_rate;
    bit [31:0]   old_word;
    bit [38:0]   code;
    int unsigned lane;
    msg = "";
    if (!errmon.single_data(addr, old_word)) begin
      msg = $sformatf("no single-bit error was injected at 0x%08x", addr);
      return;
    end
    rd = beat_of(1'b0, addr);
    rd.expected_resp = ib_axi_txn::RespOkay;
    wr = beat_of(1'b1, addr);
    lane = (addr - wr.addr) / 4;
    wr.data.push_back(64'(new_word) << (32 * lane));
    wr.strb.push_back(8'hf << (4 * lane));
    wr.expected_resp = ib_axi_txn::RespOkay;
    wr.notify_model = 1'b1;
    was_full_rate = env.host.full_rate;
    env.host.full_rate = 1'b1;
    env.host.queue(write_first ? wr : rd);
    repeat (delay) @(env.ctrl.cb);
    env.host.queue(write_first ? rd : wr);
    wait_txn(rd, ok_rd);
    wait_txn(wr, ok_wr);
    env.host.full_rate = was_full_rate;
    if (!ok_rd || !ok_wr) begin
      msg = $sformatf("race at 0x%08x: the slave port did not answer", addr);
      return;
    end
    if (rd.data[0][32*lane+:32] != old_word && rd.data[0][32*lane+:32] != new_word) begin
      msg = $sformatf(
        "race at 0x%08x: the read gave 0x%08x, neither 0x%08x nor 0x%08x",
        addr,
        rd.data[0][32*lane+:32],
        old_word,
        new_word
      );
      return;
    end
    repeat (SettleCycles) @(env.ctrl.cb);
    inj.read_code(addr, code);
    if (code != {inj.check_of(addr, new_word), new_word}) begin
      msg = $sformatf("race at 0x%08x: the SRAM holds 0x%010x, not the written word 0x%08x", addr,
                      code, new_word);
      return;
    end
    errmon.mark_checked(addr);
    $display("[%0t] ecc: race at 0x%08x: read 0x%08x (%s), %0d event(s)", $time, addr,
             rd.data[0][32*lane+:32], (rd.data[0][32*lane+:32] == new_word) ? "new" : "old",
             errmon.events_of(addr, 32'(ib_if_pkg::ERR_SRC_DTCM_AXI)) + errmon.events_of(
             addr, 32'(ib_if_pkg::ERR_SRC_ITCM_AXI)));
  endtask

  task op_dma_write(bit [31:0] addr, bit [31:0] data, bit [3:0] be, bit [1:0] resp,
                    output string msg);
    ib_axi_txn t;
    bit        ok;
    int unsigned lane;
    msg = "";
    t = beat_of(1'b1, addr);
    lane = (addr - t.addr) / 4;
    t.data.push_back(64'(data) << (32 * lane));
    t.strb.push_back(8'(be) << (4 * lane));
    t.expected_resp = resp;
    t.notify_model = 1'b1;
    env.host.queue(t);
    wait_txn(t, ok);
    if (!ok)
      msg = $sformatf("slave write of 0x%08x not answered in %0d cycles", addr, OpBudgetCycles);
    else if (t.resp.size() != 1 || t.resp[0] != resp)
      msg = $sformatf("slave write of 0x%08x not answered %0d", addr, resp);
  endtask

  task op_wait_event(bit [31:0] addr, int unsigned src, int unsigned cycles, output string msg);
    longint unsigned limit;
    msg = "";
    limit = env.cycle() + longint'(cycles);
    while (errmon.events_of(
      addr, src
    ) == 0 && env.cycle() < limit) begin
      @(env.ctrl.cb);
      stream_step();
    end
    if (errmon.events_of(addr, src) == 0) begin
      msg = $sformatf(
        "no event of word 0x%08x from %s within %0d cycles",
        addr,
        ib_err_monitor::src_name(
          src
        ),
        cycles
      );
    end
  endtask

  // The read stream: up to StreamOutstanding one-beat reads of the poisoned word in flight.
  function void stream_step();
    while (stream_q.size() > 0 && stream_q[0].done) begin
      ib_axi_txn   t;
      int unsigned lane;
      t = stream_q.pop_front();
      stream_reads++;
      lane = (stream_addr - t.addr) / 4;
      if (stream_resp == ib_axi_txn::RespOkay && t.data.size() == 1 &&
          t.data[0][32*lane+:32] != stream_word) begin
        fail($sformatf(
             "stream read of 0x%08x gave 0x%08x, expected 0x%08x",
             stream_addr,
             t.data[0][32*lane+:32],
             stream_word
             ));
      end
    end
    if (!stream_on) return;
    while (stream_q.size() < StreamOutstanding) begin
      ib_axi_txn t;
      t = beat_of(1'b0, stream_addr);
      t.expected_resp = stream_resp;
      env.host.queue(t);
      stream_q.push_back(t);
    end
  endfunction

  task stream_off(output string msg);
    longint unsigned limit;
    msg = "";
    stream_on = 1'b0;
    env.host.full_rate = stream_full_rate_was;
    limit = env.cycle() + OpBudgetCycles;
    while (stream_q.size() > 0 && env.cycle() < limit) begin
      @(env.ctrl.cb);
      stream_step();
    end
    if (stream_q.size() > 0) msg = "stream reads still outstanding";
    else if (stream_reads == 0) msg = "no stream read completed";
  endtask

  // After the program: the error monitor, the words never checked, the operations.
  virtual task end_checks();
    string word;
    repeat (SettleCycles) @(env.ctrl.cb);
    if (errmon.errors != 0) fail(errmon.first_error);
    word = errmon.unchecked();
    if (word != "") fail($sformatf("the error injected at %s was never checked", word));
    if (ops_required && ops_done == 0) fail("the program ran no mailbox operation");
  endtask

  function void ecc_report();
    $display("ib_tb: ecc: %0d mailbox operations; injected %0d single, %0d double; %0d %s",
             ops_done, inj.n_single, inj.n_double, errmon.n_events,
             $sformatf("events (%0d corrected, %0d uncorrected)", errmon.n_corrected,
                       errmon.n_uncorrected));
  endfunction
endclass
