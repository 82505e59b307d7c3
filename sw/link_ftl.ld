/* link_ftl.ld: programs for the ftl configuration (128 KiB ITCM, 128 KiB DTCM). */
MEMORY
{
  ITCM (rx) : ORIGIN = 0x10000000, LENGTH = 128K
  DTCM (rw) : ORIGIN = 0x20000000, LENGTH = 128K
  MEM (rwx) : ORIGIN = 0x80000000, LENGTH = 1024M
}
INCLUDE link_common.ld
