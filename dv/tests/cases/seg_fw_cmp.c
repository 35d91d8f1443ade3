/* seg_fw_cmp.c: compute harts of the segment and firewall change test (top_seg_fw;
 * seg_fw_test.h, seg_fw_cc.c). Every started hart repeats, until the epoch word reads SF_E_DONE:
 * read the epoch, load a word of segment 10, store a word to segment 11 and a FENCE, store a
 * firewall word and a FENCE, read the epoch again. The trap handler counts load and store access
 * faults and steps over the access (all are 4-byte instructions). When both epoch reads give
 * the same odd value 2k + 1, every access of the iteration was made after step k's registers
 * were read back and before step k + 1 began (the FENCEs order the stores, and a parked load
 * completes before the next load), so the accesses must follow step k (AXI chapter: the compute
 * access check at the request's acceptance, a FENCE and a read back suffice; TCM chapter: a
 * window change acts on grants from the cycle after the write; D-cache chapter: a store to the
 * private window or a load or store of a segment closed to the compute harts faults): the load
 * faults iff segment 10 is closed, and otherwise returns SF_PAT; the segment 11 store faults iff
 * segment 11 is closed; the firewall store faults iff the window covers it. Other iterations,
 * and the SF_BURST stores of each segment and the load that follow the second epoch read of
 * every iteration, race the changes and are checked by the testbench at the AXI manager and the
 * TCM. */
#include "idscp_sw.h"
#include "idscp_drv.h"
#include "seg_fw_test.h"

#define MCAUSE_LOAD_ACCESS 5u
#define MCAUSE_STORE_ACCESS 7u
#define LOGW(h, k) IDSCP_REG32(SF_LOG(h) + 4u * (k))
#define EPOCH IDSCP_MBOX_AUX(SF_AUX_EPOCH)

void __attribute__((interrupt("machine"), aligned(4))) sf_trap(void) {
  unsigned h = idscp_hart_id();
  unsigned cause = IDSCP_CSR_READ(mcause);
  if (cause == MCAUSE_LOAD_ACCESS) LOGW(h, SF_LOG_LOAD_F) = LOGW(h, SF_LOG_LOAD_F) + 1u;
  else if (cause == MCAUSE_STORE_ACCESS) LOGW(h, SF_LOG_STORE_F) = LOGW(h, SF_LOG_STORE_F) + 1u;
  else LOGW(h, SF_LOG_OTHER) = LOGW(h, SF_LOG_OTHER) + 1u;
  IDSCP_CSR_WRITE(mepc, IDSCP_CSR_READ(mepc) + 4u);
}

static inline unsigned load32(unsigned addr) {
  unsigned v;
  __asm__ volatile(".option push\n.option norvc\nlw %0, 0(%1)\n.option pop"
                   : "=r"(v)
                   : "r"(addr)
                   : "memory");
  return v;
}

static inline void store32(unsigned addr, unsigned v) {
  __asm__ volatile(".option push\n.option norvc\nsw %0, 0(%1)\n.option pop"
                   :
                   : "r"(v), "r"(addr)
                   : "memory");
}

int main(void) {
  unsigned h = idscp_hart_id();
  for (unsigned k = 0; k < SF_LOG_STEPS + 8u; k++) LOGW(h, k) = 0;
  IDSCP_CSR_WRITE(mtvec, (unsigned)sf_trap);
  for (unsigned i = 0;; i++) {
    unsigned e1 = EPOCH;
    unsigned e2;
    unsigned n;
    unsigned v;
    unsigned f_load;
    unsigned f_store;
    unsigned f_fw;
    if (e1 == SF_E_DONE) break;
    n = LOGW(h, SF_LOG_LOAD_F);
    v = load32(SF_LOAD_ADDR(h, i));
    f_load = LOGW(h, SF_LOG_LOAD_F) != n;
    n = LOGW(h, SF_LOG_STORE_F);
    store32(SF_ST_ADDR(h, i), SF_ST_VAL(SF_ST_ADDR(h, i)));
    idscp_fence();
    f_store = LOGW(h, SF_LOG_STORE_F) != n;
    n = LOGW(h, SF_LOG_STORE_F);
    store32(SF_F(h, i), SF_F_VAL(h, i));
    idscp_fence();
    f_fw = LOGW(h, SF_LOG_STORE_F) != n;
    e2 = EPOCH;
    /* Accesses that race the changes on purpose (not checked here): stores queued in the store
     * buffer behind each other, so that a change lands between their decode and their issue,
     * and a load that waits for them. */
    for (unsigned k = 0; k < SF_BURST; k++) {
      unsigned a = SF_ST_ADDR(h, i + k);
      store32(a, SF_ST_VAL(a));
    }
    for (unsigned k = 0; k < SF_BURST; k++) store32(SF_F(h, i + k), SF_F_VAL(h, i + k));
    (void)load32(SF_LOAD_ADDR(h, i + 1u));
    idscp_fence();
    LOGW(h, SF_LOG_ITERS) = i + 1u;
    if (e1 == e2 && (e1 & 1u)) {
      unsigned k = e1 >> 1;
      unsigned bad = 0;
      if (f_load != !SF_SEG10_EN(k) || (!f_load && v != SF_PAT(SF_LOAD_ADDR(h, i)))) bad |= 4u;
      if (f_store != !SF_SEG11_EN(k)) bad |= 2u;
      if (f_fw != SF_COVER(k)) bad |= 1u;
      LOGW(h, SF_LOG_STABLE) = LOGW(h, SF_LOG_STABLE) + 1u;
      LOGW(h, SF_LOG_STEPS + k) = LOGW(h, SF_LOG_STEPS + k) + 1u;
      if (bad) {
        if (LOGW(h, SF_LOG_BAD) == 0u) LOGW(h, SF_LOG_FIRST) = (k << 8) | bad;
        LOGW(h, SF_LOG_BAD) = LOGW(h, SF_LOG_BAD) + 1u;
      }
    }
  }
  IDSCP_MBOX_RESULT(h) = LOGW(h, SF_LOG_BAD) ? (0xBAD00000u | LOGW(h, SF_LOG_FIRST))
                                              : IDSCP_CRC32_CHECK;
  IDSCP_MBOX_DONE(h) = IDSCP_DONE_MAGIC;
  return LOGW(h, SF_LOG_BAD) != 0u || LOGW(h, SF_LOG_OTHER) != 0u;
}
