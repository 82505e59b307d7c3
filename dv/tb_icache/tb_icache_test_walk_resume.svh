// walk_resume: whole-cache invalidates stopped by maint_abort_i and resumed with
// maint_resume_i, checked against memory and against a model of the walk record (the sets a
// resumed walk must clear), both written from the walk record's rules.
//
// Each round fills the cache with random fetches, starts a fresh invalidate-all and aborts it
// after a random number of cycles, then refills lines (fetches of lines not fetched before)
// into sets the walk has cleared and into sets it has not reached, and resumes; up to two
// resumed attempts are stopped again, with refills between them, before the last request runs
// to its done (every fourth round that last request is fresh). Memory is rewritten (a new
// image version) before that last request; after its done every fetch must answer the new
// version, and every line the memory model served since the last completed walk must be read
// from memory again (an AR of the line after the done). Then a resume after that completed
// walk, with the refills of that check since, clears the refilled sets; a resume with no
// refill since answers done in the next cycle and clears no set (also right after reset); a
// resume after refills into a few sets (a random run and up to twelve lines) clears those sets
// only; then every line refilled since the first check misses again.
// Record model: a fresh walk clears every set; a resumed one clears, in increasing order, the
// sets that no earlier attempt cleared and the sets that refills wrote since (seen at the
// arrays' write port), and no other; the set at a stop may be cleared again. No refill writes
// during a walk; every stopped attempt clears at least one set.

bit walk_must[int unsigned];  // sets the next attempt must clear before it is done
bit walk_may[int unsigned];  // sets it may clear
bit walk_cleared[int unsigned];  // sets cleared by the attempts of this round

function automatic string ic_kind(bit resume);
  if (resume) return "resumed";
  return "fresh";
endfunction

function automatic string ic_end(bit stopped);
  if (stopped) return "stopped";
  return "done";
endfunction

function automatic void walk_model_fresh();
  walk_must.delete();
  walk_may.delete();
  for (int unsigned s = 0; s < Sets; s++) begin
    walk_must[s] = 1;
    walk_may[s] = 1;
  end
endfunction

// Refill writes since the last attempt join the record.
function automatic void walk_model_refills();
  foreach (refill_sets[s]) begin
    walk_must[s] = 1;
    walk_may[s] = 1;
  end
  refill_sets.delete();
endfunction

// One whole-cache invalidate request, fresh or resumed, with the abort raised from cycle
// abort_at after acceptance (0: never) until the stop or done. Checks the sets it cleared
// against the record model and updates the model; walk_cleared gains the sets cleared.
task automatic ic_attempt(input bit resume, input int unsigned abort_at, output bit stopped,
                          output int unsigned cycles);
  int unsigned n;
  int prev;
  int unsigned last;
  bit visited[int unsigned];
  @(negedge clk);
  maint_q = '{op: MAINT_INVAL, all: 1'b1, addr: '0};
  maint_resume_q = resume;
  maint_valid_q = 1'b1;
  n = 0;
  while (!maint_ready) begin
    @(negedge clk);
    n++;
    if (n > 10000) begin
      errors++;
      $display("ERROR tb: whole-cache request never accepted");
      break;
    end
  end
  walk_visits.delete();
  walk_log_on = 1;
  @(negedge clk);
  // Accepted at the edge just past: refills written up to it (a request waits for a pending
  // line write) join the record.
  walk_model_refills();
  if (!resume) walk_model_fresh();
  maint_valid_q = 1'b0;
  maint_resume_q = 1'b0;
  n = 1;
  while (!maint_done && !maint_stopped) begin
    if (abort_at != 0 && n >= abort_at) maint_abort_q = 1'b1;
    @(negedge clk);
    n++;
    if (n > 4 * Sets + 100) begin
      errors++;
      $display("ERROR tb: walk neither done nor stopped after %0d cycles", n);
      break;
    end
  end
  stopped = maint_stopped;
  cycles = n;
  if (maint_done && maint_stopped) begin
    errors++;
    $display("ERROR tb: done and stopped in one cycle");
  end
  maint_abort_q = 1'b0;
  walk_log_on = 0;
  if (refill_sets.size() != 0) begin
    errors++;
    $display("ERROR tb: %0d sets written by refills during a walk", refill_sets.size());
    refill_sets.delete();
  end
  // Cleared sets: in increasing order, each in the record.
  prev = -1;
  last = 0;
  foreach (walk_visits[i]) begin
    int unsigned v;
    v = walk_visits[i];
    if (!walk_may.exists(v)) begin
      errors++;
      $display("ERROR tb: %s walk cleared set %0d, which is not in the record", ic_kind(resume), v);
    end
    if (int'(v) <= prev) begin
      errors++;
      $display("ERROR tb: walk cleared set %0d after set %0d", v, prev);
    end
    prev = int'(v);
    last = v;
    visited[v] = 1;
    walk_cleared[v] = 1;
  end
  if (stopped && walk_visits.size() == 0) begin
    errors++;
    $display("ERROR tb: a stopped attempt cleared no set");
  end
  // Every set of the record below the stop (all of them when done) was cleared.
  foreach (walk_must[s]) begin
    if (!visited.exists(s) && (!stopped || s < last)) begin
      errors++;
      $display("ERROR tb: %s walk %s without clearing set %0d of the record", ic_kind(resume),
               ic_end(stopped), s);
    end
  end
  if (!stopped) begin
    walk_must.delete();
    walk_may.delete();
  end else begin
    foreach (visited[v]) begin
      walk_must.delete(v);
      if (v != last) walk_may.delete(v);
    end
  end
  // One cycle a set.
  if (!stopped && cycles > 32'(walk_visits.size()) + 4) begin
    errors++;
    $display("ERROR tb: walk of %0d sets took %0d cycles", walk_visits.size(), cycles);
  end
endtask

// Refills between attempts: a line of a tag no earlier fetch used into up to six sets that the
// attempts so far cleared and up to six that they did not, then a short random run.
task automatic ic_refills(int unsigned tag_base);
  int unsigned walked[$];
  int unsigned ahead[$];
  int unsigned tag;
  for (int unsigned s = 0; s < Sets; s++) begin
    if (walk_cleared.exists(s)) walked.push_back(s);
    else ahead.push_back(s);
  end
  walked.shuffle();
  ahead.shuffle();
  for (int i = 0; i < 6 && i < walked.size(); i++) begin
    tag = tag_base + $urandom_range(0, 7);
    dir_q.push_back(ib_pkg::MemBase + tag * Sets * 32 + walked[i] * 32 + 8 * $urandom_range(0, 3));
  end
  for (int i = 0; i < 6 && i < ahead.size(); i++) begin
    tag = tag_base + $urandom_range(0, 7);
    dir_q.push_back(ib_pkg::MemBase + tag * Sets * 32 + ahead[i] * 32 + 8 * $urandom_range(0, 3));
  end
  wait_idle();
  kill_permille = 10;
  run_random(200);
endtask

// After a completed walk: every line served by memory since the previous completed walk
// misses (is read again) and answers the current image version.
task automatic ic_check_all_miss(string what);
  bit cand[logic [26:0]];
  bit seen[logic [26:0]];
  int unsigned missing;
  foreach (ar_lines[i]) cand[ar_lines[i]] = 1;
  ar_lines.delete();
  old_ok = 0;
  foreach (cand[l]) dir_q.push_back({l, 5'b0});
  wait_idle();
  foreach (ar_lines[i]) seen[ar_lines[i]] = 1;
  missing = 0;
  foreach (cand[l]) begin
    if (!seen.exists(l)) begin
      missing++;
      if (missing <= 8) begin
        errors++;
        $display("ERROR tb: %s: line %08h, fetched before the walk, hit after it", what, {l, 5'b0});
      end
    end
  end
  if (missing > 8) begin
    errors++;
    $display("ERROR tb: %s: %0d lines fetched before the walk hit after it", what, missing);
  end
  $display("icache_walk_resume: %s: %0d lines fetched before the walk, %0d hit after it", what,
           cand.size(), missing);
endtask

function automatic bit ic_check_empty(bit stopped, int unsigned cycles, string what);
  if (stopped || cycles != 1 || walk_visits.size() != 0) begin
    $display("ERROR tb: %s: resume with nothing to do: done after %0d cycles, %0d sets cleared",
             what, cycles, walk_visits.size());
    return 0;
  end
  return 1;
endfunction

task automatic ic_walk_rounds(output int unsigned stops, output int unsigned resumed);
  bit stopped;
  int unsigned cycles;
  int unsigned extra;
  int unsigned resumed_stops;
  stops = 0;
  resumed = 0;
  resumed_stops = 0;
  for (int round = 0; round < 8; round++) begin
    walk_cleared.delete();
    kill_permille = 10;
    run_random(3000);
    ic_attempt(1'b0, $urandom_range(1, Sets + Sets / 8), stopped, cycles);
    $display("icache_walk_resume: round %0d: fresh walk %s after %0d cycles, %0d sets", round,
             ic_end(stopped), cycles, walk_visits.size());
    if (stopped) begin
      stops++;
      old_ok = 1;
      u_mem.version = u_mem.version + 1;
      extra = $urandom_range(0, 2);
      for (int unsigned k = 0; k < extra && stopped; k++) begin
        ic_refills(16 + 8 * (k % 2));
        ic_attempt(1'b1, $urandom_range(1, walk_may.size() + 2), stopped, cycles);
        resumed++;
        if (stopped) resumed_stops++;
        $display("icache_walk_resume: round %0d: resumed walk %s after %0d cycles, %0d sets",
                 round, ic_end(stopped), cycles, walk_visits.size());
      end
      if (stopped) begin
        ic_refills(40);
        u_mem.version = u_mem.version + 1;  // memory rewritten before the last request
        ic_attempt(round % 4 != 3, 0, stopped, cycles);
        if (round % 4 != 3) resumed++;
        $display("icache_walk_resume: round %0d: last %s walk done after %0d cycles, %0d sets",
                 round, ic_kind(round % 4 != 3), cycles, walk_visits.size());
      end
    end else begin
      u_mem.version = u_mem.version + 1;
    end
    ic_check_all_miss("after the stopped and resumed walk");
    // A resume after the completed walk: the check's refetches are its refills. Then one
    // with nothing to do, and one after a few refills into random sets, which clears those
    // sets only.
    u_mem.version = u_mem.version + 1;
    old_ok = 1;
    ic_attempt(1'b1, 0, stopped, cycles);
    resumed++;
    $display("icache_walk_resume: round %0d: resume after a completed walk: %0d cycles, %0d sets",
             round, cycles, walk_visits.size());
    ic_attempt(1'b1, 0, stopped, cycles);
    if (!ic_check_empty(stopped, cycles, "after a completed resume")) errors++;
    walk_cleared.delete();
    ic_refills(56);
    u_mem.version = u_mem.version + 1;
    ic_attempt(1'b1, 0, stopped, cycles);
    resumed++;
    $display("icache_walk_resume: round %0d: resume after a few refills: %0d cycles, %0d sets",
             round, cycles, walk_visits.size());
    ic_check_all_miss("after resumes that followed a completed walk");
  end
  $display("icache_walk_resume: %0d fresh walks stopped, %0d resumed requests (%0d stopped)",
           stops, resumed, resumed_stops);
endtask

task automatic run_walk_resume(output bit result);
  bit stopped;
  int unsigned cycles;
  int unsigned stops;
  int unsigned resumed;
  u_mem.max_latency = 8;
  // Right after reset the walk of every set has left nothing to do.
  refill_sets.delete();
  ar_lines.delete();
  ic_attempt(1'b1, 0, stopped, cycles);
  result = ic_check_empty(stopped, cycles, "after reset");
  ic_walk_rounds(stops, resumed);
  // Enough stops and resumes for the draws to have reached both kinds of set.
  result = result && stops >= 4 && resumed >= 12;
endtask
