Verification notes
------------------

Five properties carry the promises of this specification that a test can only sample: the group
completion bound, the release of a group only once all of it is done, the discard bit, contiguous
sequence numbers in the ring and the fixed feedback latency. Each is proved with SymbiYosys on the RTL as
it is, in the smallest composition of units that carries it, and each is also checked by concurrent
assertions that are bound into ``aq_qcu`` for the top-level tests. ``make formal`` runs the proofs in
parallel and prints one line per property. ``make formal-bugs`` runs every proof again on a copy of the
RTL with one deliberate test bug and reports whether the proof failed.

Proofs
~~~~~~

A harness in ``dv/formal`` instantiates the units, drives their inputs freely within the assumptions
listed below and states the property as immediate assertions over a little state of its own (counters,
shadow registers and a model of the reset decision taken from the sections above). Internal assertions
of the RTL are left out of these reads. Every proof runs from reset: the harness holds ``rst_ni`` low in
the first cycle and releases it for good.

All proofs are bounded model checks. A bounded proof shows that no trace of up to its depth, counted in
cycles from reset, violates the property. We choose each depth so that it holds the deepest sequence the
property speaks of for the earliest start, and a cover of the same harness (``make formal-cover``) shows
the step in which that sequence is first reached. The engine is ABC's ``bmc3``, except for property 4,
where smtbmc with Bitwuzla was faster. The covers run smtbmc with Yices. ABC's ``pdr`` did not converge
on any of the five harnesses in runs of 4 to 11 minutes, so none of the proofs is unbounded yet.

.. list-table::
   :header-rows: 1
   :widths: 22 34 14 10 20

   * - property
     - units
     - engine
     - depth
     - deepest sequence, step
   * - 1 group completion bound
     - ``aq_group_ctrl`` (2 qubits) with two ``aq_reset_engine`` members
     - abc bmc3
     - 105
     - deadline with retry limit 1 (103)
   * - 2 release after the whole group
     - the same composition
     - abc bmc3
     - 100
     - release after two herald rounds (89)
   * - 3 discard bit
     - one ``aq_reset_engine``, result path of 4 cycles
     - abc bmc3
     - 47
     - exhausted with retry limit 1 (46)
   * - 4 contiguous sequence numbers
     - ``aq_result_stream`` (2 qubits) with an abstract AXI memory
     - smtbmc bitwuzla
     - 22
     - error, restart and resend (21)
   * - 5 fixed feedback latency
     - ``aq_reset_engine``, ``aq_feedback`` and ``aq_drive_if`` (1 qubit)
     - abc bmc3
     - 62
     - trigger of a herald round (61)

``make formal`` takes 6 to 7 minutes on 8 cores, set by property 5. Each proof has a
timeout of 15 minutes (FORMAL_TIMEOUT), and a proof that times out or ends undecided fails the run.

The signal path is abstracted as the result timing of Feedback, conditional reset and groups. A window
requested in cycle w ends in E0 = w + WINDOW_LEAD + L - 1, and its result, with the window's tag and a
state, ADC fault or loss chosen freely in that cycle, reaches the engine in E0 + RESULT_LATENCY (for
property 5 it enters ``aq_feedback`` in E0 + 16 and passes its three stages). A flush empties the
abstract path, as the halt flushes the real one.

Group completion bound
^^^^^^^^^^^^^^^^^^^^^^

Two members share group 0, and the lane of each is a stub that is either stopped for the whole run or
running. A running lane presents one conditional reset at a time of its choice, holds it until it is
accepted and then waits at the reset's implicit barrier with ``arrive`` low. The harness keeps, for every
running member, the number of cycles since the last word of its first window (E0), and asserts that while
no release has come, the smallest of these ages stays below (limit + 1) x R_max + 32, with limit the
largest retry limit and R_max the longest round of the running members. It also asserts that the release
reaches every member in the same cycle.

The assumptions are:

* no member requests a halt, and no run, stop or restart command is given, because a halted group
  releases nothing and the bound speaks of a group that completes,
* the watchdog is off and no lane holds a strobe,
* each member's pulse slot and settle are 0 or 1, its herald length 4 or 5, its measure length 4 or 5,
  its retry limit 0 or 1, and heralding is free, all constant over the run,
* lane causes (late, timeout, adc, state), drive faults and every result's state, ADC fault or loss are
  free in every cycle.

With these sizes R is 28 to 30 cycles, so the bound is 60 to 62 cycles with a retry limit of 0 and 88
to 92 with a limit of 1. The age counts from the cycle after E0, so the assertion can first fail in
E0 + bound + 1. The earliest E0 is 10 cycles after reset, which puts the latest such deadline, a limit of 1
with R = 30, in step 103, and a depth of 105 holds it. A group whose members start later by the same number
of cycles runs the same trace shifted in time, because the members are idle until their first measure and
the engines read only the low 12 bits of the cycle count. A group whose last member starts more than one
cycle after that earliest E0 is held only as far as the depth reaches. The cover ``c_release_exhausted_1``
shows a release after a member ran out of rounds with a limit of 1 in step 89.

Release after the whole group
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The composition and the member stubs are those of property 1, and halt requests are free. A model of the
reset decision follows the outcome tables of Conditional reset and Heralding and retries: it decides
whether a result fires, retries, succeeds or gives up from the result, the errors seen since the
acceptance and the rounds used, without reading the engine's state. The harness asserts that whenever a
member sees ``release``, every member of the group has made its final decision, has a stopped lane or is
halted.

The assumptions are those of property 1, except that halt requests of running members are free. A
release that comes too early comes before the last member's final decision, so the depth must hold the
releases that can occur. The first release after a herald round is in step 61 (a member that runs out of
rounds with a limit of 0), and the cover ``c_release_second_round`` reaches a release after two herald
rounds in step 89 with the shortest rounds. The longest rounds add 2 cycles per round and a long
measure 1 more, so every release of a group whose members start at the earliest E0 falls in step
94 or earlier, inside the depth of 100.

Discard bit
^^^^^^^^^^^

One engine takes plain measures and conditional resets in any order from a lane stub, with shot starts
and ends, lane causes, drive faults, halts, restarts and releases. The harness keeps the causes of the
shot from every source the specification names (lane strobes, missing, faulty or leaked results, drive
faults and exhausted retries) and clears them at a shot's start and end, a halt and a restart. It asserts
for every record:

================== ================================================================================
kind               assertion
================== ================================================================================
REC_MEASURE        causes equal the shot's causes, discard is set exactly when they are not empty
REC_RESET          causes equal the shot's causes, discard is set exactly when they are not empty or
                   the reset gave up, and exhausted is among them when the reset ran out of rounds
REC_SHOT_ERROR     discard is set
REC_HALT           discard is set
================== ================================================================================

So a measure after an exhausted reset in the same shot carries exhausted and has discard set. The
assumptions are:

* a measure is held until accepted, and none is presented while a conditional reset waits for its
  release, nor while the member is halted,
* shot starts and ends come only while the engine is not busy and no measure is presented,
* a release comes only while the engine shows ``arrive``, a restart only while it is halted, and a halt
  only while it is not,
* lane causes carry late, timeout, adc and state only,
* the measure and herald windows are 4 cycles (MIN_WINDOW), the pulse slot and settle are 0, the retry
  limit is 0 or 1, and heralding is free, all constant over the run,
* the result path takes 4 cycles instead of 19. The proof reads a copy of the package in the build folder
  with RESULT_LATENCY set to 4, which also makes MEAS_INFLIGHT 4. The engine is written for any
  RESULT_LATENCY of 2 or more (its static checks), and the causes and the discard bit do not depend on
  it. With the full path the exhausted records lie beyond any depth that we can afford.

With these sizes a round takes 13 cycles. The covers reach the earliest reset record with exhausted in
step 33 for a limit of 0 (``c_exhausted_0``) and in step 46 for a limit of 1 (``c_exhausted_1``), and a
measure record that follows an exhausted reset in its shot in step 46
(``c_measure_after_exhausted``). A depth of 47 holds all three, together with the plain measure records,
shot ends, starts and halts that can come between them.

The lane's side of this property, the cause adc or state for a branch that hits a faulty result of
another qubit, is not proved here. The concurrent checks below cover it in the top-level tests, for
example in the case ``branch_on_fault``.

Contiguous sequence numbers
^^^^^^^^^^^^^^^^^^^^^^^^^^^

The result stream takes descriptors of two qubits at any time. The AXI memory takes addresses and data
at will and answers each burst whose address and last beat it has taken, in order, with OKAY or SLVERR.
Software toggles enable freely and keeps tail at 0. The harness follows the records in write-data order,
rewinds that chain at every start to the last record of the ring (the last record of the last burst
answered OKAY before the first failure of its run), and asserts that:

* every record's number is greater than the previous one in the chain by at least 1, and the gaps of the
  chain add up to no more than the drops counted so far, so without drops the numbers are contiguous,
* head equals the bytes of the bursts answered OKAY before the first failure of the run, and error is set
  from the cycle after a failure until the next start.

Because the chain restarts from the ring after a failure, a record that left the FIFO before its OKAY
shows as a gap without a drop.

The assumptions are:

* the record FIFO has 8 entries instead of RECORD_FIFO_DEPTH = 64. The proof reads a copy of the package
  in the build folder with that one constant changed, because a 64-entry FIFO makes each step of the
  check several times slower, and the FIFO logic does not depend on its depth,
* the ring is 4 KB at address 0, tail stays 0 and full mode is constant,
* descriptors carry only their qubit, and a response comes only for a burst whose address and last beat
  were taken.

Within 22 cycles numbers stay below 128, so the harness compares their low 8 bits. A cover of the same
harness (``make formal-cover``) reaches, in 21 cycles, a failed response with two bursts outstanding, the
restart and an OKAY for a burst that was sent again, so a depth of 22 holds that whole sequence.

Fixed feedback latency
^^^^^^^^^^^^^^^^^^^^^^

The engine takes plain measures and conditional resets from a lane stub, and its triggers go through
``aq_drive_if`` with a free ``drive_ready``. The harness asserts that:

* every trigger at the drive port comes exactly FEEDBACK_LATENCY after the last word of a reset or herald
  window whose result was usable, with the pi pulse for an excited result, the identity pulse for ground
  and phase reset 0,
* every round that the decision model fires, and that meets no shot error, halt or restart up to its port
  cycle, has its trigger at the port in that cycle.

The assumptions are:

* pulse slot and settle are 0, the herald and measure windows are 4 cycles, the retry limit is 0 or 1,
  heralding is free, and the pi and identity pulses differ, all constant over the run,
* a measure is held until accepted and dropped only by a halt, shots start and end only while the engine
  is not busy, a restart comes only after a halt, and no lane plays on the channel.

The latency constants are those of the product. The shortest windows and slots are taken because each
longer one moves the herald round later, and the proof is then out of reach. The trigger of a reset's
first round reaches the port 23 cycles after its E0, and that of its herald round R = 28 cycles later.
The cover ``c_retry`` reaches the herald round's trigger in step 61, and ``c_identity`` a first round with
the identity pulse in step 33. A depth of 62 holds both triggers of a reset accepted in the first possible
cycle, for both limits and with heralding on or off. The harness counts time in 12 bits, because the
engine reads only the low 12 bits of the cycle count for its due times, and the timestamps of the records
are not checked here.

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The bugs below are deliberate test bugs. Each is applied by ``make formal-bugs`` as a text replacement
in a copy of one RTL file in the build folder, never in the product RTL, and each must make its proof fail
with a trace.

================================ ======================== =====================================================================
property                         file                     deliberate test bug
================================ ======================== =====================================================================
1 group completion bound         ``aq_reset_engine.sv``   one herald round more than the retry limit allows
2 release after the whole group  ``aq_group_ctrl.sv``     a barrier opens once any member has arrived
3 discard bit                    ``aq_reset_engine.sv``   a measure record leaves discard clear when state is its only cause
4 contiguous sequence numbers    ``aq_stream_writer.sv``  the FIFO frees a burst's records on any response
5 fixed feedback latency         ``aq_reset_engine.sv``   an excited result raises its trigger one cycle early
================================ ======================== =====================================================================

Concurrent checks
~~~~~~~~~~~~~~~~~

``dv/props/aq_qcu_props.sv`` states the same five properties as concurrent assertions, and
``dv/props/aq_qcu_bind.sv`` binds them into every ``aq_qcu``. They see the whole design, so they are
stated per qubit and per record:

================================ ==================================================================
property                         assertion
================================ ==================================================================
1 group completion bound         a member's engine arrives no later than (limit + 1) x R + 21
                                 cycles after the end of its reset's first window (21 with
                                 heralding off), which with the release after BARRIER_LATENCY
                                 keeps every group inside its bound
2 release after the whole group  a release comes BARRIER_LATENCY after a cycle in which every member
                                 of the group had arrived
3 discard bit                    discard equals a non-empty cause set on measure records, is set by
                                 any cause and on shot error and halt records, exhausted stays in
                                 every later record of its shot, and a branch raises cause adc or
                                 state in the cycle after its answer hits a result with an ADC fault
                                 or a leaked or ambiguous state, and only then
4 contiguous sequence numbers    in the write data of a run, each record's number exceeds the one
                                 before by one plus at most the drops counted so far
5 fixed feedback latency         a trigger request comes FEEDBACK_LATENCY - DRIVE_DEPTH after the last
                                 word of a window and reaches the port DRIVE_DEPTH later unless flushed
================================ ==================================================================

Netlist runs
~~~~~~~~~~~~

``make test-netlist`` runs five small cases of the 1 x 4 build (``small_plain``, ``small_branch``,
``small_cond_reset``, ``small_barrier`` and ``small_halt``) on the routed netlist, with the ASAP7 cell
models without timing and our own models of the RAM macros. Each case runs twice, once with every
register and RAM word starting unknown (X) and once with the whole netlist starting at random two-state
values. In both runs ``rst_ni`` falls at 0.5 ns, before the first clock edge. The testbench compares the
records and triggers with the model exactly, as it does for the RTL, so a control register that is not
reset, or a result that depends on a start value, shows up as a mismatch where these cases reach it. On a
netlist the testbench also requires every AXI4 and AXI4-Lite valid and ready, ``drive_valid_o`` and
``irq_o`` to be known in every cycle from the first cycle out of reset on. The check that the ports stay
quiet in reset is the same as for the RTL.

The netlist is read from ``NETLIST``, which defaults to the router's result for the 1 x 4 build, and the
target fails when it is missing. Before the layout exists, ``make synth-netlist`` writes a synthesized
1 x 4 netlist, which is run with ``make test-netlist NETLIST=build/netlist/synth/aq_qcu.v``.
