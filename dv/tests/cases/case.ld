/* ============================================================================
 * case.ld : link map of the test programs
 * ============================================================================
 *
 * Every program is linked at its own base (CASE_BASE, given on the command
 * line) so that the four programs can share one L2 image. Device registers
 * sit in .device at the reset device base, 0x40000000.
 */

OUTPUT_ARCH(riscv)
ENTRY(_start)

STACK_SIZE = 0x2000;

SECTIONS
{
  /* ==========================================================================
   * Code and read-only data
   * ======================================================================== */

  . = CASE_BASE;

  .text : ALIGN(64)
  {
    KEEP(*(.text.start))
    *(.text .text.*)
  }

  .rodata : ALIGN(64)
  {
    *(.rodata .rodata.* .srodata .srodata.*)
  }

  /* ==========================================================================
   * Data, zeroed data and stack
   * ======================================================================== */

  .data : ALIGN(64)
  {
    *(.data .data.*)
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  }

  .bss (NOLOAD) : ALIGN(64)
  {
    __bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(8);
    __bss_end = .;
  }

  .stack (NOLOAD) : ALIGN(64)
  {
    . += STACK_SIZE;
    __stack_top = .;
  }

  /* ==========================================================================
   * Device registers
   * ======================================================================== */

  .device 0x40000000 : ALIGN(64)
  {
    KEEP(*(.device .device.*))
  }

  /DISCARD/ : { *(.comment .note .note.* .riscv.attributes .eh_frame*) }
}
