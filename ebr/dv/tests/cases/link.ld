/* ========================================================================== */
/* link.ld : memory layout of the test programs                               */
/* ========================================================================== */

/* ------------------------------------------------------------------------ */
/* Regions                                                                  */
/* ------------------------------------------------------------------------ */
/* The fetch model maps 0x10000 to 0x40000 and loads the flat image at the  */
/* text base. Code and constants below 0x20000 are read-only there, and     */
/* every load from the cold region misses.                                  */
MEMORY
{
  text (rx)  : ORIGIN = 0x00010000, LENGTH = 0x10000
  data (rw)  : ORIGIN = 0x00020000, LENGTH = 0x10000
  cold (rw)  : ORIGIN = 0x00030000, LENGTH = 0x10000
  host (rwx) : ORIGIN = 0x00040000, LENGTH = 0x01000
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
  /* Hot data and stack                                                     */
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
    . += 0x4000;
    __stack_top = .;
  } > data

  /* ---------------------------------------------------------------------- */
  /* Cold data                                                              */
  /* ---------------------------------------------------------------------- */
  .cold : {
    *(.cold .cold.*)
  } > cold

  /* ---------------------------------------------------------------------- */
  /* Bare-metal host interface                                              */
  /* ---------------------------------------------------------------------- */
  /* Used only by the reference simulator and left out of the flat image. */
  .host : {
    *(.host.text)
    . = ALIGN(64);
    *(.host.data)
  } > host

  /DISCARD/ : {
    *(.comment .note .note.* .eh_frame .riscv.attributes)
  }
}
