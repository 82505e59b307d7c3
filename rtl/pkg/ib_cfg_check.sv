// ib_cfg_check: elaboration-time check of an ib_cfg_t configuration.
//
// Instantiated once in ib_top. No ports, no logic: every illegal field stops elaboration with
// $fatal and a message naming the field. Latency: none. Handshakes: none.
module ib_cfg_check #(
  parameter ib_pkg::ib_cfg_t Cfg = ib_pkg::IbCfgFtl
);
  import ib_pkg::*;

  // AXI
  if (Cfg.AxiDataWidth != 64 && Cfg.AxiDataWidth != 32) begin : g_bad_axi_data_width
    $fatal(1, "ib_cfg_t.AxiDataWidth must be 32 or 64, is %0d", Cfg.AxiDataWidth);
  end
  if (Cfg.AxiIdWidth < 1 || Cfg.AxiIdWidth > 8) begin : g_bad_axi_id_width
    $fatal(1, "ib_cfg_t.AxiIdWidth must be 1..8, is %0d", Cfg.AxiIdWidth);
  end
  if (Cfg.AxiMaxReads < 1 || Cfg.AxiMaxReads > (1 << Cfg.AxiIdWidth)) begin : g_bad_axi_reads
    $fatal(1, "ib_cfg_t.AxiMaxReads must be 1..2**AxiIdWidth, is %0d", Cfg.AxiMaxReads);
  end
  if (Cfg.IcacheFillBufs < 1 || Cfg.IcacheFillBufs > Cfg.AxiMaxReads) begin : g_bad_ic_fill_bufs
    $fatal(1, "ib_cfg_t.IcacheFillBufs must be 1..AxiMaxReads, is %0d", Cfg.IcacheFillBufs);
  end
  // TCMs
  localparam bit ItcmBytesOk = is_pow2(Cfg.ItcmBytes) && Cfg.ItcmBytes inside {[8192 : 1 << 24]};
  localparam bit DtcmBytesOk = is_pow2(Cfg.DtcmBytes) && Cfg.DtcmBytes inside {[8192 : 1 << 24]};
  if (!ItcmBytesOk) begin : g_bad_itcm_bytes
    $fatal(1, "ib_cfg_t.ItcmBytes must be a power of two, 8 KiB..16 MiB, is %0d", Cfg.ItcmBytes);
  end
  if (!DtcmBytesOk) begin : g_bad_dtcm_bytes
    $fatal(1, "ib_cfg_t.DtcmBytes must be a power of two, 8 KiB..16 MiB, is %0d", Cfg.DtcmBytes);
  end
  if (!is_pow2(Cfg.TcmBanks) || Cfg.TcmBanks < 2 || Cfg.TcmBanks > 8) begin : g_bad_tcm_banks
    $fatal(1, "ib_cfg_t.TcmBanks must be 2, 4 or 8, is %0d", Cfg.TcmBanks);
  end
  if (Cfg.TcmStarveLimit < 1 || Cfg.TcmStarveLimit > 3) begin : g_bad_tcm_starve
    $fatal(
      1, "ib_cfg_t.TcmStarveLimit must be 1..3 (core wait bound of 4), is %0d", Cfg.TcmStarveLimit
    );
  end
  // Caches
  if (!is_pow2(Cfg.IcacheBytes) || Cfg.IcacheBytes < 1024) begin : g_bad_icache_bytes
    $fatal(1, "ib_cfg_t.IcacheBytes must be a power of two >= 1 KiB, is %0d", Cfg.IcacheBytes);
  end
  if (!is_pow2(Cfg.IcacheWays) || Cfg.IcacheWays > 8) begin : g_bad_icache_ways
    $fatal(1, "ib_cfg_t.IcacheWays must be 1, 2, 4 or 8, is %0d", Cfg.IcacheWays);
  end
  if (Cfg.IcacheLineBytes != 32) begin : g_bad_icache_line
    $fatal(1, "ib_cfg_t.IcacheLineBytes must be 32, is %0d", Cfg.IcacheLineBytes);
  end
  if (!is_pow2(Cfg.DcacheBytes) || Cfg.DcacheBytes < 1024) begin : g_bad_dcache_bytes
    $fatal(1, "ib_cfg_t.DcacheBytes must be a power of two >= 1 KiB, is %0d", Cfg.DcacheBytes);
  end
  if (!is_pow2(Cfg.DcacheWays) || Cfg.DcacheWays > 8) begin : g_bad_dcache_ways
    $fatal(1, "ib_cfg_t.DcacheWays must be 1, 2, 4 or 8, is %0d", Cfg.DcacheWays);
  end
  if (Cfg.DcacheLineBytes != 32) begin : g_bad_dcache_line
    $fatal(1, "ib_cfg_t.DcacheLineBytes must be 32, is %0d", Cfg.DcacheLineBytes);
  end
  if (Cfg.DcacheMshrs < 1 || Cfg.DcacheMshrs > 2) begin : g_bad_dcache_mshrs
    $fatal(1, "ib_cfg_t.DcacheMshrs must be 1 or 2, is %0d", Cfg.DcacheMshrs);
  end
  if (Cfg.DcacheWbufEntries < 1 || Cfg.DcacheWbufEntries > 4) begin : g_bad_dcache_wbuf
    $fatal(1, "ib_cfg_t.DcacheWbufEntries must be 1..4, is %0d", Cfg.DcacheWbufEntries);
  end
  // Frontend
  localparam bit GshareOk = is_pow2(
    Cfg.GshareEntries
  ) && Cfg.GshareEntries inside {[16 : 1 << GhrMaxBits]};
  if (!GshareOk) begin : g_bad_gshare
    $fatal(
      1, "ib_cfg_t.GshareEntries must be a power of two, 16..65536, is %0d", Cfg.GshareEntries
    );
  end
  if (!is_pow2(Cfg.BtbEntries) || Cfg.BtbEntries < 4) begin : g_bad_btb_entries
    $fatal(1, "ib_cfg_t.BtbEntries must be a power of two >= 4, is %0d", Cfg.BtbEntries);
  end
  if (!is_pow2(Cfg.BtbWays) || Cfg.BtbWays > Cfg.BtbEntries) begin : g_bad_btb_ways
    $fatal(1, "ib_cfg_t.BtbWays must be a power of two <= BtbEntries, is %0d", Cfg.BtbWays);
  end
  if (Cfg.RasDepth < 1 || Cfg.RasDepth > (1 << RasPtrMaxBits)) begin : g_bad_ras
    $fatal(1, "ib_cfg_t.RasDepth must be 1..16, is %0d", Cfg.RasDepth);
  end
  if (Cfg.RealignHalfwords != 8) begin : g_bad_realign
    $fatal(1, "ib_cfg_t.RealignHalfwords must be 8, is %0d", Cfg.RealignHalfwords);
  end
  if (Cfg.IqDepth < 2 || Cfg.IqDepth > 16) begin : g_bad_iq
    $fatal(1, "ib_cfg_t.IqDepth must be 2..16, is %0d", Cfg.IqDepth);
  end
  // Execute
  if (!(Cfg.MulImpl inside {MulImplPipelined, MulImplIterative})) begin : g_bad_mul_impl
    $fatal(1, "ib_cfg_t.MulImpl must be 0 (pipelined) or 1 (iterative), is %0d", Cfg.MulImpl);
  end
  if (!(Cfg.DivImpl inside {DivImplRadix4, DivImplRadix2})) begin : g_bad_div_impl
    $fatal(1, "ib_cfg_t.DivImpl must be 0 (radix 4) or 1 (radix 2), is %0d", Cfg.DivImpl);
  end
  // Load-store unit
  if (Cfg.StoreBufDepth < 1 || Cfg.StoreBufDepth > 8) begin : g_bad_store_buf
    $fatal(1, "ib_cfg_t.StoreBufDepth must be 1..8, is %0d", Cfg.StoreBufDepth);
  end
  // Protection, interrupts, debug, faults
  if (!(Cfg.PmpRegions inside {0, 4, 8, 16})) begin : g_bad_pmp
    $fatal(1, "ib_cfg_t.PmpRegions must be 0, 4, 8 or 16, is %0d", Cfg.PmpRegions);
  end
  if (Cfg.IrqSources < 1 || Cfg.IrqSources > 64) begin : g_bad_irq_sources
    $fatal(1, "ib_cfg_t.IrqSources must be 1..64, is %0d", Cfg.IrqSources);
  end
  if (Cfg.IrqPrioBits < 1 || Cfg.IrqPrioBits > 8) begin : g_bad_irq_prio
    $fatal(1, "ib_cfg_t.IrqPrioBits must be 1..8, is %0d", Cfg.IrqPrioBits);
  end
  if (Cfg.DbgTriggers > 8) begin : g_bad_triggers
    $fatal(1, "ib_cfg_t.DbgTriggers must be 0..8, is %0d", Cfg.DbgTriggers);
  end
  if (Cfg.FaultLogEntries < 1 || Cfg.FaultLogEntries > 16) begin : g_bad_fault_log
    $fatal(1, "ib_cfg_t.FaultLogEntries must be 1..16, is %0d", Cfg.FaultLogEntries);
  end
  // Trace buffer: whole 256-word macros of the RAM wrapper, a 16-bit byte offset at most
  if (!is_pow2(
      Cfg.TraceBufBytes
    ) || Cfg.TraceBufBytes < 1024 || Cfg.TraceBufBytes > 65536) begin : g_bad_trace_buf
    $fatal(
      1, "ib_cfg_t.TraceBufBytes must be a power of two, 1 KiB..64 KiB, is %0d", Cfg.TraceBufBytes
    );
  end

endmodule
