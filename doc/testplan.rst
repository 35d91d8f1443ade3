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
