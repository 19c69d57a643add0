/* ============================================================================
 * link.ld : Test program layout in the DRAM window
 * ============================================================================ */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  dram (rwx) : ORIGIN = 0x80000000, LENGTH = 0x00100000
}

SECTIONS
{
  .text : {
    *(.text.init)
    *(.text .text.*)
  } > dram

  .rodata : ALIGN(64) {
    *(.rodata .rodata.*)
    *(.srodata .srodata.*)
  } > dram

  .data : ALIGN(64) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > dram

  /* Zero bytes are not loaded: the DRAM model reads unloaded bytes as zero */
  .bss : ALIGN(64) {
    *(.sbss .sbss.*)
    *(.bss .bss.*)
    *(COMMON)
  } > dram

  _end = .;

  /DISCARD/ : {
    *(.comment)
    *(.note*)
  }
}
