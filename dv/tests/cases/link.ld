/* Test program layout, placed at the window base given by __window_base */

OUTPUT_ARCH(riscv)
ENTRY(_start)

SECTIONS
{
  . = __window_base;

  .text : {
    *(.text.start)
    *(.text .text.*)
  }

  .rodata : {
    *(.rodata .rodata.* .srodata .srodata.*)
  }

  /* Everything from here to _golden_end is compared with the golden run */
  . = ALIGN(16);
  _golden_start = .;

  .data : {
    *(.data .data.*)
    . = ALIGN(4);
    __global_pointer$ = . + 0x800;
    *(.sdata .sdata.*)
  }

  .bss (NOLOAD) : {
    . = ALIGN(4);
    _bss_start = .;
    *(.sbss .sbss.* .bss .bss.* COMMON)
    . = ALIGN(4);
    _bss_end = .;
  }

  /* Not cleared at start-up; memory reads zero before the first write */
  .noinit (NOLOAD) : {
    . = ALIGN(4);
    *(.noinit .noinit.*)
  }

  .stack (NOLOAD) : {
    . = ALIGN(16);
    . += 0x2000;
    _stack_top = .;
  }

  _golden_end = .;

  ASSERT(_golden_end - __window_base <= 0x100000, "program does not fit its window")

  /DISCARD/ : {
    *(.comment .note .note.* .riscv.attributes .eh_frame .eh_frame_hdr)
  }
}
