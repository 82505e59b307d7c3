// tcm_port_monitor: the fetch, core and AXI-side ports of one TCM against its memory image.
//
// Every grant (valid and ready) is an access in the TCM's order: writes update the image at
// the grant (byte enables; a partial write to a word with a double-bit error is lost), reads
// take their expected value at the grant. From the specification: nothing is granted before
// init_done; a read answers exactly one cycle after its grant with the image's data (bytes
// never written are learned from the first read), corrected for a single-bit error, flagged
// for a double-bit error (core: ecc_err; fetch: ecc_err per word and no bus_err; AXI side:
// ecc_err for an enabled word); an AXI-side write answers one cycle after its grant with
// ecc_err when it was lost; every AXI-side write is snooped, with its 8-byte block address,
// in its grant cycle or the next. AXI-side requests are matched in order with the
// scoreboard's expected beat accesses (block address, lanes, data). Accesses that read a word
// with an injected error go to the error checker.
class tcm_port_monitor;
  typedef struct {
    bit          valid;
    bit          we;
    int unsigned w0;            // first word index
    int unsigned nwords;        // 1 (core) or 2 (fetch, AXI side)
    logic [1:0]  en;            // words the request enables
    logic [31:0] exp_data[2];
    logic [3:0]  exp_known[2];
    tcm_mem_image::err_e err[2];
    int unsigned writes[2];     // write counts at the grant
    bit          exp_ecc;       // AXI-side write: lost
    tcm_scoreboard::side_access_t acc;
  } pending_t;

  typedef struct {
    logic [31:0] block;
    int unsigned cycle;
  } snoop_t;

  virtual tb_tcm_port_if vif;
  tcm_mem_image          img;
  tcm_scoreboard         sb;
  tcm_err_checker        ec;
  int unsigned           tcm;
  bit                    has_fetch;

  pending_t    core_p;
  pending_t    fetch_p;
  pending_t    axi_p;
  pending_t    axi_q;   // the AXI-side access granted two cycles ago (answered now)
  snoop_t      snoop_q[$];
  int unsigned last_grant[int unsigned];   // word index -> cycle of its last grant

  // Statistics
  int unsigned n_core_rd;
  int unsigned n_core_wr;
  int unsigned n_fetch;
  int unsigned n_axi_rd;
  int unsigned n_axi_wr;
  int unsigned n_three_way;   // fetch, core and AXI side granted in one cycle
  int unsigned n_core_axi;    // core and AXI side granted in one cycle
  bit          init_seen;

  function new(virtual tb_tcm_port_if vif, tcm_mem_image img, tcm_scoreboard sb, tcm_err_checker ec,
               int unsigned tcm, bit has_fetch);
    this.vif = vif;
    this.img = img;
    this.sb = sb;
    this.ec = ec;
    this.tcm = tcm;
    this.has_fetch = has_fetch;
  endfunction

  function void reset_state();
    core_p.valid = 0;
    fetch_p.valid = 0;
    axi_p.valid = 0;
    axi_q.valid = 0;
    snoop_q.delete();
    last_grant.delete();
    init_seen = 0;
    lock_active = 0;
    lock_rsp_due = 0;
  endfunction

  function bit recently_granted(int unsigned w, int unsigned now);
    return last_grant.exists(w) && (last_grant[w] + 2 >= now);
  endfunction

  // Expected read values of the words of an access, at its grant.
  function void take_expect(ref pending_t p, input int unsigned w0, input int unsigned nwords,
                            input logic [1:0] en, input bit we, input int unsigned src,
                            input int unsigned now);
    p.valid = 1;
    p.we = we;
    p.w0 = w0;
    p.nwords = nwords;
    p.en = en;
    p.exp_ecc = 0;
    for (int unsigned k = 0; k < nwords; k++) begin
      int unsigned w = w0 + k;
      p.exp_data[k] = img.data_of(w);
      p.exp_known[k] = img.known_of(w);
      p.err[k] = img.err_of(w);
      p.writes[k] = img.writes_of(w);
      last_grant[w] = now;
      if (!we && en[k]) ec.on_access(tcm, src, w, now);
    end
  endfunction

  // Check one word of a read response; learn unknown bytes if no write came in between.
  function void check_word(ref pending_t p, input int unsigned k, input logic [31:0] value,
                           input string port);
    int unsigned w = p.w0 + k;
    for (int b = 0; b < 4; b++) begin
      if (p.exp_known[k][b] && p.exp_data[k][8*b+:8] != value[8*b+:8]) begin
        tcm_log::error($sformatf(
                       "%s %s read of %h: %h, expected %h (known bytes %b)",
                       img.name,
                       port,
                       img.base + 32'(4 * w),
                       value,
                       p.exp_data[k],
                       p.exp_known[k]
                       ));
        break;
      end
    end
    if (img.writes_of(w) == p.writes[k] && img.known_of(w) != 4'b1111) img.learn(w, value);
  endfunction

  // A write: update the image word by word. Returns 1 if a word was lost.
  function bit apply_write(int unsigned w0, int unsigned nwords, logic [7:0] be, logic [63:0] wdata,
                           int unsigned src, int unsigned now);
    bit lost = 0;
    for (int unsigned k = 0; k < nwords; k++) begin
      int unsigned w = w0 + k;
      logic [3:0] be4 = be[4*k+:4];
      last_grant[w] = now;
      if (be4 == 4'b0000) continue;
      // A partial write reads the word first: an error in it is found and reported.
      if (be4 != 4'b1111) ec.on_access(tcm, src, w, now);
      if (img.write(w, be4, wdata[32*k+:32], now)) lost = 1;
    end
    return lost;
  endfunction

  // ------------------------------------------------------------------ responses
  function void check_responses();
    // Core port: reads answer one cycle after the grant
    if (core_p.valid && !core_p.we) begin
      if (!vif.core_rsp_valid) begin
        tcm_log::error($sformatf(
                       "%s core read of %h not answered one cycle after its grant",
                       img.name,
                       img.base + 32'(4 * core_p.w0)
                       ));
      end else if (core_p.err[0] == tcm_mem_image::ERR_DOUBLE) begin
        tcm_log::check(vif.core_rsp.ecc_err && vif.core_rsp.err, $sformatf(
                       "%s core read of %h: no ecc_err and err on a double-bit error",
                       img.name,
                       img.base + 32'(4 * core_p.w0)
                       ));
      end else begin
        tcm_log::check(!vif.core_rsp.ecc_err, $sformatf(
                       "%s core read of %h: ecc_err without a double-bit error",
                       img.name,
                       img.base + 32'(4 * core_p.w0)
                       ));
        // The corrected word is the image's; the word as read equals it unless err is set.
        check_word(core_p, 0, vif.core_rsp.rdata_corr, "core");
        tcm_log::check(vif.core_rsp.err || (vif.core_rsp.rdata == vif.core_rsp.rdata_corr),
                       $sformatf(
                       "%s core read of %h: word %h without err, corrected %h",
                       img.name,
                       img.base + 32'(4 * core_p.w0),
                       vif.core_rsp.rdata,
                       vif.core_rsp.rdata_corr
                       ));
      end
    end else if (!core_p.valid) begin
      tcm_log::check(!vif.core_rsp_valid, $sformatf("%s core response without a grant", img.name));
    end
    core_p.valid = 0;
    // Fetch port
    if (fetch_p.valid) begin
      if (!vif.fetch_rsp_valid) begin
        tcm_log::error($sformatf(
                       "%s fetch of %h not answered one cycle after its grant",
                       img.name,
                       img.base + 32'(4 * fetch_p.w0)
                       ));
      end else begin
        tcm_log::check(!vif.fetch_rsp.bus_err, $sformatf("%s fetch bus_err", img.name));
        for (int unsigned k = 0; k < 2; k++) begin
          bit dbl = (fetch_p.err[k] == tcm_mem_image::ERR_DOUBLE);
          tcm_log::check(vif.fetch_rsp.ecc_err[k] == dbl, $sformatf(
                         "%s fetch of %h: ecc_err[%0d] %0d, expected %0d",
                         img.name,
                         img.base + 32'(4 * fetch_p.w0),
                         k,
                         vif.fetch_rsp.ecc_err[k],
                         dbl
                         ));
          if (!dbl) check_word(fetch_p, k, vif.fetch_rsp.data[32*k+:32], "fetch");
        end
      end
    end else if (has_fetch) begin
      tcm_log::check(!vif.fetch_rsp_valid, $sformatf("%s fetch response without a grant", img.name
                     ));
    end
    fetch_p.valid = 0;
    // AXI side: reads and writes answer two cycles after the grant
    if (axi_q.valid) begin
      if (!vif.axi_rsp_valid) begin
        tcm_log::error($sformatf(
                       "%s AXI-side %s of %h not answered two cycles after its grant",
                       img.name,
                       axi_q.we ? "write" : "read",
                       img.base + 32'(4 * axi_q.w0)
                       ));
      end else if (axi_q.we) begin
        tcm_log::check(vif.axi_rsp.ecc_err == axi_q.exp_ecc, $sformatf(
                       "%s AXI-side write of %h: ecc_err %0d, expected %0d",
                       img.name,
                       img.base + 32'(4 * axi_q.w0),
                       vif.axi_rsp.ecc_err,
                       axi_q.exp_ecc
                       ));
      end else begin
        tcm_axi_txn t = axi_q.acc.txn;
        bit         exp_ecc = 0;
        logic [1:0] dbl;
        for (int unsigned k = 0; k < 2; k++) begin
          dbl[k] = (axi_q.err[k] == tcm_mem_image::ERR_DOUBLE);
          if (axi_q.en[k] && dbl[k]) exp_ecc = 1;
        end
        tcm_log::check(vif.axi_rsp.ecc_err == exp_ecc, $sformatf(
                       "%s AXI-side read of %h: ecc_err %0d, expected %0d",
                       img.name,
                       img.base + 32'(4 * axi_q.w0),
                       vif.axi_rsp.ecc_err,
                       exp_ecc
                       ));
        for (int unsigned k = 0; k < 2; k++) begin
          if (axi_q.en[k] && !dbl[k]) check_word(axi_q, k, vif.axi_rsp.rdata[32*k+:32], "AXI-side");
        end
        // The beat's record for the R check: the image after learning
        t.rd_seen[axi_q.acc.beat] = 1;
        t.rd_double[axi_q.acc.beat] = dbl;
        for (int unsigned k = 0; k < 2; k++) begin
          int unsigned w = axi_q.w0 + k;
          t.rd_block[axi_q.acc.beat][32*k+:32] = (img.writes_of(w) == axi_q.writes[k]) ?
            img.data_of(w) : axi_q.exp_data[k];
        end
      end
    end else begin
      tcm_log::check(!vif.axi_rsp_valid, $sformatf("%s AXI-side response without a grant", img.name
                     ));
    end
    axi_q = axi_p;
    axi_p.valid = 0;
  endfunction

  // ------------------------------------------------------------------ grants
  // Locked read-modify-write: from the grant of a locked core read to the core port's next
  // grant (both included), no AXI-side beat that uses the locked word's bank is granted; a
  // locked read answered with ecc_err releases the lock after its response cycle.
  bit          lock_active;
  int unsigned lock_bank;
  bit          lock_rsp_due;     // the locked read's response is in this cycle
  int unsigned n_lock_axi_waits; // cycles an AXI-side request waited on a locked bank

  function void check_lock();
    bit core_g = vif.core_valid && vif.core_ready;
    bit axi_g = vif.axi_valid && vif.axi_ready;
    if (lock_active) begin
      ib_if_pkg::ib_tcm_wide_req_t r = vif.axi_req;
      int unsigned                 w0 = img.index({r.addr[31:3], 3'b000});
      bit                          uses;
      uses = ((r.be[3:0] != 0) && (w0 % Banks == lock_bank)) ||
             ((r.be[7:4] != 0) && ((w0 + 1) % Banks == lock_bank));
      if (axi_g && uses) begin
        tcm_log::error(
          $sformatf(
          "%s AXI-side access %h granted on bank %0d locked by an AMO", img.name, r.addr, lock_bank
          ));
      end
      if (vif.axi_valid && !vif.axi_ready && uses) n_lock_axi_waits++;
    end
    if (core_g) begin
      lock_active = !vif.core_req.we && vif.core_req.lock;
      lock_bank = img.index(vif.core_req.addr) % Banks;
      lock_rsp_due = lock_active;
    end else begin
      if (lock_rsp_due && vif.core_rsp_valid && vif.core_rsp.ecc_err) lock_active = 0;
      lock_rsp_due = 0;
    end
  endfunction

  function void take_grants(int unsigned now);
    bit core_g = vif.core_valid && vif.core_ready;
    bit fetch_g = has_fetch && vif.fetch_valid && vif.fetch_ready;
    bit axi_g = vif.axi_valid && vif.axi_ready;
    if ((core_g || fetch_g || axi_g) && !vif.init_done) begin
      tcm_log::error($sformatf("%s granted a request before init_done", img.name));
    end
    if (core_g && axi_g) n_core_axi++;
    if (core_g && axi_g && fetch_g) n_three_way++;
    // Core port
    if (core_g) begin
      ib_if_pkg::ib_tcm_req_t r = vif.core_req;
      int unsigned            w = img.index(r.addr);
      if (!img.contains(r.addr)) begin
        tcm_log::error($sformatf("%s core request outside the TCM: %h", img.name, r.addr));
      end else if (r.we) begin
        n_core_wr++;
        take_expect(core_p, w, 1, 2'b01, 1, SrcCore, now);
        void'(apply_write(w, 1, {4'b0000, r.be}, {32'h0, r.wdata}, SrcCore, now));
      end else begin
        n_core_rd++;
        take_expect(core_p, w, 1, 2'b01, 0, SrcCore, now);
      end
    end
    // Fetch port
    if (fetch_g) begin
      logic [31:0] a = vif.fetch_req.addr;
      n_fetch++;
      tcm_log::check(a[2:0] == 3'b000, $sformatf(
                     "%s fetch address %h not 8-byte aligned", img.name, a));
      take_expect(fetch_p, img.index({a[31:3], 3'b000}), 2, 2'b11, 0, SrcFetch, now);
    end
    // AXI side, in order with the scoreboard's expected beat accesses
    if (axi_g) begin
      ib_if_pkg::ib_tcm_wide_req_t r = vif.axi_req;
      int unsigned                 w0 = img.index({r.addr[31:3], 3'b000});
      tcm_log::check(r.addr[2:0] == 3'b000 && img.contains(r.addr), $sformatf(
                     "%s AXI-side address %h", img.name, r.addr));
      if (r.we) begin
        n_axi_wr++;
        // Beats without strobes may be skipped by the slave
        while (sb.exp_wr[tcm].size() > 0 && sb.exp_wr[tcm][0].optional &&
               !(sb.exp_wr[tcm][0].block == r.addr && r.be == 8'h00)) begin
          void'(sb.exp_wr[tcm].pop_front());
        end
        if (sb.exp_wr[tcm].size() == 0) begin
          tcm_log::error($sformatf("%s unexpected AXI-side write of %h", img.name, r.addr));
        end else begin
          tcm_scoreboard::side_access_t e = sb.exp_wr[tcm].pop_front();
          logic [63:0] mask;
          for (int i = 0; i < 8; i++) mask[8*i+:8] = {8{e.lanes[i]}};
          tcm_log::check(
            r.addr == e.block && r.be == e.lanes && (r.wdata & mask) == (e.wdata & mask), $sformatf(
            "%s AXI-side write %h be %b data %h, expected %h be %b data %h (beat %0d of %s)",
            img.name,
            r.addr,
            r.be,
            r.wdata & mask,
            e.block,
            e.lanes,
            e.wdata & mask,
            e.beat,
            e.txn.describe()
            ));
          take_expect(axi_p, w0, 2, 2'b11, 1, SrcAxi, now);
          axi_p.acc = e;
          axi_p.exp_ecc = apply_write(w0, 2, r.be, r.wdata, SrcAxi, now);
          if (axi_p.exp_ecc) e.txn.beat_failed[e.beat] = 1;
          if (!e.optional) e.txn.tcm_writes_left--;
        end
        snoop_q.push_back('{block: {r.addr[31:3], 3'b000}, cycle: now});
      end else begin
        n_axi_rd++;
        if (sb.exp_rd[tcm].size() == 0) begin
          tcm_log::error($sformatf("%s unexpected AXI-side read of %h", img.name, r.addr));
        end else begin
          tcm_scoreboard::side_access_t e = sb.exp_rd[tcm].pop_front();
          logic [1:0] en = {r.be[7:4] != 4'h0, r.be[3:0] != 4'h0};
          tcm_log::check(r.addr == e.block && (r.be & e.lanes) == e.lanes, $sformatf(
                         "%s AXI-side read %h be %b, expected %h lanes %b (beat %0d of %s)",
                         img.name,
                         r.addr,
                         r.be,
                         e.block,
                         e.lanes,
                         e.beat,
                         e.txn.describe()
                         ));
          take_expect(axi_p, w0, 2, en, 0, SrcAxi, now);
          axi_p.acc = e;
        end
      end
    end
  endfunction

  // ------------------------------------------------------------------ snoop
  function void check_snoop(int unsigned now);
    if (vif.snoop_valid) begin
      if (snoop_q.size() > 0 && snoop_q[0].block == vif.snoop_addr) begin
        void'(snoop_q.pop_front());
      end else begin
        tcm_log::error($sformatf(
                       "%s snoop of %h without an AXI-side write", img.name, vif.snoop_addr));
      end
    end
    while (snoop_q.size() > 0 && now - snoop_q[0].cycle >= 1) begin
      tcm_log::error($sformatf(
                     "%s AXI-side write of %h granted at cycle %0d not snooped",
                     img.name,
                     snoop_q[0].block,
                     snoop_q[0].cycle
                     ));
      void'(snoop_q.pop_front());
    end
  endfunction

  function void sample (int unsigned now);
    if (vif.init_done) init_seen = 1;
    if (init_seen) tcm_log::check(vif.init_done, $sformatf("%s init_done fell", img.name));
    check_responses();
    check_lock();
    take_grants(now);
    check_snoop(now);
  endfunction
endclass
