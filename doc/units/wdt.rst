==========
Watchdog
==========

``idscp_wdt_top`` (``rtl/wdt``) is the watchdog of the compute harts. Its counter, limits,
monitored-hart mask, heartbeat flags and status live in the always-on domain (``clk_aon``,
100 MHz, reset ``rst_aon_ni``); its register ports, heartbeat inputs, interrupts and error events
are in the core domain (``clk_core``, 400 MHz, reset ``rst_core_ni``). The two clocks are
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
reset_req_o        out       system reset request (clk_aon flop), held until the always-on
                             domain sees the core domain in reset
err_o              out       expiry events (clk_core flop), at most one per cycle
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
* FLAGS (``0x004``): read only, the flags synchronized to clk_core (two to three clk_core cycles
  old). Writes are ignored.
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
reset, through ``idscp_reset_sync`` and ``idscp_sync`` on clk_aon: it falls 2 to 3 clk_aon cycles
after ``rst_core_ni`` falls, at the edge at which RESET_CAUSE.COUNT counts up. Any assertion of
``rst_core_ni``, however short, is seen (the reset synchronizer's flops clear asynchronously and
release two clk_aon edges after ``rst_core_ni`` rises). ``rst_aon_ni`` also clears it. After the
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
bit; each bit is an independent level). It falls two to three clk_core cycles after the clear
takes effect, before the response of the clearing write leaves the block.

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
``idscp_reset_sync``):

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
* FLAGS and STATUS bits: ``idscp_sync`` per bit into clk_core (independent levels), reset by
  ``rst_core_ni``.

Crossing resets
---------------

The common handshake cell requires both of its sides to be in reset together. The four
handshake cells therefore do not take ``rst_core_ni`` and ``rst_aon_ni`` directly but one derived
reset per domain, generated in ``idscp_wdt_rst``:

* ``xrst_aon_n`` (clk_aon side of every cell): ``rst_core_ni`` through ``idscp_reset_sync``
  (clk_aon) and ``idscp_sync`` (clk_aon, reset by ``rst_aon_ni`` to 0). It is low while
  ``rst_aon_ni`` is low and for 2 clk_aon cycles after it rises, and from 1 to 2 clk_aon cycles
  after ``rst_core_ni`` falls until 3 to 4 clk_aon cycles after it rises. Apart from
  ``rst_aon_ni`` it changes only just after a clk_aon edge, so the always-on registers never see
  an access or an event disappear within a cycle.
* ``xrst_core_n`` (clk_core side of every cell): a clk_core flop, reset by ``rst_core_ni``, fed
  by ``xrst_aon_n`` through ``idscp_sync`` (clk_core, reset value 1). It falls 2 to 3 clk_core
  cycles after ``xrst_aon_n`` falls and rises 2 to 3 clk_core cycles after ``xrst_aon_n`` rises;
  after ``rst_core_ni`` it rises only once the synchronized ``xrst_aon_n`` has been seen low since
  the reset and high again.

Hence after a reset of either domain each cell is in reset on both sides at the same time, the
clk_aon side leaves reset first and the clk_core side last, and no cell carries a word across
the reset. With ``test_en_i`` = 1 (scan) ``xrst_aon_n`` is ``rst_aon_ni`` and ``xrst_core_n`` is
``rst_core_ni``.

While ``xrst_core_n`` is low the core half presents nothing to the cells: a WDT block request
waits (``rb_req_ready_o`` low), heartbeat requests stay pending in their sticky bits. While
``xrst_aon_n`` is low the always-on half executes no access and sends no event.

Core-domain reset alone (``rst_core_ni``):

* The core half returns to reset: no access outstanding, no heartbeat pending, no event
  collected, the FLAGS and STATUS synchronizers at 0 (``timeout_irq_o`` low, then again the
  STATUS levels 2 to 3 clk_core cycles after the release).
* An access accepted by the WDT block before ``rst_core_ni`` fell either executes in the
  always-on domain as a whole (every written byte, or the kick) before ``xrst_aon_n`` falls, or
  not at all; its response is discarded. A heartbeat accepted before the reset sets its flag or
  is dropped in the same way.
* Expiry events collected in the always-on domain and not yet delivered are discarded while
  ``xrst_aon_n`` is low; expiries of that time raise no event. STATUS and RESET_CAUSE keep them.
* The counter, configuration, lock, flags, STATUS and RESET_CAUSE are unchanged; the reset
  request falls as described above.
* The first WDT block request after the release is accepted when ``xrst_core_n`` rises, 3 to 4
  clk_aon plus 2 to 3 clk_core cycles (about 14 to 19 clk_core cycles) after ``rst_core_ni``
  rises.

Always-on-domain reset alone (``rst_aon_ni``; in the product only at power-on, together with
``rst_core_ni``):

* Every always-on register returns to its reset value, ``reset_req_o`` falls.
* ``xrst_core_n`` falls 2 to 3 clk_core cycles after ``rst_aon_ni`` falls (the core half learns
  of the reset only through the synchronizer). An access that is outstanding then is answered at
  once with ``error = 1`` and ``rdata = 0``: an access accepted before ``rst_aon_ni`` fell (it
  may or may not have executed before the reset, which erased it either way) and also one
  accepted in those 2 to 3 cycles after it fell (it never executes). Such an error response
  comes 1 to 4 clk_core cycles after the acceptance, earlier than the crossing latency. Heartbeat requests stay pending
  and are sent after the crossing leaves reset; a heartbeat in flight when ``xrst_core_n`` falls
  (sent before the always-on side could take it, or taken and erased by the reset) becomes
  pending again and is sent once more. Events collected in the core half are kept.
* WDT block requests wait until ``xrst_core_n`` rises, 2 clk_aon plus 2 to 3 clk_core cycles
  after ``rst_aon_ni`` rises.

Latencies
=========

Core cycles are 2.5 ns, always-on cycles 10 ns.

* WDT register access: from the accepted request to the response, 2 to 3 clk_aon cycles plus 3 to
  4 clk_core cycles (about 11 to 17 clk_core cycles). The write takes effect in the always-on
  domain at the clk_aon edge that executes it, before the response. The next request is accepted
  after the response once the forward cell is ready again: about 2 clk_aon plus 2 to 3 clk_core
  cycles later.
* Heartbeat: a pulse in clk_core cycle c sets the flag 3 to 4 clk_aon cycles later when the
  crossing is idle; when a previous heartbeat is still crossing, after up to one more round trip
  (about 5 clk_aon cycles). The flag is seen in the heartbeat FLAGS register 2 to 3 clk_core
  cycles after it is set.
* Expiry to ``timeout_irq_o``: 2 to 3 clk_core cycles after the STATUS bit is set.
* Expiry to ``err_o``: 1 clk_aon cycle plus 3 to 4 clk_core cycles when the event crossing is
  idle; several stage-1 events leave on consecutive clk_core cycles.
* ``rst_core_ni`` falling to ``reset_req_o`` falling: 2 to 3 clk_aon cycles.

Microarchitecture
=================

* ``idscp_wdt_top``: the two domain halves, the crossing cells and the crossing reset
  generator.
* ``idscp_wdt_rst``: ``xrst_aon_n`` and ``xrst_core_n`` (above).
* ``idscp_wdt_core``: WDT block front end (decode, error responses, request and response
  crossing ports), heartbeat block, sticky heartbeat requests, event collection and ``err_o``.
* ``idscp_wdt_aon``: registers, counter, expiry, flags, status, reset cause and reset request.

Verification status
===================

Runs of this revision (Verilator 5.052 with assertions, seed 1, both configurations):

* ``make lint.idscp_wdt_top`` (Verilator -Wall, slang) and ``make elab.idscp_wdt_top`` (Yosys)
  are clean.
* ``make test TESTS=wdt`` (``dv/unit/wdt``: the registers and RESET_CAUSE, the reset request
  answered by a core reset alone of random length, each domain reset alone under traffic at a
  random phase, two clock ratios) fails in both configurations with mismatches in three checks
  and no failed assertion of the RTL (crossing resets, no access, heartbeat or event while the
  crossing is in reset, reset request held until the core reset is seen, kick-and-expiry rule):

  * always-on reset alone: an access accepted in the 2 to 3 clk_core cycles after
    ``rst_aon_ni`` fell is answered with error 1 to 4 cycles later (section on crossing resets);
    the bench expects a normal response and, for a write, its effect;
  * core reset alone under traffic: a write in flight that executed as a whole (allowed) is
    reported by the read-back compare against the model before the bench's check of the two
    allowed outcomes accepts it (seen on STAGE2 in server-main);
  * core reset alone under traffic: FLAGS lack a flag that the bench requires after the reset
    (two reads in bringup-min, one in server-main). In the bringup-min case, traced: the
    heartbeat pulse came about two clk_aon cycles before ``rst_core_ni`` fell, while the
    heartbeat crossing was still busy with the previous one, so it waited in its sticky bit,
    which the core reset clears (core-domain reset alone, above).

  In each case the design does what this chapter states; the bench's expectations are known
  issues of the bench.
* ``make test TESTS="top_wdt top_reset"`` (top-level watchdog and reset tests) passes in both
  configurations.
* ``make synth SYNTH_TOP=idscp_wdt_top`` (server-main, before placement, slow corner): 1,630
  cells, worst setup slack 1,450.59 ps (register-bus request input to the busy flag of the
  register access in flight), worst register-to-register slack 2,125.62 ps (clk_core 2,500 ps,
  clk_aon 10,000 ps).
