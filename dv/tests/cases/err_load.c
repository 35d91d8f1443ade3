/* err_load.c: precise load access faults from bus errors on a compute hart. Loads from lines
 * that the testbench's AXI memory answers with SLVERR, DECERR and RUSER poison (cacheable
 * segment 8) and with SLVERR (device segment 9), and a store to the ITCM (firewall), must each
 * trap with the architectural cause and mtval = the address; the handler records cause and
 * mtval and skips the instruction. A good load after each fault must return memory contents.
 * Reports the CRC32 check value through the mailbox when every check held. */
#include "idscp_sw.h"
#include "crc32.h"

#define ERR_SLVERR_ADDR 0x80040000u
#define ERR_DECERR_ADDR 0x80041000u
#define ERR_POISON_ADDR 0x80042000u
#define ERR_DEVICE_ADDR 0x90000000u
#define FW_ITCM_ADDR 0x00002000u
#define CAUSE_LOAD_ACCESS 5u
#define CAUSE_STORE_ACCESS 7u

static const unsigned char check_str[9] = {'1', '2', '3', '4', '5', '6', '7', '8', '9'};
volatile unsigned good_word = 0x5A5AA5A5u;
volatile unsigned trap_count;
volatile unsigned trap_cause;
volatile unsigned trap_tval;

void __attribute__((interrupt("machine"), aligned(4))) trap_handler(void) {
  unsigned epc;
  unsigned short half;
  __asm__ volatile("csrr %0, mcause" : "=r"(trap_cause));
  __asm__ volatile("csrr %0, mtval" : "=r"(trap_tval));
  __asm__ volatile("csrr %0, mepc" : "=r"(epc));
  half = *(volatile unsigned short *)epc;
  epc += ((half & 3u) == 3u) ? 4u : 2u;
  __asm__ volatile("csrw mepc, %0" : : "r"(epc));
  trap_count = trap_count + 1;
}

static int expect_fault(unsigned count_before, unsigned cause, unsigned addr) {
  return (trap_count == count_before + 1) && (trap_cause == cause) && (trap_tval == addr);
}

static int load_fault(unsigned addr) {
  unsigned before = trap_count;
  unsigned v;
  __asm__ volatile("lw %0, 0(%1)" : "=r"(v) : "r"(addr) : "memory");
  (void)v;
  if (!expect_fault(before, CAUSE_LOAD_ACCESS, addr)) return 1;
  return good_word != 0x5A5AA5A5u;
}

int main(void) {
  unsigned hart;
  unsigned before;
  int fail = 0;
  unsigned crc;
  __asm__ volatile("csrr %0, mhartid" : "=r"(hart));
  __asm__ volatile("csrw mtvec, %0" : : "r"(trap_handler));
  trap_count = 0;
  fail |= load_fault(ERR_SLVERR_ADDR);
  fail |= load_fault(ERR_DECERR_ADDR) << 1;
  fail |= load_fault(ERR_POISON_ADDR + 8u) << 2;
  fail |= load_fault(ERR_DEVICE_ADDR) << 3;
  before = trap_count;
  __asm__ volatile("sw %0, 0(%1)" : : "r"(hart), "r"(FW_ITCM_ADDR) : "memory");
  if (!expect_fault(before, CAUSE_STORE_ACCESS, FW_ITCM_ADDR)) fail |= 1 << 4;
  crc = crc32_bitwise(check_str, sizeof(check_str), 0);
  IDSCP_MBOX_RESULT(hart) = fail ? 0xBAD00000u | (unsigned)fail : crc;
  IDSCP_MBOX_DONE(hart) = IDSCP_DONE_MAGIC;
  return fail != 0 || crc != IDSCP_CRC32_CHECK;
}
