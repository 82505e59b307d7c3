// tcm_core_agent: random traffic on the core data port of one TCM, as the load-store unit
// issues it: word reads (byte enables all set) and writes with full or partial byte
// enables, inside the test window, with random gaps, after any directed requests a test
// queued; with cfg.core_lock_pct, some reads are the locked read of an AMO, followed at once
// by the full-word write of the same word; with cfg.core_spec_pct, some reads are speculative,
// as the execute-stage load's: after a refusal such a read is withdrawn or replaced by
// another request half of the time. Every other request is held unchanged until granted.
// Counts the cycles each request waits for its grant once init_done is high.
class tcm_core_agent;
  virtual tb_tcm_port_if vif;
  tcm_cfg                cfg;
  int unsigned           tcm;
  logic [31:0]           base;

  bit          busy;
  bit          spec;            // the request held now is a speculative read
  int unsigned n_withdrawn;     // speculative reads withdrawn after a refusal
  int unsigned wait_cycles;
  int unsigned max_wait;
  int unsigned n_granted;
  int unsigned n_waited_long;   // requests that waited more than four cycles
  int unsigned n_locked;        // locked reads issued
  bit          measure;         // count waits (set by the test)
  ib_if_pkg::ib_tcm_req_t directed_q[$];   // requests of a directed test, before random ones

  function new(virtual tb_tcm_port_if vif, tcm_cfg cfg, int unsigned tcm, logic [31:0] base);
    this.vif = vif;
    this.cfg = cfg;
    this.tcm = tcm;
    this.base = base;
    measure = 1;
  endfunction

  function void reset_state();
    directed_q.delete();
    busy = 0;
    spec = 0;
    wait_cycles = 0;
    vif.core_valid = 0;
    vif.core_req = '0;
  endfunction

  function bit idle();
    return !busy && directed_q.size() == 0;
  endfunction

  function void clear_stats();
    max_wait = 0;
    n_granted = 0;
    n_locked = 0;
    n_withdrawn = 0;
    n_waited_long = 0;
  endfunction

  function void drive();
    ib_if_pkg::ib_tcm_req_t r;
    if (busy) return;
    if (directed_q.size() > 0) begin
      vif.core_req = directed_q.pop_front();
      vif.core_valid = 1;
      busy = 1;
      spec = 0;
      wait_cycles = 0;
      return;
    end
    if (!cfg.core_enable[tcm] || $urandom_range(0, 99) >= cfg.core_req_pct) begin
      vif.core_valid = 0;
      return;
    end
    r = '0;
    r.addr = base + ($urandom_range(0, cfg.win_bytes - 1) & ~32'h3);
    r.we = ($urandom_range(0, 99) < cfg.core_write_pct);
    r.be = 4'b1111;
    if (r.we) begin
      r.wdata = $urandom;
      if ($urandom_range(0, 99) < cfg.core_partial_pct) begin
        case ($urandom_range(
          0, 2
        ))
          0: r.be = 4'b0001 << $urandom_range(0, 3);
          1: r.be = $urandom_range(0, 1) ? 4'b1100 : 4'b0011;
          default: r.be = 4'($urandom_range(1, 14));
        endcase
      end
    end
    // The locked read of an AMO and its write, the port's next request
    if (!r.we && $urandom_range(0, 99) < cfg.core_lock_pct) begin
      ib_if_pkg::ib_tcm_req_t w;
      r.lock = 1'b1;
      w = r;
      w.lock = 1'b0;
      w.we = 1'b1;
      w.wdata = $urandom;
      directed_q.push_back(w);
      n_locked++;
    end
    vif.core_req = r;
    vif.core_valid = 1;
    busy = 1;
    spec = !r.we && !r.lock && ($urandom_range(0, 99) < cfg.core_spec_pct);
    wait_cycles = 0;
  endfunction

  function void sample ();
    if (!vif.core_valid) return;
    if (vif.core_ready) begin
      n_granted++;
      if (measure) begin
        if (wait_cycles > max_wait) max_wait = wait_cycles;
        if (wait_cycles > 4) n_waited_long++;
      end
      busy = 0;
    end else if (vif.init_done) begin
      wait_cycles++;
      // A speculative read that is refused may be withdrawn: the next cycle draws anew.
      if (spec && $urandom_range(0, 1) == 1) begin
        n_withdrawn++;
        busy = 0;
      end
    end
  endfunction

  task run();
    reset_state();
    forever begin
      @(negedge vif.clk_i);
      if (!vif.rst_ni) begin
        reset_state();
        continue;
      end
      drive();
      #1;
      sample ();
    end
  endtask
endclass
