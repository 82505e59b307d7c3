// fencei_resume: who asks for a resume. fence.i and register commands run through
// ib_cache_ctrl; the bench answers its I-cache port (a walk of ic_walk_cycles, stopped by its
// abort) and plays the load-store unit, which abandons fence.i by dropping its request.
//
// Three rounds of: a fence.i abandoned in its D-cache clean after a random number of cycles;
// stores into sets walked and not walked; in the second and third round a DC_CMD flush or
// invalidate and stores; a fence.i abandoned in its I-cache invalidate after
// its clean completed; stores; a fence.i that completes; a fence.i after it; a DC_CMD clean
// stopped by the load-store unit's abort and requested again by ib_cache_ctrl when the abort
// drops; an IC_CMD invalidate. Expected from the rules, with a flag kept by the bench (a
// fence.i abandoned since the last completed one): each fence.i's first D-cache request and
// its I-cache request resume exactly when the flag is set; a DC_CMD job's first request is
// fresh and its request after the abort resumes; IC_CMD is fresh. Every D-cache attempt's sets
// are checked against the record model, and memory and the write-back scoreboard after each
// completed clean.

bit fi_flag;  // a fence.i has been abandoned since the last completed one

// Observes the next D-cache request at the maintenance port and its attempt: the resume it was
// requested with (checked against exp_resume), the sets it read (the record model). Drops the
// fence.i request drop_at cycles after the acceptance and raises the load-store unit's abort
// abort_at cycles after it (0: neither).
task automatic fi_dc_attempt(input ib_maint_op_e op, input bit exp_resume,
                             input int unsigned drop_at, input int unsigned abort_at,
                             output bit stopped);
  int unsigned n;
  bit resume;
  bit effective;
  n = 0;
  do begin
    @(posedge clk);
    n++;
    if (n > 100000) begin
      $display("FAIL %s_%s (no D-cache request from ib_cache_ctrl)", test, CfgName);
      $finish;
    end
  end while (!(maint_valid && maint_ready));
  resume = maint_resume;
  if (resume != exp_resume || maint_req.op != op || !maint_req.all) begin
    $display("ERROR %0d: D-cache request %s all %0d resume %0d, expected %s resume %0d", cycle,
             dw_op_name(maint_req.op), maint_req.all, resume, dw_op_name(op), exp_resume);
    errors++;
  end
  effective = resume && dw_rec_valid && dw_rec_op == op;
  dw_model_pre(op, resume);
  dw_visits.delete();
  dw_log_on = 1;
  n = 0;
  while (!maint_done && !maint_stopped) begin
    @(posedge clk);
    n++;
    if (drop_at != 0 && n == drop_at) begin
      fencei_req <= 1'b0;
      fi_flag = 1;
    end
    if (abort_at != 0 && n == abort_at) maint_abort <= 1'b1;
    if (n > 200000) begin
      $display("FAIL %s_%s (walk neither done nor stopped)", test, CfgName);
      $finish;
    end
  end
  stopped = maint_stopped;
  dw_log_on = 0;
  dw_check_attempt(op, effective, stopped);
endtask

// Observes the I-cache request after the first reqs ones: its resume (checked against
// exp_resume); drops the fence.i request drop_at cycles after the acceptance (0: never).
// Returns when the I-cache walk ends.
task automatic fi_ic_attempt(input int unsigned reqs, input bit exp_resume,
                             input int unsigned drop_at);
  int unsigned n;
  n = 0;
  while (ic_resume_log.size() == reqs) begin
    @(posedge clk);
    n++;
    if (n > 100000) begin
      $display("FAIL %s_%s (no I-cache request from ib_cache_ctrl)", test, CfgName);
      $finish;
    end
  end
  if (ic_resume_log[reqs] != exp_resume) begin
    $display("ERROR %0d: I-cache request resume %0d, expected %0d", cycle, ic_resume_log[reqs],
             exp_resume);
    errors++;
  end
  n = 0;
  while (!ic_done && !ic_stopped) begin
    @(posedge clk);
    n++;
    if (drop_at != 0 && n == drop_at) begin
      fencei_req <= 1'b0;
      fi_flag = 1;
    end
    if (n > 100000) begin
      $display("FAIL %s_%s (I-cache walk neither done nor stopped)", test, CfgName);
      $finish;
    end
  end
  $display("fencei_resume: I-cache walk %s, requested with resume %0d", dw_end(ic_stopped),
           ic_resume_log[reqs]);
endtask

// One fence.i: abandoned in its clean (dc_drop cycles after the request's acceptance), in its
// invalidate (ic_drop cycles after that request's acceptance), or run to its done (both 0).
task automatic fi_fencei(int unsigned dc_drop, int unsigned ic_drop, string what);
  bit stopped;
  bit exp;
  int unsigned n;
  int unsigned reqs;
  wait_idle();
  wait_status_idle();
  exp = fi_flag;
  fencei_req <= 1'b1;
  reqs = ic_resume_log.size();
  fi_dc_attempt(MAINT_CLEAN, exp, dc_drop, 0, stopped);
  if (!stopped) begin
    // The invalidate resumes when a fence.i was abandoned before, or this one in its clean.
    fi_ic_attempt(reqs, fi_flag, ic_drop);
    if (fencei_req) begin
      n = 0;
      while (!fencei_done) begin
        @(posedge clk);
        n++;
        if (n > 10) begin
          $display("ERROR %s: no fence.i done after the I-cache's", what);
          errors++;
          break;
        end
      end
      fi_flag = 0;
    end
  end
  fencei_req <= 1'b0;
  repeat (4) @(posedge clk);
  if (!stopped) dw_expect_wbs(what);
  $display("fencei_resume: %s: clean %s, %0d sets read by its last attempt", what, dw_end(stopped),
           dw_visits.size());
endtask

task automatic run_fencei_resume();
  bit stopped;
  int unsigned cycles;
  ic_walk_cycles = 40;
  fi_flag = 0;
  for (int round = 0; round < 3; round++) begin
    max_lat = $urandom_range(12, 2);
    use_ctrl = 1'b0;
    dw_attempt(MAINT_FLUSH, 1'b0, 0, stopped, cycles);
    dw_quiesce();
    dw_sb_clear();
    dw_cleared.delete();
    dw_dirty(2 * Sets);
    use_ctrl = 1'b1;
    // Abandoned in the clean.
    fi_fencei($urandom_range(6 * Sets, 20), 0, "fence.i abandoned in its clean");
    dw_quiesce();
    dw_stores(4, 4);
    // A DC_CMD flush (round 1) or invalidate (round 2) between the attempts: a fresh walk
    // that replaces the record, then stores.
    if (round != 0) begin
      ib_maint_op_e op;
      op = (round == 1) ? MAINT_FLUSH : MAINT_INVAL;
      wait_status_idle();
      expect_err(1'b1, 12'h000, 32'(op), 1'b0, 1'b0, "DC_CMD between fence.i attempts");
      fi_dc_attempt(op, 1'b0, 0, 0, stopped);
      wait_status_idle();
      dw_expect_wbs({"DC_CMD ", dw_op_name(op), " between fence.i attempts"});
      dw_stores(4, 4);
    end
    // Abandoned in the invalidate: the clean resumes and completes.
    fi_fencei(0, $urandom_range(30, 1), "fence.i abandoned in its invalidate");
    dw_cleared.delete();
    for (int unsigned s = 0; s < Sets; s++) dw_cleared[s] = 1;
    dw_stores($urandom_range(8, 2), 0);
    // Completes: its clean resumes the completed clean's record (the sets stored into only).
    fi_fencei(0, 0, "fence.i after one abandoned in its invalidate");
    check_memory();
    dw_stores($urandom_range(8, 2), 0);
    // The next fence.i is fresh.
    fi_fencei(0, 0, "fence.i after a completed one");
    check_memory();
    // DC_CMD clean stopped by the load-store unit's abort, requested again after it.
    dw_dirty(Sets);
    wait_status_idle();
    expect_err(1'b1, 12'h000, 32'(MAINT_CLEAN), 1'b0, 1'b0, "DC_CMD clean");
    fi_dc_attempt(MAINT_CLEAN, 1'b0, 0, $urandom_range(2 * Sets, 8), stopped);
    repeat ($urandom_range(8, 1)) @(posedge clk);
    maint_abort <= 1'b0;
    if (stopped) fi_dc_attempt(MAINT_CLEAN, 1'b1, 0, 0, stopped);
    wait_status_idle();
    dw_expect_wbs("DC_CMD clean");
    // IC_CMD is fresh.
    cycles = ic_resume_log.size();
    expect_err(1'b1, 12'h004, 32'd1, 1'b0, 1'b0, "IC_CMD");
    fi_ic_attempt(cycles, 1'b0, 0);
    wait_status_idle();
  end
  use_ctrl = 1'b0;
  ic_walk_cycles = 0;
  $display("fencei_resume: %0d stops, %0d resumed requests", dw_stops, dw_resumed);
endtask
