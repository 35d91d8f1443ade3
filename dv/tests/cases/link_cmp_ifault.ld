/* link_cmp_ifault.ld: compute programs ifault_cmp and ifault_cmp4 (server-main). Code and
 * read-only data from ITCM offset 0x2000 as in link_cmp_itcm.ld, .bss at the DTCM base, the trap
 * logs (one per hart) from DTCM offset 0x1000, tohost in the mailbox page, and three 256-byte
 * areas at the ends of fetchable regions: the last 256 bytes of the 64 KB ITCM, the last 256
 * bytes before external line 0x8000_1000 and the last 256 bytes of external segment 8. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00002000, LENGTH = 0x6000
  ITCM_END (rx) : ORIGIN = 0x0000FF00, LENGTH = 0x100
  DTCM (rw) : ORIGIN = 0x00100000, LENGTH = 0x400
  MBOX (rw) : ORIGIN = 0x00100880, LENGTH = 0x10
  LOGS (rw) : ORIGIN = 0x00101000, LENGTH = 0x2000
  EXT_LINE (rx) : ORIGIN = 0x80000F00, LENGTH = 0x100
  SEG8_END (rx) : ORIGIN = 0x8FFFFF00, LENGTH = 0x100
}
SECTIONS
{
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .rodata : { *(.rodata .rodata.*) } > ITCM
  .itcm_end : { KEEP(*(.itcm_end)) } > ITCM_END
  .ext_line : { KEEP(*(.ext_line)) } > EXT_LINE
  .seg8_end : { KEEP(*(.seg8_end)) } > SEG8_END
  .bss (NOLOAD) : { . = ALIGN(4); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  .trap_log (NOLOAD) : { *(.trap_log) } > LOGS
  .tohost : { *(.tohost) } > MBOX
  __stack_top = 0x00100800;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
