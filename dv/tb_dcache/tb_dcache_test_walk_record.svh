// walk_record: the walk record across completed walks and other whole-cache operations.
//
// Three passes of: (a) a completed clean, stores into a few sets (hits on the cleaned lines
// and misses), a resumed clean (a fence.i after one abandoned past its clean): it reads only
// the sets stored into and writes only the lines stored into, once each; (b) a resumed clean
// right after it: no set read, done within a few cycles (only the final drain); (c) a stopped
// clean, a completed fresh flush (which replaces the record), stores, a resumed clean: only
// the sets stored into; (d) a stopped flush, stores, a resumed clean (another operation: a
// fresh walk of every set); (e) a stopped flush, stores, a resumed flush (its own record);
// (f) a completed invalidate that drops dirty lines, stores, a resumed clean: only the sets
// stored into; (g) a stopped clean, a resumed flush (a fresh walk). Every attempt's sets are
// checked against the record model, every completed walk against memory and the write-back
// scoreboard, and the pass ends with a fresh clean that must write nothing.
task automatic dw_expect_wbs(string what);
  dw_quiesce();
  check_memory();
  dw_check_wbs(what);
endtask

task automatic run_walk_record();
  bit stopped;
  int unsigned cycles;
  int unsigned wb0;
  for (int pass = 0; pass < 3; pass++) begin
    max_lat = $urandom_range(12, 2);
    dw_attempt(MAINT_FLUSH, 1'b0, 0, stopped, cycles);
    dw_quiesce();
    dw_sb_clear();
    // (a)
    dw_dirty(Sets);
    dw_attempt(MAINT_CLEAN, 1'b0, 0, stopped, cycles);
    dw_expect_wbs("completed clean");
    dw_cleared.delete();
    for (int unsigned s = 0; s < Sets; s++) dw_cleared[s] = 1;
    dw_stores($urandom_range(8, 2), 0);
    dw_attempt(MAINT_CLEAN, 1'b1, 0, stopped, cycles);
    $display("walk_record pass %0d: resumed clean after a completed one: %0d sets, %0d cycles",
             pass, dw_visits.size(), cycles);
    dw_expect_wbs("resumed clean after a completed clean");
    // (b)
    dw_attempt(MAINT_CLEAN, 1'b1, 0, stopped, cycles);
    $display("walk_record pass %0d: resumed clean with nothing to do: %0d cycles", pass, cycles);
    if (stopped || dw_visits.size() != 0 || cycles > 8) begin
      $display("ERROR resumed clean with nothing to do: %0d sets, %0d cycles", dw_visits.size(),
               cycles);
      errors++;
    end
    // (c)
    dw_dirty(Sets);
    dw_cleared.delete();
    dw_attempt(MAINT_CLEAN, 1'b0, $urandom_range(2 * Sets, 1), stopped, cycles);
    dw_attempt(MAINT_FLUSH, 1'b0, 0, stopped, cycles);
    dw_expect_wbs("fresh flush after a stopped clean");
    dw_cleared.delete();
    for (int unsigned s = 0; s < Sets; s++) dw_cleared[s] = 1;
    dw_stores($urandom_range(8, 2), 0);
    dw_attempt(MAINT_CLEAN, 1'b1, 0, stopped, cycles);
    $display("walk_record pass %0d: resumed clean after a completed flush: %0d sets", pass,
             dw_visits.size());
    dw_expect_wbs("resumed clean after a completed flush");
    // (d)
    dw_dirty(Sets);
    dw_cleared.delete();
    dw_attempt(MAINT_FLUSH, 1'b0, $urandom_range(2 * Sets, 1), stopped, cycles);
    dw_quiesce();
    dw_stores(4, 4);
    dw_attempt(MAINT_CLEAN, 1'b1, 0, stopped, cycles);
    $display("walk_record pass %0d: resumed clean after a stopped flush: %0d sets", pass,
             dw_visits.size());
    dw_expect_wbs("resumed clean after a stopped flush");
    // (e)
    dw_dirty(Sets);
    dw_cleared.delete();
    dw_attempt(MAINT_FLUSH, 1'b0, $urandom_range(2 * Sets, 1), stopped, cycles);
    dw_quiesce();
    dw_stores(4, 4);
    dw_attempt(MAINT_FLUSH, 1'b1, 0, stopped, cycles);
    $display("walk_record pass %0d: resumed flush after a stopped flush: %0d sets", pass,
             dw_visits.size());
    dw_expect_wbs("resumed flush after a stopped flush");
    // (f)
    dw_dirty(Sets);
    dw_attempt(MAINT_INVAL, 1'b0, 0, stopped, cycles);
    dw_quiesce();
    dw_cleared.delete();
    for (int unsigned s = 0; s < Sets; s++) dw_cleared[s] = 1;
    dw_stores($urandom_range(8, 2), 0);
    dw_attempt(MAINT_CLEAN, 1'b1, 0, stopped, cycles);
    $display("walk_record pass %0d: resumed clean after a completed invalidate: %0d sets", pass,
             dw_visits.size());
    dw_expect_wbs("resumed clean after a completed invalidate");
    // (g)
    dw_dirty(Sets);
    dw_cleared.delete();
    dw_attempt(MAINT_CLEAN, 1'b0, $urandom_range(2 * Sets, 1), stopped, cycles);
    dw_quiesce();
    dw_stores(4, 4);
    dw_attempt(MAINT_FLUSH, 1'b1, 0, stopped, cycles);
    $display("walk_record pass %0d: resumed flush after a stopped clean: %0d sets", pass,
             dw_visits.size());
    dw_expect_wbs("resumed flush after a stopped clean");
    wb0 = dw_aw_hs;
    dw_attempt(MAINT_CLEAN, 1'b0, 0, stopped, cycles);
    dw_quiesce();
    if (dw_aw_hs != wb0) begin
      $display("ERROR walk_record pass %0d: the last clean wrote %0d lines", pass, dw_aw_hs - wb0);
      errors++;
    end
  end
endtask
