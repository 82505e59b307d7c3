// ib_store_monitor: the writes of the load-store unit into the TCMs and onto the peripheral
// port against the stores that retired. Every retired write into ITCM or DTCM (a store, a
// successful SC, the write of an AMO) or into the peripheral window, as the checker accepted
// it from the model, is expected on the core's data port of its TCM, or as a write of the
// peripheral port (reported by the peripheral agent), with the same word address, byte
// enables and data in the enabled lanes, in program order per port. A store drains after it retires; an SC or AMO writes before its record reaches the
// retire port, so the two streams are matched in whichever order they come. A write that no
// retired store explains, or one that differs, fails the test; so does a retired store still
// missing at the end beyond the ones the store buffer may still hold. A core reset clears both
// streams. The run ends, as for the checker, with the retired store to tohost: from then on
// no further store is expected, the stores that retired before it are still matched as they
// drain, and a port write beyond them (a program that keeps storing after tohost, such as the
// riscv-tests environment's write_tohost loop) is counted, not matched, and a TCM one goes to
// the model's memory like a write of another agent, for the end-of-test memory compare. A TCM write while the core is halted by the debug module, with no retired store
// waiting, is a debug system-bus write: it goes to the model as a write of another agent.
class ib_store_monitor;
  // Retired stores that may still wait in the store buffer when the test ends (the largest
  // StoreBufDepth of the shipped configurations).
  localparam int unsigned MaxBuffered = 4;

  virtual ib_probe_if vif;
  ib_tb_cfg           cfg;
  bit                 failed;
  string              fail_msg;
  longint unsigned    matched;
  bit                 ended;          // the tohost store has retired
  longint unsigned    after_end;      // port writes beyond the run's retired stores

  // Per port (0 ITCM, 1 DTCM, 2 peripheral): retired writes not yet seen on the port, and port
  // writes whose record has not retired yet. Each entry: word address, byte enables, data.
  localparam int unsigned Ports = 3;
  localparam bit [31:0] PeriphBase = 32'h4000_0000;
  localparam bit [31:0] PeriphBytes = 32'h0100_0000;
  bit [31:0]          exp_addr[Ports][$];
  bit [3:0]           exp_be[Ports][$];
  bit [31:0]          exp_data[Ports][$];
  bit [31:0]          obs_addr[Ports][$];
  bit [3:0]           obs_be[Ports][$];
  bit [31:0]          obs_data[Ports][$];
  // When each TCM word was last written by a retired store (for the host's read checks)
  realtime            last_store_time[bit [31:0]];

  function new(virtual ib_probe_if vif, ib_tb_cfg cfg);
    this.vif = vif;
    this.cfg = cfg;
    failed = 1'b0;
    fail_msg = "";
    matched = 0;
    ended = 1'b0;
    after_end = 0;
  endfunction

  function void clear();
    ended = 1'b0;
    for (int t = 0; t < Ports; t++) begin
      exp_addr[t].delete();
      exp_be[t].delete();
      exp_data[t].delete();
      obs_addr[t].delete();
      obs_be[t].delete();
      obs_data[t].delete();
    end
  endfunction

  function void fail(string msg);
    if (!failed) begin
      failed = 1'b1;
      fail_msg = msg;
      $display("[%0t] store monitor: ERROR %s", $time, msg);
    end
  endfunction

  function string port_name(int t);
    return t == 0 ? "ITCM" : t == 1 ? "DTCM" : "peripheral";
  endfunction

  function bit [31:0] lane_mask(bit [3:0] be);
    bit [31:0] m;
    for (int b = 0; b < 4; b++) m[8*b+:8] = {8{be[b]}};
    return m;
  endfunction

  // Matches the heads of both streams of TCM t while both have one.
  function void match(int t);
    while (exp_addr[t].size() > 0 && obs_addr[t].size() > 0) begin
      bit [31:0] ea;
      bit [3:0] eb;
      bit [31:0] ed;
      bit [31:0] oa;
      bit [3:0] ob;
      bit [31:0] od;
      ea = exp_addr[t].pop_front();
      eb = exp_be[t].pop_front();
      ed = exp_data[t].pop_front();
      oa = obs_addr[t].pop_front();
      ob = obs_be[t].pop_front();
      od = obs_data[t].pop_front();
      if (ea != oa || eb != ob || (ed & lane_mask(eb)) != (od & lane_mask(ob))) begin
        fail($sformatf(
             "%s write 0x%08x be 0x%0x data 0x%08x, retired store 0x%08x be 0x%0x data 0x%08x",
             port_name(
               t
             ),
             oa,
             ob,
             od & lane_mask(
               ob
             ),
             ea,
             eb,
             ed & lane_mask(
               eb
             )
             ));
      end
      matched++;
    end
  endfunction

  // A retired write (the checker's record after the model agreed with it).
  function void expect_store(bit [31:0] addr, bit [3:0] be, bit [31:0] data);
    int t;
    if (cfg.in_itcm(addr)) t = 0;
    else if (cfg.in_dtcm(addr)) t = 1;
    else if (addr - PeriphBase < PeriphBytes) t = 2;
    else return;
    if (ended) return;
    if ({addr[31:2], 2'b00} == cfg.tohost_addr) ended = 1'b1;
    exp_addr[t].push_back({addr[31:2], 2'b00});
    exp_be[t].push_back(be);
    exp_data[t].push_back(data);
    last_store_time[{addr[31:2], 2'b00}] = $realtime;
    match(t);
  endfunction

  // Whether the core may have changed the TCM word, or the model's view of it, since `since`:
  // a store to it retired then, or one is still waiting to drain, or an SC or AMO wrote it
  // before its record retired.
  function bit touched_since(bit [31:0] word, realtime since);
    if (last_store_time.exists(word) && last_store_time[word] >= since) return 1'b1;
    for (int t = 0; t < Ports; t++) begin
      foreach (exp_addr[t][i]) if (exp_addr[t][i] == word) return 1'b1;
      foreach (obs_addr[t][i]) if (obs_addr[t][i] == word) return 1'b1;
    end
    return 1'b0;
  endfunction

  // After the end of the run, a port write that no retired store waits for is not matched.
  function bit past_end(int t);
    if (!ended || exp_addr[t].size() != 0) return 1'b0;
    after_end++;
    return 1'b1;
  endfunction

  // A write the peripheral agent took from the peripheral port.
  function void observe_periph(bit [31:0] addr, bit [3:0] be, bit [31:0] data);
    if (past_end(2)) return;
    obs_addr[2].push_back({addr[31:2], 2'b00});
    obs_be[2].push_back(be);
    obs_data[2].push_back(data);
    match(2);
  endfunction

  // A TCM write of the debug module's system-bus access: it comes while the core is halted,
  // after every retired store has drained (the debug accesses enter the store buffer behind
  // them). The model learns it like a write of another agent.
  function bit debug_write(int t);
    return vif.cb.dbg_halted && exp_addr[t].size() == 0;
  endfunction

  // Called by the environment at every core clock edge: the write handshakes of both TCM
  // ports.
  function void sample ();
    if (!vif.cb.core_rst_n) begin
      clear();
      return;
    end
    if (vif.cb.itcm_req_valid && vif.cb.itcm_req_ready && vif.cb.itcm_req_we) begin
      if (debug_write(0)) begin
        ib_model_mem_write({vif.cb.itcm_req_addr[31:2], 2'b00}, vif.cb.itcm_req_wdata,
                           32'(vif.cb.itcm_req_be));
      end else if (past_end(0)) begin
        ib_model_mem_write({vif.cb.itcm_req_addr[31:2], 2'b00}, vif.cb.itcm_req_wdata,
                           32'(vif.cb.itcm_req_be));
      end else begin
        obs_addr[0].push_back({vif.cb.itcm_req_addr[31:2], 2'b00});
        obs_be[0].push_back(vif.cb.itcm_req_be);
        obs_data[0].push_back(vif.cb.itcm_req_wdata);
        match(0);
      end
    end
    if (vif.cb.dtcm_req_valid && vif.cb.dtcm_req_ready && vif.cb.dtcm_req_we) begin
      if (debug_write(1)) begin
        ib_model_mem_write({vif.cb.dtcm_req_addr[31:2], 2'b00}, vif.cb.dtcm_req_wdata,
                           32'(vif.cb.dtcm_req_be));
      end else if (past_end(1)) begin
        ib_model_mem_write({vif.cb.dtcm_req_addr[31:2], 2'b00}, vif.cb.dtcm_req_wdata,
                           32'(vif.cb.dtcm_req_be));
      end else begin
        obs_addr[1].push_back({vif.cb.dtcm_req_addr[31:2], 2'b00});
        obs_be[1].push_back(vif.cb.dtcm_req_be);
        obs_data[1].push_back(vif.cb.dtcm_req_wdata);
        match(1);
      end
    end
    // An SC or AMO writes at most a few cycles before it retires; more port writes ahead of
    // the retired stores than the pipeline holds is a write that no store explains.
    for (int t = 0; t < Ports; t++) begin
      if (obs_addr[t].size() > 2) begin
        fail($sformatf(
             "%s write 0x%08x be 0x%0x with no retired store",
             port_name(
               t
             ),
             obs_addr[t][0],
             obs_be[t][0]
             ));
        obs_addr[t].delete();
        obs_be[t].delete();
        obs_data[t].delete();
      end
    end
  endfunction

  // The end of the test: nothing unexplained written, at most MaxBuffered stores not drained.
  function string end_error();
    if (failed) return fail_msg;
    for (int t = 0; t < Ports; t++) begin
      if (obs_addr[t].size() != 0) begin
        return $sformatf(
          "%s write 0x%08x be 0x%0x with no retired store at the end of the test",
          port_name(
            t
          ),
          obs_addr[t][0],
          obs_be[t][0]
        );
      end
      if (exp_addr[t].size() > MaxBuffered) begin
        return $sformatf(
          "%0d retired %s stores never written (first 0x%08x be 0x%0x)",
          exp_addr[t].size(),
          port_name(
            t
          ),
          exp_addr[t][0],
          exp_be[t][0]
        );
      end
    end
    return "";
  endfunction
endclass
