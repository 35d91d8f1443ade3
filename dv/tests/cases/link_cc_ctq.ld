/* link_cc_ctq.ld: control-core firmware of the context-queue test in server-main (cc_ctq and
 * the placement builds cc_ctq_p<o> of programs.mk). The layout of link_cc.ld, except that the
 * driver's broadcast routine (section .text.idscp_ctq_broadcast, sw/idscp_drv.c) has a region of
 * its own at ITCM 0x1000 + CTQ_PLACE: CTQ_PLACE (0, 2, 4 or 6, --defsym of programs.mk; 0 when
 * not defined) is its offset from an 8-byte boundary, and no other code moves with it. */
OUTPUT_ARCH(riscv)
ENTRY(_start)
MEMORY
{
  ITCM (rx) : ORIGIN = 0x00000000, LENGTH = 0x1000
  ITCM_CTQ (rx) : ORIGIN = 0x00001000, LENGTH = 0x400
  DTCM (rw) : ORIGIN = 0x00100900, LENGTH = 0x500
}
SECTIONS
{
  /* Before .text: the first pattern that names a section takes it. */
  .ctq_broadcast : { . = . + (DEFINED(CTQ_PLACE) ? CTQ_PLACE : 0);
                     KEEP(*(.text.idscp_ctq_broadcast)) } > ITCM_CTQ
  .text : { KEEP(*(.text.start)) *(.text .text.*) } > ITCM
  .rodata : { *(.rodata .rodata.* .srodata .srodata.*) } > ITCM
  .data : { *(.data .data.* .sdata .sdata.*) } > DTCM
  .bss (NOLOAD) : { . = ALIGN(4); __bss_start = .; *(.bss .bss.* .sbss .sbss.* COMMON);
                    . = ALIGN(4); __bss_end = .; } > DTCM
  __stack_top = 0x00101000;
  /DISCARD/ : { *(.comment) *(.riscv.attributes) *(.note*) *(.eh_frame*) }
}
