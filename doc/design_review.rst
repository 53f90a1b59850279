Design review
=============

The plan of the block was read against its requirements by reviewers who had no part in it. They worked
concrete cases through the plan and reported only faults they could show with a failing case. The table
keeps each fault, its severity, the fix that went into the plan and the test or run that covers it. A
test named as not yet covered does not exist yet, and the fault stays open for verification until it does.
Findings 1 to 11 come from the review of the first plan and findings 12 to 17 from a second review of the
plan against the requirements, made once the whole signal path ran. The later features were reviewed in
the same way before their design, and their findings join the table as each feature is built. Findings
31 to 33 come from the review of the plan for shelving and the decoder port, 34 to 39 from the review
of the shelving section of the specification and 40 to 49 from that of the decoder port section.
Findings 50 to 54 come from the review of the plan for trace averaging, and the later ones from the
review of its section of the specification.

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
     - Top case ``ram_window_access`` (SLVERR during a window and while a lane waits for a strobe, accepted after stop, contents read back), ``illegal_causes`` (the instruction window of a halted lane answers right after the halt), ``ram_strobe_race`` (accesses in the strobe cycle and the two cycles after it) and the register and lane unit tests (``make test-regs``, ``make test-lane``).
   * - 3
     - A restart four cycles after a window end cleared gating and integrator but not the tags in the
       down-converter, which closed a three-sample window whose result met another lane's deadline.
     - high
     - A halt clears every in-window and valid tag of the group's qubits from window gating to the
       broadcast.
     - Top case ``group_halt`` drops the windows in flight of a halted group with no record and no trigger. Top case ``restart_sweep`` restarts the group in every cycle from a herald window's first sample to its result due, which spans a plain window's end to its result due while a lane of another group branches on that qubit (timeout, no record, no trigger).
   * - 4
     - With the ring full, a staged record and a lane's unreported drive fault were erased by a restart
       after another lane's illegal instruction, with no count and no gap.
     - high
     - Staged descriptors and FIFO records are never cleared, and each lane of a halted group emits a
       halt record with its unreported causes.
     - Top case ``group_halt`` checks a halt record from every member. Top case ``ring_drop_kinds`` halts a group on an illegal instruction with a late cause pending while the ring, FIFO and queues are full, and accounts for every record by the ring, the drop counter and the sequence gaps.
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
     - Elaboration check in ``aq_qcu`` (``make lint``, ``make elab``), the group-completion proof (``make formal``, unbounded by k-induction, see the verification notes of the interface specification) and top case ``group_sizes``, which prints the worst margin to the bound.
   * - 12
     - A shot runs a conditional reset whose qubit stays excited through every herald, then a plain
       measure. The reset's record had discard set, but exhausted retries were no cause, so the final
       measure's record, which holds the experiment's data, said the shot was good.
     - high
     - Exhausted retries are a cause of their own. Like every cause it stays until the shot ends, so
       every later record of the shot carries it and has discard set.
     - Top case ``exhausted_then_measure``, top case ``herald_sweep`` (exhaustion at limit 0 and at each limit), the engine unit test (``make test-engine``) and the discard proof (``make formal``).
   * - 13
     - A loop measures qubit 0 and branches on (qubit 0, index 0). In the second iteration the measure
       has index 1, so the branch timed out and marked every shot with looped feedback. Reading the
       index as fixed would instead have let a late result take the first iteration's measure.
     - high
     - The measure index is 8 bits and never wraps (it stops at 255, which never matches). Each lane
       keeps a measure base per source, moved by the ADVANCE instruction, and a branch names the base
       plus its index.
     - Top cases ``loop_own_measure`` (a branch on its own measure in every iteration, and a late result in the second iteration that must miss), ``index_limit`` and ``advance_example``, and the lane and feedback unit tests (``make test-lane``, ``make test-feedback``).
   * - 14
     - Lanes A and B of one group meet at a barrier every shot. A double trigger came while B was still
       busy, so A took strobe 1 and held strobe 2 while B held 1 and lost 2. From then on the two lanes
       were a shot apart and every barrier paired different shots.
     - high
     - Strobes are held or lost for the whole group. A strobe that meets a held strobe anywhere in the
       group is lost to every member, and each marks its next shot late.
     - Top case ``group_double_trigger`` (both members lose the second strobe, mark their next shot and stay on the same shot) and the lane unit test (``make test-lane``).
   * - 15
     - Lane 1 branches on qubit 0's result, which was corrupted by an ADC overrange (or read leakage).
       The result came on time with the right tag, so the branch acted on it, and lane 1's record showed
       no cause although its qubit was driven on a known bad measurement.
     - high
     - The feedback table keeps the ADC fault flag with the result. A branch that hits a result with an
       ADC fault, leakage or ambiguous state marks its own lane's shot with that cause.
     - Top case ``branch_on_fault`` (ADC overrange, leakage and ambiguous sources) and the lane unit test (``make test-lane``).
   * - 16
     - Results carried only four bits of the shot number. A lane that stopped after measuring in shot 3
       left its entry in the table, and another lane branching on it every shot matched it again at
       shot 19, 35 and so on, long after it was stale.
     - high
     - The table keeps the source lane's whole 32-bit shot number with each result, and a branch
       compares all of it.
     - Top case ``shot_alias`` (a branch every shot on a stopped lane's result, past shot 259) and the feedback and lane unit tests, with shots that share their low bits.
   * - 17
     - Bursts A, B and C were outstanding. A returned SLVERR, then B and C returned OKAY. Moving head
       for each OKAY exposed A's stale slots, and freezing head after the records had left the FIFO
       lost 24 records without a count.
     - medium
     - Records stay in the FIFO until their burst's OKAY, head stays before the failed burst and later
       OKAYs do not move it, and after recovery the kept records are written again from offset 0 with
       their sequence numbers. The design already worked this way.
     - Result stream unit test (``make test-stream``): an error response on each of three outstanding bursts, and on two of them, with head, status, drops and the sequence numbers checked after recovery. Sequence-number proof (``make formal``, bounded at depth 22).
   * - 18
     - Lane 4 measures qubit 4 with LRU while it branches on qubit 5 at the same deadline, and
       back-to-back 4-sample windows leave six LRU slots pending while a conditional reset is handed
       over. With the LRU result taken through the lane's capture port and the engine's one-measure
       state machine, the branch lost its answer and the reset had to wait for the slots.
     - high
     - The engine takes its own results from its private tap of the feedback network, LRU slots are a
       fixed-latency path beside the retry state machine, and the record of a plain LRU measure is
       built after its trigger's fault report, so its LRU count and causes are final.
     - Top cases ``lru_branch_same_cycle`` (the lane's branch hits in the cycle its LRU result
       arrives), ``lru_back_to_back`` (six 4-sample LRU measures, then a conditional reset) and
       ``lru_ready_low`` (drive cause and LRU count 0 in that measure's record), and the engine unit
       test (``make test-engine``).
   * - 19
     - A lane acts a PLAY 20 cycles after the last word of its own plain LRU measure, so the play and
       the LRU trigger both want the drive port 23 cycles after that word. Release 1.0 only asserted
       that a lane and its engine never meet there.
     - high
     - Specified: the engine's trigger goes out, the lane's is dropped and the shot is marked with cause
       drive, as for a channel that is not ready. A conditional trigger would win over an LRU slot
       inside the engine. The assertion that no collision happens is replaced by one that two lane
       triggers never meet.
     - Top case ``lru_play_collision`` (engine trigger at the port, no lane trigger, cause drive in the
       shot's record) and the engine unit test (``make test-engine``).
   * - 20
     - With a play latency of 3 and a feedforward lookup of 7, a FEEDFORWARD at ts 100 and a PLAY at
       ts 104 of one lane both wanted the drive port at T0 + 107, and plays that acted after the
       correction reached the port before it.
     - high
     - Every lane trigger has one latency, PLAY_LATENCY (now 6), long enough for the lookup. The lane
       keeps its port slot from the act on and the lookup fills it or leaves it empty. The package
       checks RESULT_LATENCY + PLAY_LATENCY <= 32 and PLAY_LATENCY <= 8 when the design elaborates.
     - Top case ``ff_play_order`` (a FEEDFORWARD followed by a PLAY in each of the next eight cycles,
       every trigger at the port in act order), the drive channel part of the engine unit test
       (``make test-engine``) and the elaboration check (``make lint``, ``make elab``).
   * - 21
     - Group 1 stopped after shot n while group 2 ran FEEDFORWARD on group 1's qubits in every shot. The
       old entries would have matched again 2^32 shots later, about 36 minutes at 500 ns a shot, and a
       stale correction would have gone out unmarked. A BRANCH had the same fault.
     - medium
     - The feedback network clears a source's entry when its lane stops or takes its next shot strobe,
       as a halt does, for FEEDFORWARD and BRANCH alike.
     - Top cases ``ff_source_stopped`` and ``ff_source_next_strobe`` (timeout marked, no trigger, and a
       BRANCH on the same source times out) and the feedback network unit test (``make
       test-feedback``).
   * - 22
     - A result in the host's ambiguous region, whose shot the host's boundaries discard, was reported
       as its nearest class once tracking applied its first set, because three perpendicular
       bisectors meet in one point and their votes are never cyclic.
     - high
     - A signed, shadowed margin per boundary is added to each tracked c, so the host keeps an
       ambiguous region of its own choosing. The specification states that with zero margins only
       the rounding of a, b and c leaves ambiguity.
     - Top case ``track_ambiguous`` (the same result before and after the first tracked set: ambiguous
       both times with margins, decided as the model computes with zero margins) and the bisector
       part of the tracker unit test (``make test-tracker``).
   * - 23
     - The set for q6 was computed from old centroids in cycle 19,990, the host applied new references
       at the shot start in cycle 20,000, and the stale set, or its alarm, landed on top of them.
     - high
     - Every configuration copy steps a per-qubit generation. A set and its alarm are kept only if no
       reload met them between the read and the completion, a reload drops a pending set or alarm,
       and the host's set wins at a shared shot start.
     - Top case ``track_generation`` (copies in every cycle around a set's completion and its apply
       cycle, on sets and on alarm sets, with the applied boundaries, epoch and alarm checked after
       each), proof 8 (``make formal-run-tracker``, with three deliberate test bugs in ``make
       formal-bugs``) and the tracker unit test (``make test-tracker``).
   * - 24
     - A lane test written from the sequencer's request list checked ``meas_o`` = {length, mode, lru,
       index}, so the DEPLETE flag of a MEASURE had no path from the lane to the engine.
     - medium
     - The lane request carries ``deplete``, and the engine hands the flag on with every window it
       requests (the plain window, the first window and each herald).
     - Lane and engine unit tests (``make test-lane``, ``make test-engine``) and top case
       ``depl_plain``.
   * - 25
     - A plain MEASURE of 4 words acting in 1000 at a delay of 0 has its trigger in 1009. A halt in 1009
       abandons the window, so the rule that an abandoned window has no trigger contradicted the halt
       rule, which lets the trigger on the port in 1009 go out.
     - medium
     - A halt cancels only the triggers whose port cycle is later than the halt, and a trigger already
       on the port goes out unreported, as on the drive channel.
     - Top case ``depl_halt`` (halt and restart with triggers pending and one on the port in the halt
       cycle, other groups untouched).
   * - 26
     - At a delay of 19 a dropped trigger of a window ending in 1009 is reported in 1029, the cycle in
       which the window's record appears. It was open whether that record or a later one carries the
       channel cause, and the record count differs between the two readings.
     - medium
     - A record carries every cause found before the cycle in which it appears. The depletion
       section gives the delays whose fault reaches the window's own record (18 for a plain measure,
       23 with the LRU flag).
     - Top case ``depl_cutoff`` (dropped triggers at delays 18 and 19 of plain measures and 23 and
       24 with the LRU flag, each cause in the record or shot error record that the rule names).
   * - 27
     - A trigger in 1999 met a low ready and its fault came in 2000, the cycle of a restart's flush.
       It was open whether the halt record carries the channel cause.
     - medium
     - A cause found in the halt cycle goes into the halt record, for both channels.
     - Top case ``depl_halt`` (a trigger dropped in the cycle before a halt and one before a
       restart, the cause in the halt record).
   * - 28
     - With back-to-back 4-word windows at a delay of 255, 66 triggers are outstanding between their
       window's request and their port cycle, so a store sized for the 64 between window end and port
       cycle would drop two.
     - low
     - The readout channel keeps a queue of requested windows apart from a line of one bit per cycle
       of the delay, which holds every pattern. The specification states both bounds.
     - Top case ``depl_back_to_back`` (every trigger of a long run of 4-word windows at a delay of 255
       in its cycle).
   * - 29
     - The port cycle was given from a "request in cycle c" that the measurement control section used
       for the lane's request, one cycle before the engine's, so a test could be off by one.
     - low
     - The specification defines c as the engine's window request and E from the act cycle only when
       the engine accepts in the cycle after the act.
     - Top case ``depl_plain`` (delays 0, 1 and 255, exact cycles).
   * - 30
     - With heralding off and a delay of 10, a dropped depletion trigger of the first window is found
       in E0 + 11 and ends the reset at its first result, with no trigger sent, while the cause table
       still named the cause drive and had no row for the readout channel.
     - low
     - The cause is named channel everywhere, the lane's ``drive_busy_i`` includes the readout
       channel, and the error paths of the reset list the readout fault.
     - Top case ``depl_ready_low`` (a reset that gives up on a readout fault) and the engine unit test
       (``make test-engine``).
   * - 31
     - Lane 3 played into a drive channel whose ready was low (shot marked, record discarded) and then
       measured. The decoder beat of that measurement held its state and ADC fault but no cause, so
       the decoder used a syndrome from a gate that never played. A halt of qubit 5's group with its
       window open gave neither a beat nor a gap on the port.
     - high
     - Each beat carries the shot's causes as they stand in its result's arrival cycle (the record
       cut-off rule), and a halt or restart sends one numbered halt beat for every member in the
       port's mask with a window outstanding.
     - Top cases ``dec_causes`` (channel, late and timeout on the beats), ``dec_halt`` (a halt and a
       restart with windows open, halt beats in sequence, other groups untouched) and
       ``dec_halt_edges``.
   * - 32
     - MEASURE L 64 at ts 10 (window 1016 to 1079), then MEASURE SHELVE L 64 at ts 44 with a lead of
       30. The shelve played in 1050 inside the open window, and nothing was marked, so the first
       window's I/Q and the tracker's centroid took the corrupted samples.
     - medium
     - A shelved measure is on time only if its shelve's port cycle follows the previous window's last
       word, which is the engine's acceptance rule in A + 1. Otherwise it is late and plays no shelve.
     - Top case ``shelve_late`` (the review's pair, the shelve on the last word, both late and without
       a shelve, and the pair one cycle further apart, on time).
   * - 33
     - Round 1's trigger met a low ready in 1023 (fault found in 1024), and the engine still played
       the herald's shelve in 1039.
     - low
     - The engine withholds a herald's shelve once an error that ends the retries is found, and the
       drive channel cancels one in its stages. The herald window and the give-up cycle stay.
     - Top case ``shelve_withhold`` (a low ready on a round trigger and a depletion readout fault
       before a shelved herald, no shelve after the error, give-up in its cycle) and the engine unit
       test (``make test-engine``, errors found two, one and zero cycles before the shelve).
   * - 34
     - A MEASURE SHELVE at ts 10 halted its group, because the halt table still listed bit 13 as
       reserved, the lane's request to the engine had no shelve field, and no unit was given the
       job of sending the shelve.
     - high
     - Bit 13 leaves the reserved list, the request carries the flag, and the shelve of a shelved
       MEASURE is listed as a lane trigger with its pulse from the qubit's configuration.
     - Top cases ``shelve_plain`` and ``illegal_causes`` (bit 13 runs, bit 15 halts) and the lane unit
       test (``make test-lane``).
   * - 35
     - A late shelved measure still played its shelve in A + 6, inside the previous window, and the
       tracker, which ignores shot causes, took the disturbed result.
     - medium
     - A shelved measure that is not accepted in A + 1 reserves no drive slot. Its window opens
       shelve_lead after its later acceptance, without a shelve, and the shot is late.
     - Top case ``shelve_late`` and the lane unit test (``make test-lane``).
   * - 36
     - A play into a channel that was not ready, found before a shelved reset was accepted, would
       have withheld every herald shelve of that reset although the error ends no retry, so the reset
       would retry with unshelved heralds and play shelved_pi to a qubit never shelved.
     - medium
     - Only errors that end the retries, found from the reset's acceptance on, withhold a herald's
       shelve.
     - Engine unit test (``make test-engine``: a late cause three cycles before the acceptance leaves
       every shelve in place, and errors found two or one cycles before the shelve stop it).
   * - 37
     - A MEASURE SHELVE of 4 words with a lead of 200 followed by a WAIT. If the window counted as in
       flight only from its request to the ADC interface, the shot would end and take the next
       strobe before the window opened, and a halt in the lead would not abandon it.
     - medium
     - A shelved window is in flight from its acceptance, for busy, the in-flight limit, idle and the
       flush.
     - Engine unit test (``make test-engine``: busy through the lead, and a halt while a window is
       held back, whose request never reaches the ADC interface).
   * - 38
     - With a retry limit of 7, counting herald shelves as attempts would give 16, which does not fit
       the record's 4-bit field.
     - low
     - Herald shelves count neither in the record's attempts nor in the ATTEMPTS counter.
     - Top case ``shelve_reset`` (attempts of every reset record).
   * - 39
     - After reset and no APPLY, the register section gave the active SHELVE set as 0 (a lead of 0
       and every shelved result mapped to ground), the shelving section 0xD4010000.
     - low
     - The active set resets to 0xD4010000 like its shadow, and both sections say so.
     - Register unit test (``make test-regs``, the shadow and the active set of every qubit).
   * - 40
     - A result due in the halt cycle h was dropped by the flush and no longer counted as
       outstanding, so it gave neither a beat nor a halt beat.
     - high
     - The outstanding windows are judged in h, and a window whose result would arrive in h counts.
     - Top cases ``dec_halt`` and ``dec_halt_edges``.
   * - 41
     - A measure still waiting for ``meas_ready``, or a herald round already decided but not yet
       triggered, gave no halt beat.
     - medium
     - A lane's window counts from the cycle its request is presented and a herald from the cycle
       after the result that schedules it.
     - Top case ``dec_halt_edges``.
   * - 42
     - A DEC_HERALD write during a herald round decided whether a halt beat appeared, because the
       cycle in which the herald bit was read was not given.
     - low
     - The herald bit is read in h + 1 with the mask and the enable.
     - Top case ``dec_halt_edges``.
   * - 43
     - With the counter at 41, a drop in 100 and a beat that arrives in 101 got 41 and 42 in one
       reading and 42 and 41 in the other, because the FIFO write cycle was not given.
     - medium
     - A beat is written into the FIFO in t + 1 at the earliest, and the specification gives the
       example.
     - Top case ``dec_counters`` and the decoder unit test (``make test-decoder``).
   * - 44
     - A full FIFO read in the same cycle as the arbiter's write could take or refuse it, which
       changes the drops once the port is past its limit.
     - medium
     - The arbiter writes only when the FIFO is not full at the start of the cycle.
     - Top cases ``dec_ready_low`` and ``dec_overload``.
   * - 45
     - The output slice and its capacity were not given, so a batch after a long stall could drop
       14 or 15 beats, and ``dec_tready_i`` had no row in the port timing table.
     - low
     - The slice holds the port beat and one spare, the FIFO read depends only on the registered
       spare, and the port timing table has the row.
     - Top case ``dec_ready_low`` (14 drops) and the decoder unit test (``make test-decoder``).
   * - 46
     - A write of 0 to DEC_DROP_COUNT meeting three drops could read 0 to 3, because the cycle in
       which drops count was not given.
     - medium
     - Drops reach the register block as an event input, and a load keeps the drops of its cycle on
       top.
     - Top case ``dec_counters``.
   * - 47
     - COUNTER_CLEAR cleared DEC_DROP_COUNT in the decoder section but not in the command table.
     - low
     - The command table lists DEC_DROP_COUNT.
     - Top case ``dec_ready_low`` (COUNTER_CLEAR after 14 drops).
   * - 48
     - After 65,535 drops two beats carry the same sequence number, against the claim that no number
       is given twice.
     - low
     - The numbers are stated modulo 2\ :sup:`16`, and DEC_DROP_COUNT gives the whole count.
     - Top case ``dec_counters`` (the numbers wrap through 0 after a load of 0xFFF0).
   * - 49
     - The arbiter's first qubit after reset was not given, so the numbers of the first burst of 16
       results could not be predicted.
     - low
     - The arbiter starts at qubit 0 after reset.
     - Top cases ``dec_rate32`` and ``dec_reset`` (16 results in one cycle after reset).
   * - 50
     - A 128-sample window captured into a bin fixed at 256 samples wrote words 0 to 31 before its last
       flag came at sample 127, so entries 0 to 127 held one window more than entries 128 to 255, and
       nothing said so.
     - high
     - The window's length travels in its tag with the capture flags, and every capture test is made
       at the first sample. A window of another length is not added and counts as a mismatch.
     - Top case ``trace_mismatch`` (mismatch counted, count and sums unchanged).
   * - 51
     - A disarm at 10,100 with a 1,024-sample window being added since 10,000 and a re-arm at 10,104
       restarted the count, let the old window finish into the new sums and made later windows add
       where they should write. A qubit change in the re-arm fed the old window another qubit's
       samples.
     - high
     - TRACE_CTRL is refused with SLVERR while a window is being added, a disarm changes ARM alone, and
       TRACE_STATUS shows BUSY.
     - Top case ``trace_ctrl_busy`` (a write in every cycle of a window being added after a disarm,
       refused, and in the first cycle after it, accepted).
   * - 52
     - With reset boundaries every result reads leakage, so skipping on every cause skipped the bin 1
       window of every shot after the first window had marked it, and the run never finished.
     - medium
     - A skip mask in TRACE_CTRL whose reset value holds the channel, late and timeout causes and not
       the state cause.
     - Top cases ``trace_calib`` (a two-bin run with untrained boundaries finishes) and
       ``trace_calib_state`` (the state cause in the mask, skips counted).
   * - 53
     - A host read checked in the cycle before an arm took effect reached the RAM two cycles later, in
       the cycle where a captured window read its first word, and both returned wrong data with OKAY.
     - medium
     - The unit decides a window read in the cycle it would use the RAM, and refuses it while armed
       and not done or busy, so a read never shares a RAM cycle with a capture. The specification
       lists the outcome among the host and hardware meetings.
     - Top case ``trace_read_arm`` (a read in each cycle around an arm with a captured window starting
       at once).
   * - 54
     - A 1,024-sample window right after a 4-sample window in one bin is a length mismatch by the
       plan's own rule, so the listed check of forwarding between windows of different lengths could
       not happen.
     - low
     - Those pairs run across the two bins, and back-to-back windows in one bin use equal lengths of 4
       to 8.
     - Top cases ``trace_cross`` and ``trace_back_to_back``.
   * - 55
     - A disarm written while a 64-sample window was being added was refused by the BUSY rule but
       accepted by the text on disarming, so the model and the design could disagree on BRESP and
       ARMED.
     - medium
     - A disarm is refused while BUSY is high like every other write, and the text on disarming
       covers only a disarm whose execute cycle is the window's test cycle. The host stops the
       capturing lanes before it disarms an unfinished run.
     - Top case ``trace_ctrl_busy``.
   * - 56
     - An arm that also moved QUBIT from 0 to 5 in execute cycle 200 was said to test qubit 5's window
       with T(0) = 201, but the tap still held qubit 0's sample in 201, so the window was lost.
     - medium
     - The tap takes the new qubit from cycle 3 of the write, and the first window of a new qubit that
       can be captured has T(0) = 4 at the earliest. A window whose sample 0 never reaches the tap is
       never tested.
     - Top cases ``trace_qubits`` and ``trace_edges``.
   * - 57
     - A 1,024-sample window stopped by a halt in 1,010 still counted in TAINTED at the end of its
       last sample's cycle 2,023, after a re-arm had cleared the counts.
     - medium
     - A stopped window never counts in TAINTED. Its bin is marked INVALID.
     - Top case ``trace_halt``.
   * - 58
     - A disarm written as 0 was refused because N = 0 is out of range.
     - low
     - The N and QUBIT checks do not apply to a disarm, which changes ARM alone.
     - Top case ``trace_edges`` and the register unit test (``make test-regs``).
   * - 59
     - A settings write while disarmed (N from 1,000 to 400 with bin 0 at 1,000) could raise DONE and
       the interrupt although no run had finished.
     - low
     - DONE requires the unit to be armed, and the settings can change only while it is disarmed.
     - Top case ``trace_full``.
   * - 60
     - The reason given for leaving the state cause out of the skip mask was false for a window that
       starts within 13 cycles of the previous window's last word.
     - low
     - The reason names the later windows of a shot whose first sample leaves the down-converter after
       the previous result has marked the shot.
     - Top case ``trace_calib_state``.
   * - 61
     - The capture test named a register TRACE_QUBIT that the map does not have.
     - low
     - The text names the QUBIT field of TRACE_CTRL.
     - Specification text, no test.
   * - 62
     - Reads of 0x108 and 0x10C inside the trace registers had no defined response.
     - low
     - They give DECERR.
     - Register unit test (``make test-regs``).
   * - 63
     - A write to the trace window that reaches no RAM could delay a window read met in its execute
       cycle or not, so RVALID could come in cycle 6 or 7.
     - low
     - A trace window write counts as a RAM window write for the wait rule.
     - Register unit test (``make test-regs``).
   * - 64
     - The specification said both that an arm clears the counts "in cycle 3" and that the counts show
       from the cycle after the event that changes them, so a count read in the arm's cycle 3 could
       return the old run's values or 0. The model took 0 and the design the old values.
     - low
     - The counts, lengths and INVALID bits are cleared at the end of cycle 3, so a read that takes
       them in cycle 3 returns the old run's values, while window tests and DONE belong to the new
       run from cycle 3. The model follows it.
     - Top case ``trace_host_rules`` (a count read in the arm's cycle 3).
