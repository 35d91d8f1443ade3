/* err_load.c: precise load access faults from bus errors on the compute harts. Every hart of
 * CMP_HARTS (all harts of the configuration) runs the same sequence at once. Loads from lines
 * that the testbench's AXI memory answers with SLVERR, DECERR and RUSER poison (cacheable
 * segment 8) and with SLVERR (device segment 9), and a store to the ITCM (firewall), must each
 * trap with the architectural cause and mtval = the address; the handler records cause and
 * mtval and skips the instruction. A good load after each fault must return memory contents.
 * The ITCM address lies inside the ITCM of both configurations (4 KB in bring-up). Each hart
 * reports the CRC32 check value through its mailbox words when every check held. The trap
 * records are per hart and in .data (crt0_cmp.S with CMP_HARTS keeps no .bss). */
#include "idscp_sw.h"
#include "crc32.h"

#define ERR_SLVERR_ADDR 0x80040000u
#define ERR_DECERR_ADDR 0x80041000u
#define ERR_POISON_ADDR 0x80042000u
#define ERR_DEVICE_ADDR 0x90000000u
#define FW_ITCM_ADDR 0x00000F00u
#define CAUSE_LOAD_ACCESS 5u
#define CAUSE_STORE_ACCESS 7u

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
#define MAX_HARTS 8u
#define HART_DATA __attribute__((section(".data")))

volatile unsigned good_word = 0x5A5AA5A5u;
volatile unsigned trap_count[MAX_HARTS] HART_DATA;
volatile unsigned trap_cause[MAX_HARTS] HART_DATA;
volatile unsigned trap_tval[MAX_HARTS] HART_DATA;

static unsigned hart_id(void) {
  unsigned h;
  __asm__ volatile("csrr %0, mhartid" : "=r"(h));
  return h;
}

void __attribute__((interrupt("machine"), aligned(4))) trap_handler(void) {
  unsigned epc;
  unsigned short half;
  unsigned h = hart_id();
  unsigned v;
  __asm__ volatile("csrr %0, mcause" : "=r"(v));
  trap_cause[h] = v;
  __asm__ volatile("csrr %0, mtval" : "=r"(v));
  trap_tval[h] = v;
  __asm__ volatile("csrr %0, mepc" : "=r"(epc));
  half = *(volatile unsigned short *)epc;
  epc += ((half & 3u) == 3u) ? 4u : 2u;
  __asm__ volatile("csrw mepc, %0" : : "r"(epc));
  trap_count[h] = trap_count[h] + 1;
}

static int expect_fault(unsigned h, unsigned count_before, unsigned cause, unsigned addr) {
  return (trap_count[h] == count_before + 1) && (trap_cause[h] == cause) &&
         (trap_tval[h] == addr);
}

static int load_fault(unsigned h, unsigned addr) {
  unsigned before = trap_count[h];
  unsigned v;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(v) : "r"(addr) : "memory");
  (void)v;
  if (!expect_fault(h, before, CAUSE_LOAD_ACCESS, addr)) return 1;
  return good_word != 0x5A5AA5A5u;
}

int main(void) {
  unsigned hart;
  unsigned before;
  int fail = 0;
  unsigned crc;
  hart = hart_id();
  __asm__ volatile("csrw mtvec, %0" : : "r"(trap_handler));
  trap_count[hart] = 0;
  fail |= load_fault(hart, ERR_SLVERR_ADDR);
  fail |= load_fault(hart, ERR_DECERR_ADDR) << 1;
  fail |= load_fault(hart, ERR_POISON_ADDR + 8u) << 2;
  fail |= load_fault(hart, ERR_DEVICE_ADDR) << 3;
  before = trap_count[hart];
  __asm__ volatile("sw %0, 0(%1)" : : "r"(hart), "r"(FW_ITCM_ADDR) : "memory");
  if (!expect_fault(hart, before, CAUSE_STORE_ACCESS, FW_ITCM_ADDR)) fail |= 1 << 4;
  crc = crc32_bitwise(check_str, sizeof(check_str), 0);
  IDSCP_MBOX_RESULT(hart) = fail ? 0xBAD00000u | (unsigned)fail : crc;
  IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
  return fail != 0 || crc != IDSCP_CRC32_CHECK;
}
