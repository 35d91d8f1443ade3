/* link_cmp_lo.ld: compute program in both configurations, with code in the ITCM from offset
 * 0xC00 (above the firmware of link_cc_lo.ld, inside the 4 KB bring-up ITCM; section .text),
 * code in cacheable external memory at 0x8000_0000 (segment 8; section .ext.text), data in the
 * DTCM below the mailbox page and device data at 0x9000_0100 (segment 9; section .dev.data).
 * The instruction-set simulator models no memory below 0x2000: such a program has no Spike
 * log. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00000C00, LENGTH = 0x400
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 0x100
  EXT (rx) : ORIGIN = 0x80000000, LENGTH = 0x1000
  DEV (r) : ORIGIN = 0x90000100, LENGTH = 0x100
}
SECTIONS
{
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .ext.text : { *(.ext.text) } > EXT
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > DTCM
  .data : { *(.data .data.* .sdata .sdata.*) } > DTCM
  .dev.data : { *(.dev.data) } > DEV
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
