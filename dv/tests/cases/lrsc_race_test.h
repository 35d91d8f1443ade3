/* lrsc_race_test.h: constants shared by the compute program lrsc_race_cmp.c, the firmware
 * lrsc_race_cc.c and the testbench class idscp_top_lrsc_race_test (test top_lrsc_race). Build
 * parameter CMP_HARTS (mask of the started compute harts: 0x1E in server-main, 0x6 in bring-up).
 * Block of compute hart h (DTCM bank 0 in both configurations): its reservation granule, the
 * neighbouring word (another granule), the SC result of every iteration, the end word. */
#ifndef LRSC_RACE_TEST_H
#define LRSC_RACE_TEST_H

#define RACE_BLOCK(h) (0x00100000u + 0x100u * ((h) - 1u))
#define RACE_GRAN(h) (RACE_BLOCK(h) + 0x00u)
#define RACE_NEIGHBOUR(h) (RACE_BLOCK(h) + 0x04u)
#define RACE_RES(h, i) (RACE_BLOCK(h) + 0x40u + 4u * (i))
#define RACE_ITERS 40u
/* Iterations whose SC is followed by a store of the hart to the next hart's granule (i % 3 ==
 * 1) or to its neighbouring word (i % 3 == 2). */
#define RACE_OTHER_GRAN 1u
#define RACE_OTHER_NEIGHBOUR 2u
/* The wait between LR and SC of iteration i of hart h: RACE_WAIT(h, i) turns of a two-instruction
 * loop (0 to 66). */
#define RACE_WAIT(h, i) (3u * (((i) * 7u + (h) * 5u) % 23u))
/* Mailbox word the control core sets when every hart has finished (its writes then stop). */
#define RACE_STOP_AUX 0u
#define RACE_STOP_MAGIC 0x5709u

#endif
