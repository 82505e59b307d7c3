// ib_window_wdt: windowed watchdog counting wdt_clk_i cycles, with its crossings.
//
// Core domain: configuration writes, refreshes (key sequence decoded by the registers) and
// the events. Watchdog domain: the counter, the window check, bark and bite. Each direction
// crosses through an ib_sync_handshake; a word offered to a crossing is held in a register
// until taken, and later changes wait in a second register. Both sides of the crossings are
// reset by the core reset and by the watchdog reset together (each through ib_rst_sync), so
// a reset of either domain alone stops the watchdog and drops what was crossing; the core side
// then offers the present configuration again (doc/fault.rst, "Windowed watchdog").
// Latency: about two destination cycles per crossing. Handshakes: none at the ports;
// cfg_write_i and refresh_i are one-cycle pulses, event_o is one cycle per event.
module ib_window_wdt #(
  localparam int unsigned CntW = ib_fault_pkg::WdtBits
) (
  // ---------------------------------------------------------------- core domain
  input  logic                     clk_i,
  input  logic                     rst_ni,         // core reset
  input  ib_fault_pkg::wdt_cfg_t   cfg_i,          // register contents
  input  logic                     cfg_write_i,    // one of the registers was written
  input  logic                     refresh_i,      // a refresh (second key or wrong key)
  input  logic                     bad_key_i,      // with refresh_i: a wrong key
  output logic                     enabled_o,      // the watchdog domain runs (synchronized)
  output logic                     barked_o,       // bark sent since the last refresh
  output logic                     bitten_o,       // bite sent, counter stopped
  output logic                     cfg_busy_o,     // a configuration is crossing
  output ib_if_pkg::ib_err_event_t event_o,
  // ---------------------------------------------------------------- watchdog domain
  input  logic                     wdt_clk_i,      // 50 MHz
  input  logic                     wdt_rst_ni      // synchronized watchdog reset
);
  import ib_if_pkg::*;
  import ib_fault_pkg::*;

  // =============================================================================================
  // Resets: each side of the crossings is held while either domain is in reset
  // =============================================================================================
  logic core_side_rst_n;
  logic wdt_side_rst_n;

  ib_rst_sync u_core_side_rst (
    .clk_i (clk_i),
    .rst_ni(rst_ni && wdt_rst_ni),
    .rst_no(core_side_rst_n)
  );

  ib_rst_sync u_wdt_side_rst (
    .clk_i (wdt_clk_i),
    .rst_ni(wdt_rst_ni && rst_ni),
    .rst_no(wdt_side_rst_n)
  );

  // =============================================================================================
  // Core domain: configuration and refresh offers
  // =============================================================================================
  logic         cfg_dirty_q;       // a write is not yet offered (set out of reset)
  logic         cfg_offer_q;
  wdt_cfg_t     cfg_offer_data_q;
  logic         cfg_src_ready;
  logic         cfg_taken;

  assign cfg_taken = cfg_offer_q && cfg_src_ready;

  always_ff @(posedge clk_i or negedge core_side_rst_n) begin
    if (!core_side_rst_n) begin
      cfg_dirty_q <= 1'b1;
      cfg_offer_q <= 1'b0;
    end else begin
      if (!cfg_offer_q && cfg_dirty_q) begin
        cfg_offer_q <= 1'b1;
      end else if (cfg_taken) begin
        cfg_offer_q <= 1'b0;
      end
      if (cfg_write_i) begin
        cfg_dirty_q <= 1'b1;
      end else if (!cfg_offer_q) begin
        cfg_dirty_q <= 1'b0;
      end
    end
  end

  // The registers change in the cycle after the write, so the offer samples them one cycle
  // after the dirty bit was set.
  always_ff @(posedge clk_i) begin
    if (!cfg_offer_q && cfg_dirty_q) begin
      cfg_offer_data_q <= cfg_i;
    end
  end

  assign cfg_busy_o = cfg_dirty_q || cfg_offer_q || !cfg_src_ready;

  logic         ref_offer_q;
  wdt_refresh_t ref_offer_data_q;
  logic         ref_more_q;        // refreshes that came while one was offered
  logic         ref_more_bad_q;
  logic         ref_src_ready;
  logic         ref_taken;

  assign ref_taken = ref_offer_q && ref_src_ready;

  always_ff @(posedge clk_i or negedge core_side_rst_n) begin
    if (!core_side_rst_n) begin
      ref_offer_q <= 1'b0;
      ref_more_q <= 1'b0;
      ref_more_bad_q <= 1'b0;
      ref_offer_data_q <= '0;
    end else if (!ref_offer_q || ref_taken) begin
      ref_offer_q <= ref_more_q || refresh_i;
      ref_offer_data_q.bad_key <= (ref_more_q && ref_more_bad_q) || (refresh_i && bad_key_i);
      ref_more_q <= 1'b0;
      ref_more_bad_q <= 1'b0;
    end else if (refresh_i) begin
      ref_more_q <= 1'b1;
      ref_more_bad_q <= ref_more_bad_q || bad_key_i;
    end
  end

  // =============================================================================================
  // Crossings
  // =============================================================================================
  logic         wdt_cfg_valid;
  wdt_cfg_t     wdt_cfg_data;
  logic         wdt_ref_valid;
  wdt_refresh_t wdt_ref_data;
  logic         wdt_flt_offer_q;
  wdt_fault_t   wdt_flt_data_q;
  logic         wdt_flt_src_ready;
  logic         core_flt_valid;
  wdt_fault_t   core_flt_data;

  ib_sync_handshake #(
    .data_t(wdt_cfg_t)
  ) u_cfg_sync (
    .src_clk_i  (clk_i),
    .src_rst_ni (core_side_rst_n),
    .src_valid_i(cfg_offer_q),
    .src_ready_o(cfg_src_ready),
    .src_data_i (cfg_offer_data_q),
    .dst_clk_i  (wdt_clk_i),
    .dst_rst_ni (wdt_side_rst_n),
    .dst_valid_o(wdt_cfg_valid),
    .dst_ready_i(1'b1),
    .dst_data_o (wdt_cfg_data)
  );

  ib_sync_handshake #(
    .data_t(wdt_refresh_t)
  ) u_refresh_sync (
    .src_clk_i  (clk_i),
    .src_rst_ni (core_side_rst_n),
    .src_valid_i(ref_offer_q),
    .src_ready_o(ref_src_ready),
    .src_data_i (ref_offer_data_q),
    .dst_clk_i  (wdt_clk_i),
    .dst_rst_ni (wdt_side_rst_n),
    .dst_valid_o(wdt_ref_valid),
    .dst_ready_i(1'b1),
    .dst_data_o (wdt_ref_data)
  );

  ib_sync_handshake #(
    .data_t(wdt_fault_t)
  ) u_fault_sync (
    .src_clk_i  (wdt_clk_i),
    .src_rst_ni (wdt_side_rst_n),
    .src_valid_i(wdt_flt_offer_q),
    .src_ready_o(wdt_flt_src_ready),
    .src_data_i (wdt_flt_data_q),
    .dst_clk_i  (clk_i),
    .dst_rst_ni (core_side_rst_n),
    .dst_valid_o(core_flt_valid),
    .dst_ready_i(1'b1),
    .dst_data_o (core_flt_data)
  );

  // =============================================================================================
  // Watchdog domain: counter, window, bark and bite
  // =============================================================================================
  logic            wdt_en_q;
  logic [CntW-1:0] wdt_timeout_q;
  logic [CntW-1:0] wdt_window_q;
  logic [CntW-1:0] wdt_bark_q;
  logic [CntW-1:0] wdt_cnt_q;
  logic            wdt_barked_q;
  logic            wdt_bitten_q;
  logic            wdt_running;
  logic            wdt_refresh_ok;
  logic            wdt_early;
  logic            wdt_bad_key;
  logic            wdt_bite;
  logic            wdt_bark;
  logic            wdt_fault;
  logic [3:0]      wdt_fault_syn;
  logic            wdt_restart;

  // A configuration that turns the watchdog on, or off, restarts the counter and its state.
  assign wdt_restart = wdt_cfg_valid && (wdt_cfg_data.en != wdt_en_q);
  assign wdt_running = wdt_en_q && !wdt_bitten_q && !wdt_restart;
  assign wdt_bad_key = wdt_running && wdt_ref_valid && wdt_ref_data.bad_key;
  assign wdt_early = wdt_running && wdt_ref_valid && !wdt_ref_data.bad_key &&
                     (wdt_cnt_q < wdt_window_q);
  assign wdt_refresh_ok = wdt_running && wdt_ref_valid && !wdt_ref_data.bad_key && !wdt_early;
  // Same-cycle rule: a valid refresh in the cycle the counter reaches a threshold wins.
  assign wdt_bite = wdt_running && !wdt_refresh_ok && (wdt_cnt_q >= wdt_timeout_q);
  assign wdt_bark = wdt_running && !wdt_refresh_ok && !wdt_bite && !wdt_barked_q &&
                    (wdt_bark_q != '0) && (wdt_cnt_q >= wdt_bark_q);
  assign wdt_fault = wdt_bad_key || wdt_early || wdt_bite || wdt_bark;

  always_comb begin
    wdt_fault_syn = '0;
    wdt_fault_syn[WdtSynExpired] = wdt_bite || wdt_bark;
    wdt_fault_syn[WdtSynEarly] = wdt_early;
    wdt_fault_syn[WdtSynBadKey] = wdt_bad_key;
    wdt_fault_syn[WdtSynBite] = wdt_bite;
  end

  always_ff @(posedge wdt_clk_i or negedge wdt_side_rst_n) begin
    if (!wdt_side_rst_n) begin
      wdt_en_q <= 1'b0;
      wdt_timeout_q <= WdtTimeoutReset;
      wdt_window_q <= '0;
      wdt_bark_q <= '0;
    end else if (wdt_cfg_valid) begin
      wdt_en_q <= wdt_cfg_data.en;
      wdt_timeout_q <= wdt_cfg_data.timeout;
      wdt_window_q <= wdt_cfg_data.window;
      wdt_bark_q <= wdt_cfg_data.bark;
    end
  end

  // Only a valid refresh restarts the counter: an early refresh or a wrong key is reported and
  // leaves it running toward the bite.
  always_ff @(posedge wdt_clk_i or negedge wdt_side_rst_n) begin
    if (!wdt_side_rst_n) begin
      wdt_cnt_q <= '0;
    end else if (!wdt_en_q || wdt_restart || wdt_refresh_ok) begin
      wdt_cnt_q <= '0;
    end else if (wdt_running && !wdt_bite && (wdt_cnt_q != '1)) begin
      wdt_cnt_q <= wdt_cnt_q + CntW'(1);
    end
  end

  always_ff @(posedge wdt_clk_i or negedge wdt_side_rst_n) begin
    if (!wdt_side_rst_n) begin
      wdt_barked_q <= 1'b0;
      wdt_bitten_q <= 1'b0;
    end else if (!wdt_en_q || wdt_restart) begin
      wdt_barked_q <= 1'b0;
      wdt_bitten_q <= 1'b0;
    end else begin
      if (wdt_refresh_ok) begin
        wdt_barked_q <= 1'b0;
      end else if (wdt_bark) begin
        wdt_barked_q <= 1'b1;
      end
      if (wdt_bite) wdt_bitten_q <= 1'b1;
    end
  end

  // Fault offer toward the core domain; faults while one is offered merge into the next one.
  logic       wdt_flt_more_q;
  logic [3:0] wdt_flt_more_syn_q;

  always_ff @(posedge wdt_clk_i or negedge wdt_side_rst_n) begin
    if (!wdt_side_rst_n) begin
      wdt_flt_offer_q <= 1'b0;
      wdt_flt_data_q <= '0;
      wdt_flt_more_q <= 1'b0;
      wdt_flt_more_syn_q <= '0;
    end else if (!wdt_flt_offer_q || wdt_flt_src_ready) begin
      wdt_flt_offer_q <= wdt_flt_more_q || wdt_fault;
      wdt_flt_data_q.syndrome <= wdt_flt_more_syn_q | (wdt_fault ? wdt_fault_syn : 4'b0);
      wdt_flt_more_q <= 1'b0;
      wdt_flt_more_syn_q <= '0;
    end else if (wdt_fault) begin
      wdt_flt_more_q <= 1'b1;
      wdt_flt_more_syn_q <= wdt_flt_more_syn_q | wdt_fault_syn;
    end
  end

  // =============================================================================================
  // Core domain: status and events
  // =============================================================================================
  logic [2:0] status_sync;

  ib_sync_2ff #(
    .Width(3)
  ) u_status_sync (
    .clk_i (clk_i),
    .rst_ni(core_side_rst_n),
    .d_i   ({wdt_bitten_q, wdt_barked_q, wdt_en_q}),
    .q_o   (status_sync)
  );

  assign enabled_o = status_sync[0];
  assign barked_o = status_sync[1];
  assign bitten_o = status_sync[2];

  ib_err_event_t event_q;

  always_ff @(posedge clk_i or negedge core_side_rst_n) begin
    if (!core_side_rst_n) begin
      event_q <= '0;
    end else begin
      event_q <= '0;
      if (core_flt_valid) begin
        event_q.fatal <= core_flt_data.syndrome[WdtSynBite];
        event_q.uncorrected <= !core_flt_data.syndrome[WdtSynBite];
        event_q.src <= ERR_SRC_WINDOW_WDT;
        event_q.syndrome <= {3'b000, core_flt_data.syndrome};
      end
    end
  end

  assign event_o = event_q;

`ifndef SYNTHESIS
  // verilog_format: off  (keeps the assertions laid out by hand)
  // Offers into the crossings are held and stable until taken.
  a_cfg_offer_stable : assert property (@(posedge clk_i) disable iff (!core_side_rst_n)
                                        cfg_offer_q && !cfg_src_ready |=>
                                        cfg_offer_q && $stable(cfg_offer_data_q));
  a_ref_offer_stable : assert property (@(posedge clk_i) disable iff (!core_side_rst_n)
                                        ref_offer_q && !ref_src_ready |=>
                                        ref_offer_q && $stable(ref_offer_data_q));
  a_flt_offer_stable : assert property (@(posedge wdt_clk_i) disable iff (!wdt_side_rst_n)
                                        wdt_flt_offer_q && !wdt_flt_src_ready |=>
                                        wdt_flt_offer_q && $stable(wdt_flt_data_q));
  // One fault kind at most from a refresh.
  a_refresh_kind : assert property (@(posedge wdt_clk_i) disable iff (!wdt_side_rst_n)
                                    $onehot0({wdt_refresh_ok, wdt_early, wdt_bad_key}));
  // After a bite the counter stands still until the watchdog is turned off or reset.
  a_bite_stops : assert property (@(posedge wdt_clk_i) disable iff (!wdt_side_rst_n)
                                  wdt_bitten_q && wdt_en_q && !wdt_cfg_valid |=>
                                  $stable(wdt_cnt_q));
  // verilog_format: on
`endif

endmodule
