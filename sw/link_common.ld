/* link_common.ld: section placement shared by the configurations' linker scripts.
 * .text, .rodata and .itcm_data in ITCM; .tohost, .data, .bss and the stack in DTCM; the top
 * IB_DMA_BUFFER_BYTES (1 KiB) of DTCM is left free for host DMA (.dma_buffer); .mem_text
 * (code and data that a program keeps in Memory, fetched through the I-cache) at the Memory
 * base. The host loads every loadable section in place; nothing is copied at start-up. */
OUTPUT_ARCH(riscv)
ENTRY(_start)

__dma_buffer_bytes = 0x400;
__stack_min_bytes = 0x400;

SECTIONS
{
  .text : {
    KEEP(*(.text.init))
    *(.text .text.*)
  } > ITCM

  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ITCM

  /* Data that a program keeps in ITCM and writes through the ITCM data port. */
  .itcm_data : {
    . = ALIGN(8);
    *(.itcm_data .itcm_data.*)
  } > ITCM

  /* Code and data in the cacheable Memory region, loaded into the AXI memory image. */
  .mem_text : {
    KEEP(*(.mem_text .mem_text.*))
  } > MEM

  .tohost : {
    KEEP(*(.tohost))
  } > DTCM

  .data : {
    . = ALIGN(8);
    *(.data .data.*)
    . = ALIGN(8);
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
    . = ALIGN(8);
  } > DTCM

  .tdata : {
    __tls_base = .;
    *(.tdata .tdata.*)
    . = ALIGN(8);
  } > DTCM

  .tbss (NOLOAD) : {
    *(.tbss .tbss.*)
    . = ALIGN(8);
  } > DTCM

  .tbss_space (NOLOAD) : {
    . = . + SIZEOF(.tbss);
  } > DTCM

  .bss (NOLOAD) : {
    . = ALIGN(4);
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(4);
    __bss_end = .;
  } > DTCM

  __dma_buffer = ORIGIN(DTCM) + LENGTH(DTCM) - __dma_buffer_bytes;
  __stack_top = __dma_buffer;
  __end = __bss_end;

  ASSERT(__bss_end + __stack_min_bytes <= __stack_top, "DTCM overflow: .bss reaches the stack")

  /DISCARD/ : {
    *(.comment)
    *(.note .note.*)
  }
}
