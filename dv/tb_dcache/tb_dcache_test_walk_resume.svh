// walk_resume: whole-cache cleans stopped by the abort and resumed, with stores between the
// attempts into sets already walked and sets not yet walked.
//
// Each round starts from a flushed cache, makes random lines dirty, starts a fresh clean and
// aborts it after a random number of cycles, stores into sets the attempts have walked and
// sets they have not (hits on clean and dirty lines, and misses that install the line with
// the store), resumes with maint_resume, and so on for up to three resumed attempts, the last
// one run to its done. Then memory must hold every store's data (the bench's model), every
// line must have been written back once per dirtying (the scoreboard of
// tb_dcache_walk_model.svh) and none be left dirty: a second, fresh clean writes nothing.
// Every attempt's sets are checked against the record model. In every third round the
// stores follow the stop at once, while its last write-backs may still be in flight; there
// the write-back count per line is not checked (a store into a line whose copy is on its way
// makes it dirty again), the rest is.
task automatic run_walk_resume();
  bit stopped;
  int unsigned cycles;
  int unsigned wb0;
  for (int round = 0; round < 6; round++) begin
    bit racy;
    int unsigned extra;
    racy = round % 3 == 2;
    max_lat = $urandom_range(12, 2);
    dw_attempt(MAINT_FLUSH, 1'b0, 0, stopped, cycles);
    dw_quiesce();
    dw_sb_clear();
    dw_cleared.delete();
    dw_dirty(2 * Sets);
    dw_attempt(MAINT_CLEAN, 1'b0, $urandom_range(8 * Sets, 1), stopped, cycles);
    $display("walk_resume round %0d: fresh clean %s after %0d cycles, %0d sets read", round,
             dw_end(stopped), cycles, dw_visits.size());
    extra = $urandom_range(2, 0);
    for (int unsigned k = 0; k <= extra && stopped; k++) begin
      if (!racy) dw_quiesce();
      dw_stores(4, 4);
      dw_attempt(MAINT_CLEAN, 1'b1, k == extra ? 0 : $urandom_range(8 * dw_may.size() + 8, 1),
                 stopped, cycles);
      $display("walk_resume round %0d: resumed clean %s after %0d cycles, %0d sets read", round,
               dw_end(stopped), cycles, dw_visits.size());
    end
    dw_quiesce();
    check_memory();
    if (!racy) dw_check_wbs($sformatf("walk_resume round %0d", round));
    wb0 = dw_aw_hs;
    dw_attempt(MAINT_CLEAN, 1'b0, 0, stopped, cycles);
    dw_quiesce();
    if (dw_aw_hs != wb0) begin
      $display("ERROR walk_resume round %0d: the second clean wrote %0d lines", round,
               dw_aw_hs - wb0);
      errors++;
    end
  end
  $display("walk_resume: %0d stops, %0d resumed requests", dw_stops, dw_resumed);
  $display("walk_resume: %0d cycles in which a store hit and an MSHR install dirtied two sets",
           dw_two_marks);
  if (dw_stops < 6 || dw_resumed < 6) begin
    $display("ERROR walk_resume: too few stops or resumes");
    errors++;
  end
endtask
