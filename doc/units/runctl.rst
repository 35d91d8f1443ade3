=====================
Hart run controller
=====================

``idscp_rc_top`` (``rtl/runctl``) holds the run bits, restart PCs and restart sequence of the
compute harts. It is a register block of the private segment (RUNCTL, ``0x0021_0000``), so only
the control core can write it; the AXI subordinate and the debug system bus may read it.

Interface
=========

================== ========= ================================================================
port               direction description
================== ========= ================================================================
clk_i, rst_ni      in        core clock, active-low asynchronous reset
rb_req_valid_i     in        register request (block offset in addr[11:0], decoded on
                             addr[11:2])
rb_req_ready_o     out       always 1: every request is accepted in the cycle it is valid
rb_req_i           in        ``rb_req_t``
rb_rsp_valid_o     out       response, exactly one cycle after each accepted request
rb_rsp_o           out       ``rb_rsp_t``; error = 1 for an offset that is not a register;
                             rdata = 0 for writes and error responses
rc_ctrl_o[h]       out       run control of hart index h (hart id h + 1), ``rc_ctrl_t``
rc_status_i[h]     in        status of hart index h, ``rc_status_t``
resv_clear_o[h]    out       one-cycle pulse with the restart: clear the hart's LR/SC reservation
irq_o              out       level: some EVENT bit is set (control-core local interrupt 19)
err_o              out       quiesce timeout event, from flops: ``ERR_SRC_QUIESCE``,
                             ``SEV_UNCORRECTED``, hart id, address = the hart's restart PC,
                             syndrome 0
================== ========= ================================================================

Registers
=========

The fields are in the register chapter (run controller section). Bit h of RUN, RESTART and EVENT
belongs to hart id h (bit 0, the control core, reads as 0 and ignores writes; bits above the
configured hart count likewise). RESTART_PC and STATUS slots of hart 0 and of harts above the
configured count are not registers (error response).

* Registers are decoded on ``addr[11:2]``: a byte or halfword access (the control core sends the
  exact byte address with the strobes of the accessed bytes) reaches the word that holds it, and
  the strobes select the bytes written.
* Every register honours the byte strobes, RESTART and EVENT included: RESTART is a W1S register,
  so its hart bits (byte 0) are written only when strobe 0 is set; a write without strobe 0
  starts no sequence.
* RESTART reads bit h as 1 while the restart sequence of hart h runs (from the cycle after the
  write to the restart-pulse cycle, the cycles with ``quiesce_req`` high), the same value as
  STATUS[h] bit 5.
* RESTART_PC bit 0 is hardwired to 0: it reads 0 and ignores writes, so ``restart_pc`` and the
  ``err_o`` address are the register value.

Behaviour
=========

* After reset every RUN bit is 0: the compute harts are held. ``rc_ctrl_o[h].run`` follows RUN
  bit h + 1 from the cycle after the write. Every epoch is 0 after reset.
* Writing 1 to RESTART bit h starts the restart sequence of hart h; a write while the hart's
  sequence is running is ignored for that hart.
* Restart sequence of one hart:

  1. In the cycle after the RESTART write the hart's epoch increments (wrapping) and
     ``quiesce_req`` rises; from then on every response the hart still has in flight carries the
     old epoch and is dropped by the units.
  2. ``quiesce_req`` stays high until ``rc_status_i[h].quiesced`` is seen, or until the quiesce
     timeout expires: QUIESCE_TIMEOUT cycles after ``quiesce_req`` rose (0 disables the timeout).
     The compare uses the register's current value in every cycle, so a write during a sequence
     takes effect at once: with a new value at or below the cycles already waited the timeout
     expires in the cycle after the write; 0 written during a sequence disables it. A timeout
     sets EVENT bit 8 + h (visible from the next cycle). If ``quiesced`` is seen in the cycle
     the timeout expires, the sequence completes normally: no timeout event.
  3. In the next cycle ``restart`` pulses for one cycle with ``restart_pc`` = RESTART_PC[h],
     ``quiesce_req`` still high, and ``resv_clear_o[h]`` pulses. After a timeout ``err_o`` is
     valid in this cycle (from a flop), with the address of this pulse's ``restart_pc``.
  4. In the following cycle ``quiesce_req`` falls and EVENT bit h is set. The hart runs from the
     restart PC if its RUN bit is set.

* EVENT bits are cleared by writing 1 (byte strobes 0 and 1 select the done and timeout bytes).
  A bit set by the hardware in the same cycle as a write clearing it stays set. ``irq_o`` is
  high while any EVENT bit is set.
* STATUS[h] reads ``rc_status_i[h]`` (running, sleeping, parked, quiesced, halted) and bit 5 =
  restart sequence running.
* Quiesce timeouts of several harts in the same cycle: ``err_o`` reports the lowest hart id;
  every hart's EVENT bit is set.
* Reset (``rst_ni``) ends every sequence at once: ``quiesce_req``, ``restart``, ``resv_clear_o``
  and ``err_o`` are low in reset, and all registers return to their reset values.

Microarchitecture
=================

One three-state machine per hart (idle, quiesce, restart) with a 32-bit wait counter, a 2-bit
epoch and a timed-out flag (set at the expiry, it drives ``err_o`` in the restart-pulse cycle);
the registers are flops; reads are a decode of addr[11:2] registered into the response. The only
arithmetic is the wait-counter increment and its compare with the timeout register, one 32-bit
comparison per hart. No output depends combinationally on an input.

Verification status
===================

``make lint.idscp_rc_top`` (Verilator -Wall, slang, both configurations) and
``make elab.idscp_rc_top`` (Yosys) are clean. The unit test ``dv/unit/runctl``
(``make test TESTS=runctl``, seed 1) passes in server-main (5,235,415 checks) and bringup-min
(3,152,809 checks); it compares every output in every cycle with a reference model of this
chapter and the register chapter, prints the number of checks per category and fails if a
category has none. Each category was seen to fail: 26 copies of the test with one expected
value changed and 28 copies of the RTL with a one-line fault (epoch, timeout compare, strobes,
RUN masking, restart during a sequence, RESTART read, RESTART_PC bit 0, ``err_o`` timing, hart
and address, ``irq_o``, reset values, decode of holes, slots and byte addresses, STATUS bits,
``resv_clear_o``, ``quiesce_req``, response valid) each made the test fail.
