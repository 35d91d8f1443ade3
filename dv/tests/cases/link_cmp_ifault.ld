/* link_cmp_ifault.ld: compute program ifault_cmp (server-main). Code from ITCM offset 0x2000 as
 * in link_cmp_itcm.ld, the trap log at the DTCM base, tohost in the mailbox page, and three
 * 4-byte sections at the ends of fetchable regions: the last word of the 64 KB ITCM, the last
 * word before external line 0x8000_1000 and the last word of external segment 8. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00002000, LENGTH = 0x6000
  ITCM_END (rx) : ORIGIN = 0x0000FFFC, LENGTH = 4
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 0x400
  MBOX (rw) : ORIGIN = 0x00100880, LENGTH = 0x10
  EXT_LINE (rx) : ORIGIN = 0x80000FFC, LENGTH = 4
  SEG8_END (rx) : ORIGIN = 0x8FFFFFFC, LENGTH = 4
}
SECTIONS
{
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .itcm_end : { KEEP(*(.itcm_end)) } > ITCM_END
  .ext_line : { KEEP(*(.ext_line)) } > EXT_LINE
  .seg8_end : { KEEP(*(.seg8_end)) } > SEG8_END
  .bss (NOLOAD) : { . = ALIGN(4); __bss_start = .; *(.trap_log) *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  .tohost : { *(.tohost) } > MBOX
  __stack_top = 0x00100800;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
