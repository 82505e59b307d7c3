// fe_env: the frontend's environment: program, memories, decode side, backend side, reference
// predictor and scoreboard, stepped cycle by cycle. Inputs are driven one time unit after the
// rising edge and outputs sampled two units later (de_ready is first driven inverted for one
// unit: the offered entries must not depend on it); the instructions decode takes in a cycle
// with a redirect are dropped (decode is flushed), the others go to the scoreboard and the
// backend.
// Redirect timing (doc/frontend.rst, "Redirect and repair timing"): a redirect in cycle T is
// fetched in T+1 and its first instruction offered to decode in T+3. Checked for every
// redirect into ITCM whose block is granted in T+1, when neither another redirect nor a
// length refetch comes before T+3; a 32-bit instruction in the last halfword of a block (not
// faulting) needs the next block too (granted in T+2) and is offered in T+4. Throughput
// window: from the first delivery after the start (leaving out warmup_deliveries delivery
// cycles) to the delivery of the closing jump of a straight-line program; in it, the cycles
// by number of instructions decode took, and the cycles with decode ready for two together
// with those of them that offered two.
class fe_env;

  virtual fe_if      vif;
  fe_program         prog;
  fe_itcm_model      itcm;
  fe_consumer        consumer;
  fe_redirect_driver driver;
  fe_ref_predictor   refpred;
  fe_scoreboard      sb;
  longint            cycle;
  longint            seq;
  int unsigned       gshare_entries;
  bit                fetch_enable_now;
  int unsigned       pause_permille;     // fetch_enable dropped for 1 to 8 cycles, per thousand
  int unsigned       pause_left;
  bit                enable_seen;        // fetch_enable has been high since the reset
  int unsigned       pauses;
  bit                occupancy_enable;   // the test has no taken predictions to expect
  bit                taken_since_restart;
  int unsigned       errors;
  int unsigned       ready_errors;
  // dual-delivery measurement window
  bit                measure_on;
  bit                measure_done;
  int unsigned       cycles_by_count[3];
  int unsigned       warmup_deliveries;  // cycles with a delivery left out of the window
  int unsigned       window_deliveries;
  int unsigned       ready2_cycles;      // in the window: decode ready for two
  int unsigned       ready2_dual;        // of those, two offered
  ib_fe_instr_t      taken[$];
  // redirect timing
  bit                lat_pending;
  longint            lat_cycle;
  logic [31:0]       lat_pc;
  bit                lat_spans;
  bit                lat_ok;
  int unsigned       lat_checked;
  // white-box coverage: frontend refetches after a wrongly predicted length
  int unsigned       refetches;

  function new(virtual fe_if vif, logic [31:0] itcm_base, int unsigned itcm_bytes,
               int unsigned btb_ways, int unsigned ras_depth, int unsigned gshare_entries);
    this.vif = vif;
    this.gshare_entries = gshare_entries;
    prog = new(itcm_base, itcm_bytes);
    itcm = new(vif, prog);
    consumer = new(vif);
    refpred = new(prog, btb_ways, ras_depth, gshare_entries);
    driver = new(vif, prog, refpred);
    sb = new(prog, refpred);
    cycle = 0;
    seq = 0;
    errors = 0;
    ready_errors = 0;
    measure_on = 1'b0;
    measure_done = 1'b0;
    occupancy_enable = 1'b0;
    taken_since_restart = 1'b0;
    cycles_by_count = '{0, 0, 0};
    warmup_deliveries = 0;
    window_deliveries = 0;
    ready2_cycles = 0;
    ready2_dual = 0;
    lat_pending = 1'b0;
    lat_checked = 0;
    pause_permille = 0;
    pause_left = 0;
    enable_seen = 1'b0;
    pauses = 0;
    refetches = 0;
  endfunction

  function void drive_idle();
    vif.itcm_req_ready = 1'b0;
    vif.itcm_rsp_valid = 1'b0;
    vif.itcm_rsp = '0;
    vif.icache_req_ready = 1'b0;
    vif.icache_rsp_valid = 1'b0;
    vif.icache_rsp = '0;
    vif.de_ready = 2'b00;
    vif.redirect_valid = 1'b0;
    vif.redirect = '0;
    vif.bp_update_valid = 1'b0;
    vif.bp_update = '0;
  endfunction

  // Reset (also under traffic), then fetch_enable after a few cycles with fetch held
  task reset_dut(int unsigned hold_cycles);
    vif.rst_n = 1'b0;
    vif.fetch_enable = 1'b0;
    vif.check_occupancy = 1'b0;
    vif.boot_addr = prog.start;
    lat_pending = 1'b0;
    pause_left = 0;
    enable_seen = 1'b0;
    drive_idle();
    itcm.reset();
    driver.reset();
    refpred.reset(cycle);
    repeat (3) @(posedge vif.clk);
    #1 vif.rst_n = 1'b1;
    fetch_enable_now = 1'b0;
    sb.fetch_enabled_seen = 1'b0;
    sb.synced = 1'b0;
    for (int unsigned i = 0; i < hold_cycles; i++) step();
    fetch_enable_now = 1'b1;
    driver.active = 1'b1;
    sb.fetch_enabled_seen = 1'b1;
    sb.restart(prog.start, cycle);
    taken_since_restart = 1'b0;
    lat_pending = 1'b0;
  endtask

  // Redirect timing: called every cycle after the outputs are sampled
  function void check_latency();
    longint t;
    bit grant;
    if (lat_pending) begin
      t = cycle - lat_cycle;
      grant = vif.itcm_req_valid && vif.itcm_req_ready;
      if (t == 1) lat_ok &= grant;
      if (t == 2 && lat_spans) lat_ok &= grant;
      if (vif.cov_refetch) lat_ok = 1'b0;  // a wrongly predicted length costs a refetch
      if (vif.redirect_valid && t > 0) lat_pending = 1'b0;
      else if (t == (lat_spans ? 4 : 3)) begin
        lat_pending = 1'b0;
        if (lat_ok) begin
          lat_checked++;
          if (!vif.fe_valid[0] || vif.fe_instr[0].pc !== lat_pc) begin
            errors++;
            $display("ERROR frontend: redirect to %08h in cycle %0d: first instruction not %s",
                     lat_pc, lat_cycle, $sformatf("offered in cycle %0d (valid %0b pc %08h)",
                                                  cycle, vif.fe_valid[0], vif.fe_instr[0].pc));
          end
        end
      end
    end
    if (vif.redirect_valid && fetch_enable_now && prog.in_itcm(vif.redirect.pc)) begin
      lat_pending = 1'b1;
      lat_cycle = cycle;
      lat_pc = vif.redirect.pc;
      // A faulting first halfword is delivered as a 16-bit instruction.
      lat_spans = (vif.redirect.pc[2:1] == 2'd3) &&
        (prog.read16(vif.redirect.pc) [1:0] == 2'b11) && !prog.halfword_faults(vif.redirect.pc);
      lat_ok = 1'b1;
    end
  endfunction

  // One clock cycle
  task step();
    logic [1:0] ready_now;
    logic [1:0] valid_other;
    ib_fe_instr_t [1:0] instr_other;
    @(posedge vif.clk);
    #1;
    cycle++;
    // Pauses start once fetch has started (fetch_enable seen high): before that, the frontend
    // starts at boot_addr whatever the backend does.
    if (pause_left > 0) pause_left--;
    else if (enable_seen && $urandom_range(0, 999) < pause_permille) begin
      pause_left = $urandom_range(1, 8);
      pauses++;
    end
    vif.fetch_enable = fetch_enable_now && (pause_left == 0);
    if (vif.fetch_enable) enable_seen = 1'b1;
    vif.check_occupancy = occupancy_enable && !taken_since_restart;
    itcm.drive(cycle);
    consumer.drive();
    driver.drive();
    // fe_valid and the offered entries must not depend on de_ready: look at them with the
    // opposite de_ready first, then with the real one.
    ready_now = vif.de_ready;
    vif.de_ready = (ready_now == 2'b11) ? 2'b00 : 2'b11;
    #1;
    valid_other = vif.fe_valid;
    instr_other = vif.fe_instr;
    vif.de_ready = ready_now;
    #1;
    if (vif.fe_valid !== valid_other || (vif.fe_valid[0] && vif.fe_instr[0] !== instr_other[0]) ||
        (vif.fe_valid[1] && vif.fe_instr[1] !== instr_other[1])) begin
      errors++;
      if (ready_errors++ < 10) begin
        $display("ERROR frontend: offered entries depend on de_ready in cycle %0d", cycle);
      end
    end
    // No request while fetch_enable is low; no delivery before it was first high (a pause
    // later on may leave fetched instructions to deliver).
    if ((!vif.fetch_enable && (vif.itcm_req_valid || vif.icache_req_valid)) ||
        (!fetch_enable_now && vif.fe_valid != 0)) begin
      errors++;
      $display("ERROR frontend: fetch or delivery while fetch_enable is low (cycle %0d)", cycle);
    end
    itcm.sample(cycle);
    check_latency();
    if (vif.cov_refetch) refetches++;
    if (measure_on && !measure_done && window_deliveries >= warmup_deliveries &&
        !vif.redirect_valid && vif.de_ready == 2'b11) begin
      ready2_cycles++;
      if (vif.fe_valid == 2'b11) ready2_dual++;
    end
    consumer.sample(taken);
    if (vif.redirect_valid) begin
      sb.restart(vif.redirect.pc, cycle);
      taken_since_restart = 1'b0;
    end else begin
      foreach (taken[i]) begin
        if (taken[i].bp.taken) taken_since_restart = 1'b1;
        seq++;
        sb.check(taken[i], seq, cycle);
        driver.accept(taken[i], seq, cycle);
        if (measure_on && !measure_done && taken[i].pc == prog.end_pc) measure_done = 1'b1;
        if (taken.size() > 0) measure_on = 1'b1;
      end
      if (measure_on && !measure_done && window_deliveries >= warmup_deliveries) begin
        cycles_by_count[taken.size()]++;
      end
      if (measure_on && taken.size() > 0) window_deliveries++;
    end
    driver.decide(cycle);
  endtask

  task run(longint cycles);
    for (longint i = 0; i < cycles; i++) step();
  endtask

  function int unsigned total_errors();
    return errors + sb.errors + itcm.errors + refpred.errors;
  endfunction

  function void report();
    $display("frontend: %0d cycles, %0d instructions delivered, %0d ITCM grants", cycle,
             sb.delivered, itcm.grants);
    $display("frontend: %0d bp updates, %0d mispredicts, %0d traps, %0d random redirects",
             driver.updates, driver.mispredicts, driver.traps, driver.random_redirects);
    $display("frontend: %0d compressed checked (%0d illegal), %0d faults checked (%0d outside)",
             sb.rvc_checked, sb.rvc_illegal_checked, sb.faults_checked, sb.outside_faults);
    $display("frontend: reference predictor checks: %0d jump/call, %0d return, %0d branch, %s",
             refpred.checks_jump, refpred.checks_ret, refpred.checks_branch,
             $sformatf("%0d with the BTB empty, %0d during the initialization walk",
                       refpred.checks_empty, refpred.checks_walk));
    $display("frontend: %0d taken predictions without a control transfer", sb.spurious_taken);
    $display("frontend: %0d I-cache grants, %0d refetches, %0d redirect timings checked",
             itcm.icache_grants, refetches, lat_checked);
    $display("frontend: %0d fetch_enable pauses", pauses);
    if (sb.latency_num > 0) begin
      $display("redirect_to_delivery_cycles: min %0d avg %0.2f max %0d over %0d redirects",
               sb.latency_min, real'(sb.latency_sum) / real'(sb.latency_num), sb.latency_max,
               sb.latency_num);
    end
    if (sb.taken_gap_num > 0) begin
      $display("taken_prediction_gap_cycles: avg %0.2f max %0d (after %08h) over %0d %s",
               real'(sb.taken_gap_sum) / real'(sb.taken_gap_num), sb.taken_gap_max,
               sb.taken_gap_max_pc, sb.taken_gap_num, "followed predictions");
    end
  endfunction
endclass
