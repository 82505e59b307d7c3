// reset_tcm_stores.c: the core side of the warm resets at random phases (ib_test_tcm_reset):
// passes of word, halfword and byte stores into a buffer in ITCM (through the ITCM data port)
// and one in DTCM, consecutive stores in different banks, with loads of both between them,
// so that the store buffer drains into both TCMs, partial stores by read-modify-write, in most
// cycles. The test bench resets the core in the middle of it and restarts it from its reset
// vector; .bss (the DTCM buffer) is zeroed again by the start-up code, the ITCM buffer and
// tcm_passes keep what they hold. The bench lowers tcm_passes through the slave port before
// the last run, which then ends; every load is checked by the reference model, the sum of
// each pass by the program (code 2).
#include <stdint.h>

#include "ib_drv.h"

#define WORDS 256u

__attribute__((section(".itcm_data"))) static volatile uint32_t itcm_buf[WORDS];
static volatile uint32_t dtcm_buf[WORDS];
volatile uint32_t tcm_passes = 0xFFFFFFFFu;

int main(void) {
  for (uint32_t p = 0; p < tcm_passes; p++) {
    uint32_t sum = 0;
    uint32_t want = 0;
    for (uint32_t i = 0; i < WORDS; i++) {
      uint32_t v = (p * 0x9E3779B9u) ^ (i * 0x85EBCA6Bu);
      volatile uint16_t *ih = (volatile uint16_t *)&itcm_buf[i];
      volatile uint8_t *db = (volatile uint8_t *)&dtcm_buf[i];
      itcm_buf[i] = v;
      dtcm_buf[i] = ~v;
      ih[(i >> 1) & 1u] = (uint16_t)(v >> 7);
      db[i & 3u] = (uint8_t)(v >> 13);
      uint32_t iv = v;
      uint32_t dv = ~v;
      uint32_t hs = ((i >> 1) & 1u) * 16u;
      uint32_t bs = (i & 3u) * 8u;
      iv = (iv & ~(0xFFFFu << hs)) | (((v >> 7) & 0xFFFFu) << hs);
      dv = (dv & ~(0xFFu << bs)) | (((v >> 13) & 0xFFu) << bs);
      want += iv + dv;
      sum += itcm_buf[i] + dtcm_buf[i];
    }
    if (sum != want) return 2;
  }
  return 0;
}
