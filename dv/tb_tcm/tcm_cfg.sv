// tcm_cfg: knobs of one TCM testbench run (traffic mix, windows, back-pressure, errors).
//
// Tests set these before the environment starts; agents read them every cycle, so a test
// may change them between phases.
class tcm_cfg;
  // Address windows used by the traffic, from the base of each TCM
  int unsigned win_bytes = 2048;
  // AXI master
  bit          axi_enable = 1;
  int unsigned axi_write_pct = 50;     // share of write bursts
  int unsigned axi_max_wr = 4;         // write bursts in flight
  int unsigned axi_max_rd = 4;         // read bursts in flight
  int unsigned axi_gap_pct = 20;       // AW/W/AR cycles without a valid
  int unsigned axi_rready_pct = 70;    // R back-pressure
  int unsigned axi_bready_pct = 70;    // B back-pressure
  int unsigned axi_itcm_pct = 40;      // bursts into ITCM (the rest DTCM or outside)
  int unsigned axi_outside_pct = 5;    // bursts outside both TCMs (DECERR)
  int unsigned axi_bad_pct = 5;        // FIXED, reserved or illegal WRAP bursts (error)
  int unsigned axi_wrap_pct = 25;      // legal WRAP bursts
  int unsigned axi_narrow_pct = 30;    // beats narrower than the bus
  int unsigned axi_max_len = 15;       // longest INCR burst, beats - 1
  int unsigned axi_strb_pct = 30;      // beats with random (partial) strobes
  bit          axi_full_rate = 0;      // no valid gaps, ready always, full-width INCR writes
  bit          dma_itcm = 0;           // full-rate writes go to ITCM (else DTCM)
  // Core data ports and fetch port
  bit          core_enable[2] = '{1, 1};
  int unsigned core_req_pct = 50;
  int unsigned core_write_pct = 40;
  int unsigned core_partial_pct = 40;  // writes with a partial byte enable
  int unsigned core_lock_pct = 0;      // reads that are the locked read of an AMO
  int unsigned core_spec_pct = 0;      // reads that may be withdrawn after a refusal
  bit          fetch_enable = 1;
  int unsigned fetch_req_pct = 50;
  // Error injection
  int unsigned inject_pct = 0;         // chance per cycle of an injection
  int unsigned inject_double_pct = 40; // share of double-bit errors
endclass
