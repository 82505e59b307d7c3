// ib_icache: set-associative instruction cache, 32-byte lines, tree pseudo-LRU, parity.
//
// Lookup: a request accepted in cycle t reads the tag and data arrays of every way in t
// (F1); in t+1 (F2) the tags are compared, the way selected and a hit answers the 64-bit
// block, as the ITCM does. Requests are answered in order, one a cycle, with the request's
// tag and no response ready (the frontend holds a free slot for every response). A miss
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
// Tags are cleared by a walk after reset and by invalidate maintenance (maint_req_*);
// maint_done_o pulses at its end. ITCM fetches never reach this unit and never wait for it.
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
  localparam int unsigned DataAddrBits = SetBits + 2;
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

  function automatic tag_cw_t tag_cw(logic valid, tag_t tag);
    return {^{valid, tag}, valid, tag};
  endfunction

  function automatic data_cw_t data_cw(logic [31:0] word);
    return {^word[31:16], ^word[15:0], word};
  endfunction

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
  assign unused_addr = ^{lk_addr[2:0], req_i.addr[2:0], maint_req_i.addr[OffBits-1:0]};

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
  set_t        walk_last_q;
  logic        walk_maint_q;
  logic        init_done_q;
  logic        inval_valid_q;
  set_t        inval_set_q;
  way_t        inval_way_q;
  logic        pf_pending_q;
  line_t       pf_line_q;
  logic        pf_user_q;
  logic        pf_cmp_q;         // the tag arrays hold the probe's read
  line_t       pf_cmp_line_q;
  logic        pf_cmp_user_q;
  logic [1:0]  pf_left_q;        // lines still to probe after the pending one
  logic [1:0]  pf_cmp_left_q;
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

  logic [Ways-1:0] tag_req;
  logic            tag_we;
  set_t            tag_addr;
  tag_cw_t         tag_wdata;
  logic [Ways-1:0] data_req;
  logic            data_we;
  logic [DataAddrBits-1:0] data_addr;
  data_cw_t [1:0]  data_wdata;
  tag_cw_t [Ways-1:0] tag_rdata;
  data_cw_t [Ways-1:0][1:0] data_rdata;
  logic            inj_wr_data;
  logic            inj_wr_tag;

  always_comb begin
    tag_req = '0;
    tag_we = 1'b0;
    tag_addr = lk_set;
    tag_wdata = tag_cw(1'b0, '0);
    data_req = '0;
    data_we = 1'b0;
    data_addr = {lk_set, lk_addr[4:3]};
    data_wdata[0] = data_cw(wr_data[31:0]);
    data_wdata[1] = data_cw(wr_data[63:32]);
    if (inj_wr_data) begin
      if (inject_data_i.addr[2]) begin
        data_wdata[1] = data_wdata[1] ^ inject_data_i.mask[DataCwBits-1:0];
      end else begin
        data_wdata[0] = data_wdata[0] ^ inject_data_i.mask[DataCwBits-1:0];
      end
    end
    if (walk_active_q) begin
      tag_req = '1;
      tag_we = 1'b1;
      tag_addr = walk_set_q;
    end else if (inval_valid_q) begin
      tag_req[inval_way_q] = 1'b1;
      tag_we = 1'b1;
      tag_addr = inval_set_q;
    end else if (wr_valid) begin
      data_req[wr_way] = 1'b1;
      data_we = 1'b1;
      data_addr = {wr_line[SetBits-1:0], wr_blk};
      tag_req[wr_way] = wr_last;
      tag_we = wr_last;
      tag_addr = wr_line[SetBits-1:0];
      if (pf_read) begin
        tag_req = '1;
        tag_addr = pf_line_q[SetBits-1:0];
      end
      tag_wdata = tag_cw(1'b1, wr_line[LineBits-1-:TagBits]);
      if (inj_wr_tag) begin
        tag_wdata = tag_wdata ^ inject_tag_i.mask[TagCwBits-1:0];
      end
    end else if (lk_reread) begin
      tag_req = '1;
      data_req = '1;
    end else if (accept) begin
      tag_req = '1;
      data_req = '1;
      tag_addr = req_i.addr[OffBits+:SetBits];
      data_addr = {req_i.addr[OffBits+:SetBits], req_i.addr[4:3]};
    end else if (pf_read) begin
      tag_req = '1;
      tag_addr = pf_line_q[SetBits-1:0];
    end
  end

  ib_icache_arrays #(
    .Ways     (Ways),
    .Sets     (Sets),
    .TagCwBits(TagCwBits)
  ) u_arrays (
    .clk_i       (clk_i),
    .tag_req_i   (tag_req),
    .tag_we_i    (tag_we),
    .tag_addr_i  (tag_addr),
    .tag_wdata_i (tag_wdata),
    .tag_rdata_o (tag_rdata),
    .data_req_i  (data_req),
    .data_we_i   (data_we),
    .data_addr_i (data_addr),
    .data_wdata_i(data_wdata),
    .data_rdata_o(data_rdata)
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
  logic  par_repeat;         // on the entry its way recorded last: a stuck bit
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
          par_evt_addr = {lk_addr[31:3], !good_lo, 2'b00};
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

  // ---------------------------------------------------------------------------------------------
  // Repeated parity errors: each way records the entry of its last error (a tag of a set, or a
  // data block of a set) until a clean read of that entry. An error on the recorded entry
  // again, after the invalidation and refill that followed the first, is a stuck bit: the way
  // is taken out of use, unless it is the last one in use (its errors are then refetched as
  // before). Lookups that a kill drops in their cycle neither record nor disable.
  // ---------------------------------------------------------------------------------------------
  logic [Ways-1:0] rec_valid_q;
  logic [Ways-1:0] rec_tag_q;        // the entry is the way's tag, else a data block
  set_t            rec_set_q[Ways];
  logic [1:0]      rec_blk_q[Ways];
  logic            par_any;
  way_t            fail_way;
  logic [Ways-1:0] rec_clear;
  logic            multi_en;         // more than one way in use

  assign par_any = (par_data || par_tag) && !kill_i;
  assign fail_way = par_data ? hit_way : tag_bad_way;
  assign par_repeat = rec_valid_q[fail_way] && rec_tag_q[fail_way] == par_tag &&
                      rec_set_q[fail_way] == lk_set &&
                      (par_tag || rec_blk_q[fail_way] == lk_addr[4:3]);
  assign multi_en = (way_en_q & (way_en_q - 1'b1)) != '0;
  assign way_disable = (par_data || par_tag) && !kill_i && par_repeat && multi_en;

  always_comb begin
    alt_way = '0;
    for (int w = Ways - 1; w >= 0; w--) begin
      if (way_en_q[w] && way_t'(w) != fail_way) begin
        alt_way = way_t'(w);
      end
    end
  end

  // A clean read of a recorded entry: the way's tag parity holds in a lookup of its set, or the
  // way hits the recorded block without a data error.
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      rec_clear[w] = lk_cmp && rec_valid_q[w] && rec_set_q[w] == lk_set &&
                     (rec_tag_q[w] ? !tag_bad_w[w] :
                      hit && !data_err && hit_way == way_t'(w) &&
                      rec_blk_q[w] == lk_addr[4:3]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q <= '0;
      way_en_q <= '1;
    end else begin
      for (int w = 0; w < Ways; w++) begin
        if (par_any && fail_way == way_t'(w)) begin
          rec_valid_q[w] <= !way_disable;
        end else if (rec_clear[w]) begin
          rec_valid_q[w] <= 1'b0;
        end
      end
      if (way_disable) begin
        way_en_q[fail_way] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int w = 0; w < Ways; w++) begin
      if (par_any && fail_way == way_t'(w)) begin
        rec_tag_q[w] <= par_tag;
        rec_set_q[w] <= lk_set;
        rec_blk_q[w] <= lk_addr[4:3];
      end
    end
  end

  assign way_disabled_o = ~way_en_q;
  assign demand_alloc = want_alloc && alloc_ready && !kill_i;
  assign buf_taken = ans_buf && !kill_i;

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
  // Prefetch probe: after a demand miss, and after the first use of a prefetched line, the
  // next lines (up to PfDepth, as many as the buffers kept free of demand misses) are probed
  // one after the other; a line that neither the arrays nor a buffer hold is prefetched. The
  // chain stops at a 4 KiB boundary (the page, and the granule within which software places
  // PMP regions for code), at the end of the Memory region, or when no buffer is free.
  // ---------------------------------------------------------------------------------------------
  localparam int unsigned PageLineBits = 12 - OffBits;
  localparam int unsigned PfDepth = (Cfg.AxiMaxReads > 4) ? 3 :
                                    (Cfg.AxiMaxReads > 1) ? Cfg.AxiMaxReads - 1 : 0;

  logic  pf_trigger;
  line_t pf_trigger_line;
  logic  pf_alloc;
  logic  pf_continue;
  line_t pf_next_line;

  always_comb begin
    pf_trigger = 1'b0;
    pf_trigger_line = lk_line + line_t'(1);
    if (demand_alloc) begin
      pf_trigger = 1'b1;
    end else if (buf_taken && buf_pf_first) begin
      pf_trigger = 1'b1;
      pf_trigger_line = buf_line + line_t'(1);
    end
    if (!in_mem(
        {pf_trigger_line, {OffBits{1'b0}}}
      ) || pf_trigger_line[PageLineBits-1:0] == '0 || PfDepth == 0) begin
      pf_trigger = 1'b0;
    end
  end

  assign probe_line = pf_cmp_line_q;
  assign pf_alloc = pf_cmp_q && !hit && !probe_buf_hit && alloc_pf_ready && !demand_alloc &&
                    !walk_active_q;
  assign pf_next_line = pf_cmp_line_q + line_t'(1);
  assign pf_continue = pf_cmp_q && pf_cmp_left_q != '0 && (hit || probe_buf_hit || pf_alloc) &&
                       in_mem({pf_next_line, {OffBits{1'b0}}}) &&
                       pf_next_line[PageLineBits-1:0] != '0;

  always_comb begin
    alloc_valid = demand_alloc || pf_alloc;
    alloc_prefetch = !demand_alloc;
    alloc_line = demand_alloc ? lk_line : pf_cmp_line_q;
    alloc_blk = lk_addr[4:3];
    alloc_way = demand_alloc ? want_way : victim;
    alloc_user = demand_alloc ? lk_req_q.user : pf_cmp_user_q;
  end

  // ---------------------------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------------------------
  logic maint_accept;
  logic maint_walk;
  logic maint_done_q;

  assign maint_req_ready_o = init_done_q && !walk_active_q;
  assign maint_accept = maint_req_valid_i && maint_req_ready_o;
  assign maint_walk = maint_accept && maint_req_i.op != MAINT_CLEAN;
  assign discard_all = maint_walk && maint_req_i.all;
  assign discard_line_valid = maint_walk && !maint_req_i.all;
  assign discard_line = maint_req_i.addr[31:OffBits];
  assign maint_done_o = maint_done_q;

  // ---------------------------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------------------------
  always_comb begin
    rsp_o = '0;
    rsp_o.tag = lk_req_q.tag;
    if (ans_buf) begin
      rsp_o.data = buf_data;
      rsp_o.bus_err = buf_err;
    end else begin
      rsp_o.data = {sel_cw[1][31:0], sel_cw[0][31:0]};
      rsp_o.bus_err = ans_err ? 2'b11 : 2'b00;
    end
  end

  // A request answered in the cycle of a kill is dropped with it: no response.
  assign rsp_valid_o = answered && !kill_i;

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

  // ---------------------------------------------------------------------------------------------
  // Registers: walk, invalidation, retry line, probe, maintenance
  // ---------------------------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b1;   // the tag walk after reset
      walk_set_q <= '0;
      walk_last_q <= set_t'(Sets - 1);
      walk_maint_q <= 1'b0;
      init_done_q <= 1'b0;
      maint_done_q <= 1'b0;
    end else begin
      maint_done_q <= 1'b0;
      if (walk_active_q) begin
        walk_set_q <= walk_set_q + set_t'(1);
        if (walk_set_q == walk_last_q) begin
          walk_active_q <= 1'b0;
          walk_maint_q <= 1'b0;
          init_done_q <= 1'b1;
          maint_done_q <= walk_maint_q;
        end
      end else if (maint_walk) begin
        walk_active_q <= 1'b1;
        walk_maint_q <= 1'b1;
        walk_set_q <= maint_req_i.all ? '0 : maint_req_i.addr[OffBits+:SetBits];
        walk_last_q <= maint_req_i.all ? set_t'(Sets - 1) : maint_req_i.addr[OffBits+:SetBits];
      end else if (maint_accept) begin
        maint_done_q <= 1'b1;  // clean: an I-cache holds no dirty data
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_valid_q <= 1'b0;
      pf_pending_q <= 1'b0;
      pf_cmp_q <= 1'b0;
    end else begin
      // Held while a walk owns the port (a walk accepted in the cycle of the error starts
      // first); the invalidation is written after it.
      inval_valid_q <= inval_req || (inval_valid_q && walk_active_q);
      if (pf_trigger || pf_continue) begin
        pf_pending_q <= 1'b1;
      end else if (pf_read || maint_walk) begin
        pf_pending_q <= 1'b0;
      end
      pf_cmp_q <= pf_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (inval_req) begin
      inval_set_q <= lk_set;
      inval_way_q <= inval_req_way;
    end
    if (pf_trigger) begin
      pf_line_q <= pf_trigger_line;
      pf_user_q <= lk_req_q.user;
      pf_left_q <= 2'(PfDepth - 1);
    end else if (pf_continue) begin
      pf_line_q <= pf_next_line;
      pf_user_q <= pf_cmp_user_q;
      pf_left_q <= pf_cmp_left_q - 2'd1;
    end
    if (pf_read) begin
      pf_cmp_line_q <= pf_line_q;
      pf_cmp_user_q <= pf_user_q;
      pf_cmp_left_q <= pf_left_q;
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
                                       rsp_valid_o |-> outstanding_q > 0);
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
  // Maintenance handshake: done follows an accepted request.
  a_done_after_req : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                      maint_done_q |-> $past(walk_active_q && walk_maint_q) ||
                                                       $past(maint_accept));
  // A parity invalidation is never overwritten before it is written.
  a_inval_kept : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                  inval_req |-> !(inval_valid_q && walk_active_q));
  // At least one way stays in use; a disabled way never hits.
  a_way_in_use : assert property (@(posedge clk_i) disable iff (!rst_ni) way_en_q != '0);
  a_no_hit_disabled : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                       (hit_w & ~way_en_q) == '0);
  // A refill is allocated into a way in use.
  a_alloc_way_en : assert property (@(posedge clk_i) disable iff (!rst_ni)
                                    alloc_valid && alloc_ready |-> way_en_q[alloc_way]);
  // verilog_format: on
`endif

endmodule
