/* cc_fence.S: control-core firmware (RV32EMC) of the test top_cc_fence: FENCE right behind a
 * TCM store, followed by TCM loads (control-core chapter, Data accesses and ordering: FENCE
 * completes only when no posted store is buffered or in flight; a later load of the same word
 * reads the stored value). main() is called by crt0_cc.S and returns 0 (verdict pass) when every
 * load of every probe returned its expected value.
 * First every word of two 512-byte DTCM areas, one in each bank, is written with its pattern
 * PAT(address). Probe i then uses the two words at offset 8 * i of the areas (word A and the
 * next, A + 4), which no earlier probe touched:
 *     li   t0, A
 *     li   t1, value
 *     sw/sh t1, <0 or 2>(t0)
 *     (nothing, nop or c.nop)
 *     fence
 *     <load> a1, <offset>(t0)         the stored word
 *     <load> a2, 4 + <offset>(t0)     the next word, still PAT(A + 4)
 * with word, halfword and byte loads, signed and unsigned, at several offsets; probes 0..15 in
 * bank 0, 16..31 in bank 1; probes 32..39 store to word A of one bank (base register a5) and
 * load words A and A + 4 of the other, which hold their patterns. The store, the FENCE and the
 * loads are assembled uncompressed, with the loads' base register written four or more
 * instructions earlier: aligned TCM loads that only the FENCE ahead of them keeps from being
 * requested from decode (control-core chapter, Pipeline and hazards). The expected values are
 * computed by the assembler from the pattern, the stored value and the RISC-V load semantics. On
 * the first wrong value main returns 2 * probe + 1 (first load) or 2 * probe + 2 (second load).
 * Registers: x1..x15 only (RV32E).
 * Build parameter: BANK1_AREA, the area in DTCM bank 1 (the bank bit is offset bit
 * log2(dtcm_bytes) - 1: 0x0011_0100 in server-main, 0x0010_0C00 in bring-up). */
#ifndef BANK1_AREA
#error "BANK1_AREA (area in DTCM bank 1) is not defined"
#endif
#define BANK0_AREA 0x00100100
#define AREA_BYTES 512
#define PAT(a) (0x3C000000 | ((a) & 0x00FFFFFC))
#define NEWV(id) (0xC3A50000 | ((0x80 + (id)) << 8) | (0x81 + (id)))
#define SEXT8(x) ((((x) & 0xFF) ^ 0x80) - 0x80)
#define SEXT16(x) ((((x) & 0xFFFF) ^ 0x8000) - 0x8000)

/* li reg, the value that load kind reads at byte offset o of a word holding w. */
.macro LIEXP reg, kind, w, o
  .ifc \kind,lw
  li \reg, (\w)
  .endif
  .ifc \kind,lh
  li \reg, SEXT16((\w) >> (8 * (\o)))
  .endif
  .ifc \kind,lhu
  li \reg, (((\w) >> (8 * (\o))) & 0xFFFF)
  .endif
  .ifc \kind,lb
  li \reg, SEXT8((\w) >> (8 * (\o)))
  .endif
  .ifc \kind,lbu
  li \reg, (((\w) >> (8 * (\o))) & 0xFF)
  .endif
.endm

/* Sets pw to the word at A after store st of value v at byte offset so onto the pattern p. */
.macro STORED st, so, p, v
  .ifc \st,sw
  .set pw, (\v)
  .endif
  .ifc \st,sh
  .set pw, (((\p) & ~(0xFFFF << (8 * (\so)))) | (((\v) & 0xFFFF) << (8 * (\so))))
  .endif
.endm

/* One probe: id (0..63: its two words at offset 8 * id of an area), area of the store, area of
 * the loads (the same area: the loads read the stored word and the next), store kind and offset,
 * padding (none, nop or cnop), first load kind and offset, second load kind and offset. */
.macro PROBE id, sarea, larea, st, so, pad, ld1, o1, ld2, o2
  .set pa, (\larea + 8 * (\id))
  .set ps, (\sarea + 8 * (\id))
  li t0, pa
  li t1, NEWV(\id)
  .if (\sarea) == (\larea)
  .option push
  .option norvc
  \st t1, \so(t0)
  .else
  li a5, ps
  .option push
  .option norvc
  \st t1, \so(a5)
  .endif
  .ifc \pad,nop
  nop
  .endif
  .ifc \pad,cnop
  .option rvc
  c.nop
  .option norvc
  .endif
  fence
  \ld1 a1, \o1(t0)
  \ld2 a2, 4 + \o2(t0)
  .option pop
  .if (\sarea) == (\larea)
  STORED \st, \so, PAT(pa), NEWV(\id)
  .else
  .set pw, PAT(pa)
  .endif
  LIEXP a3, \ld1, pw, \o1
  LIEXP a4, \ld2, PAT(pa + 4), \o2
  li a0, 2 * (\id) + 1
  bne a1, a3, done
  li a0, 2 * (\id) + 2
  bne a2, a4, done
.endm

/* Writes PAT(a) to every word a of the area at base (uses t0..t2, a3, a4). */
.macro FILL base
  li t0, \base
  li t1, \base + AREA_BYTES
  li a3, 0x00FFFFFC
  li a4, 0x3C000000
1:
  and t2, t0, a3
  or t2, t2, a4
  sw t2, 0(t0)
  addi t0, t0, 4
  bltu t0, t1, 1b
.endm

  .section .text
  .globl main
main:
  addi sp, sp, -8
  sw ra, 4(sp)
  FILL BANK0_AREA
  FILL BANK1_AREA

  /* Bank 0 */
  PROBE 0, BANK0_AREA, BANK0_AREA, sw, 0, none, lw, 0, lw, 0
  PROBE 1, BANK0_AREA, BANK0_AREA, sw, 0, nop, lw, 0, lw, 0
  PROBE 2, BANK0_AREA, BANK0_AREA, sw, 0, cnop, lw, 0, lw, 0
  PROBE 3, BANK0_AREA, BANK0_AREA, sw, 0, none, lh, 2, lbu, 1
  PROBE 4, BANK0_AREA, BANK0_AREA, sw, 0, nop, lbu, 3, lh, 0
  PROBE 5, BANK0_AREA, BANK0_AREA, sw, 0, cnop, lhu, 0, lw, 0
  PROBE 6, BANK0_AREA, BANK0_AREA, sw, 0, none, lb, 1, lhu, 2
  PROBE 7, BANK0_AREA, BANK0_AREA, sw, 0, nop, lw, 0, lb, 3
  PROBE 8, BANK0_AREA, BANK0_AREA, sw, 0, cnop, lb, 0, lbu, 0
  PROBE 9, BANK0_AREA, BANK0_AREA, sh, 0, none, lw, 0, lw, 0
  PROBE 10, BANK0_AREA, BANK0_AREA, sh, 0, nop, lh, 0, lhu, 2
  PROBE 11, BANK0_AREA, BANK0_AREA, sh, 0, cnop, lbu, 1, lw, 0
  PROBE 12, BANK0_AREA, BANK0_AREA, sh, 2, none, lw, 0, lw, 0
  PROBE 13, BANK0_AREA, BANK0_AREA, sh, 2, nop, lhu, 2, lb, 1
  PROBE 14, BANK0_AREA, BANK0_AREA, sh, 2, cnop, lb, 3, lh, 2
  PROBE 15, BANK0_AREA, BANK0_AREA, sh, 2, none, lh, 2, lw, 0

  /* Bank 1 */
  PROBE 16, BANK1_AREA, BANK1_AREA, sw, 0, none, lw, 0, lw, 0
  PROBE 17, BANK1_AREA, BANK1_AREA, sw, 0, nop, lw, 0, lw, 0
  PROBE 18, BANK1_AREA, BANK1_AREA, sw, 0, cnop, lw, 0, lw, 0
  PROBE 19, BANK1_AREA, BANK1_AREA, sw, 0, none, lh, 2, lbu, 1
  PROBE 20, BANK1_AREA, BANK1_AREA, sw, 0, nop, lbu, 3, lh, 0
  PROBE 21, BANK1_AREA, BANK1_AREA, sw, 0, cnop, lhu, 0, lw, 0
  PROBE 22, BANK1_AREA, BANK1_AREA, sw, 0, none, lb, 1, lhu, 2
  PROBE 23, BANK1_AREA, BANK1_AREA, sw, 0, nop, lw, 0, lb, 3
  PROBE 24, BANK1_AREA, BANK1_AREA, sw, 0, cnop, lb, 0, lbu, 0
  PROBE 25, BANK1_AREA, BANK1_AREA, sh, 0, none, lw, 0, lw, 0
  PROBE 26, BANK1_AREA, BANK1_AREA, sh, 0, nop, lh, 0, lhu, 2
  PROBE 27, BANK1_AREA, BANK1_AREA, sh, 0, cnop, lbu, 1, lw, 0
  PROBE 28, BANK1_AREA, BANK1_AREA, sh, 2, none, lw, 0, lw, 0
  PROBE 29, BANK1_AREA, BANK1_AREA, sh, 2, nop, lhu, 2, lb, 1
  PROBE 30, BANK1_AREA, BANK1_AREA, sh, 2, cnop, lb, 3, lh, 2
  PROBE 31, BANK1_AREA, BANK1_AREA, sh, 2, none, lh, 2, lw, 0

  /* Store to one bank, loads from the other */
  PROBE 32, BANK1_AREA, BANK0_AREA, sw, 0, none, lw, 0, lw, 0
  PROBE 33, BANK1_AREA, BANK0_AREA, sw, 0, nop, lhu, 2, lb, 0
  PROBE 34, BANK1_AREA, BANK0_AREA, sh, 0, cnop, lw, 0, lw, 0
  PROBE 35, BANK1_AREA, BANK0_AREA, sh, 2, none, lbu, 1, lh, 2
  PROBE 36, BANK0_AREA, BANK1_AREA, sw, 0, none, lw, 0, lw, 0
  PROBE 37, BANK0_AREA, BANK1_AREA, sw, 0, cnop, lb, 3, lhu, 0
  PROBE 38, BANK0_AREA, BANK1_AREA, sh, 0, nop, lw, 0, lw, 0
  PROBE 39, BANK0_AREA, BANK1_AREA, sh, 2, none, lh, 0, lbu, 2

  li a0, 0
done:
  lw ra, 4(sp)
  addi sp, sp, 8
  ret
