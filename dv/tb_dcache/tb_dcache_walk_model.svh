// Walk-record model and write-back scoreboard of the walk_resume and walk_record tests,
// written from the walk record's rules (doc/dcache.rst, "Whole-cache operations").
//
// Monitors: the sets whose tags a whole-cache walk reads, in order (the maintenance engine's
// tag read port); each cached store granted to the cache; each AW of a write-back burst. The
// scoreboard counts per line the times a store made it dirty (a store while the line was clean
// in the scoreboard) and its write-backs; a write-back makes the line clean. The record model
// keeps the sets the next attempt must clear and those it may clear: a fresh walk (resume not
// asked, no valid record, or a record of another operation) clears every set; a resumed one
// the sets no attempt of its record finished and the sets stored into since, in increasing
// order and no other (the set of a stop may be read again). A completed walk of any operation
// leaves a clean record with nothing to do; a stopped one a record of its operation.

bit           dw_log_on = 0;
int unsigned  dw_visits[$];              // sets read by the running attempt, in order
bit           dw_must[int unsigned];     // sets the next attempt must clear before done
bit           dw_may[int unsigned];      // sets it may clear
bit           dw_rec_valid = 0;
ib_maint_op_e dw_rec_op = MAINT_CLEAN;
bit           dw_cleared[int unsigned];  // sets cleared by the attempts of a sequence
bit           dw_stored_sets[int unsigned];  // sets of cached stores since the last request
bit           sb_dirty[logic [26:0]];
int unsigned  sb_dirtyings[logic [26:0]];
int unsigned  sb_wbs[logic [26:0]];
int unsigned  dw_aw_hs;  // AW and B handshakes since reset
int unsigned  dw_b_hs;
int unsigned  dw_stops = 0;
int unsigned  dw_resumed = 0;
int unsigned  dw_two_marks;  // cycles of a store hit's and an MSHR install's marks

always @(posedge clk) begin
  if (rst_n) begin
    if (dw_log_on && u_dut.u_maint.tag_rd_o && u_dut.u_maint.arr_gnt_i) begin
      dw_visits.push_back(int'(u_dut.u_maint.set_o));
    end
    if (req_valid && req_ready && req.op == DC_STORE && req.pma == PMA_CACHED) begin
      if (!sb_dirty.exists(req.addr[31:5])) begin
        sb_dirty[req.addr[31:5]] = 1;
        if (sb_dirtyings.exists(req.addr[31:5])) sb_dirtyings[req.addr[31:5]]++;
        else sb_dirtyings[req.addr[31:5]] = 1;
      end
      dw_stored_sets[int'(req.addr[5+:SetBits])] = 1;
    end
    if (axi_req.aw_valid && axi_rsp.aw_ready) begin
      dw_aw_hs++;
      if (axi_req.aw.len != 0) begin
        sb_dirty.delete(axi_req.aw.addr[31:5]);
        if (sb_wbs.exists(axi_req.aw.addr[31:5])) sb_wbs[axi_req.aw.addr[31:5]]++;
        else sb_wbs[axi_req.aw.addr[31:5]] = 1;
      end
    end
    if (axi_rsp.b_valid && axi_req.b_ready) dw_b_hs++;
    if (u_dut.lk_dirtied && u_dut.inst_dirtied && u_dut.s1_set != u_dut.inst_set) begin
      dw_two_marks++;  // both in one cycle, in two sets
    end
  end
end

function automatic string dw_op_name(ib_maint_op_e op);
  case (op)
    MAINT_CLEAN: return "clean";
    MAINT_FLUSH: return "flush";
    default:     return "invalidate";
  endcase
endfunction

function automatic string dw_end(bit stopped);
  if (stopped) return "stopped";
  return "done";
endfunction

function automatic string dw_kind(bit resumed);
  if (resumed) return "resumed";
  return "fresh";
endfunction

// Sets stored into since the last request join the record; a fresh walk covers every set.
function automatic void dw_model_pre(ib_maint_op_e op, bit resume);
  foreach (dw_stored_sets[s]) begin
    dw_must[s] = 1;
    dw_may[s] = 1;
  end
  dw_stored_sets.delete();
  if (!(resume && dw_rec_valid && dw_rec_op == op)) begin
    dw_must.delete();
    dw_may.delete();
    for (int unsigned s = 0; s < Sets; s++) begin
      dw_must[s] = 1;
      dw_may[s] = 1;
    end
  end
endfunction

// Waits until every write burst has its B response and none has started for 64 cycles.
task automatic dw_quiesce();
  int unsigned calm;
  int unsigned n;
  calm = 0;
  n = 0;
  while (calm < 64) begin
    int unsigned aw0;
    aw0 = dw_aw_hs;
    @(posedge clk);
    n++;
    if (dw_aw_hs == aw0 && dw_aw_hs == dw_b_hs) calm++;
    else calm = 0;
    if (n > 100000) begin
      $display("FAIL %s_%s (write-backs never completed)", test, CfgName);
      $finish;
    end
  end
endtask

// One whole-cache request, fresh or resumed, with the abort raised from abort_at cycles after
// acceptance (0: never) until the stop or done; the sets it read are checked against the
// record model, which it then updates. A completed invalidate drops every dirty line: the
// bench's model takes memory's bytes and the scoreboard forgets the dirtyings.
task automatic dw_attempt(input ib_maint_op_e op, input bit resume, input int unsigned abort_at,
                          output bit stopped, output int unsigned cycles);
  int unsigned n;
  bit effective;
  wait_idle();
  effective = resume && dw_rec_valid && dw_rec_op == op;
  dw_model_pre(op, resume);
  dw_visits.delete();
  dw_log_on = 1;
  tb_maint_valid <= 1'b1;
  tb_maint_req <= '{op: op, all: 1'b1, addr: '0};
  dw_resume_own = 1'b1;
  dw_resume <= resume;
  @(posedge clk);
  while (!maint_ready) @(posedge clk);
  tb_maint_valid <= 1'b0;
  dw_resume <= 1'b0;
  n = 0;
  while (!maint_done && !maint_stopped) begin
    @(posedge clk);
    n++;
    if (abort_at != 0 && n == abort_at) maint_abort <= 1'b1;
    if (n > 200000) begin
      $display("FAIL %s_%s (walk neither done nor stopped)", test, CfgName);
      $finish;
    end
  end
  stopped = maint_stopped;
  cycles = n;
  if (maint_done && maint_stopped) begin
    $display("ERROR done and stopped together");
    errors++;
  end
  maint_abort <= 1'b0;
  dw_log_on = 0;
  dw_check_attempt(op, effective, stopped);
endtask

// The sets read by the attempt that just ended (dw_visits) against the record model, for a
// request of op that resumed its record (effective) or not; then the model's update.
function automatic void dw_check_attempt(ib_maint_op_e op, bit effective, bit stopped);
  int prev;
  int unsigned last;
  bit visited[int unsigned];
  string what;
  string ending;
  what = {dw_kind(effective), " ", dw_op_name(op)};
  ending = dw_end(stopped);
  if (stopped) dw_stops++;
  if (effective) dw_resumed++;
  prev = -1;
  last = 0;
  foreach (dw_visits[i]) begin
    int unsigned v;
    v = dw_visits[i];
    if (!dw_may.exists(v)) begin
      $display("ERROR %0d: %s walk read set %0d, which is not in the record", cycle, what, v);
      errors++;
    end
    if (int'(v) <= prev) begin
      $display("ERROR %0d: walk read set %0d after set %0d", cycle, v, prev);
      errors++;
    end
    prev = int'(v);
    last = v;
    visited[v] = 1;
    dw_cleared[v] = 1;
  end
  foreach (dw_must[s]) begin
    if (!visited.exists(s) && (!stopped || s < last)) begin
      $display("ERROR %0d: %s walk %s without reading set %0d of the record", cycle, what, ending,
               s);
      errors++;
    end
  end
  if (stopped) begin
    foreach (visited[v]) begin
      dw_must.delete(v);
      if (v != last) dw_may.delete(v);
    end
    dw_rec_valid = 1;
    dw_rec_op = op;
  end else begin
    dw_must.delete();
    dw_may.delete();
    dw_rec_valid = 1;
    dw_rec_op = MAINT_CLEAN;
    if (op == MAINT_INVAL) begin
      foreach (sb_dirty[l]) sb_dirtyings[l]--;
      sb_dirty.delete();
      resync_model();
    end
  end
  dw_stored_sets.delete();
endfunction

// Every line written back once per dirtying, and none left dirty (after a completed walk).
function automatic void dw_check_wbs(string what);
  int unsigned bad;
  bad = 0;
  foreach (sb_dirtyings[l]) begin
    int unsigned w;
    w = sb_wbs.exists(l) ? sb_wbs[l] : 0;
    if (w != sb_dirtyings[l]) begin
      if (bad < 8) begin
        $display("ERROR %s: line %h made dirty %0d times, written back %0d times", what, {l, 5'b0},
                 sb_dirtyings[l], w);
      end
      bad++;
    end
  end
  foreach (sb_wbs[l]) begin
    if (!sb_dirtyings.exists(l)) begin
      if (bad < 8) $display("ERROR %s: clean line %h written back", what, {l, 5'b0});
      bad++;
    end
  end
  if (sb_dirty.size() != 0) begin
    $display("ERROR %s: %0d lines still dirty", what, sb_dirty.size());
    bad++;
  end
  errors += bad;
endfunction

// The scoreboard starts again from a cache with no dirty line.
function automatic void dw_sb_clear();
  sb_dirty.delete();
  sb_dirtyings.delete();
  sb_wbs.delete();
endfunction

// Stores after a stopped walk: up to n_walked into sets the attempts so far cleared and up to
// n_ahead into sets they did not, each to a random way's tag (a hit on a clean or dirty line,
// or a miss that installs the line with its store), with random sizes; a quarter of them are
// loaded back.
task automatic dw_stores(int unsigned n_walked, int unsigned n_ahead);
  int unsigned walked[$];
  int unsigned ahead[$];
  for (int unsigned s = 0; s < Sets; s++) begin
    if (dw_cleared.exists(s)) walked.push_back(s);
    else ahead.push_back(s);
  end
  walked.shuffle();
  ahead.shuffle();
  for (int unsigned i = 0; i < n_walked + n_ahead; i++) begin
    int unsigned s;
    logic [31:0] a;
    ib_size_e sz;
    if (i < n_walked) begin
      if (i >= walked.size()) continue;
      s = walked[i];
    end else begin
      if (i - n_walked >= ahead.size()) continue;
      s = ahead[i-n_walked];
    end
    a = caddr($urandom_range(Cfg.DcacheWays - 1, 0), s, $urandom_range(7, 0));
    sz = ib_size_e'($urandom_range(2, 0));
    if (sz == SIZE_HALF) a = a + 2 * $urandom_range(1, 0);
    if (sz == SIZE_BYTE) a = a + $urandom_range(3, 0);
    push(DC_STORE, a, sz, $urandom());
    if ($urandom_range(3, 0) == 0) push(DC_LOAD, {a[31:2], 2'b00});
  end
  wait_idle();
endtask

// nstores stores of random words into random sets, on the tags of every way but the last
// (the last way's tag is left for stores that miss).
task automatic dw_dirty(int unsigned nstores);
  for (int unsigned i = 0; i < nstores; i++) begin
    int unsigned tag;
    int unsigned set;
    tag = $urandom_range(Cfg.DcacheWays - 2, 0);
    set = $urandom_range(Sets - 1, 0);
    push(DC_STORE, caddr(tag, set, $urandom_range(7, 0)), SIZE_WORD, $urandom());
  end
  wait_idle();
endtask
