===========================
Instruction trace encoder
===========================

The folder ``rtl/trace`` holds the instruction trace of the complex: one branch-trace encoder
per hart (hart 0, the control core, and the compute harts 1..N), a funnel that merges their
packets with hart IDs and optional timestamps, and the sinks: an on-chip trace RAM read through
the APB debug port, and a path through the AXI manager to a buffer in system memory. The
packets are those of the *Efficient Trace for RISC-V* specification (E-Trace), chapter
"Instruction Trace Encoder Output Packets": formats 1, 2 and 3. The encoder never stalls a hart:
a packet that finds no room is dropped, counted, and marked in the stream by a
resynchronisation.

The unit exists when ``Cfg.trace`` is set (server-main: on, with ``Cfg.trace_ram_bytes`` =
8 KB; bringup-min: off). With ``Cfg.trace`` clear, ``idscp_top`` instantiates none of it, the
debug port's trace window answers every access with ``pslverr``, the AXI manager's trace source
is tied off and left out of its arbitration, and the trace fields of the retire records have no
flops.

N is ``Cfg.num_cmp_harts``; H = N + 1 is the number of traced harts; D =
``Cfg.trace_ram_bytes / 8`` is the trace RAM depth in 64-bit words (1024 in server-main).

.. contents::
   :local:

Structure
=========

=========================== ================================================================
module                      function
=========================== ================================================================
``idscp_trace_top``         the unit: H encoders, funnel, sinks, register block
``idscp_trace_encoder``     one hart: input register, classification, packet decision,
                            packet build, drop and resynchronisation, packet FIFO
``idscp_trace_classify``    E-Trace instruction class, length, successor addresses, filters
``idscp_trace_decide``      the encoder algorithm below: one item per cycle, up to two
                            packets per item
``idscp_trace_pack``        payload placement, differential address, sign-based compression
``idscp_trace_drop``        drop and resynchronisation, pushes into the packet FIFO
``idscp_trace_fifo2``       packet FIFO (4 entries) with up to two pushes per cycle
``idscp_trace_funnel``      round-robin merge of the H packet FIFOs into frames of 64-bit words
``idscp_trace_ram``         trace RAM sink (``idscp_ram_1r1w``), wrap and stop modes, read port
``idscp_trace_axi``         system-memory sink: 64-bit writes through the AXI manager
``idscp_trace_regs``        registers of the trace window of the APB debug port
=========================== ================================================================

Inputs
======

The encoders read the retire interfaces of the two cores (``idscp_pkg::retire_t``): the
control core gives at most one record per cycle (hart 0), the compute core at most one per cycle
for all its harts (the record's ``hart`` field selects the encoder). A record is either a
retired instruction (``trap`` = 0) or a taken trap (``trap`` = 1). The fields used:

============ ===================================================================================
field        use
============ ===================================================================================
``valid``    a record is present
``hart``     encoder select (compute core)
``pc``       address of the retired instruction; of a trap: ``mepc``, the address of the
             instruction that did not retire (exception) or was not started (interrupt)
``insn``     instruction class (below); a compressed instruction in bits [15:0]
``priv``     privilege of the instruction, or before the trap: 3 machine, 0 user (the compute
             harts run in machine mode only)
``trap``     the record is a trap
``cause``    ``mcause``: bit 31 interrupt, bits [4:0] the cause code
``tval``     ``mtval`` written by the trap (0 for an interrupt)
============ ===================================================================================

``priv`` and ``tval`` are the retire interface fields of the trace. With ``Cfg.trace`` both
cores drive them (the control core from a triplicated register beside its retire register; the
compute core's ``tval`` from its retire register, ``priv`` constant); without it the control
core's fields and the compute core's ``tval`` are 0 and have no flops. The record of a
control-core load that is withdrawn in the cycle it is shown (replay, control-core chapter) has
``valid`` = 0 and is not seen by the encoder.

The timestamp source is the timer's ``mtime`` (64 bits, one count per ``clk_core`` cycle,
interrupt controller chapter).

Items and classes
=================

An encoder sees, per hart, the sequence of *items*: retired instructions and traps, in program
order. ECALL, EBREAK and C.EBREAK never retire (their record is a trap record with the address
of the instruction), so they are never instruction items. An EBREAK that enters debug mode and a
debug halt give no record at all.

Each instruction item is classified from ``insn`` (RISC-V unprivileged specification, chapters
RV32I and "C" standard extension):

================ ======================================================= =====================
class            instructions                                            successor
================ ======================================================= =====================
branch           BEQ, BNE, BLT, BGE, BLTU, BGEU, C.BEQZ, C.BNEZ          ``pc + len`` (not
                                                                         taken) or
                                                                         ``pc + imm`` (taken)
inferable jump   JAL, C.J, C.JAL; JALR with rs1 = x0                     ``pc + imm``; JALR
                                                                         x0: ``imm`` with bit
                                                                         0 cleared
uninferable      JALR with rs1 != x0, C.JR, C.JALR, MRET, ECALL, EBREAK, any address
discontinuity    C.EBREAK
(updiscon)
other            every other instruction                                 ``pc + len``
================ ======================================================= =====================

``len`` is 2 for a compressed instruction (``insn[1:0]`` != 3) and 4 otherwise. The successor
of a trap item is the first instruction of the handler, at any address.

The encoder holds the last item of the hart until the next item of the hart arrives (one item
of look-ahead), because the next item's ``pc`` tells where the held instruction went:

* branch: taken when the next item's ``pc`` equals ``pc + imm``, not taken when it equals
  ``pc + len`` (taken when both are equal);
* an instruction whose next item's ``pc`` matches none of its successors is followed by a
  *discontinuity* (a debugger resumed the hart at another ``dpc``, or the run controller
  restarted the hart at its restart PC). The trace ends at the held instruction and restarts
  at the next item (below). For an updiscon or a trap item there is no such check.

A rollback record of the recovery unit (``rollback`` = 1; recovery unit chapter, section Retire
records) is a trap record, and the encoder treats it as a trap item with ``pc`` = the
checkpoint PC, ``cause`` = the trigger code (1 to 4, interrupt bit 0) and ``tval`` = D, the
number of the hart's records that it undoes; the next records are the re-execution from the
checkpoint PC. It is traced by the rules of any trap (Encoder algorithm), with the checkpoint
PC as its ``mepc``: when the successors of the hart's last item (table above; a trap item and an
uninferable discontinuity have any address) do not include the checkpoint PC, a discontinuity
ends the trace at that item (ended_rep) and the rollback is reported with subformat 1, thaddr =
0 and address = the checkpoint PC; otherwise it is reported as an exception. The D undone
records were traced before it. The packets carry no rollback flag: ecause 1 to 4 are
also the codes of the instruction access fault, illegal instruction, breakpoint and load address
misaligned exceptions, so a decoder tells a rollback from an exception only with information
from outside the trace (the handler's address, or the recovery unit's status).

Filters and qualification
=========================

An item is *qualified* (traced) when all of these hold at the time its record enters the
encoder:

* TR_CTRL.enable = 1, and TR_CTRL.hart_en bit h = 1 for the item's hart h;
* privilege filter: TR_FILTER.priv_m = 1 for ``priv`` = 3, TR_FILTER.priv_u = 1 for ``priv``
  = 0;
* address filter, when TR_FILTER.addr_en = 1: TR_ADDR_LO <= ``pc`` < TR_ADDR_HI (unsigned), or,
  with TR_FILTER.addr_invert = 1, ``pc`` outside that range. A trap item is tested with its
  ``pc`` (``mepc``) and its ``priv`` (before the trap);
* trigger window, when TR_CTRL.trig = 1: the hart is inside its trace window (below).

Unqualified items produce no packets; they still serve as the next item of a held qualified
instruction (they tell its branch outcome), and the first unqualified item after qualified ones
ends the trace. When tracing stops (TR_CTRL.enable or the hart's enable bit cleared) while a
qualified item is held and no further record of the hart arrives, the encoder ends the trace at
the held item in the next cycle (a *flush*): the held instruction is reported as the last
traced one; if it is a branch, its outcome bit in the packet is 1 and has no meaning (the trace
ends at that branch).

Trace start and stop by triggers
--------------------------------

Each trigger of the debug module (debug chapter, TRIG_CTRL) has a trace action: none, trace
start or trace stop. A trigger with a trace action has no action in its core (the debug module
sends it to the core with its execute, load and store bits clear, so the core never matches
it); the trace unit matches it on the retire records of the trigger's hart instead:

* execute: a retired instruction whose ``pc`` matches (``(pc ^ TRIG_ADDR) & ~TRIG_MASK == 0``);
* load, store: a retired load (``mem_valid`` and not ``mem_write``) or store (``mem_valid`` and
  ``mem_write``; an AMO or a successful SC counts as a store) whose ``mem_addr`` matches.

Trap records never match. With TR_CTRL.trig = 1, each hart has a *trace window* flag, clear
while TR_CTRL.enable = 0. A record that matches a start trigger of its hart sets the flag and
is itself traced; a record that matches a stop trigger clears the flag after it, so it is the
last one traced (a record that matches both is traced alone). The other filters apply as well.
With TR_CTRL.trig = 0 the trace actions are ignored and the triggers with a trace action do
nothing.

Packets
=======

Parameters and options
----------------------

The E-Trace parameters of the encoder (specification, chapter "Parameters and Discovery"):

====================== ======= =============================================================
parameter              value   meaning
====================== ======= =============================================================
iaddress_width_p       32      instruction address width
iaddress_lsb_p         1       address fields hold ``address[31:1]`` (compressed
                               instructions)
privilege_width_p      2       privilege field: 3 machine, 0 user
ecause_width_p         5       ``mcause[4:0]``
notime_p               1       no *time* field in the packets (timestamps are in the frame)
nocontext_p            1       no *context* field
return_stack_size_p    0       no implicit return: *irdepth* has no bits
call_counter_size_p    0
bpred_size_p           0       no branch predictor: format 0 is never emitted
cache_size_p           0       no jump target cache
====================== ======= =============================================================

Options: delta address mode (default) or full address mode (TR_CTRL.full_addr). Not
implemented: implicit return, implicit exception, sequentially inferable jumps, branch
prediction, jump target cache, data trace.

Payload layouts
---------------

Fields are listed in transmission order; bit 0 of the payload is bit 0 of the first field, and
multi-bit fields are LSB first (E-Trace). ``address`` is 31 bits: ``pc[31:1]`` (format 3, and
formats 1 and 2 in full address mode) or the differential address (formats 1 and 2 in delta
mode, below).

Format 3, subformat 0 (start), 38 bits:

===== ============ ===================================================================
bits  field        value
===== ============ ===================================================================
1:0   format       3
3:2   subformat    0
4     branch       0: the reported instruction is a branch and was taken; 1 otherwise
6:5   privilege    ``priv`` of the reported instruction
37:7  address      ``pc[31:1]`` of the reported instruction
===== ============ ===================================================================

Format 3, subformat 1 (trap), 77 bits for an exception, 45 for an interrupt:

===== ============ ===================================================================
bits  field        value
===== ============ ===================================================================
1:0   format       3
3:2   subformat    1
4     branch       thaddr = 1: as in subformat 0, for the reported instruction;
                   thaddr = 0: 1
6:5   privilege    thaddr = 1: ``priv`` of the first instruction of the handler;
                   thaddr = 0: ``priv`` before the trap
11:7  ecause       ``cause[4:0]``
12    interrupt    ``cause[31]``
13    thaddr       1: address is the first instruction of the handler, which retired;
                   0: address is the trap's ``mepc`` (below)
44:14 address      ``pc[31:1]`` of the handler instruction (thaddr = 1) or of ``mepc``
                   (thaddr = 0)
76:45 tval         ``tval`` of the trap; absent for an interrupt
===== ============ ===================================================================

Format 3, subformat 3 (support), 11 bits:

===== ============ ===================================================================
bits  field        value
===== ============ ===================================================================
1:0   format       3
3:2   subformat    3
4     ienable      1 while tracing is enabled for the hart (TR_CTRL.enable and its
                   hart enable bit), 0 in the support packet sent when it was disabled
5     encoder_mode 0: branch trace
7:6   qual_status  0 no_change (tracing enabled), 1 ended_rep (the preceding packet
                   reported the last traced instruction), 2 trace_lost (packets were
                   dropped); 3 ended_ntr is never sent
8     ioptions     full address mode (TR_CTRL.full_addr)
9     denable      0: no data trace
10    dloss        0
===== ============ ===================================================================

Format 3, subformat 2 (context) is never sent.

Format 2 (address only), 36 bits:

===== ============ ===================================================================
bits  field        value
===== ============ ===================================================================
1:0   format       2
32:2  address      differential or full address of the reported instruction
33    notify       equal to address bit 30 (the field's MSB): there is no notification
34    updiscon     ``!notify`` when the reported instruction is the target of an updiscon
                   and the next packet of the hart is a format 3 (below); else ``notify``
35    irreport     equal to updiscon
===== ============ ===================================================================

Format 1 with address, 7 + M + 34 bits:

========== ============ ==============================================================
bits       field        value
========== ============ ==============================================================
1:0        format       1
6:2        branches     B, the number of branch outcomes in the map, 1..31
6+M:7      branch_map   M bits: M = 1 for B = 1, 3 for B = 2..3, 7 for B = 4..7, 15 for
                        B = 8..15, 31 for B = 16..31. Bit 0 is the oldest branch. 0:
                        taken, 1: not taken. Bits B..M-1 are 0.
37+M:7+M   address      differential or full address of the reported instruction
38+M       notify       as in format 2
39+M       updiscon     as in format 2
40+M       irreport     equal to updiscon
========== ============ ==============================================================

Format 1 without address, 38 bits: format 1, branches = 0 (bits 6:2), branch_map 31 bits (bits
37:7), 31 branch outcomes, bit 0 the oldest.

Differential address: ``address = pc[31:1] - last[31:1]`` (modulo 2^31), where ``last`` is the
instruction address of the hart's previous packet that carried one (format 1 with address,
format 2, format 3 subformat 0, format 3 subformat 1 with thaddr = 1). A decoder adds the
sign-extended field to ``last[31:1]``. In full address mode the field is ``pc[31:1]``.

Sign-based compression: for a payload of W bits (the layouts above), the encoder keeps the
smallest number of bytes L >= 1 such that every bit from 8L - 1 up to W - 1 has the same value;
L = ceil(W / 8) when no shorter length qualifies. A decoder sign-extends the L bytes from bit
8L - 1 to W bits (or more) and reads the fields. L is at most 10.

Encoder algorithm
-----------------

The encoder applies the E-Trace specification's reference algorithm (chapter "Reference
Compressed Branch Trace Algorithm") to the items of its hart, one item at a time, with the
look-ahead of one item: every decision is taken when the next item of the hart (or a flush) is
known. Per hart it keeps: *sync* (the decoder can follow; clear after reset, at the end of a
trace and while packets are lost), the branch map (count B and outcomes), *prev_updiscon* (the
previous qualified item was an updiscon), a deferred trap (cause, interrupt, tval), the last
reported address and the resynchronisation count.

Let c be the item processed and n the next item. n *takes a format 3* when one of these holds:
n is a qualified trap; n is unqualified or c is flushed; n follows a discontinuity; n is a
qualified instruction whose ``priv`` differs from c's (c an instruction); the resynchronisation
count has reached its period (TR_CTRL.resync). c is *final* when n is unqualified, c is
flushed, or n follows a discontinuity.

Qualified instruction c, its own branch outcome added to the map first:

#. not *sync*, or c was selected to start (below): format 3 subformat 0 with c. The map is
   cleared; *sync* is set.
#. else, a trap is deferred (c is the first instruction of its handler): format 3 subformat 1
   with thaddr = 1, the deferred cause, interrupt and tval, and c. The map is cleared.
#. else, *prev_updiscon* or n takes a format 3: format 1 with address (B >= 1) or format 2
   (B = 0) reporting c; updiscon = !notify when both *prev_updiscon* and "n takes a format 3"
   hold. The map is cleared.
#. else, B = 31: format 1 without address. The map is cleared.
#. else no packet.

Qualified trap c:

#. not *sync*, or the previous item was an updiscon or a trap, or n is not a qualified
   instruction: format 3 subformat 1 with thaddr = 0 and address = c's ``pc`` (``mepc``). The
   next qualified instruction is selected to start (subformat 0). The map is cleared.
#. else no packet now: the trap is deferred to n (rule 2 above). The instruction before c was
   reported (n took a format 3 there), so ``mepc`` is the successor of that instruction.

After the packet of c (qualified instruction or trap):

* c final: a support packet follows at once (ienable as above, qual_status = ended_rep); *sync*
  is cleared.
* n takes a format 3 because of the privilege or the resynchronisation count: n is selected to
  start.

So a format 3 packet of a hart is always preceded by a packet that reports the hart's previous
item (an instruction reported with format 1, 2 or 3; a trap with thaddr = 0; or a support
packet that ends or loses the trace), and an instruction reported by a format 3 packet is the
item right after everything reported before it.

A support packet with qual_status = no_change and ienable = 1 is sent when tracing becomes
enabled for the hart (TR_CTRL.enable and the hart's enable bit both set), before the hart's
first start packet.

The resynchronisation count counts the packets of the hart since its last format 3 subformat 0
or 1; with TR_CTRL.resync = r (1..8) the next instruction after 2^r packets is selected to start
(the instruction before it reported), so a decoder that starts reading in the middle of a
wrapped buffer finds a start packet at least every 2^r + 2 packets of a hart. r = 0 turns this
off.

Drop and resynchronisation
--------------------------

Each encoder writes its packets into a FIFO of 4 packets (up to two per cycle). Nothing flows
back to the hart: when a packet does not fit, the encoder drops it and:

#. counts it in TR_STATUS.drops and sets TR_STATUS.lost bit h;
#. drops every later packet of the hart until it has written a support packet with
   qual_status = trace_lost (as soon as the FIFO has room for it);
#. then drops every packet until a format 3 subformat 0 or 1 packet, which it writes: while
   packets are being lost, every qualified instruction item is reported with a start packet (a
   deferred trap with subformat 1, thaddr = 1; a trap item with subformat 1, thaddr = 0), so the
   stream restarts at the first one that fits.

Every dropped packet is counted. In the stream of the hart a loss reads: the packets before the
loss, a support packet with trace_lost, then a format 3 packet from which decoding starts anew.
The instructions between the last packet before the loss and that format 3 packet are not in
the trace.

Decoding
--------

A decoder for one hart works as the E-Trace specification's reference decoder (chapter
"Decoder"), with the program image, and with these rules of this encoder:

* Traps are items of their own. Format 3 subformat 1 with thaddr = 1 reports a trap whose
  ``mepc`` is the successor of the last reconstructed instruction (its outcome is the one
  branch bit still unprocessed if it is a branch; for ECALL and EBREAK traps ``mepc`` is the
  ECALL or EBREAK itself), then the first instruction of the handler at address. With
  thaddr = 0 it reports only the trap, with ``mepc`` = address; the handler's first
  instruction follows in a start packet.
* A format 3 subformat 0 packet gives the next item directly: its address is the instruction
  that follows the last reconstructed item (in sync, the reference decoder's path following
  reaches it in one step; after a support packet with ended_rep or trace_lost, or at the first
  packet, it simply sets the PC).
* A support packet with ended_rep or trace_lost ends the reconstruction (the reference
  decoder's ``start_of_trace``); a tentative stop at an inferred address (the reference
  decoder's ``inferred_address``) is final at ended_rep.
* Format 1 and 2 packets and the updiscon bit are decoded exactly as in the reference decoder.
  A packet with updiscon = !notify is followed by a format 3 packet or by a support packet with
  ended_rep.

The reconstructed sequence of a hart is then the sequence of its retire records (instructions
and traps) from the first packet, with a gap at each trace_lost and each ended_rep followed by a
new start, except inside a loop that has no branch and no uninferable discontinuity (limits):
such a loop, for example a WFI idle loop closed by a jump, is reconstructed with the
iterations up to the first occurrence of the reported address only.

Frames
======

The funnel puts each packet into a *frame* of one to three 64-bit words, written to the trace
RAM (or the system-memory buffer) in consecutive word addresses, frames of different harts
interleaved in the order the funnel took them; the frames of one hart are in the hart's packet
order.

=================== ============================================================================
word                contents
=================== ============================================================================
0 (header)          [63] = 1 (first word of a frame), [62:60] hart ID, [59] T (timestamp
                    present), [58:55] L (payload bytes, 1..10), [54:0] payload bits 54:0
1, when T = 1       [63] = 0, [62:0] ``mtime[62:0]`` when the funnel took the packet from the
                    hart's FIFO
next, when L >= 7   [63] = 0, [62:0] payload bits 117:55
=================== ============================================================================

A frame has 1 + T + (L >= 7) words. Payload bit positions above 8L - 1 (in word 0 and in the
continuation word) hold the value of bit 8L - 1, so the stored bits are the sign-extended
payload. Bit 63 is 1 only in the first word of a frame, so a reader that starts at any word
finds the next frame at the next word with bit 63 set.

Timestamps (TR_CTRL.ts): 0 no frame carries one, 1 the frames of format 3 packets carry one, 2
(or 3) every frame carries one.

Sinks
=====

Trace RAM
---------

D words of 64 bits behind ``idscp_ram_1r1w`` (with ``IDSCP_ASAP7_MACROS``, register-file
macros), one write port for the funnel and one read port for the debug registers. The funnel
writes one word per cycle. TR_WPTR is the word address of the next write.

* Wrap mode (TR_CTRL.stop = 0): words are written in a ring; when TR_WPTR passes D - 1 it
  returns to 0 and TR_STATUS.wrapped is set. Once wrapped, the oldest word is at TR_WPTR and a
  frame may be split at the end of the RAM (its words continue at word 0).
* Stop mode (TR_CTRL.stop = 1): a frame is written only when all its words fit below D; the
  first frame that does not fit sets TR_STATUS.full, and it and every later frame are discarded
  (not counted as drops) until TR_CTRL.clear.

Reading: a write of TR_RPTR selects a word; TR_RDATA_LO and TR_RDATA_HI return its bits [31:0]
and [63:32] from the first APB transfer that follows the write. Reads have no side effect. The
read sees the word as it was when TR_RPTR was written; a debugger reads the RAM after tracing
has stopped and TR_STATUS.busy has cleared.

System-memory buffer
--------------------

With TR_CTRL.sink = 1 the frames' words go to a buffer in system memory instead of the trace
RAM: each word is one 64-bit write (size 3, all strobes) through the AXI manager's trace source
(``MEM_SRC_TRACE``, machine mode, data access) to TR_AXI_BASE + TR_AXI_WPTR. TR_AXI_BASE is an
8-byte-aligned internal address of an external segment (the segment table maps it to AXI);
TR_AXI_SIZE is the buffer size in bytes (a multiple of 8, at least 8). Wrap and stop modes are
those of the trace RAM, with TR_AXI_WPTR (a byte offset) in place of TR_WPTR: wrap sets
TR_STATUS.wrapped when the offset returns to 0; stop sets TR_STATUS.full. The sink keeps up to
4 writes outstanding, with the memory-port tags 0, 1, 2, 3 in turn (hart 0, epoch 0), so that
they have four AXI IDs; a write acknowledged with an error sets TR_STATUS.axi_err. The AXI
manager's back-pressure stops the funnel, and the encoders drop packets when their FIFOs are
full; a hart is never held.

Registers
=========

The trace window of the APB debug port is 0x080..0x0FF (debug module chapter). Every register
is 32 bits; writes honour the byte strobes; reads have no side effect. An offset of the window
that names no register answers ``pslverr``. Registers are reset by ``rst_core_ni``.

=============== ====== ========== =================================================================
register        offset reset      fields
=============== ====== ========== =================================================================
TR_CTRL         0x080  0          [0] enable; [1] stop: 1 stop mode, 0 wrap mode; [2] full_addr:
                                  full addresses in formats 1 and 2; [4:3] ts: timestamps (0
                                  none, 1 format 3 frames, 2 and 3 every frame); [5] sink: 0
                                  trace RAM, 1 system-memory buffer; [6] trig: trace each hart
                                  only inside its trigger window; [11:8] resync: r, start
                                  packet after 2^r packets of a hart (0 off, 9..15 as 8);
                                  [23:16] hart_en: bit h enables hart h (bits of harts past N
                                  read 0); [31] clear (command, reads 0): empties the FIFOs and
                                  the funnel, sets TR_WPTR and TR_AXI_WPTR to 0, clears wrapped,
                                  full, axi_err, lost and drops. The mode, sink, address and
                                  buffer registers are changed while TR_CTRL.enable = 0 and
                                  TR_STATUS.busy = 0, followed by a clear
TR_FILTER       0x084  0x3        [0] priv_m: trace machine mode; [1] priv_u: trace user mode;
                                  [4] addr_en: address filter on; [5] addr_invert: trace
                                  outside the range
TR_ADDR_LO      0x088  0          [31:1] range start (inclusive); [0] reads 0
TR_ADDR_HI      0x08C  0          [31:1] range end (exclusive); [0] reads 0
TR_STATUS       0x090  0          RO: [0] busy: an encoder holds a qualified record, an item or
                                  a packet, a FIFO, the funnel or the sink holds a word, or a
                                  system-memory write is outstanding (the records of a hart that
                                  is not traced do not count); [1] wrapped, [2] full: of the selected sink
                                  (TR_CTRL.sink); [3] axi_err; [15:8] lost:
                                  bit h, hart h dropped a packet; [31:16] drops: dropped packets
                                  of all harts, saturating at 0xFFFF
TR_WPTR         0x094  0          RO: word address of the next trace RAM write (D when stop
                                  mode has filled the RAM to its last word)
TR_RPTR         0x098  0          [log2(D)-1:0] word address read by TR_RDATA_LO/HI
TR_RDATA_LO     0x09C  -          RO: bits [31:0] of the selected word
TR_RDATA_HI     0x0A0  -          RO: bits [63:32] of the selected word
TR_CFG          0x0A4  -          RO: [15:0] D, the trace RAM depth in words; [19:16] H, the
                                  number of traced harts
TR_AXI_BASE     0x0A8  0          [31:3] buffer base address; [2:0] read 0
TR_AXI_SIZE     0x0AC  0          [31:3] buffer size in bytes; [2:0] read 0
TR_AXI_WPTR     0x0B0  0          RO: byte offset of the next system-memory write
=============== ====== ========== =================================================================

A write to TR_CTRL, TR_FILTER, TR_ADDR_LO or TR_ADDR_HI applies to the records that are on the
retire interfaces in the APB access cycle of the write and later; earlier records are qualified
with the old values.

Reading a trace: clear TR_CTRL.enable (the encoders flush their held items), poll TR_STATUS
until busy = 0, read TR_STATUS (wrapped, full, drops) and TR_WPTR, then read the words from the
oldest: from TR_WPTR when wrapped (skipping words until one with bit 63 set), else from 0, up to
TR_WPTR - 1.

Throughput and latency
======================

* Each encoder takes one item per cycle, every cycle, and writes up to two packets per cycle
  into its FIFO. A packet is at the FIFO output five cycles after the record of the item that
  decides it (the next item) is on the retire interface (record register, classification,
  decision, build, drop stage and FIFO write).
* The funnel takes one packet per cycle from the FIFOs (round-robin over the harts that have
  one) and the sink writes one 64-bit word per cycle: the sustained output is one frame-word per
  cycle. A one-word frame every cycle from two harts at once exceeds it; the FIFOs absorb
  bursts, and packets beyond them are dropped and counted.
* Timing: the classification stage has one 32-bit adder per successor address (``pc + len``,
  ``pc + imm``), beside them the two 32-bit equality compares of ``pc`` with the registered
  successors of the hart's previous record, the address-filter comparisons and the trigger
  matches; the decision stage the branch-map update and the packet select; the build stage the
  31-bit subtraction of the differential address followed by the payload placement, which
  selects among the fixed layouts (no variable shifter); the compression length is a set of
  wide equality tests and a priority select in the drop stage.

Assertions
==========

Written with the shared assertion macros, on in every simulation:

* classification: known record valid and fields, the record's hart is the encoder's;
* decision: known control state, at most 30 outcomes held in the map between decisions, a
  synchronised stream always has its item held, a deferred trap is followed by an instruction,
  an end-of-trace support packet always follows a packet of the same decision, the enable
  support packet never waits behind a decision;
* build: the branch map of a format 1 packet has B >= 1 and no bit set at or above B;
* drop stage: legal state, a write only with room (two writes only with room for two), every
  packet of a cycle written or counted;
* packet FIFO: second write only with the first, no overflow, occupancy bounded, output held
  while not taken;
* funnel: one-hot0 grant, pops only of granted FIFOs that hold a packet, the word and its
  frame fields held while not taken, word index inside the frame, payload length 1..10;
* trace RAM: write pointer at most D, stop mode never writes past the end;
* system-memory sink: memory-port handshake (valid held with a stable request), at most 4
  writes outstanding, no acknowledge without an outstanding write, every response a write
  acknowledge, stop mode writes inside the buffer;
* register block: known outputs, the clear command is a one-cycle pulse; top: compute-core
  records name a compute hart.

Limits
======

* A hart's last qualified instruction before it halts (debug) or sleeps without a further
  record stays held until the hart's next record or until tracing is disabled (flush).
* Branch trace reports branch outcomes and uninferable targets only: a loop that contains no
  branch and no uninferable discontinuity (for example a jump to itself that waits for an
  interrupt) produces no packet per iteration, so a decoder cannot tell how many iterations
  ran before the packet that ends it (it stops at the first occurrence of the reported
  address). This is a property of the E-Trace branch-trace packets, not a loss.
* A trace that starts inside a loop whose iterations retire the same instructions (for example
  a two-instruction polling loop: a load and a taken branch back to it) carries the outcome of
  every traced branch, so the number of traced instructions and the last traced instruction
  are exact, but no packet tells at which iteration the trace started: the start packet gives
  an address and a branch bit only. The first traced record is the hart's first record on the
  retire interface in or after the APB access cycle of the write that sets TR_CTRL.enable
  (Registers); with TR_CTRL.ts the mtime of the start packet's frame (taken by the funnel a few
  cycles later, Throughput and latency) bounds it. A reconstruction that is placed at an
  earlier iteration of such a loop is shifted by whole iterations, and its last item then lies
  as many iterations before the last traced record; the packets are the same either way. This
  is a property of the E-Trace branch-trace packets, not a loss.
* Data trace, context and timestamps inside the E-Trace payload, and the optional E-Trace modes
  listed above are not implemented.
