// dcache_wb_decerr.c: dcache_wb_err with the two write errors swapped (run by ib_test_fault
// with the windows of dv/dv.mk): DECERR on the write-back of a dirty line, SLVERR on the
// posted uncached store; the refill under a merged store is the same.
#define WB_SYN 3u      // DECERR on the write-back
#define POSTED_SYN 2u  // SLVERR on the posted store
#include "dcache_wb_err.c"
