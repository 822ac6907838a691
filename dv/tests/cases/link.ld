/* =============================================================================
 * link.ld : memory layout of the freestanding test programs
 * ============================================================================= */

OUTPUT_ARCH(riscv)
ENTRY(_start)

PHDRS
{
  text PT_LOAD FLAGS(5);
  data PT_LOAD FLAGS(6);
}

SECTIONS
{
  . = 0x10000;
  .text   : { *(.text.start) *(.text .text.*) } :text
  . = ALIGN(0x1000);
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } :data
  .data   : { *(.data .data.* .sdata .sdata.*) } :data
  .bss    : { *(.bss .bss.* .sbss .sbss.* COMMON) } :data
  .stack (NOLOAD) : ALIGN(16) { . += 0x2000; __stack_top = .; } :data
  /DISCARD/ : { *(.comment) *(.note*) *(.riscv.attributes) *(.eh_frame*) }
}
