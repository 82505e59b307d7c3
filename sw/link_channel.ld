/* link_channel.ld: programs for the channel configuration (8 KiB ITCM, 8 KiB DTCM). */
MEMORY
{
  ITCM (rx) : ORIGIN = 0x10000000, LENGTH = 8K
  DTCM (rw) : ORIGIN = 0x20000000, LENGTH = 8K
  MEM (rwx) : ORIGIN = 0x80000000, LENGTH = 1024M
}
INCLUDE link_common.ld
