Test plan
=========

This plan maps each unit's features to the tests that exercise them and to the cover points
that show they were reached. Expected values come from the transaction-level reference model
(``dv/ref``) or from an independent implementation, never from the design. Every test runs on
fixed seeds, with assertions on, in each configuration listed in its ``configs`` file, and ends
with ``TEST PASSED`` as its last line or ``TEST FAILED: <reason>`` and a non-zero exit.

.. contents::
   :local:

Reference model (dv/ref)
------------------------

Instruction-set model ``idscp_ref_hart`` (control core: RV32E, M, C, Zicsr, Zifencei, M and U
modes, 4 PMP regions; compute hart: RV32I, M, A, C, M mode), memory map ``idscp_ref_mem`` and the
assembler ``idscp_rv_asm``. Self-test ``dv/unit/ref_iss`` runs hand-assembled programs on the
model alone and checks values worked out by hand or by independent code.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test (ref_iss)
     - Check
   * - RV32I ALU, shifts, compares, LUI/AUIPC, x0
     - ``test_alu``
     - hand-computed register values
   * - M extension, division by zero and overflow
     - ``test_muldiv``
     - 23 corner cases from the M-extension rules of the unprivileged specification
   * - Loads and stores of every size and sign; misaligned and map faults
     - ``test_ldst``
     - values, trap PC and cause 4, 6, 5
   * - RV32C (every instruction), 32-bit code at 2-byte offsets
     - ``test_rvc``
     - register values, no trap
   * - Reserved and unsupported encodings, RV32E registers, CSR legality
     - ``test_illegal``
     - 34 encodings each trap with cause 2 at its PC; mtval of the last one
   * - Zicsr read/set/clear, WARL fields, minstret rules
     - ``test_csr``
     - register values
   * - ECALL from M and U, MRET to U, privilege checks, mcounteren
     - ``test_priv``
     - trap sequence (PC, cause)
   * - PMP TOR, NA4, NAPOT, lock, MPRV
     - ``test_pmp``
     - trap sequence, locked registers unchanged
   * - Interrupt priority, direct and vectored mtvec, MIE masking
     - ``test_irq``
     - cause, target PC, mstatus
   * - Instruction access faults (DTCM, hole, injected error)
     - ``test_fetch``
     - cause 1, mtval
   * - Program-level check
     - ``test_crc32``
     - CRC32 of two strings by RV32EC code versus a table-driven SV function and the published
       check value 0xCBF43926
   * - Compute hart: x16..x31, A extension (AMO, LR/SC), misa, mhartid
     - ``test_cmp``
     - register and memory values

The self-test was checked for sensitivity by five one-line faults in the model (division by
zero, RVC shift reserved bit, NAPOT match, MPP on trap entry, load sign extension): each made it
fail.

Control core (idscp_cc_core)
----------------------------

Testbench ``dv/unit/cc`` (top ``tb_cc``), run by ``dv/unit/cc_directed``, ``dv/unit/cc_random``
and ``dv/unit/cc_upset`` in server-main and bringup-min. Responders: ITCM fetch and data TCM ports
(random grant, fixed 2-cycle response, error and poison by address), external fetch and data
memory ports (random acceptance and latency, in-order responses, error by address), shared and
private register-bus ports (one outstanding request, random latency, error by address), an
interrupt driver and a retire monitor. The scoreboard steps the reference model on every retire
record and compares PC, instruction, trap and cause, register write, memory address, byte
enables and store data; at the end of each program the design's memory image is compared with
the model's. Interrupts: the model receives the lines that were stable when the design reports
an interrupt and must take the same one; an enabled stable interrupt not taken within eight
retirements is an error. Each program prints cycles, retired instructions and cycles per
instruction per class (ALU, branch, jump, load, store, mul, div, CSR, system, exception,
interrupt).

.. list-table::
   :header-rows: 1

   * - Feature
     - Test / program
     - Cover point
   * - ALU, immediates, dependencies back to back
     - cc_directed ``alu``, ``alu_ext_code``
     - class ALU retired from ITCM and from external memory
   * - Branches (all conditions, signed/unsigned corners), JAL/JALR/C.JALR, loops
     - ``branches``, ``branches_ext_code``
     - taken and not-taken of each condition
   * - Loads and stores of every size to DTCM, ITCM, external, shared and private registers
     - ``ldst_dtcm``, ``ldst_itcm``, ``ldst_ext``, ``ldst_shared_reg``, ``ldst_private_reg``
     - one program per port; load-use and store-load pairs
   * - Compressed instructions, 32-bit instructions straddling blocks, C.EBREAK
     - ``rvc``, ``rvc_ext_code``
     - compressed retire count
   * - Multiply and divide, division by zero and overflow, dependent chains
     - ``muldiv``
     - classes MUL and DIV
   * - CSRs: read/set/clear, read-only, WARL, counters, nonexistent, debug-only
     - ``csr``
     - illegal CSR accesses trapped
   * - ECALL, MRET, U mode, U-mode counters and WFI
     - ``ecall_mret_umode``
     - cause 8 and 11
   * - Illegal instructions (45 encodings including RV32E registers and reserved RVC)
     - ``illegal``
     - cause 2 with mtval
   * - Misaligned accesses, address-map faults on load, store, fetch
     - ``misaligned_and_map``
     - causes 1, 4, 5, 6, 7
   * - PMP TOR, NA4, NAPOT, locked entry, MPRV, U-mode fetch
     - ``pmp``
     - causes 1, 5, 7 from PMP
   * - Interrupts: msip, mtip, meip, local 16..31, priority, direct and vectored, WFI wake with
       and without MIE
     - ``irq_direct``, ``irq_vectored``
     - every interrupt cause taken
   * - Error and poison responses on every port, store errors, fetch errors
     - ``mem_errors``
     - access faults from responses
   * - FENCE.I after a store to the ITCM
     - ``fence_i``
     - patched instruction executed
   * - Program from ITCM and from external memory
     - ``crc32_itcm``, ``crc32_ext``
     - CPI of a loop
   * - All of the above under back-pressure and random latency
     - every program again with the suffix ``_bp``
     - ready low and latency above 1 on each port
   * - Random RV32EMC programs (forward branches, bounded loops, loads/stores, CSR, RVC),
       code in ITCM or external memory, data in DTCM, external memory or ITCM, random traffic,
       random interrupts
     - cc_random ``random0`` .. ``random11``
     - per-class CPI
   * - Reset in the middle of execution, then a clean rerun
     - cc_random ``random1`` and ``random1_rerun``
     - reset with requests outstanding
   * - Single-event upsets in every triplicated register: results unchanged, voter count equals
       injections
     - cc_upset ``upset_random``, ``upset_crc32``
     - injections per register table entry

Not yet covered: debug access port (halt, resume, step, abstract access, triggers),
``err_o`` event checking beyond the voter count, and the cycle targets of the control-core
chapter's performance section (measured and printed, not yet compared).

Results
~~~~~~~

Runs of this revision (server-main, seed 1): ``ref_iss`` passes. ``cc_directed``: 8 of 46
programs pass (``branches`` and ``irq`` in every variant); all programs with a load or store
fail because the design gives no retire record for loads and stores, and division by zero
returns 0 instead of all ones. ``cc_random`` and ``cc_upset`` fail for the same reason.
bringup-min was not run.

Compute core (idscp_cmp_core)
-----------------------------

Testbench classes in ``dv/unit/cmp_common`` (package ``idscp_cmp_tb_pkg``), run by
``dv/unit/cmp_random`` and ``dv/unit/cmp_directed`` (server-main and bringup-min) and
``dv/unit/cmp_ipc`` (server-main). The device under test is ``idscp_cmp_core`` with every port
driven by a responder written from the unit chapters:

* TCM fetch and data ports: random grant, response exactly two cycles after the grant, never
  back-pressured; reads, byte-enabled writes, AMOs, LR/SC with one reservation per hart (cleared
  by any write to the word, by the hart's SC and by a restart), error answers for addresses past
  the TCMs, data-port writes to the ITCM, writes to the private DTCM window and DTCM fetches;
  error or poison injected by address.
* Memory ports (I-cache refill, D-cache fill, store buffer, uncached): random acceptance, in-order
  responses 1..30 cycles after acceptance, 4-beat wrapping refills critical doubleword first with
  random idle cycles between beats, writes performed when acknowledged; error and poison by
  address; a request to a segment closed to the compute harts or a refill of a non-cacheable
  segment is an error.
* Register segment and fast page: small register file, random acceptance and latency.
* Run control per the run-control interface (harts held after reset; restart: epoch bump with
  quiesce request, restart pulse when quiesced); segment 8 cacheable, segment 9 device, the
  others closed; firewall window at its reset default.

The scoreboard steps one reference hart (``idscp_ref_hart``, RV32IMAC, mhartid = hart id) per
compute hart on every retire record of that hart and compares PC, instruction, trap and cause,
register write and value, memory access, address, byte enables and the enabled bytes of store
data; CSR values the model cannot know (cycle, time, mip) are adopted. An interrupt reported by
the design is injected into the model at that boundary, which must take the same one. Address-map
facts the model does not hold (closed segments, the private window, injected faults) are entered
as its fault ranges; AMO, LR and SC outside the DTCM are expected to fault with cause 7. Harts use
disjoint data areas so each model is independent; at the end of every phase the memory image is
compared with the models' image and unexpected error events fail the test.

.. list-table::
   :header-rows: 1

   * - Feature
     - Test / phase
     - Cover point
   * - Random RV32IMAC streams (ALU, RVC, loads/stores of every width to DTCM, external, device,
       register segment and fast page, ITCM loads, mul/div, CSR reads, FENCE, forward branches,
       loops, calls), 1, 2 and 4 harts, code in ITCM and external memory, back-pressure and
       latency on every port
     - cmp_random (five phases server-main, three bringup-min)
     - per-hart retired count, cycles and IPC printed per phase
   * - Forwarding at every distance, load-use from DTCM, ITCM and external memory, multiply
       chains, divide results used at once, divide by zero and overflow
     - cmp_directed ``dependencies``
     - every record compared
   * - Mispredicts on one hart while others run (no lost or repeated instruction)
     - cmp_directed ``branchy`` with other harts running
     - data-dependent branch outcomes
   * - Return stack overflow and repair
     - cmp_directed ``deep_calls`` (depth 7 and 6 > 4 entries)
     - returns after overflow
   * - RVC and 32-bit instructions straddling 8-byte fetch blocks, as loop targets
     - cmp_directed ``rvc_straddle``
     - straddling instructions retired
   * - Misaligned loads, stores, AMO, LR, SC
     - cmp_directed ``misaligned``
     - causes 4 and 6
   * - Access faults: closed segment (load, store, fetch), private segment, store to ITCM,
       store to the private DTCM window, error and poison fills, poisoned DTCM word, AMO and LR
       outside the DTCM, fetch of a faulting external line
     - cmp_directed ``access_faults``
     - causes 1, 5, 7; 20 traps per hart
   * - WFI wake with MIE = 0, one interrupt kind per hart (meip, mtip, msip, local 16)
     - cmp_directed ``irq_wait``
     - exactly one interrupt per hart with its cause
   * - Divider contention between harts and restart of one hart while dividing
     - cmp_directed ``div_loop`` with ``restart_hart``
     - restarted hart runs from its restart PC with reset registers
   * - Register-file parity error via ``rf_inject_i``: stop before commit, error event with hart,
       PC and register, status not running, restart clears it
     - cmp_directed ``parity_loop``
     - one ``ERR_SRC_CMP_RF`` event
   * - FENCE after stores; FENCE.I after rewriting external code
     - cmp_directed ``fences``
     - patched instruction executed
   * - IPC on the CRC32 loop (one hart 0.55, four harts 0.85 aggregate)
     - cmp_ipc
     - ``IPC 1-hart`` and ``IPC 4-hart`` printed and compared with the targets

Not covered yet: debug halt, step, abstract access and triggers; store write errors and the
bus-error interrupt; I-cache and D-cache parity/ECC injection; AMO/LR/SC contention between
harts; reset under traffic; quiesce with outstanding refills of another hart's set.
