/* ========================================================================== */
/* link.ld : memory layout of the load-store test programs                    */
/* ========================================================================== */

/* ------------------------------------------------------------------------ */
/* Regions                                                                  */
/* ------------------------------------------------------------------------ */
/* The testbench's memory side makes the page at 0x30000 I/O and the two    */
/* pages at 0x40000 faulting, so program data stays below 0x30000 and the   */
/* host interface, which only the reference simulator runs, sits above.     */
MEMORY
{
  text (rx)  : ORIGIN = 0x00010000, LENGTH = 0x10000
  data (rw)  : ORIGIN = 0x00020000, LENGTH = 0x10000
  host (rwx) : ORIGIN = 0x00050000, LENGTH = 0x01000
}

ENTRY(_start)

SECTIONS
{
  /* ---------------------------------------------------------------------- */
  /* Read-only                                                              */
  /* ---------------------------------------------------------------------- */
  .text : {
    *(.text.start)
    *(.text .text.*)
    *(.rodata .rodata.* .srodata .srodata.*)
  } > text

  /* ---------------------------------------------------------------------- */
  /* Data and stack                                                         */
  /* ---------------------------------------------------------------------- */
  .data : {
    *(.data .data.*)
    . = ALIGN(8);
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  } > data

  .bss : {
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(16);
    . += 0x2000;
    __stack_top = .;
  } > data

  /* ---------------------------------------------------------------------- */
  /* Bare-metal host interface                                              */
  /* ---------------------------------------------------------------------- */
  .host : {
    *(.host.text)
    . = ALIGN(64);
    *(.host.data)
  } > host

  /DISCARD/ : {
    *(.comment .note .note.* .eh_frame .riscv.attributes)
  }
}
