/* ========================================================================== */
/* link.ld : memory layout of the front-end test programs                     */
/* ========================================================================== */

/* -------------------------------------------------------------------------- */
/* Regions                                                                    */
/* -------------------------------------------------------------------------- */
/* Code starts at the text base, where the reference simulator enters. Data,  */
/* stack and the exit mailbox follow in one region above it.                  */
MEMORY
{
  text (rx) : ORIGIN = 0x00010000, LENGTH = 0x10000
  data (rw) : ORIGIN = 0x00020000, LENGTH = 0x10000
}

ENTRY(_start)

SECTIONS
{
  /* ------------------------------------------------------------------------ */
  /* Code and constants                                                       */
  /* ------------------------------------------------------------------------ */
  .text : {
    *(.text.start)
    *(.text .text.*)
    . = ALIGN(8);
    *(.rodata .rodata.* .srodata .srodata.*)
  } > text

  /* ------------------------------------------------------------------------ */
  /* Data and stack                                                           */
  /* ------------------------------------------------------------------------ */
  .data : {
    . = ALIGN(64);
    *(.host.data)
    *(.data .data.*)
    . = ALIGN(8);
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > data

  .bss : {
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(16);
    . += 0x4000;
    __stack_top = .;
  } > data

  /DISCARD/ : {
    *(.comment .note .note.* .eh_frame .riscv.attributes)
  }
}
