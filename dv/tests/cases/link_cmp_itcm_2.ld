/* link_cmp_itcm_2.ld: compute program running from the TCMs in bringup-min (4 KB ITCM). The
 * control-core firmware occupies the ITCM below 0xC00, so the program's code is at ITCM offset
 * 0xC00 (up to the end of the ITCM); data and stacks in the DTCM below the mailbox page, tohost
 * in the mailbox page. The instruction-set simulator models no memory below 0x2000: such a
 * program has no Spike log. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00000C00, LENGTH = 0x400
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 0x400
  MBOX (rw) : ORIGIN = 0x00100880, LENGTH = 0x10
}
SECTIONS
{
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > DTCM
  .data : { *(.data .data.* .sdata .sdata.*) } > DTCM
  .bss (NOLOAD) : { . = ALIGN(4); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  .tohost : { *(.tohost) } > MBOX
  __stack_top = 0x00100800;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
