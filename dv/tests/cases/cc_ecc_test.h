/* cc_ecc_test.h: constants shared by the control-core firmware cc_ecc.c, its probes
 * cc_ecc_probes.S and the testbench class idscp_top_cc_ecc_test (test top_cc_ecc). Plain
 * numbers without suffixes: the assembler reads this file too. Codeword bit numbering of the
 * TCM chapter (doc/units/tcm.rst, Error injection): bits 0..31 data, 32..38 check bits. */
#ifndef CC_ECC_TEST_H
#define CC_ECC_TEST_H

/* DTCM bank 0 word that the load probes read, and the word pair they store to (sink). */
#define ECC_DTCM_WORD 0x00104A00
#define ECC_SINK 0x00104A40
/* Value stored into the DTCM word, and the register value a faulting load must leave. */
#define ECC_LOAD_VALUE 0x1C3B5A79
#define ECC_SENTINEL 0x0BADC0DE
/* Data bits flipped: single (bit 9), double (bits 4 and 17). */
#define ECC_DTCM_BIT1 9
#define ECC_DTCM_BIT2A 4
#define ECC_DTCM_BIT2B 17

/* ITCM code snippet (8-byte aligned row start): its first word is "addi a0, x0, ECC_IMM", the
 * affected word. Flipped codeword bits are immediate bits: single bit 23 (imm bit 3), double
 * bits 21 and 26 (imm bits 1 and 6), so an executed corrupt word gives a distinct a0. */
#define ECC_ITCM_SNIPPET 0x00003000
#define ECC_IMM 0x2A5
#define ECC_ITCM_BIT1 23
#define ECC_ITCM_BIT2A 21
#define ECC_ITCM_BIT2B 26

/* Trap record in the DTCM (written by the handler of cc_ecc_probes.S): count, mcause, mtval,
 * mepc. */
#define ECC_TRAP_REC 0x00104A80

/* Mailbox words IDSCP_MBOX_AUX(k): number of the case that failed and the values it saw. */
#define ECC_AUX_CASE 0
#define ECC_AUX_GOT 1
#define ECC_AUX_CE_DELTA 2
#define ECC_AUX_STATUS 3
#define ECC_AUX_ADDR 4

#endif
