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
rb_req_valid_i     in        register request (block offset in addr[11:0])
rb_req_ready_o     out       always 1: every request is accepted in the cycle it is valid
rb_req_i           in        ``rb_req_t``
rb_rsp_valid_o     out       response, exactly one cycle after each accepted request
rb_rsp_o           out       ``rb_rsp_t``; error = 1 for an offset that is not a register
rc_ctrl_o[h]       out       run control of hart index h (hart id h + 1), ``rc_ctrl_t``
rc_status_i[h]     in        status of hart index h, ``rc_status_t``
resv_clear_o[h]    out       one-cycle pulse with the restart: clear the hart's LR/SC reservation
irq_o              out       level: some EVENT bit is set (control-core local interrupt 19)
err_o              out       quiesce timeout event: ``ERR_SRC_QUIESCE``, ``SEV_UNCORRECTED``,
                             hart id, address = the hart's restart PC
================== ========= ================================================================

Registers
=========

The fields are in the register chapter (run controller section). Bit h of RUN, RESTART and EVENT
belongs to hart id h (bit 0, the control core, reads as 0 and ignores writes; bits above the
configured hart count likewise).

Behaviour
=========

* After reset every RUN bit is 0: the compute harts are held. ``rc_ctrl_o[h].run`` follows RUN
  bit h + 1 from the cycle after the write.
* Writing 1 to RESTART bit h starts the restart sequence of hart h; a write while the hart's
  sequence is running is ignored for that hart.
* Restart sequence of one hart:

  1. In the cycle after the RESTART write the hart's epoch increments (wrapping) and
     ``quiesce_req`` rises; from then on every response the hart still has in flight carries the
     old epoch and is dropped by the units.
  2. ``quiesce_req`` stays high until ``rc_status_i[h].quiesced`` is seen, or until the quiesce
     timeout expires: QUIESCE_TIMEOUT cycles after ``quiesce_req`` rose (0 disables the timeout).
     A timeout sets EVENT bit 8 + h and raises ``err_o`` for one cycle.
  3. In the next cycle ``restart`` pulses for one cycle with ``restart_pc`` = RESTART_PC[h] (bit 0
     forced to 0), ``quiesce_req`` still high, and ``resv_clear_o[h]`` pulses.
  4. In the following cycle ``quiesce_req`` falls and EVENT bit h is set. The hart runs from the
     restart PC if its RUN bit is set.

* EVENT bits are cleared by writing 1 (byte strobes 0 and 1 select the done and timeout bytes).
  ``irq_o`` is high while any EVENT bit is set.
* STATUS[h] reads ``rc_status_i[h]`` (running, sleeping, parked, quiesced, halted) and bit 5 =
  restart sequence running.
* Quiesce timeout events of several harts in the same cycle: ``err_o`` reports the lowest hart
  id; every hart's EVENT bit is set.

Microarchitecture
=================

One three-state machine per hart (idle, quiesce, restart) with a 32-bit wait counter and a
2-bit epoch; the registers are flops; reads are a decode of addr[11:0] registered into the
response. The only arithmetic is the wait-counter increment and its compare with the timeout
register, one 32-bit comparison per hart.

Verification status
===================

Lint (Verilator -Wall, slang) and the Yosys elaboration check were run on the unit. Its unit test
is ``dv/unit/runctl``.
