===============
Recovery unit
===============

The recovery unit (``rtl/recovery``, ``Cfg.recovery``) gives every compute hart a hardware
checkpoint and rollback. While a hart runs, the unit keeps the architectural state of the hart at
its last checkpoint in a SECDED-protected checkpoint file and records everything that the hart
retires after it in a recovery buffer: the register writes in a log, and the stores in a queue of
held stores that no other hart and no bus sees. At a commit point the interval since the last
checkpoint is committed in the background: the log is written into the checkpoint file, one entry
a cycle, and the held stores are released to the store buffer in program order. On an error the
interval is discarded instead, the register file is restored from the checkpoint file and the hart
resumes at the checkpoint PC. With ``Cfg.recovery`` = 0 none of this logic exists (generate on the
field): register-file parity errors stop the hart as the compute pipeline chapter describes, and
the recovery window of the compute-core register block answers with error.

N is ``Cfg.num_cmp_harts``; hart h is a compute hart id (1..N), h - 1 its index. ``L`` is
``Cfg.rcv_log_entries`` (32 in server-main), ``S`` = L / 2 the held-store entries per hart (16).

.. contents::
   :local:

Terms
=====

record
  One valid record of the hart on the retire interface: a retired instruction (a parked
  instruction retires at its completion) or a taken trap.
commit point
  A point between two records of a hart (after its last record) at which a checkpoint is taken.
interval
  The records of a hart between two commit points. The open interval is the one after the newest
  commit point.
checkpoint
  The architectural state after the record that precedes a commit point: x1..x31, the PC of the
  next instruction (the checkpoint PC), and the CSRs.
commit
  Writing an interval's log entries and the checkpoint PC into the checkpoint file and releasing
  its held stores. A commit point, once declared, always commits.
rollback
  Discarding the open interval and restoring the newest checkpoint.

State per hart
==============

* Checkpoint file: 32 words of 39 bits, each a (39,32) SECDED codeword: word 0 holds the
  checkpoint PC, word r (1..31) holds xr. It is a synchronous RAM (``idscp_ram_1r1w``), written by
  a commit and read by a rollback.
* CSRs: seven more (39,32) SECDED words hold the CSR part of the checkpoint (the checkpoint CSR
  words, ``idscp_rcv_csr_ckpt``): word 0 mstatus (MIE and MPIE at their mstatus bit positions,
  every other bit 0), word 1 mie, 2 mtvec, 3 mepc, 4 mcause, 5 mtval, 6 mscratch. They are
  flops (273 per hart), not a RAM: the copy writes all seven words in one cycle, so it never
  holds two commit points' values at once, and the restore reads all seven in one cycle beside
  the checkpoint file's reads, so it needs no second read port of that file and no restore cycle
  more; a one-port RAM behind the RAM wrapper would take seven write cycles, in which the next
  record may change a CSR again (a second buffer), and seven read cycles.
  Every change of these CSRs is followed by a commit point: a CSR instruction that writes a CSR,
  a trap and an MRET end their interval (section Commit points), an abstract CSR write of the
  debug module is made while the hart is halted and the resume is a commit point, and after a
  restart (which clears the CSRs) the start is one. The CSR file flags every write of the seven
  CSRs (CSR instruction, trap entry, MRET, abstract write, restart, the redundant-thread load and
  the restore below) in the cycle after it, one flag per word (a CSR instruction or an abstract
  write the word of its CSR, a trap words 0, 3, 4 and 5, an MRET word 0, the others all seven), and the copy is written in the cycle after the first
  commit point declared since such a write, from the CSR flops: for a write at W in cycle t,
  whose commit point is declared in t, the copy is taken in t + 1, the first cycle in which the
  flops hold the new values, before a CSR write of the next record (in t + 1 at the earliest)
  takes effect. The copy is written at no other time, except once after a restore (below). It
  therefore holds the CSRs of the newest commit point whenever a restore reads it: no CSR changes
  without a commit point after it, and a rollback reads the copy in cycle t + 4 at the earliest
  for a commit point of cycle t (the commit of the PC, the kill, the wait, the record), three
  cycles after the copy, while nothing of the hart executes. The copy does not wait for the
  commit of the log entries: a rollback reads the checkpoint file and the copy only after the
  commit has ended. An upset of a CSR flop after the copy is not copied, and the next rollback
  writes the checkpoint's value back; only an upset between a change and the copy that follows
  it enters the copy (the cycle of the copy for a write at W; for an abstract CSR write the rest
  of the halt). After reset and
  after every restart pulse the CSRs hold their reset values and the flag is set, so the start,
  the hart's first commit point, writes the copy with them. The counters (mcycle, minstret,
  cycle, instret, and the performance-monitor counters and their event and inhibit CSRs when
  present) are not part of the checkpoint: they count the work done, rolled back or not, and a
  rollback does not change them. A counter read after a rollback therefore differs from the same
  read in a run without one. The copy words have their own error-injection register per hart
  (section Error injection).
* Log: L entries in a circular buffer (``idscp_ram_1r1w``), each the register number (5 bits) and
  the written value as a (39,32) SECDED codeword. Every write of the hart's register file except
  the rollback's restore writes and the zero walk appends an entry: the W-stage write of a
  retired instruction or completion, and an abstract GPR write of the debug module. The zero walk
  after a reset or restart writes zero into words 1 to 31 of the checkpoint file directly, in
  the cycles in which it writes the register file.
* Held stores: S entries in a circular buffer of flops. An entry is one committed store as the
  load-store unit enters it into the store buffer: hart, epoch, address, size, data and the
  attributes that the unit decoded (DTCM, device, cacheable, and with the write-back D-cache
  write-back).
* Interval state: the open interval's record count, the newest commit point's log and held-store
  positions and PC, the commit's progress (log head, release pointer, PC not yet written), the
  flag of a rollback to the newest checkpoint, the pending trigger and the unit state.

Held stores and the store buffer
================================

* The held stores live in the recovery unit of their hart, not in the store buffer. A store of a
  hart with checkpointing enabled that commits at W (``lsu_commit`` = 1) is not entered into the
  store buffer: the store buffer hands the same entry to the hart's held-store queue instead, in
  the same cycle. Stores of a hart with checkpointing disabled enter the store buffer as before.
* A commit releases the interval's held stores to the store buffer, oldest first, one per cycle
  for all harts together (round-robin between the harts' units). The store buffer takes a
  released store through its normal entry path in a cycle in which W enters no store of its own
  and at least four of its entries are free (so that the stores that the load-store unit has
  already accepted in X, M and W still find an entry), and it merges and issues it like any other
  store from then on, except that a released store never merges into an entry and no store
  merges into a released entry. The stores of one hart therefore reach the store buffer, the
  TCM port and the AXI manager in program order, and only after their commit.
* Other harts never see a held store: their loads do not look it up (they read the cache,
  the TCMs or memory), and no bus carries it before its release. A held store that a rollback,
  a restart or an escalation discards is never performed.
* The hart's own loads: in M a load of hart h is compared with every held store of hart h (one
  doubleword compare and byte-overlap test per entry, in parallel, one compare level, then a
  select by hart). An overlap counts as an overlap with an unacknowledged store-buffer entry: the
  load parks and replays (response status table of the D-cache chapter). Its park is a commit
  point (before it), so the commit releases the held store; the store buffer reports each release
  as an acknowledge event, so the parked load replays after it and then forwards from the store
  buffer entry or waits for its acknowledge as today. A held store is never forwarded from the
  held-store queue.
* Held-store busy flag: for hart h, the store buffer's "hart has unacknowledged stores" flag is
  ORed with the unit's busy flag, which is high while a commit is in progress or declared, while
  the hart has any held store, in the cycle of a rollback kill and during a rollback (from the
  kill to the redirect). It is low while the hart is stopped by an escalation once the commit in
  progress has released its stores: the escalation has discarded the open interval, so nothing
  of the hart is left to wait for (section Rollback, escalation). A FENCE
  with a held store therefore parks (its park is a commit point), and a FENCE, every access that
  the load-store unit performs only after commit (register bus, fast page, uncached and device
  accesses, AMO, LR, SC, FENCE.I) and the quiesce of the hart wait until the interval before
  them has committed and its stores have been released and acknowledged: a load after a FENCE
  is not performed before the stores before it are visible to the other harts.
* Device stores are held like any other store. They are performed only after their commit, when
  no rollback can reach them, so they need no commit point of their own.
* Stores of write-back segments (``Cfg.wb_dcache``, D-cache chapter, section Write-back segments)
  are held like any other store and keep their write-back attribute of the commit: released into
  the store buffer, such a store updates the D-cache line only (a miss allocates the line), as
  one that was never held. A D-cache line therefore never holds a store of an interval that has
  not committed, so a rollback, which discards the held stores, needs no action of the D-cache,
  and the write-backs, clean-all, flush-all and the scrubber only ever write committed data.

Commit points
=============

A commit point is declared at the hart's current point (after its last record) when:

#. the open interval reaches RCV_INTERVAL records (0: not for this reason), and in any case
   255 records (the rollback record counts an interval's records exactly);
#. the recovery buffer is nearly full: at most five free log entries or at most five free
   held-store entries (the hart is also not issued while fewer than four are free, so the up to
   four instructions of the hart in D, X, M and W always find room);
#. an instruction parks at W (the commit point lies before it) and when a parked instruction
   completes (after its record);
#. a trap is taken (after the trap record), or an MRET, a WFI or a CSR instruction that writes a
   CSR retires (after its record);
#. a load or store of the hart fast page retires (after its record);
#. while ``quiesce_req`` of the hart is high, while its run bit is clear (a hart stopped by the
   run controller, so that its last stores are released rather than held until it runs again),
   and while the hart is halted by the debugger, whenever the open interval is not empty (so at
   the quiesce, at the stop, at the halt entry and after an abstract register write);
#. the hart starts after reset or a restart (checkpoint PC = ``restart_pc``, after the zero walk),
   and a debug resume leaves the halt (checkpoint PC = dpc, after the abstract writes).

Non-idempotent accesses are covered by these rules: every access that the load-store unit
performs after commit (uncached or device access, register-bus and fast-page access, AMO, LR, SC,
FENCE with stores, FENCE.I) parks, so the interval before it is committed before the access is
performed (the busy flag holds the access back until then), and its completion ends its own
interval. The cache-block operations of the write-back D-cache (Zicbom ``cbo.clean``,
``cbo.flush`` and ``cbo.inval``) are treated like FENCE: a write-back writes data to memory and
an invalidation drops it, which a rollback cannot undo, so every cache-block operation parks
(D-cache chapter, Response status: always PARKED, also without effect), its park is a commit
point, the operation waits until the interval before it has committed and its held stores have
been released and acknowledged (they are in the line when it is cleaned, flushed or dropped), and
its completion ends its own interval. A rollback trigger that arrives while such an operation is
parked after its commit waits for its completion (section Rollback). A fast-page pop answered from the context queue's peek is performed at W: it retires
only when no trigger is pending (a pending trigger takes the W instruction first) and ends its
interval there. A CSR write with side effects is any write of a CSR by a CSR instruction: every
such write ends its interval (above), also a write of a counter, whose effect a rollback cannot
undo. A trap entry, an MRET and a WFI end their interval for the same reason.

A commit point is declared only when no rollback trigger is pending in that cycle; in a cycle in
which a trigger is pending the rollback is taken instead (section Rollback), and the W instruction
of that hart does not execute. There is no other error condition of an interval: the triggers
are the errors detected on the hart.

Commit
======

* One commit at a time per hart, and it runs to the newest commit point: a commit point declared
  while a commit is in progress extends it (its log and held-store positions and PC move
  forward; the intermediate checkpoint is never written as a whole, and no rollback reads the
  checkpoint file before the commit has reached the newest commit point).
* A commit writes the interval's log entries into the checkpoint file, one a cycle in log order
  (the log RAM is read in one cycle and the checkpoint RAM written in the next; a single-bit error
  of a log entry is corrected), then the checkpoint PC into word 0; in parallel it releases the
  interval's held stores (section Held stores). It ends in the cycle in which both are done.
* Latency: a commit of k log entries and s stores declared in cycle t (no commit in progress)
  reads its first entry in t + 1 and ends in t + k + 3 when its stores are released by then; each
  store takes at least one cycle from t + 1 on (from t + 2 on for the held stores of the leading
  hart of a redundant pair, section Redundant-thread mode), behind the release of other harts'
  stores and the store buffer's room.
* The hart keeps running during a commit; its new records belong to the open interval.

Rollback
========

Triggers (each sets the hart's pending trigger, with its code):

=====  =============================================================================
code   trigger
=====  =============================================================================
1      register-file parity error on a source operand of the instruction in W (in place
       of the parity stop of release 1.0)
2      redundant-thread mismatch (section Redundant-thread mode; ``Cfg.rtm`` only)
3      the watchdog's stage-1 time-out of the hart (rising edge of its time-out level),
       when RCV_WDT_ENABLE bit h is set
4      ROLLBACK command of the run controller (RC_ROLLBACK bit h)
=====  =============================================================================

A trigger is dropped when checkpointing is disabled for the hart (RCV_ENABLE bit h = 0; a parity
error then stops the hart as in release 1.0), when the hart has not started since reset or
restart, while it is halted by the debugger, while a rollback of it runs, when it is stopped by
an escalation, and in the cycle of a restart pulse. A trigger of a hart that already has one
pending is merged with it (the pending trigger's code is reported). Triggers of one cycle: the
parity error's code is taken before a mismatch, a watchdog time-out and a command.

Taking the rollback: in the cycle after the trigger (the parity error: in its W cycle the
instruction is not executed, the cycle after it) the unit kills every instruction of the hart in
flight, exactly as a restart pulse of the run controller does: this cycle's issue or completion
injection, X, M and W (no register, CSR or memory effect, no record, ``lsu_commit`` = 0), its
divide, and in the load-store unit its parked request (the load-store unit takes the kill on its
restart input: no completion follows, late responses complete nothing, released stores drain).
The sleep state and the park clear; the hart's LR/SC reservation is cleared. The kill waits only
in two cases:

* while the hart is parked and its interval before the park had committed in a cycle before (the
  parked access may already be performed): the trigger waits for the completion, which retires and
  ends its interval; the rollback then goes to the checkpoint after the access. (In the first
  cycle in which the commit before the park has ended the kill is taken: the load-store unit takes
  the kill on its restart input in that cycle, which holds the parked request back before its
  issue, so the access is performed only after the rollback.) The unit sets no time limit on this
  wait: it lasts as long as the parked access, exactly as long as the hart would wait without the
  recovery unit. An AXI access (uncached, device, AMO, LR, SC) ends at the latest by the AXI
  manager's response time-out (register TIMEOUT, AXI manager chapter), whose error completion
  retires as a load or store/AMO access fault; a register-bus access ends with the block's
  response (every accepted request is answered, register bus chapter); a context-queue pop waiting
  on an empty queue ends with a word, the queue's abort (an error completion) or a restart. With
  TIMEOUT = 0 an AXI access to a subordinate that never answers, and a pop of a transfer that
  never delivers, wait until firmware restarts the hart through the run controller (the restart
  cancels the parked access; its late answer is dropped by its epoch) or the watchdog's stage-2
  expiry resets the core; a restart drops the pending trigger;
* while the hart is halted by the debugger (a trigger that was accepted in the cycle in which a
  W-stage debug entry halted the hart): the trigger waits for the resume (an unconditional
  commit point), and the rollback then goes to the resume's checkpoint. A pending trigger holds
  a debug halt request back until the rollback has ended.

After the kill the unit waits until the commit in progress and the declared commit have ended (a
commit and a rollback never overlap). In the cycle w in which they have ended it discards the
open interval (log entries and held stores after the newest commit point) and forms the rollback
record and the EMU event. The record waits for a cycle without a W-stage record: while it waits,
no hart is issued and no completion is injected, so W is empty three cycles later at the latest
(one more behind a TCM load held in W). From the cycle after the record is taken the unit reads
the checkpoint file (word 0, then words 1 to 31, one a cycle), decodes each word in the next
cycle and writes x1..x31 into the register file through the hart's write port two cycles after
its read, one register a cycle; after the last write it requests the W redirect of the hart to
the checkpoint PC, through the redirect slot that start and debug resume use. The hart is fetched
and issued again from the redirect on. In parallel the CSRs are restored: in the cycle of the
read of word 0 the unit decodes the seven checkpoint CSR words (section State per hart) and
writes their corrected data bits back into the words' flops, and in the next cycle it writes all
seven CSRs from those flops into the hart's CSR file through the file's restore write port (one
cycle; nothing of the hart executes then); in the cycle after that write the copy is encoded
again from the restored CSRs, so that no corrected bit stays in its check bits. Rollback
latency, from the kill cycle k with no commit in progress and a free retire
cycle at once: the record is taken in k + 2 (on ``retire_o`` in k + 3), the restore reads run in
k + 3 .. k + 34 and the writes in k + 5 .. k + 36, the CSRs are written in k + 4 and copied again
in k + 5, the redirect request is raised in k + 38 and the redirect presented to the front end in
k + 39 at the earliest (about 40 cycles; the CSR restore adds no cycle); a commit in progress adds
its remaining cycles.

SECDED: a single-bit error of a checkpoint word or of a checkpoint CSR word is corrected on the
restore (and of a log entry on a commit), the corrected value is written, and it is reported as a
corrected event; the checkpoint CSR words of one restore give one event (the lowest word with an
error), in the cycle after the read of word 0, before any checkpoint word's event (like every
event of the hart it is dropped when the hart's rollback event still waits then, section EMU
events). A double-bit error cannot be corrected: a commit or restore that reads one escalates
(below). A double-bit error of a checkpoint CSR word escalates two cycles after the read of word
0 (k + 5 at the earliest), as a double-bit error of word 0 would, and the restore writes no CSR:
the CSRs keep the values they had at the kill until the restart clears them, and the copy is not
written again until the restart's start. A double-bit error found by a restore comes after the
rollback record and the rollback event, which are presented before the restore starts: the hart
then stops instead of resuming, with the uncorrected event.

Escalation: a trigger for a checkpoint to which the hart has already rolled back (no commit point
declared since the last rollback), and a double-bit error found by a commit or restore, do not
roll back. The hart is killed as above and stops (``rc_status.running`` = 0, nothing retires, no
trap, as the parity stop of release 1.0); the open interval and its held stores are discarded
(a commit in progress completes); the unit reports an uncorrected EMU event, which interrupts the
control core (firmware-first record interrupt), and RCV_STATUS shows the escalation. Only a
restart by the run controller clears the stop; firmware restarts the hart through the context
queue as in release 1.0. The stopped hart has no open interval and no held store left once the
commit in progress has released its stores and they are acknowledged; from then on the unit's
busy flag is low, so the hart reports quiesced to the restart's quiesce request as a hart
stopped by a parity error does in release 1.0, and the restart completes without the quiesce
time-out.

Interaction with run control, debug, interrupts, WFI and the watchdog
=====================================================================

* Restart (run controller pulse): kills the hart as in release 1.0; the unit drops a pending
  trigger, ends a rollback, clears the escalation and the rollback count, discards the open
  interval, its held stores and the log (the checkpoint file is about to be overwritten; held
  stores of a commit in progress or declared are still released, as committed stores drain); the
  zero walk writes the checkpoint file, and the start is the next commit point
  (PC = ``restart_pc``), which writes the checkpoint CSR words with the CSRs' reset values (the
  restart pulse clears the CSRs). RCV_ENABLE is taken at the start.
* Quiesce: while ``quiesce_req`` is high every record ends its interval, so the hart becomes
  quiesced when the commit has released its stores and they are acknowledged (the busy flag keeps
  ``lsu_idle`` low until then).
  A quiesce timeout's forced restart proceeds as above.
* Debug halt: the halt entry is a commit point; triggers wait while halted; abstract GPR writes are
  logged and the resume is an unconditional commit point with PC = dpc; an abstract CSR write
  marks the checkpoint CSR words stale, and the resume's commit point writes them (section State
  per hart).
* Interrupts: an interrupt is taken at W as a trap (commit point after it). A pending trigger
  wins over an interrupt, an exception and every other W event of the hart.
* WFI: its retire is a commit point, so the stores before it become visible while the hart
  sleeps. A rollback of a sleeping hart wakes it at the checkpoint PC, the instruction after the
  WFI (a WFI may end at any time).
* Watchdog: with RCV_WDT_ENABLE bit h set, the stage-1 time-out of hart h rolls it back; the
  time-out interrupt to the control core is raised as before. A rollback does not kick the
  watchdog.
* Poison: a poisoned load still takes its precise load access fault (a trap, so a commit point);
  re-executing it would read the same poison, so poison is not a trigger.

Retire records
==============

Records of an interval are presented when the instructions retire, as in release 1.0. A rollback
presents one rollback record, after the kill, once the commits have ended, in the first cycle
without a W-stage record (section Rollback), before the restore starts:

==========================  =================================================================
field                       value in a rollback record
==========================  =================================================================
``valid``                   1
``hart``                    the hart
``pc``                      the checkpoint PC (the PC at which the hart resumes)
``insn``                    0
``rd_we``, ``mem_valid``    0
``trap``                    1
``rollback``                1 (0 in every other record)
``cause``                   the trigger code (1 to 4, table above)
``tval``                    D: the number of records of this hart presented since the newest
                            commit point; the rollback undoes exactly these D records
``priv``                    3
==========================  =================================================================

A checker that compares the hart's records with an instruction-set simulator drops the last D
records of the hart and rewinds the simulator's stream of that hart by D records: the next record
of the hart is the re-execution of the first dropped one, at ``pc``. ``resv_clear_o`` pulses with a
rollback record as with a trap record. An escalation presents no record. A rollback record is not
counted by minstret.

EMU events
==========

The unit reports on the pipeline's error event port, source ``ERR_SRC_RCV``. The port carries
one event per cycle: the register-file parity event of a hart with checkpointing disabled first,
then the harts' events round-robin. Each hart holds its event in a register until it is taken; a
newer event of that hart replaces a waiting one only when it is more severe.

=================  ============  ===========================================================
event              severity      fields
=================  ============  ===========================================================
rollback           corrected     hart; addr = checkpoint PC; syndrome[2:0] = trigger code,
                                 [7:3] = the source register of a parity error (else 0)
escalation         uncorrected   hart; addr = checkpoint PC; syndrome[2:0] = trigger code
                                 (0 for a double-bit error), [8] = 1 for a double-bit error
                                 (of a log entry, or of checkpoint word [7:3] on a restore),
                                 [9] = 1 when it is of checkpoint CSR word [7:3] (the lowest
                                 with a double-bit error)
corrected SECDED   corrected     hart; addr = checkpoint PC; syndrome[2:0] = 5 (log entry),
                                 6 (checkpoint word) or 7 (checkpoint CSR word), [7:3] = the
                                 register number, or the CSR word (0 mstatus, 1 mie, 2 mtvec,
                                 3 mepc, 4 mcause, 5 mtval, 6 mscratch; the lowest with an
                                 error)
=================  ============  ===========================================================

Error injection
===============

Each hart's log, checkpoint file and checkpoint CSR words have their own register in the
error-injection block (EMU chapter, Registers (error injection block)):
INJ[``inj_rcv_log_base(Cfg) + h - 1``] (7 + N + h - 1) for the log of hart h,
INJ[``inj_rcv_ckpt_base(Cfg) + h - 1``] (7 + 2N + h - 1) for its checkpoint file and
INJ[``inj_rcv_csr_base(Cfg) + h - 1``] (7 + 3N + h - 1) for its checkpoint CSR words (19 to 22
for harts 1 to 4 in server-main); with ``Cfg.recovery`` = 0 none exists. The unit takes the register's value
(``inj_ctrl_t``: armed, two, bit_a, bit_b) and returns a done pulse. While armed is set:

* Log: the next write of the log RAM, that is the write of the next log entry (the entry of a
  W-stage register write at retire, of a completion or of an abstract GPR write), takes the
  injection. The entry is written into the RAM in the cycle after the register-file write; done
  is 1 in that RAM write cycle.
* Checkpoint file: the next write of a checkpoint word by a commit takes the injection: the word
  of a committed log entry (word r for xr) or word 0 with the checkpoint PC, whichever the commit
  writes first; done is 1 in that RAM write cycle. The zero walk of a reset or restart writes
  its words unchanged and leaves armed set.
* Checkpoint CSR words: the next write of the copy (section State per hart: the cycle after the
  first commit point since a write of one of the seven CSRs, or the rewrite after a restore)
  takes the injection into one word, the lowest-numbered word whose CSR was written since the
  previous copy write; the rewrite after a restore, which follows the restore's write of all
  seven CSRs, takes it into word 0. So a CSR instruction that writes mscratch (word 6) places
  the next armed injection in word 6, a trap in word 0 (mstatus). done is 1 in the cycle of the
  copy write. The restore's first cycle, which writes the corrected data bits of the read words
  back into the copy, is no copy write and takes no injection.
* The written (39,32) codeword has bit bit_a inverted, and bit bit_b as well when two is set.
  Codeword numbering of the three arrays: bits 0..31 are the data bits (the register value, the
  checkpoint PC in word 0 of the checkpoint file, or the CSR word: for word 0 mstatus MIE at bit
  3 and MPIE at bit 7, every other data bit 0), bits 32..38 the check bits 0..6, as
  ``idscp_secded_39_32_enc`` produces them. A log RAM row also holds the entry's register number
  beside the codeword; it has no index. An index of 39 or more flips nothing, and the write
  still takes the injection (done, armed cleared).
* The flip is applied to the codeword after the encoder, on the RAM's functional write data
  (before the memory self-test collar), so the decoder of the read that follows sees it as a
  stored error: a commit that reads the log entry corrects a single-bit error (corrected event,
  syndrome[2:0] = 5) or escalates on a double-bit error; a restore that reads the checkpoint word
  does the same (syndrome[2:0] = 6; section Rollback, SECDED and Escalation). A word that is
  written again before it is read loses the flip. A restore corrects the value that it writes
  into the register file, not the stored word: until a commit writes the word again, every
  restore that reads it reports the error again.
* A flipped checkpoint CSR word is read by the next restore (all seven words are read by every
  restore): a single-bit error is corrected, the restore writes the right CSR value and reports a
  corrected event (syndrome[2:0] = 7, [7:3] = the word, the lowest with an error); a double-bit
  error escalates (syndrome[9] and [8] set, [7:3] = the word, no CSR written). The copy keeps a
  flip until its next write: the restore's first cycle corrects the data bits it read, and the
  rewrite after the restore encodes the whole copy again, so a restore reports a copy word's
  error once. A copy write before the restore (a CSR write and its commit point) overwrites the
  flip.
* Exactly one write takes an injection: each RAM has one write port, the copy writes its words in
  one cycle, and done in cycle d clears armed from cycle d + 1. A log entry that a rollback or restart later discards has still taken
  it. The leading hart of a redundant pair writes no log entry, so its log injection waits until
  the hart leaves the mode and logs again; it declares no commit point either, so its copy is
  written in the mode only by the rewrite after a restore of its own unit, and its copy
  injection waits for that or for the end of the mode (the pair's CSR checkpoint is the
  trailing hart's copy, whose register takes the injection at the pair's commit points).

Timing: the bit masks are decoded from the register's flops (a compare of a 7-bit index per
codeword bit) and meet the encoder's output in one XOR per bit; done is the AND of armed with the
RAM's write enable (the log write register's valid flop; the commit's write select of the
checkpoint file; the copy's write condition, a few gates after flops). The copy's word select
is the lowest set bit of the per-word write flags (flops), an AND with the mask before the
XOR. No gate is added on the pipeline's control paths and none on the commit's or
the restore's control.

Recovery registers
==================

The recovery window of the compute-core register block (private segment, 0x0021_6000, offsets
0x000 to 0x7FF; the register chapter lists it). Bit h of a per-hart bit field belongs to hart h
(bit 0 and bits above N read 0 and ignore writes). Per-hart registers of hart h are at
0x100 + 0x10 * (h - 1). Unassigned offsets and the slots of harts above N answer with error.

* RCV_ENABLE (0x000, RW, reset: bits 1..N set): checkpointing of hart h. A write takes effect at
  the hart's next start after reset or restart; until then the hart keeps its mode (a running
  hart never changes mode between two records).
* RCV_INTERVAL (0x004, RW, reset L / 2): [6:0] records per interval; 0 disables interval commit
  points (an interval still ends at 255 records); values above L - 5 act as L - 5. For a pair in
  redundant-thread mode it is K, the leading hart's records between two LVQ entries (0 acts as
  L - 5; section Redundant-thread mode).
* RCV_WDT_ENABLE (0x008, RW, reset 0): the watchdog stage-1 time-out of hart h triggers a rollback.
* RCV_CKPT_PC[h] (0x100 + 0x10 (h - 1), RO): checkpoint PC of the newest commit point.
* RCV_STATUS[h] (0x104 + 0x10 (h - 1), RO, reset 0): [1:0] state (0 run, 1 commit in progress,
  2 rollback, 3 stopped by an escalation), [2] checkpointing active, [3] trigger pending,
  [15:8] rollbacks since the start of the hart (saturating at 255), [23:16] log entries in use,
  [28:24] held stores in use.

Redundant-thread mode
=====================

With ``Cfg.rtm`` the compute harts run in pairs that execute one thread twice and compare it in
hardware. Pair p (p = 0 .. N / 2 - 1) is hart 2p + 1, the *leading* hart, and hart 2p + 2, the
*trailing* hart: pair 0 is harts 1 and 2, pair 1 harts 3 and 4 (server-main). ``Q`` is
``Cfg.rtm_lvq_entries`` (16 in server-main) and ``C`` is ``Cfg.rtm_scq_entries`` (8). A pair
delivers one thread of work: the leading hart performs every memory access and takes every
interrupt, the trailing hart re-executes the same instructions from the same context and checks
them. With ``Cfg.rtm`` = 0 none of this logic exists (generate on the field) and the offsets
0x00C to 0x01F of the recovery window answer with error. ``Cfg.rtm`` requires the recovery unit
and an even N (``cfg_check``); the unit also requires Q >= 8 and C >= 8 (elaboration check),
because four entries of each queue are kept for the instructions in flight.

Server-main sets ``Cfg.rtm`` (two pairs, Q = 16, C = 8); bringup-min has no recovery unit.

Division of work
----------------

* The leading hart runs as an ordinary hart: it fetches, executes, reads memory, performs its
  accesses and takes its own interrupts. Its stores are held stores (section Held stores and the
  store buffer), released only when the trailing hart has retired and compared them (below).
* In redundant mode a context-queue pop of the leading hart is not answered from the queue's
  peek at W while the hart's busy flag (below) is high: it parks and is performed after commit,
  like every other fast-page access, so that no pop is performed before the trailing hart has
  checked the records before it.
* The trailing hart fetches and executes the same instructions but performs no data access: its
  load, store, LR, SC and AMO instructions send no request to the load-store unit (the compute
  pipeline's X stage does not present them; FENCE and FENCE.I of the trailing hart are not sent
  either, their effects are the leading hart's). It takes the leading hart's results instead,
  from two queues of the pair:

  - the *load value queue* (LVQ, Q entries): one entry per record of the leading hart that the
    trailing hart cannot reproduce by itself, in program order;
  - the *store compare queue* (SCQ, C entries): one entry per held store of the leading hart.

* Record numbers. Each hart of a pair numbers its records (section Terms; a rollback record is
  not numbered) from 0, modulo 256; the numbering restarts at 0 at the *pair reset*: a restart
  pulse of either hart, the discard of a rollback or escalation (section Rollback of a pair), a
  write that changes the pair's RTM_CTRL bit, and every cycle in which the leading hart's
  restart quiesces it (``quiesce_req``). The pair reset also empties both queues and clears the
  lag; the trailing hart's instruction checked in M in that cycle gets no flags.
* Lag: the number of records that the leading hart has retired and the trailing hart has not,
  since the pair reset; a register of the pair, updated in the cycle after each record. It never
  exceeds 128.
* Each queue entry carries the record number n of the leading hart's record that made it. The
  trailing hart's record with number n uses exactly the entries numbered n.

Entries of the LVQ (pushed from the leading hart's W-stage record, one per record at most):

===========  ================================================================================
kind         made by a record of the leading hart that is
===========  ================================================================================
ACCESS       a load, LR, SC or AMO that retires, and a store that retires as a completion
             (a store performed after commit: register bus, fast page): the
             operation, address, byte enables, write data (stores, SC, AMO), the value
             written to rd (load data, the old word of an AMO, the SC result), and a flag
             *performed*: the record is a completion (the instruction parked, and the
             load-store unit performed the access after the park: a miss, or an access
             performed after commit)
FAULT        a trap whose cause comes from the load-store unit (load or store/AMO access fault:
             a poisoned load, an AXI or register-bus error response, a firewall fault; the
             fault of a completion): the address and the cause
IRQ          an interrupt trap: the cause (mcause without the interrupt bit)
CSR          a CSR instruction on a non-deterministic CSR (list below) that retires: the CSR
             address, the value written to rd, and the CSR write data with a flag that the
             instruction writes the CSR
MARK         a record that makes no other entry and is not a held store, and that either has a
             CSR effect (a trap by the instruction's own exception, an MRET, a CSR write: a
             *CSR mark*, with its class and, for a CSR write, the CSR address and write data),
             or is the first such record after K records without an LVQ entry (an *interval
             mark*; K below): the PC of the record
===========  ================================================================================

Every LVQ entry also carries the leading hart's register-write signature at its record n
(section Register-write signatures): the signature after record n (its own register write
included), and for an interval mark the signature before record n (after record n - 1). K is
the interval as the trailing hart's unit takes RCV_INTERVAL (section Recovery registers: at most
L - 5), with 0 read as L - 5: so at most K records of the leading hart pass between two of its
LVQ entries, apart from held stores (which write no register).

Entries of the SCQ: a store of the leading hart that retires at W without a park (so that it
enters the leading hart's held-store queue in that cycle): address, byte enables and write data.

Non-deterministic CSRs, whose reads the trailing hart takes from the LVQ: ``mhartid`` (0xF14),
``mip`` (0x344), ``mcycle`` and ``minstret`` with the performance-monitor counters (0xB00 to
0xB1F) and their high halves (0xB80 to 0xB9F), and the unprivileged counter views ``cycle``,
``time``, ``instret`` and ``hpmcounter3`` .. ``hpmcounter31`` (0xC00 to 0xC1F) with their high
halves (0xC80 to 0xC9F). So the trailing hart reads the leading hart's ``mhartid`` (its program
takes the leading hart's path), the leading hart's interrupt-pending bits and counters. Every
other CSR is read from the trailing hart's own CSR file (the two files hold the same values
while the pair agrees). The trailing hart takes the entry's value in W; before W its CSR
instruction carries its own CSR value, so an instruction of the trailing hart that reads that rd
waits in D until the CSR instruction is in W and reads the value written there, as after a load
(compute pipeline chapter, Issue and hazards): no forwarding from X or M gives it the trailing
hart's own value.

Interrupts: the trailing hart's interrupt lines (external, timer, software, local) never cause a
trap of it and never wake it; its WFI retires without sleeping (a WFI may end at any time). The
trailing hart takes an interrupt trap exactly at the record number of the leading hart's
interrupt trap, with the same cause, from the IRQ entry. The leading hart sleeps in WFI and
takes its interrupts as an ordinary hart.

Register-write signatures
-------------------------

Each hart of a pair in redundant mode keeps a *signature* of its register writes: a 32-bit
multiple-input signature register S, cleared by the pair reset, that takes every register write
of the hart's W stage (a record that writes rd, x1..x31: ALU, shift, multiply, divide
completion, link, load, LR, SC, AMO, CSR read; the value that enters the register file). A write
of value v to register r steps it:

    S' = x * S + d (mod P), with d = v XOR (r << 27)

that is, S shifted left by one bit, XORed with the primitive polynomial P = x^32 + x^22 + x^2 + x
+ 1 (0x0040_0007 below x^32) when the bit shifted out is set, and XORed with d. A record that
writes no register leaves S as it is; a rollback's restore writes, the zero walk and the
debugger's register writes do not enter it. The leading hart's signature after each of its
records travels in its LVQ entries; the trailing hart's is compared with it at every commit point
of the pair (below): the common checkpoint is written only from an interval whose register
writes agree.

* What a compare finds: the signature is linear, so after the harts' writes differ at one
  record, the difference of the two signatures is the difference of that write multiplied by a
  power of x modulo P, never 0 (P is primitive: x is invertible of order 2^32 - 1): a divergence
  confined to one register write (a wrong value, a write to another register) is always found at
  the next compare. A divergence of several writes escapes only when the differences cancel;
  for differences that are independent and random the probability is 2^-32 (2.3 x 10^-10), and
  the same difference in two writes never cancels (that needs 2^32 - 1 writes between them). A
  write that one hart makes and the other does not changes the number of steps and is found
  with the same probability.
* What it does not see: a register-file word changed without a write (an upset) enters the
  signature only through the writes that read it; the checkpoint file takes the log's values,
  which are the written ones, so such a word never reaches the checkpoint by a commit, and a
  rollback restores its last written value. Values that leave the hart without a register
  write are compared by the other checks: stores and accesses (kinds 1, 2), CSR writes (kind 5).
* Timing: the step is one XOR level (three inputs per bit, at most four on the bits of r and
  of the taps) after the W-stage write data, into a register of the hart's pair.

Checks at the trailing hart
---------------------------

The trailing hart's instruction with record number n is checked while it is in M, against the
oldest LVQ entry and the oldest SCQ entry that no older instruction of the trailing hart uses; the
results are registered and act when the instruction is in W (cycle w). A divide that has not
completed (its record is its completion) is not checked, except for an interrupt (rule 1). In
priority order:

#. An IRQ entry numbered n: the trailing hart takes the interrupt trap with the entry's cause in
   place of the instruction (the trap record has number n), and the entry is consumed. If the
   instruction is a completion (a divide completion, which cannot take an interrupt), the record
   is a mismatch of kind 3.
#. The instruction is a memory access (load, store, LR, SC, AMO) without an exception of its own:

   * a store, with an SCQ entry numbered n: address, byte enables and the enabled bytes of the
     write data must be equal (kind 1 otherwise);
   * else an ACCESS entry numbered n: operation, address, byte enables and, for a store, SC or
     AMO, the enabled bytes of the write data must be equal (kind 2 otherwise); rd takes the
     entry's value;
   * else a FAULT entry numbered n: the address must be equal (kind 2 otherwise); the trailing
     hart takes the trap with the entry's cause (``mtval`` = the address);
   * else: kind 4.

#. The instruction is a CSR instruction on a non-deterministic CSR, without an exception of its
   own: a CSR entry numbered n with the same CSR address, and, when either instruction writes the
   CSR, both writing it with the same write data (kind 5 otherwise; kind 4 without an entry
   numbered n); rd takes the entry's value.
#. Any other record (including an exception of the instruction itself): a MARK entry numbered n
   with the PC of the instruction and the same class (interval mark; a trap by the instruction's
   own exception; an MRET; a CSR write), kind 4 otherwise; for a CSR mark of a CSR write the same
   CSR address and write data, kind 5 otherwise. Without a MARK entry, an entry numbered n in
   either queue is a mismatch of kind 4.
#. A record that passes the rules above and consumes an LVQ entry (of any kind) is a commit point
   of the pair: its signature must equal the entry's (kind 6 otherwise). For an interval mark
   the compared signature is the one before record n (the trailing hart's W record of the same
   cycle included), for every other entry the one after it: with rd's value, the entry's (ACCESS,
   CSR) or the instruction's result in M (a CSR mark of a CSR instruction), and no write for a
   trap or an MRET.

Mismatch kinds (RTM_STATUS, EMU syndrome[2:0]):

=====  ======================================================================================
kind   the trailing hart's record n and the leading hart's differ in
=====  ======================================================================================
1      a held store: address, size (byte enables) or data
2      an access of the LVQ: operation, address, size or write data; or a fault's address
3      an interrupt point: the leading hart took an interrupt at a record number at which
       the trailing hart retires a completion
4      the sequence: one hart's record n is an access, a fault, an interrupt, a
       non-deterministic CSR read or a mark and the other hart's is not, or is of the other
       queue, or of another PC or class of mark
5      a CSR: the CSR address of a non-deterministic CSR read, or the address or write data of a
       CSR write
6      the register state: the signatures of the harts' register writes at a commit point of the
       pair (rule 5, or the caught-up point below)
=====  ======================================================================================

A record that matches consumes its entries when it retires (or traps). A mismatching instruction
does not execute: in its W cycle w it has no register, CSR or memory effect and no record, and
the mismatch is a rollback trigger (code 2, ``TRIG_MISMATCH``) of the trailing hart's recovery
unit in the same cycle, like a register-file parity error. The pair's harts are killed in w + 1
(section Rollback of a pair). The W-stage priority of the trailing hart is: restart or rollback
kill, interrupt from the LVQ, mismatch, register-file parity error, debug entry, exception,
retirement. A mismatch of kind 6 at a caught-up point has no instruction: it is a trigger of the
trailing hart's unit in the cycle of the compare. Either way the rollback returns both harts to
the common checkpoint before the interval, so no commit takes the differing writes.

Commit points, held stores and the common checkpoint
----------------------------------------------------

The trailing hart's recovery unit holds the pair's checkpoint; the leading hart's unit holds its
stores.

* The trailing hart's unit declares the pair's commit points, and only these (the rules of
  section Commit points do not apply to it, apart from its start; a debug halt, a resume and a
  cleared RUN bit of the trailing hart are no commit points):

  - *at an entry*: after a record n that consumes an LVQ entry and passes its checks, the
    signature compare of rule 5 included (so after every access, fault, interrupt,
    non-deterministic CSR read and CSR mark of the leading hart, and after every access
    performed after commit); for an interval mark before record n (between records n - 1 and
    n, in the W cycle of record n);
  - *caught up*: while the lag is 0 and its open interval is not empty (the trailing hart then
    has nothing in flight: it has retired every record that the leading hart has), at its
    current point, when the harts' signatures are equal; when they differ, the trailing hart's
    unit takes a mismatch of kind 6 instead (event addr: the trailing hart's next PC).

  While a trigger is pending, only the point after an access performed after commit is declared
  (the trigger waits for it, section Rollback of a pair). Its commits write its checkpoint file as
  in section Commit. Because the trailing hart checks every record before it retires and every
  commit point compares the register-write signatures, an interval of the trailing hart contains
  only records that agreed with the leading hart's records of the same numbers, and register
  writes that equal the leading hart's. An interval holds at most K + 1 register writes (K
  records between two LVQ entries of the leading hart, and the record of the entry), which the
  log holds once the commit before it has drained (K + 1 <= L - 4: the trailing hart's issue
  stall of a nearly full log ends when that commit ends, which waits for nothing else).
* The leading hart's unit keeps no log and declares no commit point of its own; its checkpoint
  file is not used. Its held stores are pushed at W as in section Held stores and the store
  buffer (each also makes an SCQ entry). A held store is *compared* when the trailing hart's
  record of the same number retires and consumes its SCQ entry. At every commit point of the
  trailing hart, every compared held store of the leading hart becomes part of the commit and
  is released to the store buffer (one copy: the trailing hart has no store to release), oldest
  first, by the release rules of that section. A held store that is not compared stays held.
  The leading hart's held-store queue takes the commit point in the cycle after it (a register
  of the pair): in that cycle it closes the stores compared up to the point, and a discard of
  that cycle (a rollback, a restart or the leading hart's quiesce) keeps them; a store compared
  in that cycle belongs to the next commit. So a store is released from the second cycle after
  its commit point on, and only after it.
* The common checkpoint of a pair is the trailing hart's newest checkpoint: the state after the
  trailing hart's record n, which equals the leading hart's state after its record n (every
  record up to n agreed, and every held store of the leading hart up to record n is released
  with the commit, none after it).
* The leading hart's busy flag (section Held stores and the store buffer) is also high while the
  pair is not caught up: while the lag is not 0 or the trailing hart's open interval is not
  empty, except while the leading hart quiesces for a restart (this term follows the run
  controller's quiesce request one cycle late: it falls one cycle after the request rises and
  rises one cycle after the request falls, the cycle after the restart pulse, in which the
  restarted hart has nothing in flight). A FENCE with stores, and every access that the leading
  hart's load-store unit performs
  only after commit (uncached and device accesses, register bus, fast page, AMO, LR, SC,
  FENCE.I), therefore waits until the trailing hart has retired every record before it and the
  commit point there has released the held stores before it. The access is then performed once,
  by the leading hart.
* CSRs: every record of the trailing hart with a CSR effect (a trap, an MRET, a CSR write)
  consumes an LVQ entry, so it is checked (its PC, class, CSR address and write data) and its
  signature compared before it executes, and it ends its interval. Its checkpoint CSR words
  therefore hold the CSR part of the common checkpoint (section State per hart: the copy after
  the pair's commit point). The leading hart's CSRs may be ahead; a rollback writes them from the
  trailing hart's copy (below). The leading hart's own checkpoint CSR words are not used (its
  unit declares no commit point), like its checkpoint file.

Slack and stalls
----------------

* The leading hart is not issued while fewer than 4 LVQ entries or fewer than 4 SCQ entries are
  free (an entry in the push register counts as used), while the lag is 124 or more, while its
  held-store queue is nearly full (section Commit points, rule 2: fewer than four free), while a
  trigger of the pair is pending or the pair's rollback runs (until its own redirect), and from
  reset, from a restart pulse of either hart of the
  pair and from a write that sets the pair's RTM_CTRL bit until both harts have taken their
  start redirect after it.
* The trailing hart is issued only while the lag exceeds the number of its instructions in X, M
  and W (a divide in the divider blocks its issue already): every instruction of the trailing
  hart has the leading hart's record of the same number retired before it issues, and its
  entries are in the queues (written two cycles after the leading hart's W) before it reaches M
  (at the earliest three cycles after that W).
* Bounds: LVQ use <= Q, SCQ use <= C, lag <= 128, the leading hart's held stores <= S, and the
  trailing hart's log by the interval bound above (K + 1 register writes between two commit
  points; a run of held stores, which writes no register, ends at the latest when the leading
  hart's held-store queue is nearly full: the leading hart stops, the trailing hart catches up,
  and the caught-up point releases them).

Deadlock freedom. The trailing hart waits only for records that the leading hart has already
retired (its issue condition); it never waits for a commit of the leading hart, for a queue
entry that the leading hart has not written, or for a memory access. The leading hart waits for
the trailing hart in three ways: a full queue or the lag bound (the trailing hart then has at
least one record to retire, so it issues and consumes), its held-store queue nearly full, and the
busy flag of an access performed after commit (in both the trailing hart catches up, the lag
reaches 0, the caught-up commit point is declared and releases every compared store, or its
signature compare fails and the pair rolls back; the trailing hart's commit never waits for the
leading hart). The trailing hart's log never blocks it for good: its interval ends within K + 1
register writes at an entry (above). So both harts progress while both run.
A hart of the pair that the debugger halts, or whose RUN bit is clear, stops the other one at the
latest when the slack is used up; it resumes when the stopped hart runs again.

Rollback of a pair
------------------

Every rollback trigger of either hart is a trigger of the pair, taken by the trailing hart's
recovery unit: a mismatch (code 2), a register-file parity error of either hart (code 1; of the
leading hart: its W instruction does not execute), the watchdog stage-1 time-out of either hart
with its RCV_WDT_ENABLE bit (code 3), a ROLLBACK command of either hart (code 4). The drop and
merge rules of section Rollback apply with the trailing hart's state; a parity error of the
leading hart whose trigger the trailing hart's unit cannot take (the trailing hart is halted by
the debugger, not started, or in a rollback already) stops the leading hart as the parity error
of a hart with checkpointing disabled. While the LVQ holds an ACCESS entry with the performed
flag, a trigger other than a mismatch or a parity error of the trailing hart waits (the trailing
hart retires the records up to that entry, at most the lag, and declares the commit point after
it), and so does such a trigger once the leading hart has been parked with its busy flag low
in a cycle before (its access may be performed: the trigger waits for the completion, as in
section Rollback; in the first such cycle the pair's kill holds the parked request back before
its issue); so an access performed after commit is not performed again. The leading hart is not
issued while a trigger of the pair is pending.

* Kill: in the cycle k after the trigger, both harts are killed as section Rollback describes
  (for a mismatch detected at the trailing hart's W in cycle w, k = w + 1).
* The trailing hart's unit proceeds as section Rollback: it waits for its commits to end, in
  cycle d discards its open interval and presents its rollback record (``tval`` = D, its records
  since the common checkpoint), restores x1..x31 from its checkpoint file and requests its
  redirect to the checkpoint PC.
* In cycle d the leading hart's unit discards its held stores that are not part of a commit
  (compared or not; the stores of commits in progress are still released), the pair reset
  empties both queues and clears the lag and the record numbers, and the leading hart's CSRs
  mstatus, mie, mtvec, mepc, mcause, mtval and mscratch are loaded from the trailing hart's CSR
  flops.
* The leading hart presents a rollback record formed in cycle d, in the round-robin order of
  the records with the trailing hart's: ``pc`` = the common checkpoint PC, ``cause`` = the trigger code, ``tval`` =
  D_L, the number of its records since the common checkpoint (the trailing hart's D plus the lag
  at the kill), with the fields of section Retire records.
* Each restore write of the trailing hart's register file writes the leading hart's register
  file in the same cycle (same register, same value), and the CSR restore write of the trailing
  hart (the corrected checkpoint CSR words, section Rollback) writes the leading hart's CSRs in
  the same cycle: both harts resume with the CSRs of the common checkpoint, also when a CSR flop
  of the trailing hart was upset before the load of cycle d. When the restore has ended the trailing
  hart requests its redirect to the common checkpoint PC, and the leading hart requests the
  same redirect from the next cycle on; the W redirect port grants one request a cycle (lower
  hart first), each in a cycle without a W-stage redirect.
* Escalation (section Rollback, escalation: a second trigger for one checkpoint, a double-bit
  error of the trailing hart's log, checkpoint file or checkpoint CSR words) stops both harts,
  with the trailing
  hart's uncorrected event and no rollback record; the leading hart's open held stores are
  discarded. Firmware restarts both harts.
* A rollback does not repeat an access performed after commit, except when the trigger is a
  mismatch on that access itself (its address or data differ between the harts, or the
  signatures at its record) or a parity
  error of the trailing hart before it has retired that access: the access was performed before
  the trailing hart could check it, and the re-execution performs it again.

Events: every mismatch is an EMU event, source ``ERR_SRC_RTM``, severity corrected, hart = the
trailing hart, addr = the PC of the trailing hart's mismatching instruction (for kind 6 at a
caught-up point: the trailing hart's next PC, the PC of the commit point that was not declared),
syndrome[2:0] = the kind (1 to 6), offered from cycle w + 1 (from the cycle after a caught-up
compare) on the pipeline's error port (round-robin with the recovery unit's events, each waiting
in its register until taken). The rollback itself is the trailing
hart's rollback event (source ``ERR_SRC_RCV``, trigger code) or its escalation, as in section EMU
events; the leading hart reports no rollback event.

Start, stop, restart, debug and the watchdog
--------------------------------------------

* RTM_CTRL bit p sets pair p in redundant mode. A write that changes bit p is performed only
  while both harts of the pair are *stopped*: RUN bit clear, no restart in progress, no
  instruction in flight, no parked access, and the recovery unit idle (no commit in progress, no
  held store). Otherwise the write does not change bit p and is answered with error (the other
  bits of the write still take effect). A write that changes bit p resets the pair (pair reset)
  and, when it sets the bit, clears the pair's mismatch count; after a write that sets it,
  neither hart executes until both have been restarted (start, below).
* In redundant mode both harts have checkpointing regardless of RCV_ENABLE (taken at the start).
* Start: firmware writes the same RESTART_PC for both harts, then one RESTART command with both
  bits and one RUN write with both bits. Both harts start from the same context (the restart's
  zero walk and CSR reset); the leading hart is not issued until both have taken their start
  redirect. A context for the pair is sent through the context transfer queue to the leading
  hart only (its destination mask names the leading hart): the trailing hart's pops are LVQ
  entries.
* Stop: firmware clears the leading hart's RUN bit, waits until RTM_STATUS shows a lag of 0 and
  0 SCQ entries (the trailing hart has caught up and its commit point has released the stores),
  then clears the trailing hart's RUN bit; then it may clear the pair's bit.
* Restart: firmware restarts both harts with one RESTART write (both bits). The quiesce of the
  leading hart discards its held stores that are not part of a commit (the restart would
  discard them), so it does not wait for the trailing hart; the quiesce of the leading hart also
  resets the pair, so the trailing hart stops issuing until the restart. A restart of one hart of
  a pair alone leaves the harts out of step: their results are undefined until both harts are
  restarted together.
* After the pair's bit is cleared, firmware restarts both harts before it runs them: the leading
  hart has no checkpoint of its own from the time in redundant mode.
* Debug: a halt, resume or step acts on the hart that the debugger names; the other hart of the
  pair runs until the slack is used up (above). Abstract register and CSR writes reach only the
  hart that they name: the pair then diverges, and a later mismatch rolls both back to the
  trailing hart's checkpoint (which includes a write to the trailing hart).
* Watchdog: the pair's heartbeat is the leading hart's (its fast-page store); the trailing hart
  performs no store, so firmware leaves it out of the watchdog's monitored-hart mask. The
  time-out of either hart with its RCV_WDT_ENABLE bit set rolls the pair back.

Redundant-thread registers
--------------------------

In the recovery window (``Cfg.rtm`` only; P = N / 2 pairs):

* RTM_CTRL (0x00C, RW, reset 0): bit p (0 .. P - 1) = pair p in redundant mode (write rule above);
  other bits read 0 and ignore writes.
* RTM_STATUS[p] (0x010 + 4 p, RO, reset 0): [7:0] mismatches of the pair since its bit was set
  (saturating at 255), [10:8] the kind of the last mismatch (1 to 6, section Checks at the
  trailing hart; 0: none), [11] the pair's bit,
  [18:12] LVQ entries in use, [23:19] SCQ entries in use, [31:24] the lag. Offsets of pairs
  above P - 1, up to 0x01F, answer with error; writes answer with error.

Timing
------

* The LVQ (Q entries of 155 bits) and the SCQ (C entries of 76 bits) are flops, each written
  from a push register that holds the leading hart's W-stage record for one cycle; the oldest
  and the next entry of each are read through the pointer multiplexer.
* The checks are registered: in M the trailing hart's instruction is compared with the oldest
  and the next entry of each queue and with its record number (the trailing hart's count, plus 1
  when its W instruction retires in that cycle); the W instruction's consumption selects one
  result at the clock edge. In W the interrupt, the mismatch, the substituted rd value and the
  fault are flops.
* Latency: a mismatch acts in the W cycle w of the trailing hart's instruction (no effect, the
  trigger), the pair's kill is in w + 1, the mismatch event is offered from w + 1, and the
  rollback runs as section Rollback from k = w + 1 (the trailing hart's record at k + 2 at the
  earliest, the redirects about 40 cycles after k).
* The leading hart's issue condition is a compare of flops (queue counts, push registers, lag);
  the trailing hart's a compare of the lag register with a count of three stage valid bits.
* Signatures: each hart's signature register is stepped by its W-stage register write, one XOR
  level after the register file's write data (beside the register file's own write, the same
  path); the leading hart's stepped value also enters the LVQ push register. The compare of
  rule 5 starts from flops only: the trailing hart's signature register, stepped (for the
  candidates with a W record of the trailing hart in that cycle) by its W write as the W flops
  give it (its result, or the LVQ value, with rd and the write enable from the W flags; an
  assertion checks it against the register-file write), stepped by the M instruction's write
  (its result in M, or the entry's value), a select of the before or after form, and the 32-bit
  equality with the entry's signature (an XOR and a five-level AND tree): about twelve gate levels
  before the late select by the W record that the other checks take, into the W flags; far within
  the 2,500 ps cycle, with no path from the load-store unit's response and none into the kill.
  The caught-up compare is an equality of the two signature registers with the lag's zero test,
  into the trailing hart's commit point and its trigger register.
* The trailing hart's commit point follows its late W record (the load-store unit's W response,
  the pipeline's retire, the record's checks and the log position compare); it reaches the
  leading hart's held-store queue through a register of the pair (section Commit points, held
  stores and the common checkpoint), so no path runs from the W record into the close of the
  leading hart's queue in one cycle. The trailing hart's own held-store queue takes only the
  commit points of a hart outside a pair: the trailing hart performs no data access, so its
  queue holds no store while the pair's bit is set (an assertion; the bit changes only while
  both units are idle), and the pair's commit point enters no held-store queue in its cycle. In
  its cycle it enters the trailing hart's interval registers only (the log's commit-point
  pointer, the record count, the checkpoint PC, the commit's PC flag and the flag of a rollback
  to the newest checkpoint).
* The trigger hold is a register of the pair, written with the hold of the next cycle (the next
  values of its terms: the performed entries in the LVQ and its push register, the leading
  hart's park with its busy flag low, the trailing hart's blocked W instruction); the trailing
  hart's kill is an AND of flops. The leading hart's busy term of the pair (lag and open
  interval) takes the run controller's quiesce request from a register.

Microarchitecture
=================

Files (``rtl/recovery``):

==================  ========================================================================
module              function
==================  ========================================================================
idscp_rcv_pkg       types and constants of the unit
idscp_rcv_top       one unit per hart, release arbiter, event merge, recovery window
idscp_rcv_hart      one hart: log and checkpoint RAMs with their SECDED encoders and decoders
                    and error injection, interval and commit control, trigger and rollback
                    sequence
idscp_rcv_csr_ckpt  one hart's checkpoint CSR words: their SECDED encoders, flops and
                    decoders, the copy after a CSR write, the restore write and its errors
idscp_rcv_stq       held-store queue with the load compare
idscp_rcv_regs      the recovery window's registers (with ``Cfg.rtm``: RTM_CTRL, RTM_STATUS)
idscp_rcv_pair      one hart pair in redundant mode (``Cfg.rtm``): push registers, record
                    numbers, lag, issue conditions, the M-stage checks and their W flags,
                    the pair's triggers, the leading hart's rollback record, mismatch event
idscp_rcv_rtmq      a queue of a pair (the LVQ or the SCQ) with its oldest and next entry
idscp_rcv_sig       the register-write signatures of a pair: the leading hart's signature
                    for the LVQ entries, the trailing hart's signatures that the M-stage
                    checks compare, the compare of the two registers (caught up)
==================  ========================================================================

Timing: the W-stage register-file write is registered, encoded in the next cycle and written
into the log RAM (a commit does not read an entry in its write cycle); the commit reads the RAM,
decodes its output into a register and encodes from that register into the checkpoint RAM's
write; the restore reads the checkpoint
RAM, decodes and drives the register file's write port from a register. The checkpoint CSR
words: the CSR file's write flag is a flop (set from its write enables at W, a load on those
nets and no gate in their paths), the commit point is registered in the unit, and the copy is
encoded from the CSR flops into the copy's flops in the next cycle (one XOR tree of depth four);
on the restore the copy's flops are decoded into their own data bits and the error flags
registered, and in the next cycle the data flops drive the CSR file's restore port (no decoder
on that path), the last (lowest-priority) choice of its next-state selection, whose select is an
AND of two flops of the unit; the pair bit selects only the leading hart's restore enable, its
data follow the leading hart's own write (none in redundant mode, an assertion). Nothing of the
copy reaches the kill, the hart control or the front end. The held-store compare
takes the M-stage load address from the D-cache's M register: one 29-bit equality and one 8-bit
byte-enable AND per entry, an OR over the entries, a select by hart, into the store buffer's
overlap output. No loop runs over the log or the held stores in one cycle.

The outputs into the pipeline's hart control and the load-store unit are flops or a few gates
after flops, and no input of the run controller enters them: the kill is an AND of flops (the
pending trigger, the unit state, the hart's debug-halt flag, the performed flag and, in a pair,
the trigger hold register; a restart pulse kills the hart by itself and takes priority in the
unit), the busy flag an OR of the commit state, the held-store count, the rollback state and the
kill. The pair bit of RTM_CTRL selects the leading hart's control outputs only; its restore data,
redirect PC and rollback record are selected by the leading hart's own requests (its unit makes
none in redundant mode, an assertion), so the bit's flop drives few loads.

Assertions: log and held-store occupancy never exceed their size; a commit and a rollback
restore never overlap; the checkpoint CSR words are not copied during a restore, never for a
commit point before a W record that writes a CSR, and decode without error in the cycle after
they are copied; the CSR file's restore write never meets a load, trap, MRET or CSR write; held
stores are released in order (the released entry is the oldest);
a held store is released only when its commit is in progress; nothing of the hart retires
between the kill and the redirect.
Redundant-thread pairs: neither queue overflows or underflows; a leading record makes at most
one entry; the lag never exceeds 128, and once both harts are in step after a pair reset the
trailing hart never retires a record that the leading hart has not, and has no more
instructions in X, M and W than the lag; a mismatching instruction has no record; a compare
of a held store finds an open, uncompared one; the two kinds of commit point (own and led)
never meet in one held-store queue; the trailing hart pushes no store and holds none; a CSR
load of a leading hart never meets a trap, MRET or CSR write of it; the trailing hart's W-stage
write as its W flops give it equals its register-file write; a commit point of the pair lies
either after or before its record, not both; the open interval of a trailing hart holds at most
L - 4 log entries; the two harts' signatures never take a write in the same cycle. In the
compute pipeline: no instruction of a trailing hart in X takes an operand forwarded from an
older instruction of the hart in M or W whose result comes from the LVQ.

Verification status
===================

The unit's own tests (``top_rcv_*``, test plan section Recovery unit) are written from this
chapter, apart from the design; all ten pass on the revision before the redundant-thread mode
(the runs below are of that revision unless they say otherwise). Run by the designer:

* ``make lint`` and ``make elab`` pass (the run controller's triplication check: 359 bits,
  1,077 flops, none outside a triplicated register).
* Bring-up: Yosys ``synth -flatten -noabc`` of ``idscp_top_bringup_min`` (generic cells) gives
  481,047 cells with the same count of every cell type as the revision before the recovery unit
  (a comparison of counts, not an equivalence proof).
* The existing compute-core and top-level tests with checkpointing active on every hart from
  reset (server-main): ``cmp_random``, ``dc``, ``top_boot``, ``top_ipc``, ``top_ipc4``,
  ``top_errors``, ``top_rand_mt``, ``top_inject_reach`` and ``top_seu_array`` pass (and
  ``cmp_random``, ``dc``, ``top_errors`` and ``top_rand_mt`` in bring-up), every retire record
  compared with the reference model and Spike, and the AXI traffic and final memory with the
  specification and the model (held stores, their release in program order and the waits of
  FENCE and of the accesses performed after commit are on every store of these runs). The
  four-hart CRC32 figure is unchanged with checkpointing on (1.000 from cache, 0.811 from the
  DTCM). In ``top_seu_array`` the two register-file upsets that an instruction read are logged
  by rollback events and the runs' results are right (the restore rewrote the registers).
* Tests whose expectations this chapter changes follow it in server-main: the parity-stop cases
  of ``cmp_directed`` (phase "register-file parity stop and restart"), ``top_fw_kill`` and
  ``top_emu`` run on harts started with their RCV_ENABLE bit cleared (the stop of a hart with
  checkpointing disabled), and the model of ``runctl`` has ROLLBACK at offset 0x008.
* Scratch run (not part of the test suite): the control core issues 40 ROLLBACK commands to
  hart 1, one about every 400 cycles, while it builds its CRC32 table and buffer by stores and
  checksums them from cacheable external memory with random AXI latency, back-pressure and
  out-of-order responses; the checker drops the records that each rollback record undoes and
  rewinds Spike's stream by ``tval``: all 57,253 records of hart 1 agree with Spike, the result
  and done words are right. A run with a ROLLBACK every 120 cycles escalated, as specified, on
  the third: the hart had retired nothing since the rollback before, so the command was a
  second rollback to one checkpoint.
* ``top_rcv_ecc`` (test plan): single-bit and double-bit errors of log entries and checkpoint
  words, written into the two RAMs through the bench's back door and through the
  error-injection registers (section Error injection): the corrected events, the restored
  registers and the escalations pass.
* Not run by any test: the injection of a log entry written by an abstract GPR write.

Checkpoint CSR words (server-main, seed 1):

* ``top_rcv_csr`` (test plan, section Recovery unit) passes: upsets of mscratch, mtvec, mepc and
  mie on harts 1 to 4, each followed by a ROLLBACK command, are repaired (every later CSR read
  agrees with the model and Spike); with a single-bit error planted in the copy word of the
  upset CSR (mcause data bit 3, mtval check bit 36, mstatus MPIE bit 7, mscratch data bit 0) the
  corrected value is restored and each rollback has its corrected CSR-word event (syndromes
  0x27, 0x2F, 0x07, 0x37, addr the rollback's checkpoint PC, six cycles after the rollback
  event at the EMU's port); a double-bit error in hart 4's mscratch word escalated after its
  rollback record (syndrome 0x330), mtvec kept its upset and mscratch its value, and the
  firmware's restart reran the hart's program. Its first part (the four CSR-flop upsets), run on
  the revision before the copy, failed there: each hart's next CSR read returned the upset value
  (for example hart 1 mscratch 0x5D5D0301 against 0x5D5D0101 of the model and Spike), and the
  program's own compares failed.
* At this revision: ``make test TEST_TIMEOUT=3600 TESTS="top_rcv_csr top_rcv_ecc top_rcv_rc4
  top_rcv_seq top_rcv_full top_rcv_rand top_rcv_escalate top_rtm_rollback top_rtm_csr_data
  top_rtm_base rcv_stq cmp_directed cmp_random cmp_ipc cmp_zb cmp_rand_zb"``: all 19 runs pass
  (``cmp_directed``, ``cmp_random`` and ``cmp_zb`` in both configurations, the others in
  server-main; the longer time limit because the default 600 s expired on the loaded machine
  while ``top_rcv_csr``, ``top_rcv_escalate``, ``top_rcv_rand`` and ``top_rcv_rc4`` were still
  running). ``top_rcv_csr``: the events above, each corrected CSR-word event six cycles after its
  rollback event; ``top_rcv_rc4``: restore (kill to resume redirect) 36 cycles in every one of
  469 rollbacks. ``make lint`` and ``make elab`` pass. Not run at this revision:
  ``top_rcv_parity``, ``top_rcv_hold``, ``top_rcv_poison``, ``top_rcv_dbg``, ``top_rcv_wb``,
  ``top_rcv_wdt``, ``top_rtm_mismatch``, ``top_rtm_csr_mismatch``, ``top_ipc4``,
  ``top_seu_array``, ``top_fw_kill``.
* ``make synth SYNTH_TOP=idscp_cp_top SYNTH_CORES=2`` (four harts, the recovery unit and the
  redundant-thread mode) at 8afdc1a, the copy's first revision (before the registered kill,
  hold and commit point and before the restore from the copy's flops; not re-measured):
  302,047 cells, 38,547.5 um^2, 37,882 registers, against 289,634 cells, 36,835.6 um^2 and
  36,886 registers of the revision before the copy (+996 registers: the copy's
  flops less the constant bits of the mstatus, mie, mtvec and mepc words, and the control flops;
  +1,712 um^2, 4.6 %). Worst slack -662.05 ps (-675.83 before), worst register-to-register
  slack -63.26 ps (-67.84 before): the failing paths are the existing ones from the run
  controller's hart state through the redundant pair into the held-store queues and the issue.

Injection registers of the checkpoint CSR words (server-main, seed 1; revision 64e99a4 and the
test's merge):

* ``top_rcv_csr_inj`` (test plan, section Recovery unit) passes: the four registers arm, take
  their flip at the pass's CSR write of harts 1 to 4 (mstatus MIE, a check bit of mscratch, data
  bits of mepc and mtval) and read armed clear; each ROLLBACK command gives its corrected
  CSR-word event (syndromes 0x07, 0x37, 0x1F, 0x2F at the rollback's checkpoint PC) and the
  right CSR value; a double-bit injection into hart 4's mtval word escalates (syndrome 0x328),
  no CSR written, and the firmware's restart reruns the hart. On revision 6074cc4, before the
  registers, it fails its checks ``inj_block_csr`` (offsets 0x04C to 0x058 answered SLVERR) and
  ``inj_steps``. On a scratch copy of the RTL with a deliberate fault (the flip always in word
  0, the restore's corrected data bits not written back) it fails ``csr_readback``,
  ``csr_ce_event`` and ``csr_ue_escalation``.
* Also run and passing: ``top_rcv_csr``, ``top_rcv_ecc``, ``top_rcv_parity``, ``top_rcv_rand``,
  ``top_rcv_dbg``, ``top_rtm_rollback``, ``top_rtm_csr_data``, ``top_emu``,
  ``top_inject_reach`` (server-main), ``cmp_directed``, ``emu`` and ``top_rb_unlisted`` (both
  configurations); ``make lint``; ``make elab-tmr TMR_TOPS=idscp_emu_top`` (7,650 flops, 2,550
  triplicated bits). ``make synth`` of the complex: Measured results of the README.

Redundant-thread mode (server-main, ``Cfg.rtm`` = 1; seed 1):

* ``make lint`` and ``make elab`` pass.
* The tests of the test plan's section Redundant-thread mode, written from this chapter apart
  from the design: all eleven pass (``top_rtm_smoke``, ``top_rtm_base``, ``top_rtm_other_writer``,
  ``top_rtm_atomic``, ``top_rtm_mismatch``, ``top_rtm_csr_mismatch``, ``top_rtm_irq``,
  ``top_rtm_slack``, ``top_rtm_ctrl``, ``top_rtm_rollback``, ``top_rtm_csr_data``; the test plan
  gives their figures). Among them: every
  record of each trailing hart equal to its leading hart's and to Spike, every store once over
  AXI; mismatches of kinds 1, 2, 4, 5 and 6 with the pair's rollback records at the common
  checkpoint, the re-executions right (``top_rtm_mismatch``: the count-down's wrong register
  write found before any commit took it, kind 6; each rollback record 3 cycles (trailing hart)
  and 2 cycles (leading hart) after the mismatch event at the EMU's port); 18 interrupts of
  each hart of both pairs at the same record positions; the slack bounds under debug halts.
  The trailing hart commits after every LVQ entry: 8.7 records per interval in
  ``top_rtm_base`` (7,319 commit points at the revision that added the mode, 7,315 at this
  revision; harts 3 and 4 alone in the same run 15.9), the thread's IPC that of the harts
  alone (0.250).
* A rollback that waited for a commit in progress (one, in a run of ``top_rtm_mismatch``
  before the test's program kept its readers apart from the writes): both harts presented
  their rollback records and the pair's 18,330 records agreed with each other and Spike.
* The existing tests with the mode's logic in server-main (no pair in the mode): every other
  server-main top-level test (among them the eleven ``top_rcv_*`` tests and the fault-injection
  samples ``top_seu_*``) and the compute pipeline's unit tests pass.
* Not run: a directed kind 6 at each of its two compares (an entry's, the caught-up point's),
  the compares of a CSR write's data and of a mark's PC and class, and the behaviours that the
  test plan lists as not covered.

Timing (server-main, the revision in which the trailing hart's held-store queue takes no commit
point of the pair; section Timing):

* ``make synth SYNTH_TOP=idscp_cmp_core`` (the compute core, ports at 30 % budgets, before
  placement): worst register-to-register slack 225.28 ps, in the front end's fetch buffer; worst
  slack -221.54 ps (758 failing endpoints, none through the recovery unit) from the memory
  self-test request input ``bist_req_i`` through the I-cache's data collar into the front end's
  PC. Through the recovery unit (any pin of it): register to register 232.31 ps, the pair bit's
  flop through the leading hart's restore flag and the hart control into the front end's PC
  (1,700 ps of the path in the front end); from an input port 64.47 ps, the D-cache's fill
  response input ``fill_rsp_i`` (750 ps input budget) through the load-store unit's W stage and
  the pipeline's retire into a pair's W flags (the late select by the W record), and 131.28 ps
  into hart 4's checkpoint PC. So paths through the unit under 250 ps exist in this run, register
  to register and from input ports; no endpoint of a held-store queue is among the 30 worst
  endpoints through the unit. The revision before was recorded with 225 ps register to
  register, 362 ps as the worst path through the unit and no path through it under 250 ps; this
  run does not reproduce the last two figures (not investigated; this revision's change removes
  logic from the queue's input and adds the pair bit as one term to it).
* The complex's path from a hart's debug-halt flag through its unit's kill and busy flag, the
  store buffer's busy flags, the load-store unit's W stage (the park decision), the pipeline's
  retire and a pair's checks into the trailing hart's commit point no longer continues into the
  trailing hart's own held-store queue in that cycle (section Timing). Not run: the complex's
  synthesis (``make synth``) at this revision and a layout, and any synthesis with the
  injection XORs and done terms of the log and the checkpoint file (section Error injection).
* ``rcv_stq``: the held-store queue against a model of its rules (own and leading commit
  points, the registered point with a compare and a discard in its cycle, release order,
  lookup); it fails on the queue before the pair's commit point was registered (the same-cycle
  compare closed, the closed entries discarded).
* ``make lint`` and ``make elab`` pass at this revision, and these tests (server-main, seed 1):
  ``rcv_stq``, the eleven ``top_rtm_*`` tests (``top_rtm_base``: 7,315 commit points of hart 2,
  8.7 records per interval, IPC 0.250; the revision before was recorded with 7,319;
  ``top_rtm_mismatch``: each rollback record 3 and 2 cycles after the mismatch event),
  ``top_rcv_rc4`` (restore 36 cycles every time, pulse to record mean 7.9 and max 23, record to
  first retire min 43, mean 44.1, max 50 cycles), ``top_rcv_hold``, ``top_rcv_dbg``,
  ``top_ipc4`` (1.000 with checkpointing) and ``cmp_directed`` (also in bring-up). Not re-run at
  this revision: the other eight ``top_rcv_*`` tests, ``top_ipc``, ``top_emu``, ``top_fw_kill``,
  ``top_rand_mt`` and ``cmp_random``, and the other bring-up runs (they passed on the revision
  before).
