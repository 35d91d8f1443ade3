==========
Watchdog
==========

``idscp_wdt_top`` (``rtl/wdt``) is the watchdog of the compute harts. Its counter, limits,
monitored-hart mask, heartbeat flags and status live in the always-on domain (``clk_aon``,
100 MHz, reset ``rst_aon_ni``); its register ports, heartbeat inputs, interrupts and error events
are in the core domain (``clk_core``, 400 MHz, reset ``rst_core_ni``). Every register of both
domains is triplicated (section Upsets below). The two clocks are
asynchronous; both resets arrive synchronized to their own domain. The always-on domain does not
depend on the core reset: ``rst_core_ni`` alone (the reset that the watchdog's own stage-2
request causes in the SoC) resets the core half only, while the counter keeps counting and the
configuration, lock, flags, STATUS and RESET_CAUSE are kept. ``rst_aon_ni`` is asserted only at
power-on. It serves the WDT block of the
private segment (``0x0021_1000``, control core only; EXT and DBG read) and the heartbeat block of
the shared segment (``0x0020_4000``).

N is ``Cfg.num_cmp_harts``. Bit h of FLAGS, MONITOR and STATUS belongs to compute hart h
(h = 1..N); bit 0 and bits N+1..30 read 0 and ignore writes.

Interface
=========

================== ========= ======================================================================
port               direction description
================== ========= ======================================================================
clk_core_i         in        core clock
rst_core_ni        in        core-domain reset, active low, released synchronously to clk_core
clk_aon_i          in        always-on clock
rst_aon_ni         in        always-on reset, active low, released synchronously to clk_aon
test_en_i          in        scan test: the crossing resets follow ``rst_core_ni`` and
                             ``rst_aon_ni`` directly (static 0 in functional mode)
rb_req_*, rb_rsp_* in/out    WDT block (clk_core): ready is low from an accepted request until its
                             response; response after the domain crossing (see latencies)
hb_req_*, hb_rsp_* in/out    heartbeat block (clk_core): ready always 1, response one cycle later
hb_set_i[N-1:0]    in        heartbeat pulse of hart h at index h - 1 (fast-page write)
timeout_irq_o      out       level of STATUS bit h at index h - 1, synchronized to clk_core
                             (majority of three samples)
reset_req_o        out       system reset request (clk_aon, triplicated flop), held until the
                             always-on domain sees the core domain in reset
err_o              out       expiry events (clk_core, triplicated flop), at most one per cycle
voter_err_o        out       voter disagreements of both domains (clk_core, triplicated flop):
                             ``ERR_SRC_WDT_VOTER``, ``SEV_CORRECTED``, hart, addr, syndrome 0
================== ========= ======================================================================

Registers
=========

Fields and reset values are in the register chapter (watchdog and heartbeat sections).

WDT block (all registers in the always-on domain):

* CTRL (``0x000``): [0] enable, [1] lock. Lock can only be set; once set, writes to CTRL,
  STAGE1, STAGE2 and MONITOR are ignored without error until ``rst_aon_ni``. KICK and STATUS
  stay writable. Strobe 0 selects the written byte.
* KICK (``0x004``): any control-core write, whatever the data and strobes, is a kick. A
  control-core read returns 0; an EXT or DBG access answers with error.
* STAGE1 (``0x008``), STAGE2 (``0x00C``): 32-bit limits in clk_aon cycles from the kick,
  strobes byte by byte.
* MONITOR (``0x010``): bit h = hart h monitored, strobe 0.
* FLAGS (``0x014``): read only, the heartbeat flags.
* STATUS (``0x018``): bit h = stage-1 timeout of hart h, bit 31 = stage 2 expired. Write 1 to
  clear (strobes select bytes). A bit set by the hardware at the same clk_aon edge as a write
  clearing it stays set.
* RESET_CAUSE (``0x01C``): the record of watchdog resets, kept through ``rst_core_ni`` and
  cleared only by ``rst_aon_ni`` or by firmware. Not affected by lock.

  * bit 31, STAGE2: set at every stage-2 expiry. Write 1 to clear (strobe 3).
  * bit h (h = 1..N), MISSED: set at a stage-2 expiry for every monitored hart h whose heartbeat
    flag is clear in the expiry cycle (the rule of stage 1, applied at stage 2). Write 1 to clear
    (strobe 0).
  * bits [23:16], COUNT: the number of watchdog resets, saturating at 255. It counts up at the
    clk_aon edge at which ``reset_req_o`` falls because the always-on domain sees the core domain
    in reset. A write with strobe 2 and any bit of [23:16] set clears it.
  * Other bits read 0. As in STATUS, a set or count by the hardware at the same clk_aon edge as a
    clearing write wins: the bit stays set, COUNT becomes 1.

* Every other offset answers with error without crossing to the always-on domain.
* The fabric admits only reads from EXT and DBG; the block does not check the master otherwise.

Heartbeat block (core domain):

* SET (``0x000``): a compute write (``master == RB_MST_CMP``, any data, any strobes) sets the
  flag of hart ``rb_req_i.hart``; writes by other masters, and by a hart id outside 1..N, are
  ignored without error. Reads return 0.
* FLAGS (``0x004``): read only, the flags synchronized to clk_core (three to four clk_core
  cycles old). Writes are ignored.
* Every other offset answers with error.

Behaviour
=========

Counter (clk_aon). ``count`` is a 32-bit counter; while CTRL.enable is 0 it is held at 0 and
nothing expires. While enabled it increments by one at every clk_aon edge and saturates at all
ones. A kick sets it to 0. Stage-1 expiry happens in the clk_aon cycle in which ``count ==
STAGE1`` for the first time since the last kick (or since the enable), stage-2 expiry in the cycle
in which ``count == STAGE2`` for the first time. With the kick in cycle k (count 0 from cycle
k + 1) stage 1 expires in cycle k + 1 + STAGE1. The limits are compared as they are in that cycle;
writing a limit below the current count skips that expiry until the next kick. Disabling clears
the "expired" state; enabling again starts from 0.

Stage-1 expiry: every hart h with MONITOR bit h set and FLAGS bit h clear (flag values of the
expiry cycle) sets STATUS bit h and raises one error event (``ERR_SRC_WDT``,
``SEV_UNCORRECTED``, hart h, addr 0, syndrome 0). If every monitored hart has its flag, nothing
happens. The flags are not cleared by an expiry.

Stage-2 expiry: STATUS bit 31 and RESET_CAUSE.STAGE2 are set, RESET_CAUSE.MISSED records the
monitored harts without their flag, ``reset_req_o`` rises at the end of the expiry cycle, and one
error event is raised (``ERR_SRC_WDT``, ``SEV_FATAL``, hart 0, addr 0, syndrome 0). While the
always-on domain sees the core domain in reset (``xrst_aon_n`` low, below) a stage-2 expiry
sets STATUS and RESET_CAUSE but neither raises ``reset_req_o`` (the core domain is in reset
already) nor an event.

Reset request: ``reset_req_o`` stays high until the always-on domain sees the core domain in
reset, through ``idscp_reset_sync`` and ``idscp_sync`` on clk_aon and the majority of three
samples: it falls 3 to 4 clk_aon cycles after ``rst_core_ni`` falls, at the edge at which
RESET_CAUSE.COUNT counts up. Any assertion of ``rst_core_ni``, however short, is seen (the reset
synchronizer's flops clear asynchronously and release two clk_aon edges after ``rst_core_ni``
rises, which gives at least two low samples); with one flipped synchronizer stage at the same
time it is still seen when it lasts at least one clk_aon cycle (section Upsets). ``rst_aon_ni`` also clears it. After the
core reset the counter keeps its count; stage 2 expires again only after a kick (or after a
disable and enable).

Heartbeats: a ``hb_set_i`` pulse or a SET write of hart h sets FLAGS bit h in the always-on
domain. A kick clears every flag. A heartbeat arriving in the always-on domain at the same edge
as a kick sets its flag (it belongs to the new period); a heartbeat sent before a kick but still
crossing when the kick executes also sets its flag after the kick. Heartbeats are never lost:
each hart has a sticky request bit in the core domain that stays set until the always-on domain
has taken it; several heartbeats of one hart before that merge into one flag set.

Kick and expiry at the same clk_aon edge: the expiry stands and the kick restarts the count.
The STATUS bits, ``reset_req_o`` and the error events of the expiry are raised (stage-1 uses the
flags of the expiry cycle, before the kick clears them), ``count`` is 0 in the next cycle and
both stages may expire again. This rule is a concurrent assertion in ``idscp_wdt_aon``.

Interrupts: ``timeout_irq_o[h-1]`` is STATUS bit h synchronized to clk_core (two flops per
bit, then the majority of the synchronizer output and two triplicated samples; each bit is an
independent level). It falls three to four clk_core cycles after the clear takes effect, before
the response of the clearing write leaves the block.

Error events: expiries are collected in sticky bits (stage 2 and one per hart) in the always-on
domain, crossed to clk_core by ``idscp_cdc_handshake`` and collected again in sticky bits there;
``err_o`` presents one event per cycle from a flop: the stage-2 event first, then stage-1 events
by ascending hart id. Two expiries of the same kind and hart before the first has crossed merge
into one event (STATUS records both either way).

Reset of either domain alone: described in the section on domain crossings below. ``rst_aon_ni``
returns every always-on register to its reset value (RESET_CAUSE included) and clears
``reset_req_o``.

Domain crossings
================

All crossings use the common cells (``idscp_cdc_handshake``, ``idscp_sync``,
``idscp_reset_sync``). Behind every synchronizer the destination takes the majority of its last
three samples (the synchronizer output and two triplicated sample registers), so that one
flipped synchronizer stage changes nothing (section Upsets):

* Register access: one ``idscp_cdc_handshake`` (clk_core to clk_aon) carries {write, register,
  strobes, wdata}; a second one (clk_aon to clk_core) carries the read data. The always-on side
  executes a request at the edge at which it is presented (the forward cell's destination is
  always ready) and loads the response into the return cell at the same edge, or into a response
  register when the return cell is still busy, from which it is loaded as soon as the cell is
  free. The next request can reach the always-on side only after the core half has received
  this response, so the response register is always free then (assertion).
* Heartbeats: one ``idscp_cdc_handshake`` (clk_core to clk_aon) of N bits carries the sticky
  heartbeat requests; the bits taken are cleared in the same edge, new pulses in that cycle stay.
* Error events: one ``idscp_cdc_handshake`` (clk_aon to clk_core) of N + 1 bits.
* Always-on voter disagreements: one ``idscp_cdc_handshake`` (clk_aon to clk_core) of one bit
  (section Voter events).
* FLAGS and STATUS bits: ``idscp_sync`` per bit into clk_core (independent levels), reset by
  ``rst_core_ni``, in ``idscp_wdt_core``.

Crossing resets
---------------

The common handshake cell requires the resets of its two sides to overlap: once one side is in
reset, the other must enter reset before the first leaves it (otherwise a request or
acknowledge of the side that was not reset survives into the next exchange). Either side may
enter reset first. The five handshake cells therefore do not take ``rst_core_ni`` and
``rst_aon_ni`` directly but one derived reset per domain, generated in ``idscp_wdt_rst``:

* ``xrst_aon_n`` (clk_aon side of every cell): ``rst_core_ni`` through ``idscp_reset_sync``
  (clk_aon) and ``idscp_sync`` (clk_aon, reset by ``rst_aon_ni`` to 0), then the majority of
  three samples. It is low while ``rst_aon_ni`` is low and for 3 clk_aon cycles after it rises,
  and from 2 to 3 clk_aon cycles after ``rst_core_ni`` falls until 4 to 5 clk_aon cycles after
  it rises. Apart from ``rst_aon_ni`` it changes only just after a clk_aon edge, so the always-on
  registers never see an access or an event disappear within a cycle.
* ``xrst_core_n`` (clk_core side of every cell): ``rst_core_ni`` AND a triplicated clk_core
  register, reset by ``rst_core_ni``, fed by ``xrst_aon_n`` through ``idscp_sync`` (clk_core,
  reset value 1) and the majority of three samples (reset value 1). It falls at once with
  ``rst_core_ni``, and 3 to 4 clk_core cycles after ``xrst_aon_n`` falls otherwise (a reset of
  the always-on domain); it rises 3 to 4 clk_core cycles after ``xrst_aon_n`` rises; after
  ``rst_core_ni`` it rises only once the filtered ``xrst_aon_n`` has been seen low since the reset
  and high again.

Both crossing resets are voter outputs (majority of three samples, or of three copies) that
drive asynchronous resets: every input of such a majority is a flop loaded at one edge, and
at most one input differs from the other two, so the output changes at most once per edge and a
single upset input does not change it (a majority gate does not glitch when one input changes
while the other two agree). Synthesis must keep these majorities as single gates; the flow does
not constrain this (README, Known issues).

Hence after a reset of either domain each cell is in reset on both sides at the same time, the
clk_aon side leaves reset first and the clk_core side last, and no cell carries a word across
the reset. The side of the domain that was reset enters reset first: the clk_core side at once
for ``rst_core_ni``, the clk_aon side 2 to 3 clk_aon cycles later; the clk_aon side at once for
``rst_aon_ni``, the clk_core side 3 to 4 clk_core cycles later. In that interval the destination
side of a cell whose source side is already in reset may still see the request and take the
word. The word a cell presents is its held data register, a triplicated datapath register
without reset that is loaded only when the source accepts a word: a reset of the source side
clears the request but not the word, so an executed access, heartbeat, read response, event
or voter event is always the accepted word, whole, in every reset order. No source offers a
word while its side of the cell is in reset (the core half waits for ``xrst_core_n``, the
always-on half for ``xrst_aon_n``), so the held word does not change while a destination may
still take it. With ``test_en_i`` = 1 (scan) ``xrst_aon_n`` is ``rst_aon_ni`` and ``xrst_core_n``
is ``rst_core_ni``.

While ``xrst_core_n`` is low the core half presents nothing to the cells: a WDT block request
waits (``rb_req_ready_o`` low), heartbeat requests stay pending in their sticky bits. While
``xrst_aon_n`` is low the always-on half executes no access and sends no event.

Core-domain reset alone (``rst_core_ni``):

* The core half returns to reset: no access outstanding, no heartbeat pending, no event
  collected, the FLAGS and STATUS synchronizers at 0 (``timeout_irq_o`` low, then again the
  STATUS levels 2 to 3 clk_core cycles after the release).
* An access accepted by the WDT block before ``rst_core_ni`` fell either executes in the
  always-on domain as a whole (every written byte, or the kick) before ``xrst_aon_n`` falls, or
  not at all; its response is discarded. The always-on side can still execute it in the 2 to 3
  clk_aon cycles between the fall of ``rst_core_ni`` and that of ``xrst_aon_n``; it then
  executes the accepted word, which the core reset does not clear (held data register, above).
  A heartbeat accepted before the reset sets its flags or is dropped in the same way.
* Expiry events collected in the always-on domain and not yet delivered are discarded while
  ``xrst_aon_n`` is low; expiries of that time raise no event. STATUS and RESET_CAUSE keep them.
* The counter, configuration, lock, flags, STATUS and RESET_CAUSE are unchanged; the reset
  request falls as described above.
* The first WDT block request after the release is accepted when ``xrst_core_n`` rises, 4 to 5
  clk_aon plus 3 to 4 clk_core cycles (about 19 to 24 clk_core cycles) after ``rst_core_ni``
  rises.

Always-on-domain reset alone (``rst_aon_ni``; in the product only at power-on, together with
``rst_core_ni``):

* Every always-on register returns to its reset value, ``reset_req_o`` falls.
* ``xrst_core_n`` falls 3 to 4 clk_core cycles after ``rst_aon_ni`` falls (the core half learns
  of the reset only through the synchronizer). An access that is outstanding then is answered at
  once with ``error = 1`` and ``rdata = 0``: an access accepted before ``rst_aon_ni`` fell (it
  may or may not have executed before the reset, which erased it either way) and also one
  accepted in those 3 to 4 cycles after it fell (it never executes). Such an error response
  comes 1 to 5 clk_core cycles after the acceptance, earlier than the crossing latency. Heartbeat requests stay pending
  and are sent after the crossing leaves reset; a heartbeat in flight when ``xrst_core_n`` falls
  (sent before the always-on side could take it, or taken and erased by the reset) becomes
  pending again and is sent once more. Events collected in the core half are kept.
* WDT block requests wait until ``xrst_core_n`` rises, 3 clk_aon plus 3 to 4 clk_core cycles
  after ``rst_aon_ni`` rises.

Upsets
======

Triplicated registers
---------------------

Every register of ``rtl/wdt`` and the request, acknowledge, data and sample registers of the
handshake cells are ``idscp_tmr_reg`` instances: three copies, a bitwise majority, the voted
value written back at every edge, so that an upset of one copy is masked at once and scrubbed at
the next edge of its clock. The always-on registers (count, limits, MONITOR, flags, STATUS,
lock, RESET_CAUSE, the expiry state, the reset request, the event bits, the response register,
the voter flag, the crossing-reset samples and the always-on side of each cell) run on
``clk_aon`` with ``rst_aon_ni`` (the cells with ``xrst_aon_n``); the core half (WDT block
response, heartbeat block, sticky heartbeat requests, events, level samples, the voter event,
the crossing-reset registers and the core side of each cell) on ``clk_core`` with
``rst_core_ni`` (the cells with ``xrst_core_n``). The held data register of each cell is the
exception: it has no reset (section Crossing resets; ``idscp_tmr_reg`` with ``HasReset`` = 0,
the copies agree from the first edge of their clock). Next-state logic is single. The unit holds
no array.

Registers of ``idscp_wdt_top`` (server-main, N = 4; bits, each held three times):

================================================ =======================================
register group                                   bits
================================================ =======================================
always-on half (``u_aon``: 19 registers)         166 (count, STAGE1, STAGE2, response
                                                 register 32 each)
core half (``u_core``: 12 registers)             77
crossing resets (``u_rst``)                      6
access cell (``u_cdc_acc``: 40-bit word)         46
read-data cell (``u_cdc_rdata``: 32-bit word)    38
heartbeat cell (``u_cdc_hb``: N bits)            10
event cell (``u_cdc_evt``: N + 1 bits)           11
voter-event cell (``u_cdc_verr``: 1 bit)         7
total                                            361 bits, 1,083 flops
================================================ =======================================

The synchronizer stages stay single (three chains would resolve a changing input in different
cycles and report false disagreements): 42 flops in server-main (two per handshake-cell
synchronizer, ten; two per FLAGS and STATUS bit; six in ``u_rst``). Total 1,125 flops
(``lint/tmr_check.py`` on the Yosys netlist of ``synth -flatten``: 361 triplicated bits, 42 flops
outside a triplicated register, all of them synchronizer stages).

Instance paths (below ``idscp_wdt_top``): counter ``u_aon.u_count_q``, control bits
``u_aon.u_enable_q`` and ``u_aon.u_lock_q``, status ``u_aon.u_status_q``, record field
``u_aon.u_cause_count_q``, pending bits ``u_core.u_hb_pend_q`` and ``u_aon.u_evt_pend_q``, the
reset request ``u_aon.u_reset_req_q``, a core-side register ``u_core.u_busy_q``; copies
``copy_a_q``, ``copy_b_q``, ``copy_c_q``. Synchronizer stages: ``u_cdc_<x>.u_sync_req`` and
``u_cdc_<x>.u_sync_ack`` (``meta_q``, ``sync_q``) for x in acc, rdata, hb, evt, verr;
``u_core.u_sync_flags``, ``u_core.u_sync_status``; ``u_rst.u_core_rst_aon.sync_q``,
``u_rst.u_core_up_aon``, ``u_rst.u_aon_up_core``.

Synchronizer stages
-------------------

One flipped synchronizer stage (first or second flop of an ``idscp_sync``, either flop of the
``idscp_reset_sync``) makes the synchronizer output wrong for exactly one destination sample: a
flipped second stage is that sample, a flipped first stage becomes the next sample, and either
flop loads its input again at the next edge. Behind every synchronizer the destination uses the
majority of its last three samples (the output and two triplicated sample registers, ``u_*_hist_q``),
in which one wrong sample is outvoted. A real change of the source level reaches the majority one
destination cycle after the synchronizer output (the added cycle in the latency table); a flip
next to that change moves it by one cycle, earlier or later, never by more, and never makes a
second change. Per crossing:

=============================== ====================================== ==========================================
crossing (stage)                one flipped stage without the majority why it is harmless
=============================== ====================================== ==========================================
register access request         the held access executes again (a      the request level is taken from the
(``u_cdc_acc.u_sync_req``,      second kick, a second W1C of STATUS or majority: a one-sample pulse is no
clk_aon)                        RESET_CAUSE) or a request drops and    request, a one-sample drop no end of one;
                                the acknowledge falls early, so the    the acknowledge follows the same level
                                access executes twice
register access acknowledge     the source drops the request before    the acknowledge is taken from the
(``u_cdc_acc.u_sync_ack``,      it was taken (access lost) or sees     majority: a lone sample neither ends the
clk_core)                       ready early                            request nor frees the cell
read-data request and           a response without a request, or a     as above: one response per access, taken
acknowledge (``u_cdc_rdata``)   second one                             once
heartbeat request and           a heartbeat sent again after a kick    as above: each transfer is taken once
acknowledge (``u_cdc_hb``)      cleared the flags (a heartbeat that
                                the source did not make), or lost
expiry-event request and        an expiry event delivered twice or     as above
acknowledge (``u_cdc_evt``)     lost
voter-event request and         a voter event without a disagreement   as above
acknowledge (``u_cdc_verr``)    or a second one
FLAGS level                     a heartbeat FLAGS read sees a flag     each bit is the majority of three samples
(``u_core.u_sync_flags``)       set or clear for one cycle             of its level
STATUS level                    ``timeout_irq_o`` rises or falls for   as FLAGS: no time-out interrupt and no
(``u_core.u_sync_status``)      one cycle (a time-out interrupt or a   clear that STATUS did not make
                                STATUS clear the source did not make)
core reset seen in clk_aon      ``xrst_aon_n`` low for one cycle: a    the majority takes two low samples; a
(``u_rst.u_core_rst_aon``,      false core reset (the reset request    lone low sample is none. A real core
``u_rst.u_core_up_aon``)        dropped and counted, events and the    reset gives at least two low samples, at
                                response discarded)                    least three when it lasts one clk_aon
                                                                       cycle or longer: one flip then leaves two
always-on side seen in clk_core ``xrst_core_n`` low for one cycle: an  the majority (reset value 1) takes two
(``u_rst.u_aon_up_core``)       outstanding access answered with error low samples; a real always-on reset or
                                and heartbeats sent again              core reset lasts many cycles
=============================== ====================================== ==========================================

A level change that lasts fewer than three destination samples can be missed when a stage flips
during it. The handshake levels last a whole round trip; the FLAGS and STATUS levels last at
least one clk_aon cycle (four clk_core samples at the product's 4:1 ratio); a core reset pulse
shorter than one clk_aon cycle gives only two always-on samples and is missed if a stage of its
path flips at the same time (README, Known issues).

Voter events
------------

``voter_err_o`` (clk_core, from a triplicated flop) carries one event (``ERR_SRC_WDT_VOTER``,
``SEV_CORRECTED``, hart, addr and syndrome 0) per clk_core cycle in which a core-domain register
disagrees (the core half, the core side of the cells and of the crossing resets; the event
register's own disagreement gives the next cycle's event), and one per transfer of the always-on
disagreement flag:

* Any disagreement of an always-on register (the always-on half, the always-on side of the cells
  and of the crossing resets) is handed to the voter-event cell ``u_cdc_verr`` at the clk_aon
  edge that ends it when the cell is free, otherwise it sets the sticky triplicated flag
  ``u_aon.u_verr_pend_q``, which the cell takes as soon as it is free. The cell's request
  crosses with the majority rule above and is acknowledged back; each transfer gives one event.
* A one-copy upset of an always-on register disagrees for one clk_aon cycle (until the next
  edge writes the voted value back) and gives exactly one event, 4 to 5 clk_core cycles after
  the clk_aon edge that ends it when the cell is idle; when the cell is still busy with an
  earlier transfer, up to one round trip later (8 clk_aon plus 8 clk_core cycles). Disagreements
  that arrive while the flag waits merge into one event: every disagreement episode gives at
  least one event, episodes closer together than a round trip may give one in total.
* While the crossings are in reset (``xrst_aon_n`` low) the flag is kept and sent afterwards.
* A one-copy upset of a core-domain register gives exactly one event, in the next clk_core cycle.
  A flipped synchronizer stage gives none.

Latencies
=========

Core cycles are 2.5 ns, always-on cycles 10 ns. The majority of three samples adds one
destination cycle to every crossing leg (column "added").

=================================================== ============================== ===============
path                                                latency                        added
=================================================== ============================== ===============
WDT register access, accepted request to response   3 to 4 clk_aon plus 4 to 5     1 clk_aon plus
                                                    clk_core (about 16 to 22       1 clk_core
                                                    clk_core cycles); back to
                                                    back, up to 1 clk_aon plus 2
                                                    clk_core more while the
                                                    read-data cell completes the
                                                    previous handshake
next WDT request accepted after the response        about 3 clk_aon plus 3 to 4    1 clk_aon plus
                                                    clk_core                       1 clk_core
heartbeat pulse to the always-on flag, crossing     4 to 5 clk_aon                 1 clk_aon
idle
heartbeat, previous one still crossing              up to one round trip more (8   2 clk_aon plus
                                                    clk_aon plus 8 clk_core)       2 clk_core
always-on flag to the heartbeat FLAGS read          3 to 4 clk_core                1 clk_core
STATUS bit to ``timeout_irq_o``                     3 to 4 clk_core                1 clk_core
expiry to ``err_o``, event crossing idle            1 clk_aon plus 4 to 5 clk_core 1 clk_core
``rst_core_ni`` falling to ``reset_req_o`` falling  3 to 4 clk_aon                 1 clk_aon
``rst_core_ni`` rising to the first WDT request     4 to 5 clk_aon plus 3 to 4     1 clk_aon plus
                                                    clk_core                       1 clk_core
always-on one-copy upset to ``voter_err_o``, cell   4 to 5 clk_core after the      new
idle                                                clk_aon edge that ends it
core-domain one-copy upset to ``voter_err_o``       the next clk_core cycle        new
=================================================== ============================== ===============

The write of an access takes effect in the always-on domain at the clk_aon edge that executes
it, before the response. Several stage-1 events leave ``err_o`` on consecutive clk_core cycles.
At the top level (``make test TESTS=top_ctq_full``) the control core's kick, from acceptance at
its fabric port to the response, takes 22 clk_core cycles in server-main and 21 in bring-up
(15 and 18 before the majority).

Microarchitecture
=================

* ``idscp_wdt_top``: the two domain halves, the five crossing cells and the crossing reset
  generator; the cells' and reset generator's disagreements go to the half of their domain.
* ``idscp_wdt_rst``: ``xrst_aon_n`` and ``xrst_core_n`` (above).
* ``idscp_wdt_core``: WDT block front end (decode, error responses, request and response
  crossing ports), heartbeat block, sticky heartbeat requests, event collection and ``err_o``,
  the FLAGS and STATUS synchronizers and ``timeout_irq_o``, the voter event.
* ``idscp_wdt_aon``: registers, counter, expiry, flags, status, reset cause, reset request and
  the always-on voter flag.

Verification status
===================

Runs of this revision (Verilator 5.052 with assertions, seed 1, both configurations):

* ``make lint.idscp_wdt_top`` (Verilator -Wall, slang), ``make elab.idscp_wdt_top`` (Yosys),
  ``make lint-format`` and ``make lint-structure`` are clean. No ``always_ff`` is left in
  ``rtl/wdt``; ``lint/tmr_check.py`` on the flattened Yosys netlist of ``idscp_wdt_top``
  (server-main): 1,125 flops, 361 triplicated bits, no bit with a missing copy, 42 flops outside a
  triplicated register (all synchronizer stages; the check as run in ``make elab-tmr`` counts
  them as stray, since that check does not know the crossing cells yet).
* ``make test TESTS=wdt`` (``dv/unit/wdt``: the registers and RESET_CAUSE, the reset request
  answered by a core reset alone of random length, each domain reset alone under traffic at a
  random phase, two clock ratios, and the upset phase of section Upsets) passes in both
  configurations (399,867 checks in server-main, 393,469 in bringup-min; per configuration 104
  always-on and 62 core-domain one-copy upsets, each with exactly one voter event at the stated
  time, and 130 synchronizer flips without any: 24 in quiet windows without a port change, 80 on
  the edges of the access request and acknowledge and of the read-data request, each write
  executed once). Seed 2 (``make test TESTS=wdt SEED=2``) passed before the edge sweep was
  added. The longest register access measured is 51.25 ns in server-main and 61.25 ns in
  bringup-min (back to back at clk_aon 10 ns), within the table's bounds.
* The upset phase on a copy of this RTL without the majority (the synchronizer outputs taken
  directly): the first synchronizer flip in a quiet window (``u_cdc_acc.u_sync_req.meta_q``)
  executes the held access again and the WDT block answers without a request (the bench's
  response check and the RTL assertion ``a_one_outstanding`` fail).
* ``make test TESTS=common_cdc`` (the handshake cell alone) passes.
* ``make test TESTS=wdt_xrst`` (a core reset 20.1 to 37.1 ns after a write of STAGE1, STAGE2,
  CTRL or KICK was accepted, 1,120 cases) passes in both configurations: every executed access
  is the accepted word (768 of the 1,120 writes execute after ``rst_core_ni`` fell), and the
  registers read back after the reset hold the written value exactly when the write executed.
* ``make test TESTS="top_ctq_full top_wdt top_wdt_reboot top_fp_wait"`` passes in both
  configurations: kick 22 cycles in server-main and 21 in bring-up (bound 25); reset request
  fall 32.4 ns (server-main) and 33.7 ns after ``rst_core_ni`` falls (3.2 and 3.4 clk_aon cycles),
  RESET_CAUSE 0x80010006 after the reboot.
* ``make synth SYNTH_TOP=idscp_wdt_top`` (server-main, before placement, slow corner), measured
  with a reset on the cells' held data registers (246 flops, which now have none; not rerun):
  5,096 cells (761.0 um^2), 1,125 registers (448 on clk_core, 677 on clk_aon), worst setup slack
  901.97 ps (the voted clk_core crossing reset ``u_rst.u_core_up_q`` to ``rb_req_ready_o``),
  worst register-to-register slack 1,403.20 ps (the same register to the access cell's data
  copies), no failing endpoint: above the 250 ps margin. Before the triplication: 1,630 cells,
  1,450.59 ps, 2,125.62 ps.
