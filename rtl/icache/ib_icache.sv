// ib_icache: set-associative instruction cache, 32-byte lines, tree pseudo-LRU, parity.
//
// Lookup: a request accepted in cycle t reads the tag and data arrays of every way in t
// (F1); in t+1 (F2) the tags are compared and the way selected; a hit's 64-bit block leaves
// from the response register in t+2. Requests are answered in order, one a cycle, with the
// request's tag and no response ready (the frontend holds a slot for each). A miss
// allocates a line-fill buffer (ib_icache_lfb): a WRAP burst from the missed beat, whose
// blocks answer the waiting request and the requests after it as they arrive, and a probe of
// the next line that prefetches it into another buffer when it misses. A request that waits
// keeps the one behind it in a skid register; req_ready_o depends on registers only. A
// request accepted while a refill writes the arrays is served from its buffer or re-read.
// kill_i drops every request accepted up to and including its cycle; buffers keep filling.
// Parity: two bits per 32-bit data word (one per halfword), one per tag entry. A parity error
// invalidates the way and refetches the line, which answers from its fill buffer (corrected
// event); parity never answers bus_err. Each way records its last failing entry (a tag, or a
// data block); an error on that entry again before a clean read of it (a stuck bit) disables
// the way (uncorrected event, way_disabled_o) unless it is the last way in use.
// A fetch outside the Memory region answers bus_err at once, without a read.
// Tags are cleared by the walk after reset and by invalidate maintenance (ib_icache_walk; a
// stopped walk resumes over the sets refilled since). ITCM fetches never wait for it.
module ib_icache #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl,
  parameter type req_t = ib_if_pkg::ib_ic_req_t,
  parameter type rsp_t = ib_if_pkg::ib_ic_rsp_t,
  parameter type maint_req_t = ib_if_pkg::ib_maint_req_t,
  parameter type err_event_t = ib_if_pkg::ib_err_event_t,
  parameter type err_inject_t = ib_if_pkg::ib_err_inject_t,
  parameter type axi_req_t = logic,
  parameter type axi_rsp_t = logic
) (
  // Clock and reset
  input  logic        clk_i,
  input  logic        rst_ni,
  // Frontend fetch port
  input  logic        req_valid_i,
  input  req_t        req_i,
  output logic        req_ready_o,
  output logic        rsp_valid_o,
  output rsp_t        rsp_o,
  input  logic        kill_i,               // drop every accepted request
  // Maintenance (invalidate one line's set or the whole cache)
  input  logic        maint_req_valid_i,
  input  maint_req_t  maint_req_i,
  output logic        maint_req_ready_o,
  output logic        maint_done_o,
  input  logic        maint_abort_i,        // stop a whole-cache walk after its current set
  input  logic        maint_resume_i,       // whole cache: walk the sets left by the last walk
  output logic        maint_stopped_o,      // pulse: the walk stopped, not done
  // AXI4 instruction master
  output axi_req_t    axi_req_o,
  input  axi_rsp_t    axi_rsp_i,
  // Error events and injection
  output err_event_t  err_event_o,
  input  err_inject_t inject_data_i,
  output logic        inject_data_done_o,
  input  err_inject_t inject_tag_i,
  output logic        inject_tag_done_o,
  // Ways disabled after a repeated parity error (until reset)
  output logic [Cfg.IcacheWays-1:0] way_disabled_o
);
  import ib_pkg::*;
  import ib_if_pkg::*;

  localparam int unsigned Ways = Cfg.IcacheWays;
  localparam int unsigned LineBytes = Cfg.IcacheLineBytes;
  localparam int unsigned Sets = Cfg.IcacheBytes / (Ways * LineBytes);
  localparam int unsigned SetBits = $clog2(Sets);
  localparam int unsigned OffBits = $clog2(LineBytes);
  localparam int unsigned LineBits = 32 - OffBits;
  localparam int unsigned TagBits = LineBits - SetBits;
  localparam int unsigned TagCwBits = TagBits + 2;  // {parity, valid, tag}
  localparam int unsigned DataCwBits = 34;  // {parity hi, parity lo, word}
  localparam int unsigned WaysBits = (Ways > 1) ? $clog2(Ways) : 1;

  if (Ways != 1 && Ways != 2 && Ways != 4) begin : g_bad_ways
    $fatal(1, "ib_icache: ib_cfg_t.IcacheWays must be 1, 2 or 4, is %0d", Ways);
  end
  if (LineBytes != 32) begin : g_bad_line
    $fatal(1, "ib_icache: ib_cfg_t.IcacheLineBytes must be 32, is %0d", LineBytes);
  end
  if (TagCwBits > 32) begin : g_bad_tag
    $fatal(1, "ib_icache: ib_cfg_t.IcacheBytes gives a %0d-bit tag entry", TagCwBits);
  end
  if (Sets < 2 || !is_pow2(Sets)) begin : g_bad_sets
    $fatal(1, "ib_icache: ib_cfg_t.IcacheBytes gives %0d sets", Sets);
  end

  typedef logic [TagCwBits-1:0] tag_cw_t;
  typedef logic [DataCwBits-1:0] data_cw_t;
  typedef logic [SetBits-1:0] set_t;
  typedef logic [TagBits-1:0] tag_t;
  typedef logic [LineBits-1:0] line_t;
  typedef logic [WaysBits-1:0] way_t;

  function automatic logic data_good(data_cw_t cw);
    return !(^{cw[33], cw[31:16]}) && !(^{cw[32], cw[15:0]});
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Request registers: the lookup (oldest unanswered request) and the skid behind it
  // ---------------------------------------------------------------------------------------------
  logic        lk_valid_q;
  logic        lk_fresh_q;       // the arrays were read with its address in the last cycle
  logic        lk_miss_q;        // missed; waits for a free line-fill buffer
  way_t        lk_victim_q;
  req_t        lk_req_q;
  logic        sk_valid_q;
  req_t        sk_req_q;
  logic [31:0] lk_addr;
  line_t       lk_line;
  set_t        lk_set;

  assign lk_addr = lk_req_q.addr;
  assign lk_line = lk_addr[31:OffBits];
  assign lk_set = lk_addr[OffBits+:SetBits];

  // Fetch blocks are 8-byte aligned.
  logic unused_addr;
  assign unused_addr = ^{lk_addr[2:0], req_i.addr[2:0]};

  // ---------------------------------------------------------------------------------------------
  // Line-fill buffers and the AXI master
  // ---------------------------------------------------------------------------------------------
  logic        alloc_valid;
  logic        alloc_prefetch;
  line_t       alloc_line;
  logic [1:0]  alloc_blk;
  way_t        alloc_way;
  logic        alloc_user;
  logic        alloc_ready;
  logic        alloc_pf_ready;
  logic        buf_hit;
  logic        buf_avail;
  logic [63:0] buf_data;
  logic [1:0]  buf_err;
  logic        buf_pf_first;
  line_t       buf_line;
  logic        buf_taken;
  line_t       probe_line;
  logic        probe_buf_hit;
  logic        discard_all;
  logic        discard_line_valid;
  line_t       discard_line;
  logic        wr_valid;
  logic        wr_ready;
  line_t       wr_line;
  way_t        wr_way;
  logic [1:0]  wr_blk;
  logic [63:0] wr_data;
  logic        wr_last;
  logic        axi_err_valid;
  logic [31:0] axi_err_addr;
  logic [1:0]  axi_err_resp;
  logic [3:0]  axi_err_id;
  logic        axi_err_ready;

  ib_icache_lfb #(
    .Cfg      (Cfg),
    .axi_req_t(axi_req_t),
    .axi_rsp_t(axi_rsp_t)
  ) u_lfb (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .alloc_valid_i       (alloc_valid),
    .alloc_prefetch_i    (alloc_prefetch),
    .alloc_line_i        (alloc_line),
    .alloc_blk_i         (alloc_blk),
    .alloc_way_i         (alloc_way),
    .alloc_user_i        (alloc_user),
    .alloc_ready_o       (alloc_ready),
    .alloc_pf_ready_o    (alloc_pf_ready),
    .lk_line_i           (lk_line),
    .lk_blk_i            (lk_addr[4:3]),
    .lk_taken_i          (buf_taken),
    .lk_hit_o            (buf_hit),
    .lk_avail_o          (buf_avail),
    .lk_data_o           (buf_data),
    .lk_err_o            (buf_err),
    .lk_pf_first_o       (buf_pf_first),
    .lk_buf_line_o       (buf_line),
    .probe_line_i        (probe_line),
    .probe_hit_o         (probe_buf_hit),
    .discard_all_i       (discard_all),
    .discard_line_valid_i(discard_line_valid),
    .discard_line_i      (discard_line),
    .wr_valid_o          (wr_valid),
    .wr_ready_i          (wr_ready),
    .wr_line_o           (wr_line),
    .wr_way_o            (wr_way),
    .wr_blk_o            (wr_blk),
    .wr_data_o           (wr_data),
    .wr_last_o           (wr_last),
    .axi_req_o           (axi_req_o),
    .axi_rsp_i           (axi_rsp_i),
    .axi_err_valid_o     (axi_err_valid),
    .axi_err_addr_o      (axi_err_addr),
    .axi_err_resp_o      (axi_err_resp),
    .axi_err_id_o        (axi_err_id),
    .axi_err_ready_i     (axi_err_ready)
  );

  // ---------------------------------------------------------------------------------------------
  // Array port schedule, highest priority first: tag walk, parity invalidation, refill write,
  // re-read of the lookup, prefetch probe (tags only), incoming request. Every condition but
  // the incoming request's valid comes from registers.
  // ---------------------------------------------------------------------------------------------
  logic        walk_active_q;
  set_t        walk_set_q;
  logic        init_done_q;
  logic        inval_valid_q;
  set_t        inval_set_q;
  way_t        inval_way_q;
  logic        pf_pending_q;
  line_t       pf_line_q;
  logic        pf_cmp_q;         // the tag arrays hold the probe's read
  line_t       pf_cmp_line_q;
  logic        lk_reread;
  logic        accept;
  logic        pf_read;
  logic        port_write;       // a write owns the arrays this cycle

  assign port_write = walk_active_q || inval_valid_q || wr_valid;
  assign wr_ready = !walk_active_q && !inval_valid_q;
  assign lk_reread = lk_valid_q && !lk_fresh_q && !lk_miss_q && !buf_hit && !port_write;
  // A request accepted while a write owns the arrays is not read: it is answered from a buffer
  // or re-read when it becomes the lookup.
  // A pending probe reads the tags in a cycle of a refill's data write (the tag arrays are
  // free then), else it goes before the incoming request.
  logic pf_in_write;
  assign pf_in_write = wr_valid && !wr_last && !walk_active_q && !inval_valid_q;
  assign req_ready_o = init_done_q && !lk_reread && !sk_valid_q &&
                       !(pf_pending_q && !port_write);
  assign accept = req_valid_i && req_ready_o;
  assign pf_read = pf_pending_q && !lk_reread && (pf_in_write || !port_write);

  logic            maint_walk;
  tag_cw_t [Ways-1:0] tag_rdata;
  data_cw_t [Ways-1:0][1:0] data_rdata;
  logic            inj_wr_data;
  logic            inj_wr_tag;

  ib_icache_port #(
    .Ways(Ways),
    .Sets(Sets)
  ) u_port (
    .clk_i          (clk_i),
    .walk_active_i  (walk_active_q),
    .walk_set_i     (walk_set_q),
    .inval_valid_i  (inval_valid_q),
    .inval_set_i    (inval_set_q),
    .inval_way_i    (inval_way_q),
    .wr_valid_i     (wr_valid),
    .wr_line_i      (wr_line),
    .wr_way_i       (wr_way),
    .wr_blk_i       (wr_blk),
    .wr_data_i      (wr_data),
    .wr_last_i      (wr_last),
    .inj_wr_data_i  (inj_wr_data),
    .inj_data_hi_i  (inject_data_i.addr[2]),
    .inj_data_mask_i(inject_data_i.mask[DataCwBits-1:0]),
    .inj_wr_tag_i   (inj_wr_tag),
    .inj_tag_mask_i (inject_tag_i.mask[TagCwBits-1:0]),
    .lk_reread_i    (lk_reread),
    .lk_addr_i      (lk_addr),
    .accept_i       (accept),
    .req_addr_i     (req_i.addr),
    .pf_read_i      (pf_read),
    .pf_line_i      (pf_line_q),
    .tag_rdata_o    (tag_rdata),
    .data_rdata_o   (data_rdata)
  );

  // ---------------------------------------------------------------------------------------------
  // Tag compare (F2), shared by the lookup and the prefetch probe
  // ---------------------------------------------------------------------------------------------
  tag_t            cmp_tag;
  set_t            cmp_set;
  logic            lk_cmp;           // the lookup evaluates fresh array data this cycle
  logic [Ways-1:0] hit_w;
  logic            hit;
  way_t            hit_way;
  logic            tag_bad;
  way_t            tag_bad_way;
  logic [Ways-1:0] tag_bad_w;
  logic [Ways-1:0] way_en_q;         // ways in use; cleared by a repeated parity error
  logic            have_free;
  way_t            free_way;
  way_t            plru_victim;
  way_t            victim;
  logic            inj_rd_tag;
  logic            inj_rd_data;
  logic            plru_upd;
  set_t            plru_upd_set;
  way_t            plru_upd_way;

  assign cmp_tag = pf_cmp_q ? pf_cmp_line_q[LineBits-1-:TagBits] : lk_addr[31-:TagBits];
  assign cmp_set = pf_cmp_q ? pf_cmp_line_q[SetBits-1:0] : lk_set;

  // Injection on a read: the codeword of the way holding the line is read with mask flipped.
  ib_icache_tag_cmp #(
    .Ways   (Ways),
    .TagBits(TagBits)
  ) u_tag_cmp (
    .tag_rdata_i  (tag_rdata),
    .cmp_tag_i    (cmp_tag),
    .way_en_i     (way_en_q),
    .inj_valid_i  (inject_tag_i.armed && !inject_tag_i.on_write && lk_cmp &&
                   inject_tag_i.addr[31:OffBits] == lk_line),
    .inj_mask_i   (inject_tag_i.mask[TagCwBits-1:0]),
    .inj_fire_o   (inj_rd_tag),
    .hit_w_o      (hit_w),
    .hit_o        (hit),
    .hit_way_o    (hit_way),
    .tag_bad_o    (tag_bad),
    .tag_bad_way_o(tag_bad_way),
    .tag_bad_w_o  (tag_bad_w),
    .have_free_o  (have_free),
    .free_way_o   (free_way)
  );

  ib_icache_plru #(
    .Sets(Sets),
    .Ways(Ways)
  ) u_plru (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rd_set_i   (cmp_set),
    .victim_o   (plru_victim),
    .upd_valid_i(plru_upd),
    .upd_set_i  (plru_upd_set),
    .upd_way_i  (plru_upd_way)
  );

  // The victim is a way in use: a free one, else the PLRU choice, else the lowest in use.
  way_t first_en_way;

  always_comb begin
    first_en_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_en_q[w]) begin
        first_en_way = way_t'(w);
      end
    end
  end

  assign victim = have_free ? free_way : way_en_q[plru_victim] ? plru_victim : first_en_way;

  // Data of the hit way, with a read injection into the word at the injection address.
  data_cw_t sel_cw[2];
  logic     good_lo;
  logic     good_hi;
  logic     data_err;

  assign inj_rd_data = inject_data_i.armed && !inject_data_i.on_write && lk_cmp && hit &&
                       inject_data_i.addr[31:3] == lk_addr[31:3];

  always_comb begin
    sel_cw[0] = data_rdata[hit_way][0];
    sel_cw[1] = data_rdata[hit_way][1];
    if (inj_rd_data) begin
      sel_cw[inject_data_i.addr[2]] = sel_cw[inject_data_i.addr[2]] ^
                                      inject_data_i.mask[DataCwBits-1:0];
    end
  end

  assign good_lo = data_good(sel_cw[0]);
  assign good_hi = data_good(sel_cw[1]);
  assign data_err = hit && !(good_lo && good_hi);

  // ---------------------------------------------------------------------------------------------
  // Lookup decision
  // ---------------------------------------------------------------------------------------------
  logic  ans_buf;
  logic  ans_ram;
  logic  ans_err;            // fetch outside the Memory region: answer bus_err
  logic  answered;
  logic  want_alloc;
  way_t  want_way;
  logic  demand_alloc;
  logic  par_evt;
  logic  par_evt_uncorr;
  logic [31:0] par_evt_addr;
  way_t  par_evt_way;
  logic  inval_req;
  way_t  inval_req_way;
  logic  par_data;           // the lookup found a data parity error in the hit way
  logic  par_tag;            // the lookup found a tag parity error (and no hit)
  logic  way_disable;        // the failing way is taken out of use this cycle
  way_t  alt_way;            // the lowest way in use other than the failing one

  assign lk_cmp = lk_valid_q && in_mem(lk_addr) && !buf_hit && !lk_miss_q && lk_fresh_q;

  always_comb begin
    ans_buf = 1'b0;
    ans_ram = 1'b0;
    ans_err = 1'b0;
    want_alloc = 1'b0;
    want_way = lk_victim_q;
    par_evt = 1'b0;
    par_evt_uncorr = 1'b0;
    par_evt_addr = {lk_addr[31:3], 3'b000};
    par_evt_way = hit_way;
    inval_req = 1'b0;
    inval_req_way = hit_way;
    par_data = 1'b0;
    par_tag = 1'b0;
    if (lk_valid_q) begin
      if (!in_mem(lk_addr)) begin
        // Only the Memory region is fetched through the I-cache: an access fault, no read.
        ans_err = 1'b1;
      end else if (buf_hit) begin
        ans_buf = buf_avail;
      end else if (lk_miss_q) begin
        want_alloc = 1'b1;
      end else if (lk_fresh_q) begin
        if (hit && !data_err) begin
          ans_ram = 1'b1;
        end else if (hit) begin
          // Refetched into the same way, so that a stuck bit fails again on the same entry;
          // into another way in use when this error takes the way out of use.
          par_data = 1'b1;
          par_evt = 1'b1;
          par_evt_uncorr = way_disable;
          // The word with the error; the low word when both fail.
          par_evt_addr = {lk_addr[31:3], good_lo, 2'b00};
          inval_req = 1'b1;
          want_alloc = 1'b1;
          want_way = way_disable ? alt_way : hit_way;
        end else begin
          want_alloc = 1'b1;
          want_way = victim;
          if (tag_bad) begin
            par_tag = 1'b1;
            par_evt = 1'b1;
            par_evt_uncorr = way_disable;
            par_evt_addr = {lk_line, 5'b0};
            par_evt_way = tag_bad_way;
            inval_req = 1'b1;
            inval_req_way = tag_bad_way;
            if (way_disable) begin
              want_way = alt_way;
            end
          end
        end
      end
    end
  end

  assign answered = ans_buf || ans_ram || ans_err;
  assign demand_alloc = want_alloc && alloc_ready && !kill_i;
  assign buf_taken = ans_buf && !kill_i;

  // ---------------------------------------------------------------------------------------------
  // Ways in use after repeated parity errors (stuck bits)
  // ---------------------------------------------------------------------------------------------
  ib_icache_way_ctrl #(
    .Ways(Ways),
    .Sets(Sets)
  ) u_way_ctrl (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .lk_cmp_i     (lk_cmp),
    .kill_i       (kill_i),
    .lk_set_i     (lk_set),
    .lk_blk_i     (lk_addr[4:3]),
    .hit_i        (hit),
    .hit_way_i    (hit_way),
    .data_err_i   (data_err),
    .tag_bad_w_i  (tag_bad_w),
    .par_data_i   (par_data),
    .par_tag_i    (par_tag),
    .tag_bad_way_i(tag_bad_way),
    .way_en_o     (way_en_q),
    .way_disable_o(way_disable),
    .alt_way_o    (alt_way)
  );

  assign way_disabled_o = ~way_en_q;

  // PLRU: a hit answered from the arrays, else a refill's line being validated.
  always_comb begin
    plru_upd = 1'b0;
    plru_upd_set = lk_set;
    plru_upd_way = hit_way;
    if (ans_ram) begin
      plru_upd = 1'b1;
    end else if (wr_valid && wr_ready && wr_last) begin
      plru_upd = 1'b1;
      plru_upd_set = wr_line[SetBits-1:0];
      plru_upd_way = wr_way;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Prefetch probe (ib_icache_prefetch): up to PfDepth next lines, as many as the buffers kept
  // free of demand misses
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PfDepth = (Cfg.IcacheFillBufs > 4) ? 3 :
                                    (Cfg.IcacheFillBufs > 1) ? Cfg.IcacheFillBufs - 1 : 0;

  logic pf_alloc;
  logic pf_alloc_user;

  ib_icache_prefetch #(
    .PfDepth(PfDepth)
  ) u_prefetch (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .demand_alloc_i  (demand_alloc),
    .lk_line_i       (lk_line),
    .lk_user_i       (lk_req_q.user),
    .pf_first_taken_i(buf_taken && buf_pf_first),
    .buf_line_i      (buf_line),
    .pf_pending_o    (pf_pending_q),
    .pf_line_o       (pf_line_q),
    .pf_read_i       (pf_read),
    .pf_cmp_o        (pf_cmp_q),
    .pf_cmp_line_o   (pf_cmp_line_q),
    .hit_i           (hit),
    .probe_buf_hit_i (probe_buf_hit),
    .alloc_pf_ready_i(alloc_pf_ready),
    .block_i         (demand_alloc || walk_active_q),
    .pf_alloc_o      (pf_alloc),
    .pf_alloc_user_o (pf_alloc_user),
    .maint_walk_i    (maint_walk)
  );

  assign probe_line = pf_cmp_line_q;

  always_comb begin
    alloc_valid = demand_alloc || pf_alloc;
    alloc_prefetch = !demand_alloc;
    alloc_line = demand_alloc ? lk_line : pf_cmp_line_q;
    alloc_blk = lk_addr[4:3];
    alloc_way = demand_alloc ? want_way : victim;
    alloc_user = demand_alloc ? lk_req_q.user : pf_alloc_user;
  end

  // ---------------------------------------------------------------------------------------------
  // Maintenance, tag walk and parity invalidation (ib_icache_walk)
  // ---------------------------------------------------------------------------------------------
  ib_icache_walk #(
    .Sets       (Sets),
    .Ways       (Ways),
    .maint_req_t(maint_req_t)
  ) u_walk (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .maint_req_valid_i   (maint_req_valid_i),
    .maint_req_i         (maint_req_i),
    .maint_req_ready_o   (maint_req_ready_o),
    .maint_done_o        (maint_done_o),
    .maint_abort_i       (maint_abort_i),
    .maint_resume_i      (maint_resume_i),
    .maint_stopped_o     (maint_stopped_o),
    .maint_walk_o        (maint_walk),
    .wr_pending_i        (wr_valid),
    .line_wr_i           (wr_valid && wr_ready),
    .line_wr_set_i       (wr_line[SetBits-1:0]),
    .discard_all_o       (discard_all),
    .discard_line_valid_o(discard_line_valid),
    .discard_line_o      (discard_line),
    .walk_active_o       (walk_active_q),
    .walk_set_o          (walk_set_q),
    .init_done_o         (init_done_q),
    .inval_req_i         (inval_req),
    .inval_req_set_i     (lk_set),
    .inval_req_way_i     (inval_req_way),
    .inval_valid_o       (inval_valid_q),
    .inval_set_o         (inval_set_q),
    .inval_way_o         (inval_way_q)
  );

  // ---------------------------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------------------------
  // Registered: the response leaves the cache from flops, one cycle after its answer (the
  // frontend's response FIFO is flushed in a kill cycle, so a response presented then, to a
  // request answered before the kill, is dropped there). An answer in a kill cycle is not sent.
  rsp_t rsp_d;
  logic rsp_valid_q;
  rsp_t rsp_q;

  always_comb begin
    rsp_d = '0;
    rsp_d.tag = lk_req_q.tag;
    if (ans_buf) begin
      rsp_d.data = buf_data;
      rsp_d.bus_err = buf_err;
    end else begin
      rsp_d.data = {sel_cw[1][31:0], sel_cw[0][31:0]};
      rsp_d.bus_err = ans_err ? 2'b11 : 2'b00;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= answered && !kill_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (answered) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

  // ---------------------------------------------------------------------------------------------
  // Error events (registered): parity first, else an AXI read error of a buffer
  // ---------------------------------------------------------------------------------------------
  err_event_t evt_d;

  assign axi_err_ready = 1'b1;

  always_comb begin
    evt_d = '0;
    if (par_evt) begin
      evt_d.corrected = !par_evt_uncorr;
      evt_d.uncorrected = par_evt_uncorr;
      evt_d.src = ERR_SRC_ICACHE;
      evt_d.addr = par_evt_addr;
      evt_d.syndrome = {5'd0, par_evt_uncorr, 1'b1};  // [1] the way is taken out of use
      evt_d.way = 2'(par_evt_way);
    end
  end

  // SLVERR and DECERR on a refill are logged by the instruction master's timeout unit in the
  // fault collector (doc/fault.rst), not here; the line-fill buffers' report is dropped.
  logic unused_axi_err;
  assign unused_axi_err = ^{axi_err_valid, axi_err_addr, axi_err_resp, axi_err_id};

  assign inj_wr_data = inject_data_i.armed && inject_data_i.on_write && wr_valid && wr_ready &&
                       inject_data_i.addr[31:3] == {wr_line, wr_blk};
  assign inj_wr_tag = inject_tag_i.armed && inject_tag_i.on_write && wr_valid && wr_ready &&
                      wr_last && inject_tag_i.addr[31:OffBits] == wr_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_event_o <= '0;
      inject_data_done_o <= 1'b0;
      inject_tag_done_o <= 1'b0;
    end else begin
      err_event_o <= evt_d;
      inject_data_done_o <= inj_wr_data || inj_rd_data;
      inject_tag_done_o <= inj_wr_tag || inj_rd_tag;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Registers: lookup and skid
  // ---------------------------------------------------------------------------------------------
  logic lk_free;
  assign lk_free = !lk_valid_q || answered;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      lk_fresh_q <= 1'b0;
      lk_miss_q <= 1'b0;
      sk_valid_q <= 1'b0;
    end else if (kill_i) begin
      lk_valid_q <= 1'b0;
      lk_fresh_q <= 1'b0;
      lk_miss_q <= 1'b0;
      sk_valid_q <= 1'b0;
    end else if (lk_free) begin
      lk_valid_q <= sk_valid_q || accept;
      lk_fresh_q <= !sk_valid_q && accept && !port_write;
      lk_miss_q <= 1'b0;
      sk_valid_q <= 1'b0;
    end else begin
      lk_fresh_q <= lk_reread;
      lk_miss_q <= want_alloc && !demand_alloc;
      if (accept) begin
        sk_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_free && sk_valid_q) begin
      lk_req_q <= sk_req_q;
    end else if (lk_free && accept) begin
      lk_req_q <= req_i;
    end
    if (!lk_free && accept) begin
      sk_req_q <= req_i;
    end
    if (want_alloc) begin
      lk_victim_q <= want_way;
    end
  end

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // Outstanding requests, for the handshake checks: accepted and not answered or killed.
  int unsigned outstanding_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= 0;
    end else if (kill_i) begin
      outstanding_q <= 0;
    end else begin
      outstanding_q <= outstanding_q + (accept ? 1 : 0) - (answered ? 1 : 0);
    end
  end
  // A response only for an outstanding request; at most two are outstanding.
  a_rsp_outstanding : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       answered |-> outstanding_q > 0);
  a_rsp_registered : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      answered && !kill_i |=> rsp_valid_o);
  a_outstanding_max : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       outstanding_q <= 2);
  a_lk_count : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                outstanding_q == 32'(lk_valid_q) + 32'(sk_valid_q));
  // The skid holds a request only behind a lookup.
  a_skid_behind : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   sk_valid_q |-> lk_valid_q);
  // Tags of a set are unique: no two ways hit.
  a_hit_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  (lk_cmp || pf_cmp_q) |-> $onehot0(hit_w));
  // The probe's array read and a fresh lookup never meet.
  a_probe_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   !(pf_cmp_q && lk_valid_q && lk_fresh_q));
  // One writer of the arrays a cycle; nothing reads while the arrays are written.
  a_write_alone : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                   port_write |-> !lk_reread && (!pf_read || pf_in_write));
  // A disabled way never hits.
  a_no_hit_disabled : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       (hit_w & ~way_en_q) == '0);
  // A refill is allocated into a way in use.
  a_alloc_way_en : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    alloc_valid && alloc_ready |-> way_en_q[alloc_way]);
  // verilog_format: on
`endif

endmodule
