// fault_campaign.h: the fault campaign's kinds, regions, limits, expected-entry record and
// the mailbox operations it adds to fault_mailbox.h (dv/env/ib_test_fault.sv).
#ifndef FAULT_CAMPAIGN_H
#define FAULT_CAMPAIGN_H

#include "fault_mailbox.h"

#define MB_OP_AXI_READ 3u  // ib_test_ecc: ARG0 address, ARG1 RRESP, ARG2 word (host read)
#define MB_OP_SEED 22u
#define MB_OP_REPORT 23u
#define MB_OP_FAULTS 25u       // RESULT = +campaign_faults
#define MB_OP_CODE_SYN 26u     // ARG0 INJ_MEM_BITS, ARG1 TWO: RESULT = syndrome of those bits
#define MB_OP_PIN_ID 27u       // ARG0 address, ARG1 write: RESULT = ID of its last AR (AW)
#define MB_OP_REPORT_MORE 28u  // ARG0 extra entries, ARG1 missing, ARG2 lost uncorrected/fatal
#define MB_OP_ICACHE 29u       // RESULT = 1 with +campaign_icache: the I-cache kinds are drawn

// Fault kinds
#define KIND_DTCM_1 0u
#define KIND_DTCM_2 1u
#define KIND_ITCM_1 2u
#define KIND_ITCM_2 3u
#define KIND_DCACHE_1 4u
#define KIND_DCACHE_2 5u
#define KIND_DCACHE_TAG 6u
#define KIND_AXI_RD_SLVERR 7u
#define KIND_AXI_RD_DECERR 8u
#define KIND_AXI_RD_NO_RESPONSE 9u
#define KIND_AXI_RD_AGENT_SLVERR 10u
#define KIND_AXI_RD_AGENT_DECERR 11u
#define KIND_AXI_WR_SLVERR 12u
#define KIND_AXI_WR_DECERR 13u
#define KIND_AXI_WR_NO_RESPONSE 14u
#define KIND_AXI_WR_AGENT_SLVERR 15u
#define KIND_AXI_WR_AGENT_DECERR 16u
#define KIND_WDT_BARK 17u
#define KIND_WDT_BAD_KEY 18u
#define KIND_PP_LD_ERROR 19u
#define KIND_PP_LD_TIMEOUT 20u
#define KIND_PP_ERR_WORD_LD 21u
#define KIND_PP_ERR_WORD_ST 22u
#define KIND_DTCM_AXI_1 23u
#define KIND_DTCM_AXI_2 24u
#define KIND_ITCM_AXI_1 25u
#define KIND_ITCM_AXI_2 26u
#define KIND_ICACHE_DATA 27u
#define KIND_ICACHE_TAG 28u
#define KINDS 29u
#define KINDS_NO_ICACHE 27u
// One retire-watchdog expiry per RWDT_SHARE faults, after the others.
#define RWDT_SHARE 40u

// Regions of the plain accesses
#define REGION_DTCM 0u
#define REGION_ITCM 1u
#define REGION_MEM 2u
#define REGION_UNC 3u
#define REGION_PP 4u
#define REGIONS 5u
#define WORDS 32u
#define MEM_BASE (0x80000000u + 0x4000u)
#define MEM_CLEAN_BASE (0x80000000u + 0x6000u)  // lines only read (tag faults)
#define CLEAN_LINES 8u
#define LINE_BYTES 32u
#define LINE_MASK (~(LINE_BYTES - 1u))
#define UNC_BASE (UNCACHED_BASE + 0x8000u)
#define PP_BASE (PERIPH_SLOW_BASE + 0x100u)

// Limits and waits (core cycles, windowed-watchdog ticks)
#define ACCESSES_MAX 6u
#define AXI_LIMIT 64u
#define PP_LIMIT 32u
#define RWDT_LIMIT 40u
#define RWDT_LATENCY 120u
#define RWDT_AXI_LIMIT 1024u
#define WDT_TIMEOUT_TICKS 0xFFFFFFu
#define WDT_BARK_TICKS 16u
#define WAIT_POLLS 400u
#define SETTLE_CYCLES 60u
#define DRAIN_CYCLES 40u
#define REFILL_CYCLES 400u  // a line refill (and the I-cache's prefetch) at the agents' latency
#define LOG_READ_MAX 16u
#define EXPECT_MAX 4u
#define CODE_BITS 39u  // a D-cache data codeword
#define TAG_BITS 19u   // a cache tag's bits in ftl (21 in channel)
#define ICACHE_WORD_BITS 34u  // an I-cache data word and its two parity bits

// Fields of the expected entries (doc/fault.rst, "Event sources"; doc/dcache.rst)
#define RESP_SLVERR 2u
#define RESP_DECERR 3u
#define AXI_SYN_INJECTED IB_FAULT_AXI_SYN_INJECTED
#define AXI_SYN_NOT_SENT IB_FAULT_AXI_SYN_NO_ADDR
#define PP_SYN_TIMEOUT 1u
#define PP_SYN_ERROR 2u
#define PP_SYN_INJECTED (1u << 2)
#define PP_SYN_WRITE (1u << 3)
#define BE_WORD 0xFu
#define ID_UNC_LOAD 2u   // the D-cache's uncached-load ID
#define ID_UNC_STORE 8u  // the D-cache's posted-store ID
// The D-cache's way is not known to the program.
#define INFO_NO_WAY (INFO_ALL & ~(0x3u << 4))

typedef struct {
  uint32_t info;
  uint32_t mask;  // compared bits of LOG_INFO
  uint32_t addr;
  uint32_t addr_mask;
  uint32_t seen;
} expect_t;

#endif  // FAULT_CAMPAIGN_H
