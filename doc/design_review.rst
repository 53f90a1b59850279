Design review
=============

The plan of the block was read against its requirements by reviewers who had no part in it. They worked
concrete cases through the plan and reported only faults they could show with a failing case. The table
keeps each fault, its severity, the fix that went into the plan and the test or run that covers it. A
test named as not yet covered does not exist yet, and the fault stays open for verification until it does.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Lane 5 measures q5 twice. Lane 0 had armed its capture port early and took the first result
       although it branched on the second, and in the opposite order a result passed before the port was
       armed and a good shot timed out.
     - high
     - Results carry source, shot and measure index. The feedback network keeps each source's latest
       result and a branch matches it at its deadline, else times out and marks the shot.
     - Feedback unit test (``make test-feedback``): deadline cycle and one cycle late, second of two measures, a result long before the branch, an overwritten measure. Top case ``branch_timing``.
   * - 2
     - A measure with W = 1,000 followed by a stop. The host saw the lane stopped and wrote the kernel
       while the integrator was still reading it.
     - high
     - Stop and WAIT wait for every operation in flight, a halt flushes the group's qubits, and host RAM
       access and an immediate configuration copy need an idle qubit, otherwise SLVERR.
     - Top case ``ram_window_access`` (SLVERR during a window, accepted after stop, contents read back) and the register unit test (``make test-regs``). The same access just after a halt is not yet covered.
   * - 3
     - A restart four cycles after a window end cleared gating and integrator but not the tags in the
       down-converter, which closed a three-sample window whose result met another lane's deadline.
     - high
     - A halt clears every in-window and valid tag of the group's qubits from window gating to the
       broadcast.
     - Top case ``group_halt`` drops the windows in flight of a halted group with no record and no trigger. A restart in every cycle from window end to result due, with another group branching on the qubit, is not yet covered.
   * - 4
     - With the ring full, a staged record and a lane's unreported drive fault were erased by a restart
       after another lane's illegal instruction, with no count and no gap.
     - high
     - Staged descriptors and FIFO records are never cleared, and each lane of a halted group emits a
       halt record with its unreported causes.
     - Top case ``group_halt`` checks a halt record from every member. An illegal instruction with a full ring and pending causes, accounted for by ring, drop counter and halt records, is not yet covered.
   * - 5
     - A play at ts 400 and a WAIT at ts 401. The channel's not-ready fault in the port cycle marked the
       next shot, and after a stop it reached no record.
     - high
     - WAIT and stop wait until every trigger of the lane has passed its port cycle and its fault report.
     - Top case ``drive_not_ready``: not-ready on a play one cycle before WAIT and before stop, each cause in the right shot's shot-error record.
   * - 6
     - The host wrote a0 and b0, the strobe came, then it wrote c0. The shot ran against a boundary that
       was neither the old one nor the new one.
     - high
     - A per-qubit apply bit copies the whole shadow set at the next shot start (or at once while the
       qubit is idle), then clears and latches the shot number.
     - Top case ``apply_split`` and the register unit test (``make test-regs``).
   * - 7
     - Shot period 266 cycles and W = 220. WAIT was still waiting for the result when the strobe came, so
       every shot was marked late although no instruction was late.
     - high
     - A held strobe marks nothing. Only an instruction that really acts late marks its shot, and a strobe
       lost while another is held marks the next shot.
     - Top case ``strobes_held_lost`` (period 266, W = 220, no cause, and one lost strobe marking exactly the next shot) and the lane unit test (``make test-lane``).
   * - 8
     - The loop "play at ts 10, count back at ts 12". T0 never moved, so every iteration after the first
       was late.
     - high
     - A taken jump to a timestamp not later than its own moves T0 so that the target acts exactly
       REFETCH_GAP after the jump.
     - Top case ``loop_spacing`` and the lane unit test (``make test-lane``).
   * - 9
     - Sixteen records in one cycle with a one-deep staging slot and a two-cycle write per full record.
       Second measures with W = 16 were dropped while the FIFO was nearly empty.
     - medium
     - Two-deep staging per qubit and one full record per cycle into a FIFO with a 256-bit write port.
     - Top case ``back_to_back`` (16 qubits, two W = 16 measures each, no drop, no gap) and the result stream unit test (``make test-stream``).
   * - 10
     - Reusing four multipliers over three boundaries moved the decision from cycle 5 to 7, two cycles past
       a deadline fixed at 19, so every conditional reset timed out.
     - medium
     - No reuse: twelve products per qubit in parallel, and every latency constant derived in aq_pkg from
       per-unit depths.
     - Elaboration check of the latency budget in ``aq_qcu`` (``make lint``, ``make elab``) and top case ``cond_reset``, which measures 23 cycles at the ports for every qubit and both branches.
   * - 11
     - The group bound counted RESULT_LATENCY + BARRIER_LATENCY only, although a member arrives two
       cycles after its engine judges the herald. Eight more result stages would have broken the bound.
     - medium
     - RESULT_LATENCY + ENGINE_LATENCY + BARRIER_LATENCY <= 32 is checked in aq_pkg, with
       BARRIER_LATENCY at most 2.
     - Elaboration check in ``aq_qcu`` (``make lint``, ``make elab``). The group-completion proof is not yet written.
