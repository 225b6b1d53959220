/* ============================================================================
 * link.ld: test program layout from 0x80000000
 * ============================================================================ */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  /* code and data */
  . = 0x80000000;
  .text : { *(.text.init) *(.text .text.*) }
  . = ALIGN(0x1000);
  .tohost : { *(.tohost) }
  .data : { *(.data .data.* .sdata .sdata.* .rodata .rodata.* .srodata .srodata.*) }
  .bss : { *(.bss .bss.* .sbss .sbss.* COMMON) }
  _end = .;
  ASSERT(_end <= 0x80100000, "program reaches the page tables")

  /* Sv39 tables at a fixed place, so their entries are assembled constants */
  .pagetables 0x80100000 : { *(.pagetables) }
}
