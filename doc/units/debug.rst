=============
Debug module
=============

``idscp_dm_top`` (``rtl/debug``) is the complex's debug module. An external debugger reaches it
through the APB4 debug port of the top level (``clk_core``, 12-bit byte addresses, 32-bit data).
Through it the debugger halts, resumes and single-steps every hart (hart 0 is the control core,
harts 1..N the compute harts), reads and writes the GPRs and CSRs of a halted hart, programs
four address triggers per hart and reads and writes memory and registers through the system bus.
The register map is the project's own (below); it is not the RISC-V external debug
specification's map.

Structure
=========

* ``idscp_dm_top``: APB port, module registers, read multiplexer.
* ``idscp_dm_hart``: one instance per hart: control, status, abstract access, triggers.
* ``idscp_dm_sba``: system bus access, one access at a time.
* Trace window (0x080..0x0FF): with ``Cfg.trace`` set, the module forwards the transfers of the
  window to the trace unit's register block (``idscp_trace_regs``, in ``idscp_trace_top``) with
  the same timing as its own blocks: address, write strobe, data and byte strobes at the end of
  the access cycle, read data and hit taken in the setup cycle.
* Memory self-test window (0x400..0x4FF): with ``Cfg.mbist`` set, the module forwards the
  transfers of the window to the memory self-test controller (``idscp_mbist_ctrl``, in
  ``idscp_top``) with the same timing as the trace window (``doc/units/mbist.rst``).

APB port
========

Every transfer is one setup and one access cycle (``pready_o`` = 1 in the access cycle), except
one that starts while the module is in reset (below). Read data is taken from the registers in
the setup cycle and returned in the access cycle; a write takes effect at the end of its access
cycle. An address that names no register (a hole, a hart block past hart N, an unused offset)
answers ``pslverr_o`` = 1 in the completing access cycle; its write is ignored and its read data
is 0. ``pready_o`` comes from flops; outside the access phase it is 0.

Reset: ``pready_o`` is 0 while ``rst_ni`` is low and in the first cycle after its release; a
port gate (a flop reset by ``rst_ni``) opens at the first rising edge after the release. A
transfer whose setup cycle ended while the module was in reset waits in its access phase (APB4
wait states): the module takes its read data and decode in that first cycle after the release
and completes it in the next one, with its register's value. No write, read side effect or
access start happens in a waiting cycle. At the top level, with C the first rising ``clk_core``
edge after ``rst_core_ni`` rises, the internal reset is released at edge C+1 and a transfer
completes at edge C+3 at the earliest (integration chapter, reset sequence). An assertion checks
that ``pready_o`` is 0 before the gate opens, in reset as well. All registers honour the byte strobes ``pstrb_i`` of a write, except commands (RESUME,
ACC_CMD, the SB_DATA and SB_ADDR access starts), which act on any write.

Register map
============

================= ========== ======== ========================================================
register          offset     reset    fields
================= ========== ======== ========================================================
ID                0x000      -        RO: 0x1D5C_D000 (identification)
HARTS             0x004      -        RO: [3:0] number of harts, N + 1
HALTED            0x008      0        RO: bit h: hart h is halted
SB_CTRL           0x040      0x2      [1:0] size: 0 byte, 1 halfword, 2 word (3: illegal);
                                      [2] auto-increment; [3] read on address write;
                                      [4] read on data read; [8] busy (RO);
                                      [10:9] error (write a non-zero value to clear):
                                      1 bus error, 2 misaligned or illegal size, 3 access
                                      requested while busy
SB_ADDR           0x044      0        address of the next access
SB_DATA           0x048      0        write: data of a write access, which starts at once;
                                      read: data of the last read access, its bytes
                                      in the low bits; bits above the access size are
                                      undefined
TR_*              0x080..    see      trace window: the registers of the instruction trace
                  0x0FF      trace    (trace chapter); with ``Cfg.trace`` clear every offset of
                             chapter  the window answers ``pslverr``
HART_CTRL[h]      0x100 +    0        [0] halt request (level), [1] resume (command, reads 0),
                  0x40 * h            [2] step, [3] halt on restart (compute harts; reads 0 on
                                      hart 0)
HART_STATUS[h]    +0x04      0        RO except [5]: [0] halted, [3:1] cause of the last halt
                                      (1 EBREAK, 2 trigger, 3 halt request, 4 step),
                                      [4] access busy, [5] access error (W1C), [6] halt on
                                      restart pending
ACC_CMD[h]        +0x08      0        write starts an abstract access: [11:0] GPR number
                                      (0..31; 0..15 on hart 0) or CSR address, [12] CSR,
                                      [13] write; reads the last command
ACC_DATA[h]       +0x0C      0        write data of the next access; read data of the last
                                      read access (written only while no access is busy)
TRIG_CTRL[h][k]   +0x10+0xCk 0        [0] execute, [1] load, [2] store, [3] action: 1 halt,
                                      0 breakpoint exception; [5:4] trace action (with
                                      ``Cfg.trace``; reads 0 without): 0 none, 1 trace start,
                                      2 trace stop, 3 none. A trigger with trace action 1 or
                                      2 has no core action (trace chapter)
TRIG_ADDR[h][k]   +0x14+0xCk 0        compare address
TRIG_MASK[h][k]   +0x18+0xCk 0        bits set are ignored in the compare
MBIST_*           0x400..    0        memory self-test window: MBIST_CTRL 0x400, MBIST_STATUS
                  0x4FF               0x404, MBIST_SEL 0x408, RESULT[k] 0x410 + 8k, FAIL_BIT[k]
                                      0x414 + 8k (memory self-test chapter); with
                                      ``Cfg.mbist`` clear every offset of the window answers
                                      ``pslverr``
================= ========== ======== ========================================================

Halt, resume and step
=====================

* The halt request (HART_CTRL[0]) is a level on the hart's ``dbg_req_t.halt_req``: the hart
  halts at its next instruction boundary and reports ``halted``. Cause 3.
* Resume (a write with HART_CTRL[1] set) sends a one-cycle ``resume_req`` only when the hart is
  halted; otherwise it does nothing. The debugger clears the halt request in the same write (a
  hart resumed with the request still set halts again at once).
* Step (HART_CTRL[2]) is a level: a hart resumed with step set retires one instruction (or takes
  one trap) and halts again with cause 4. Step is used with the halt request clear.
* Halt on restart (HART_CTRL[3], compute harts): when the run controller restarts the hart, the
  module raises a halt request that stays until the hart reports halted, so the hart halts at
  its restart PC before its first instruction retires. HART_STATUS[6] shows the pending request.
  The control core has no restart; it starts at the release of the complex's reset, which also
  resets this module, so halt on reset of the control core is not provided (the boot-hold strap
  holds it instead).
* Halt latency: the compute pipeline and the control core take a halt at the next instruction
  boundary at writeback (the units' chapters give the cycles); the request leaves this module
  one cycle after the APB write. The control core lets a multiply or divide that has started
  finish and halts after it (up to 35 cycles, the control-core chapter), so a debugger that
  halts it again soon after every resume still sees the program advance.

Abstract access
===============

A write of ACC_CMD on a halted hart with no access busy sends a one-cycle ``acc_valid`` with the
command and ACC_DATA; the access is busy until the hart's ``acc_done``. A read access that ends
without error loads ACC_DATA with ``acc_rdata``; an error sets HART_STATUS[5]. A write of ACC_CMD
while the hart runs or while an access is busy is refused: no access is sent and HART_STATUS[5]
is set. Which registers exist is the core's (control core: x0..x15 and its CSRs, DPC at 0x7B1;
compute harts: x0..x31 and their CSRs); an access to one that does not exist ends with an error.

Latency: every hart answers ``acc_done`` two cycles after ``acc_valid`` (the control core
registers the request at its port and performs the access in the next cycle; the compute harts
likewise, see their chapters). With ``acc_valid`` one cycle after the APB access cycle of the
ACC_CMD write, HART_STATUS[4] (busy) is set in the three cycles after that access cycle (read
data is taken in an APB setup cycle, so the status reads of the next two transfers see it set);
a debugger polls busy before it reads ACC_DATA.

Triggers
========

Each hart has four triggers, driven from flops to the core's trigger inputs: execute, load and
store address match (``(addr ^ TRIG_ADDR) & ~TRIG_MASK == 0``), each with the action halt (cause
2) or breakpoint exception. Matching and the precise point of the action are the core's. With
``Cfg.trace``, a trigger whose trace action (TRIG_CTRL[5:4]) is start or stop goes to the core
with its execute, load and store bits clear (no core action) and to the trace unit, which
matches it on the hart's retire records (trace chapter).

System bus access
=================

One access at a time, of 8, 16 or 32 bits, naturally aligned. The address selects the path:

* ITCM and DTCM: the TCM port of the external master (after the AXI subordinate in the
  arbiter's priority, below the control core, above the compute core).
* Shared and private register segments: the register bus as master ``RB_MST_DBG`` (the fabric
  makes the private segment read only: a write is answered with error).
* External memory: the AXI manager's debug source, single beat, machine mode, uncached.
* Any other region (fast page, AXI subordinate block, holes): bus error at once, no access.

A read starts on a write of SB_ADDR when read on address is set (it reads the new address), or
on a read of SB_DATA when read on data is set (the read returns the current data and starts the
next read). A write starts on every write of SB_DATA. With auto-increment, SB_ADDR advances by
the access size after each access that ends without error. While the error field is non-zero no
access starts; an access requested while one is busy sets error 3 and is dropped. A bus error
(the target's error, or poisoned read data) sets error 1 and leaves SB_ADDR unchanged.

Latency: the request leaves one cycle after the APB access cycle; busy stays set until the
response (TCM: 3 cycles after the request; register bus and AXI: the target's latency).

Clock gating
============

With ``Cfg.clock_gating`` (server-main; off in bring-up, where no gate and no enable logic
exists) the module's register state sits behind gates of the common cell ``idscp_clock_gate``:
one in each hart block (``gen_hart[h].u_hart``, ``idscp_dm_hart``) and one in the system bus
access block (``u_sba``, ``idscp_dm_sba``), each clocking its block's flops (``clk_gated``).
``test_en_i`` (the top level's scan-test input) forces them open.

* Gated flops: every register of a hart block (halt request, step, halt on restart and its
  pending request, the resume pulse, the abstract access state, command and data, the four
  triggers) and of the system bus access block (size and mode bits, error, address, data, state,
  direction, path).
* Free-running flops (``clk_i``): the APB port of ``idscp_dm_top``, which sees ``psel_i``: the
  port gate, the captured read data and error, and the held flag from which ``pready_o`` is
  formed.
* Debugger attached: the module counts as attached in a cycle in which

  * an APB transfer is in its completing access cycle (``pready_o``, from the port gate and the
    held flag: the only cycles in which a write, a command or a read side effect acts);
  * a hart block has halt on restart armed or a halt request pending from it (a restart pulse or
    the hart's halted status changes it without an APB transfer), an abstract access in flight
    (busy, or its request pulse), or its resume pulse;
  * the system bus access block has an access in flight (state not idle).

  The enable of a hart block's gate is the reset (below), the first term or its own terms; that
  of the system bus access block the reset, the first term or its own. All are flops (the reset
  is released by the reset synchronizer's flop), through an OR of seven inputs. Outside these
  cycles and the reset no register of the module changes, whatever its inputs do.
* A halt request, a step request, a halted hart, a programmed trigger or an enabled trace action
  do not open the gate: they are levels held in the gated flops, which drive the cores' debug
  and trigger inputs from flops whether or not they are clocked. The trace window's registers
  belong to the trace unit and are not gated here.
* The setup-cycle read: the read data and the decode are combinational from the gated flops and
  captured in the free-running port's flops at the end of the setup cycle; a gated flop holds
  its value with its clock stopped, so the read needs no clock and takes the setup cycle as
  without gating.
* Wake-up: with a transfer whose setup cycle is t, ``pready_o`` is high in t + 1 (the held flag
  set at the end of t) and the gates let the edge at the end of t + 1 through: the edge at which
  the write takes effect. Zero cycles of wake-up: the halt request, resume, step and trigger
  outputs leave from flops one cycle after the APB write as without gating, abstract accesses
  and system bus accesses start one cycle after it, and the wait states of a transfer that
  started in reset are unchanged.
* Reset: the gates are open while the module's reset is asserted (``in_reset_q``, a term of
  each block's enable: a flop of the free-running clock, set by the reset and cleared at the first
  rising edge after the release, so that the reset tree is no data input of an enable), so every
  flop behind them takes its asynchronous reset, at a clock edge too when the reset is low from
  power-up without a falling edge.
* Assertions (``a_gate_complete`` in each block): with the block's enable low, the next state of
  every register of the block equals its present state.

Run with the gates (server-main), the assertions active: ``make test TESTS="top_dbg top_dbg_claim
top_dbg_gap top_dbg_md top_dbg_muldiv top_dbg_prestart top_reset_ports"`` passes, and the cover
property ``c_gate_wake`` records gates that close and open again. The test plan's
``top_cg_dm`` measures the closed gates and the wake-up (section Clock gating).

Assertions
==========

Handshakes of the three requester ports, at most one request at a time, no response without a
request, abstract accesses and resumes only to halted harts, one-cycle access pulses, known
outputs; APB protocol checks on the port (setup or a wait cycle before each access cycle, stable
address), no ``pready_o`` before the port gate opens.

Tests
=====

The debug features are tested at the top level through the APB agent (test plan): ``top_dbg``
on every hart, and ``top_dbg_muldiv``, which halts the control core 20 cycles after every
resume while its firmware runs multiplies and divides and checks that the firmware finishes
with the right results. ``top_reset_ports`` starts an APB read of ID 0 to 3 edges after the edge
that follows the rise of ``rst_core_ni`` and requires PRDATA 0x1D5C_D000. ``make test
TESTS="top_dbg top_dbg_claim top_dbg_muldiv top_reset_ports"`` passes in both configurations.

``make synth SYNTH_TOP=idscp_dm_top`` (server-main, before placement, slow corner), measured
before the port gate and not rerun since: 13,051 cells, worst setup slack 833.11 ps
(``penable_i`` to ``prdata_o``, through the unit without a register, between the 30 % input and
output delays), worst register-to-register slack 1,939.73 ps at 2,500 ps. The gate adds two
flops and puts the ``pready_o`` flops into the ``prdata_o``, ``pslverr_o`` and write-strobe
paths through one AND each.
