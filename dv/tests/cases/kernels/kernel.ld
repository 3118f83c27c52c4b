/* Trace kernels: one image in the simulator's RAM at 0x80000000 */

OUTPUT_ARCH(riscv)
ENTRY(_start)

MEMORY
{
  ram (rwx) : ORIGIN = 0x80000000, LENGTH = 16M
}

SECTIONS
{
  .text : {
    *(.text.start)
    *(.text .text.*)
  } > ram

  .rodata : ALIGN(64) {
    *(.rodata .rodata.* .srodata .srodata.*)
  } > ram

  .data : ALIGN(64) {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > ram

  /* Arrays that their kernel fills before reading, kept out of the bss clear loop */
  .noinit (NOLOAD) : ALIGN(4096) {
    *(.noinit .noinit.*)
  } > ram

  .bss (NOLOAD) : ALIGN(64) {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  } > ram

  .tohost : ALIGN(4096) {
    *(.tohost)
  } > ram

  .stack (NOLOAD) : ALIGN(4096) {
    . += 16K;
    __stack_top = .;
  } > ram
}
