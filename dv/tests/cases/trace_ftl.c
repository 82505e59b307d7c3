// trace_ftl.c: the FTL kernel (ftl_bench.c, unchanged) run with instruction trace on, for
// make bench (ib_test_trace +bench=trace, doc/trace.rst): circular buffer, a sync packet every
// 2**(4+4) packets. At the end the buffer (its last IB_TRACE_BUF_BYTES) is dumped for the
// decoder, which gives trace_bits_per_instr over the decoded part, and the drop counter is
// kept in ib_tr_drops (trace_overflow_drops).
#include "ib_trace.h"

#define main ftl_main
#include "ftl_bench.c"
#undef main

#define BUF_WORDS (IB_TRACE_BUF_BYTES / 4u)

uint32_t ib_tr_buf[BUF_WORDS];
volatile uint32_t ib_tr_words[1];
volatile uint32_t ib_tr_wp[1];
volatile uint32_t ib_tr_drops;

int main(void) {
  ib_trace_start(0, 4);
  const int r = ftl_main();
  if (ib_trace_stop() != 0) return 20;
  ib_tr_drops = *ib_trace_reg(IB_TRACE_TE_DROP_COUNT);
  ib_tr_wp[0] = *ib_trace_reg(IB_TRACE_RAM_WP_LOW);
  ib_tr_words[0] = ib_trace_dump(ib_tr_buf, BUF_WORDS);
  return r;
}
