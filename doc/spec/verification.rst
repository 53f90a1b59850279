Verification notes
------------------

Ten properties carry the promises of this specification that a test can only sample: the group
completion bound, the release of a group only once all of it is done, the discard bit, contiguous
sequence numbers in the ring, the fixed latency of feedback and depletion triggers, the fixed latency of
the signal path, the fixed latency of lane triggers and feedforward corrections, the rule that a tracked
boundary set reaches the discriminator only at a shot start of its qubit and only with the qubit's
current generation, the decoder port's numbering, in which no beat is sent twice, and the sums of
trace averaging, to which every sample of every captured window is added exactly once. Each is proved
with SymbiYosys on the RTL as it is, in the smallest composition of units that carries it. Properties 1
to 5 and 7 are also checked by concurrent assertions that are bound into ``aq_qcu`` for the top-level
tests, the tracker's own assertions check the timing of property 8, the decoder port's own
assertions check the numbers and the order of its beats in every test, and the checker of property 10
is bound into the trace unit in every test. ``make formal`` runs the proofs
in parallel and prints one line per property. ``make formal-bugs`` runs every property again, once for
each of its deliberate test bugs on a copy of the RTL that carries that bug, and reports whether it
failed.

Proofs
~~~~~~

A harness in ``dv/formal`` instantiates the units, drives their inputs freely within the assumptions
listed below and states the property as immediate assertions over a little state of its own (counters,
shadow registers and a model of the reset decision taken from the sections above). Internal assertions
of the RTL are left out of these reads. Every proof runs from reset: the harness holds ``rst_ni`` low in
the first cycle and releases it for good.

Every property except 4 is proved for every trace, by k-induction in smtbmc. The base case checks the
first k cycles from reset, and the step shows that any k cycles in a row that satisfy every assertion
are followed by one that does too. A property alone is not inductive, because the step may
start from a state that reset never reaches, so each harness adds helper invariants: immediate
assertions that relate the state registers of the RTL to the harness's own model. They are proved along
with the property. Without them the step fails at once, and ABC's pdr did not converge on these
harnesses in runs of 4 to 11 minutes. For the reset engine they state that

* the engine's in-flight list holds exactly the windows that the harness has scheduled, with the same
  tag and kind (and LRU flag for a plain measure), each due in the cycle the schedule gives, in order and
  at least MIN_WINDOW apart, and the newest one still holds off the next issue for its length. The
  newest window may still sit in the list's write register, which holds exactly the window of the
  request in flight to adc_if,
* a reset's window is always the newest in the list, and it belongs to a reset that the model still has
  open, with the engine's attempts equal to the model's rounds, its error flag equal to the model's and
  its LRU flag equal to that of the reset's measure. A herald window is the only one in the list,
  because it is issued into an empty list,
* a herald that is waiting to be issued has nothing else in flight, a reset record that is pending has
  the model's final decision and outcome, the engine's cause accumulator equals the model's causes, and
  a halted engine holds nothing.

Property 1 adds, for every running member, the age at which its next result is due, computed from the
rounds fired so far (see below), property 2 adds that an open barrier has seen every member done, and
property 3 adds that every LRU slot waiting for its drive report has its measure record in the engine's
record queue, and property 5 follows each result across the feedback network and each trigger to the
port. Property 6 needs only that adc_if's window counters stay within the longest window, property
7 ties the feedback network's stages and entries to the harness's copy, and property 8 ties the
tracker's per-qubit registers and the boundary unit's read registers to the harness's model. Property
9 ties the beats held in the decoder port, with their numbers and identities, to the harness's
shadow of them, and property 10 ties the trace unit's word pipeline to the shadow sums of its bins.
The deliberate test bugs and
the covers run without the helper invariants (``FV_NO_HELPERS``), so a bug has to fail the property
itself.

Property 4 is a bounded model check, and so are the runs of the deliberate test bugs. A bounded proof
shows that no trace of up to its depth, counted in cycles from reset, violates the property. We choose
each depth so that it holds the deepest sequence the property speaks of for the earliest start, and a
cover of the same harness (``make formal-cover``) shows the step in which that sequence is first
reached. In the table a reset engine is ``aq_reset_engine`` with the two modules it instantiates, its
in-flight list ``aq_engine_inflight`` and its record builder ``aq_engine_records``.

.. list-table::
   :header-rows: 1
   :widths: 22 34 14 10 20

   * - property
     - units
     - engine
     - k or depth
     - traces covered
   * - 1 group completion bound
     - ``aq_group_ctrl`` (2 qubits) with two ``aq_reset_engine`` members
     - smtbmc yices
     - k = 10
     - all
   * - 2 release after the whole group
     - the same composition
     - smtbmc yices
     - k = 10
     - all
   * - 3 discard bit
     - one ``aq_reset_engine``, result path of 4 cycles
     - smtbmc yices
     - k = 10
     - all
   * - 4 contiguous sequence numbers
     - ``aq_result_stream`` (2 qubits) with an abstract AXI memory
     - smtbmc bitwuzla
     - 23
     - up to step 23, which holds an error, restart and resend (22)
   * - 5 fixed feedback latency
     - ``aq_reset_engine``, ``aq_feedback``, ``aq_drive_if`` and ``aq_readout_if`` (1 qubit)
     - smtbmc bitwuzla
     - k = 2
     - all, with a depletion delay of 0 to 3 or 255 and a shelve lead of 1 or 2
   * - 6 signal path latency
     - ``aq_adc_if`` (1 feedline, 2 qubits), ``aq_ddc_bank``, ``aq_integrator``, ``aq_discriminator``
       and ``aq_feedback``
     - smtbmc yices
     - k = 37
     - all
   * - 7 feedforward latency
     - ``aq_feedback``, ``aq_feedforward`` (4 qubits, 4 tables) and ``aq_drive_if``
     - smtbmc yices
     - k = 8
     - all
   * - 8 tracked boundary sets
     - ``aq_tracker`` (2 qubits), with the boundary unit's set data cut
     - smtbmc yices
     - k = 2
     - all
   * - 9 decoder beat sequence
     - ``aq_decoder_port`` (4 qubits, FIFO of 8 beats)
     - smtbmc bitwuzla
     - k = 2
     - all
   * - 10 trace sums
     - ``aq_trace`` (2 qubits, 8 entries per bin, 4-bit samples, 8-bit sums)
     - smtbmc bitwuzla
     - k = 5
     - all

``make formal`` runs all ten proofs at once unless FORMAL_JOBS says otherwise, so its time is that of
the longest, property 4 or property 10. With FORMAL_JOBS=1 on an 8-core machine shared with other jobs (load 9 to 15) the run took
17.1 minutes, and the proofs took 116, 97, 19, 435, 169, 138, 37 and 8 seconds in the order of the
table. Property 4 took 243 seconds at its earlier depth of 22, and its last step alone now takes about
four minutes. ``make formal-bugs`` took 10.8 minutes in the same way, 7.5 of them for the three bugs of
property 8, which run one after the other in one job, and the four bugs of property 5 took 27, 29, 9
and 10 seconds. Property 9 came after these runs. On its own (``make formal-run-decoder_sequence``,
load 5) it took 22 seconds, and its two bugs took 3 and 1 seconds.

With shelving we ran both targets with FORMAL_JOBS=2 on the same shared machine. Every
proof passed, and ``make formal`` took 4.7 minutes for the first eight, with 52, 35, 9, 222, 130, 78, 17 and 5 seconds for
the proofs in the order of the table. ``make formal-bugs`` took 4.9 minutes, and every bug was caught.
The two bugs of property 1 took 69 and 41 seconds and the six of property 5 took 13, 12, 5, 5, 14 and
21 seconds, in the order of the bug table below.

Each proof has a timeout of 15 minutes (FORMAL_TIMEOUT), and a proof that times out or ends undecided
fails the run.

Property 4 stays bounded, and helper invariants cannot make it unbounded as it is written. The gap
check (``a_seq_step``) compares the step to the previous record with the drops that the chain has not
yet accounted for (``drops_q - chain_gap_q + 1``), in 8 bits. That budget keeps growing while records
are dropped and earlier records wait in the FIFO or the writer, for example while the memory holds
``wready`` low, and once it reaches 256 the check fails for a correct design. Two qubits can drop that
many records in 128 cycles, so the check is false on long traces and no invariant can make it
inductive. A copy of the harness that compares 3 bits fails the bounded check in 15 cycles: the record
numbered 2 leaves after 7 drops, and its step of 1 is compared with a budget of 8, which is 0 in 3 bits.
Within 23 cycles at most 46 drops are counted, so the bounded proof is not affected.

An unbounded proof needs the check restated as an equality in 8 bits, which stays exact when the
numbers wrap. The step between two records in the chain would equal 1 plus the drops counted between
their writes, and the harness would keep the drop count of every write per FIFO slot. We tried this
version with about 45 helper invariants. They relate the FIFO's counter to the harness's counts of
writes and drops, the numbers held in the RAM, the read register, the prefetch buffer and the data
register to the slot counts, the chain to the FIFO's pop pointer, and the bursts in flight to the
release pointer, each as a distance from the last record in the ring. With them the base case holds
for 4 cycles and the early counterexamples to the step are gone, but neither yices nor bitwuzla decided
the step at k = 4 within 10 minutes on the loaded machine, so property 4 keeps its bounded proof.

The abstract memory of this harness takes the smaller of its address and data counts, which are 5 bits
wide and free running. After 32 bursts one of them can wrap before the other, and the memory would then
answer a burst whose last beat it has not taken. Within 23 cycles fewer than 32 bursts are sent, so the
bounded proof is not affected, but an unbounded proof must compare the counts modulo 32.

Covers
~~~~~~

``make formal-cover`` runs the covers of every harness without the helper invariants and prints each
cover with the step in which it is first reached and the time of its run. Every run has a limit of 30
minutes (FORMAL_COVER_TIMEOUT), and a cover that is not reached, a timeout or an error fails the target.
The covers of a harness share one run of smtbmc with yices in cover mode.

The feedback latency harness is the exception. Its herald round covers lie in step 61, and once the
readout channel had joined the harness smtbmc needed more than the limit for them (step 60 after 30
minutes), most of it spent showing that they cannot be reached in steps 34 to 60. Each of its covers,
fifteen with those of shelving, therefore has a bounded run of its own. The harness parameter REACH turns
the chosen cover into an assertion that it never holds, every other assertion is removed, and ABC's bmc3
searches the steps in order. The run passes only when it fails on that assertion, and the step of its
trace is the first step in which the cover holds. The removed assertions hold on every trace (the proof
shows it), so a reach run sees the same traces as the cover mode. The first nine runs reached the same
steps as the cover mode did, in 5 to 44 seconds each, and the six covers of shelving have only had reach
runs.

With FORMAL_JOBS=1 on the shared machine (load 6 to 14) the target took 20.6 minutes and every cover was
reached. The runs took:

======================= ======= ===================== ==============================
harness                 covers  engine                time
======================= ======= ===================== ==============================
group (properties 1, 2) 3       smtbmc yices, cover   664 s
discard bit             5       smtbmc yices, cover   342 s
sequence numbers        1       smtbmc yices, cover   6 s
feedback latency        9       abc bmc3, one each    136 s in all, 44 s the longest
signal path             4       smtbmc yices, cover   30 s
feedforward             5       smtbmc yices, cover   17 s
tracker                 6       smtbmc yices, cover   36 s
decoder beat sequence   7       smtbmc yices, cover   3 s
======================= ======= ===================== ==============================

The decoder harness came after that run, and its row gives its own run of
``make formal-cover-decoder_sequence``.

With shelving we ran the covers of the three harnesses that changed, two at a time on the shared
machine, and every cover was reached:

======================= ======= ===================== ==============================
harness                 covers  engine                time
======================= ======= ===================== ==============================
group (properties 1, 2) 4       smtbmc yices, cover   436 s
discard bit             6       smtbmc yices, cover   500 s
feedback latency        15      abc bmc3, one each    427 s in all, 106 s the longest
======================= ======= ===================== ==============================

Depths and constants
~~~~~~~~~~~~~~~~~~~~

``dv/formal/fv_run.py`` reads the integer constants of ``aq_pkg`` (from the copy that the proof reads)
and fills in the depths of the sby files from expressions over them. FIRST_E0 = 10 is the earliest cycle
in which a reset's first window has its last word on the port, and a herald round takes ROUND_MIN =
FEEDBACK_LATENCY + 1 + MIN_WINDOW cycles with the shortest settings and ROUND_MAX = FEEDBACK_LATENCY +
2 + MIN_WINDOW + 1 with the longest that the harnesses allow. A shelved reset adds its lead to its first
window and to every round, and the harnesses allow leads up to LEAD_MAX = SHELVE_LEAD_MIN + 1. The
harnesses size their schedules and unit boundaries from the same constants.

A pipeline stage added to the signal path (DDC_DEPTH or INTEG_DEPTH one larger) moves RESULT_LATENCY and
FEEDBACK_LATENCY up by one, and the expressions follow. The unbounded proofs need no new depth (the k of
property 6 follows the path by the same expressions), and their helper invariants are written in the
same constants, but we rerun ``make formal`` to see them close. The depths that must be checked again
with ``make formal-cover`` are those of the deliberate test bugs of properties 1, 2 and 5 (111, 106 and
68 today, which become 113, 109 and 70) and the cover depths of properties 1, 5 and 6, because each of
them was chosen from the step of a cover. Property 3 reads a package with RESULT_LATENCY fixed at 4,
and property 4 does not read the path's constants, so neither changes. Property 9 does not read them
either, and its cover depth of DECODER_FIFO_DEPTH + 5 follows the FIFO of its package copy. We tried this on a copy of the
package with DDC_DEPTH = 5: properties 1, 2 and 5 still closed, in 210, 81 and 658 seconds on the loaded
machine, and the cover ``c_retry`` moved from step 61 to step 63, as the expression for the depth of
property 5 gives. ``aq_ddc_channel`` and
``aq_integrator_channel`` check their depth constants statically, so a stage added without its constant
stops the read.

Property 7 takes its k (PLAY_LATENCY + 2) and the depth of its test bugs (1 + FEEDBACK_DEPTH +
PLAY_LATENCY + 2) from the package as well. The lane trigger latency PLAY_LATENCY of 6 changes no
assumption or depth of properties 1 to 6: property 5 gives its drive channel no lane plays, and the
others do not contain one. Their harnesses only connect the new ports of the feedback network and
the drive channel, with the entry clear tied off, and all six closed again.

The signal path is abstracted as the result timing of Feedback, conditional reset and groups in the
proofs of properties 1 to 5. A window requested in cycle w ends in E0 = w + WINDOW_LEAD + L - 1, and its
result, with the window's tag and a state, ADC fault or loss chosen freely in that cycle, reaches the
engine in E0 + RESULT_LATENCY (for property 5 it enters ``aq_feedback`` in E0 + 16 and passes its three
stages). A flush empties the abstract path, as the halt flushes the real one. Property 6 proves that
timing on the real path.

Properties
~~~~~~~~~~

Group completion bound
^^^^^^^^^^^^^^^^^^^^^^

Two members share group 0, and the lane of each is a stub that is either stopped for the whole run or
running. A running lane presents one conditional reset at a time of its choice, holds it until it is
accepted and then waits at the reset's implicit barrier with ``arrive`` low. The harness keeps, for every
running member, the number of cycles since the last word of its first window (E0), and asserts that while
no release has come, the smallest of these ages stays below (limit + 1) x R'_max + 32, with limit the
largest retry limit and R'_max the longest round of the running members. A member's round is R' = R + D
when its reset is shelved with a lead of D, and R otherwise. The harness also asserts that the release
reaches every member in the same cycle, and that each engine arrives exactly n x R' + 21 cycles after
its E0, with n the herald windows its reset used (0 with heralding off). The bound alone leaves 11
cycles of slack at a limit of 1, so a herald window that opens a cycle late would pass it, and the
arrival time catches such a fault.

The assumptions are:

* no member requests a halt, and no run, stop or restart command is given, because a halted group
  releases nothing and the bound speaks of a group that completes,
* the watchdog is off and no lane holds a strobe,
* each member's pulse slot and settle are 0 or 1, its herald length 4 or 5, its measure length 4 or 5,
  its retry limit 0 or 1, and heralding is free, all constant over the run,
* the LRU flag and the SHELVE flag of each reset are free, so a leakage result may fire the lru pulse
  and retry like an excited one, and a shelved reset plays shelved_pi for an excited one,
* each member's shelve lead is 1 or 2 (SHELVE_LEAD_MIN and one more), constant over the run,
* lane causes (late, timeout, adc, state), drive faults, the drive channel's ready and every result's
  state, ADC fault or loss are free in every cycle.

With these sizes R is 28 to 30 cycles and R' 29 to 32, so the bound is 60 to 64 cycles with a retry
limit of 0 and 88 to 96 with a limit of 1. Rounds with the lru pulse have the same length, so the bound
does not change with the LRU flag. The age counts from the cycle after E0, so the assertion can first
fail in E0 + bound + 1.

The proof is unbounded, so it holds for members that start at any time and in any order. Its helper
invariants predict, for every running member that has not arrived, the age at which its next result is
due: r x R' + RESULT_LATENCY - 1, with r the rounds fired so far. While that result is in flight, the age
plus the cycles until it is due equals that figure, and while a herald waits to be issued, the age plus
the wait, the lead D of a shelved reset, the herald window's length and the 23 cycles from issue to
result does. While a shelved herald window waits out its lead, the lead counter takes the place of D. In
the cycle after the final decision the age is one more than the figure (RESULT_LATENCY with heralding
off), and the engine arrives one cycle later. Once every running member has arrived, the smallest age
is at most (limit + 1) x R'_max + RESULT_LATENCY + 1, plus one cycle for each step of the barrier's two.
At the release the group is therefore RESULT_LATENCY + 3 = 22 cycles into the 32 of
GROUP_MARGIN_LIMIT. The engine's invariants also cover a shelved window that waits out its lead before
its request: it holds the next issue back for its lead and length, and the newest window in the list
ends at least its length and lead before it.

The deliberate test bugs run as bounded checks of depth 111 without the helper invariants. The earliest
E0 of a shelved reset with a lead of 2 is 12 cycles after reset, which puts the latest deadline, a limit
of 1 with R' = 32, in step 109. The cover ``c_release_exhausted_1`` shows a release after a member ran
out of rounds with a limit of 1 in step 89, and ``c_release_shelved`` the same for a shelved member with
a lead of 2 in step 95. The bug of one round too many fails ``a_group_bound`` in step 71, and
the lead that holds a window one cycle too long fails ``a_arrival_time`` in step 65.

Release after the whole group
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The composition and the member stubs are those of property 1, and halt requests are free. A model of the
reset decision follows the outcome tables of Conditional reset, Heralding and retries and
Leakage-reduction pulses: it decides
whether a result fires, retries, succeeds or gives up from the result, the errors seen since the
acceptance and the rounds used, without reading the engine's state. The harness asserts that whenever a
member sees ``release``, every member of the group has made its final decision, has a stopped lane or is
halted.

The assumptions are those of property 1, except that halt requests of running members are free. Besides
the engine's invariants, the proof needs that an open barrier has seen every member decided, stopped or
halted, that a member with a single reset has nothing left in flight once it has decided, and that an
engine that shows ``arrive`` has decided.

The deliberate test bug runs as a bounded check of depth 106 without the helper invariants. The first
release after a herald round is in step 61 (a member that runs out of rounds with a limit of 0), and the
cover ``c_release_second_round`` reaches a release after two herald rounds in step 89 with the shortest
rounds. The longest rounds add 2 cycles per round and a long measure 1 more, and a shelve lead of 2 adds
2 cycles to the first window and to each round, so every release of a group whose members start at the
earliest E0 falls in step 100 or earlier.

Discard bit
^^^^^^^^^^^

One engine takes plain measures and conditional resets in any order from a lane stub, each with or
without the LRU flag and the SHELVE flag, with shot starts and ends, lane causes, drive faults, halts,
restarts and releases. The drive channel is a delay line that reports a trigger as played DRIVE_DEPTH + 1
cycles after its request when a free ready allows it. The harness keeps the causes of the shot from every
source the specification names (lane strobes, missing, faulty or leaked results, drive faults and
exhausted retries) and clears them at a shot's start and end, a halt and a restart. It asserts for every
record:

================== ================================================================================
kind               assertion
================== ================================================================================
REC_MEASURE        causes equal the shot's causes, discard is set exactly when they are not empty
REC_RESET          causes equal the shot's causes, discard is set exactly when they are not empty or
                   the reset gave up, and exhausted is among them when the reset ran out of rounds
REC_SHOT_ERROR     discard is set
REC_HALT           discard is set
================== ================================================================================

So a measure after an exhausted reset in the same shot carries exhausted and has discard set. A leakage
result still marks the shot with cause state when the LRU flag plays the lru pulse for it, so the record
of a plain LRU measure that read leakage, and that of a reset that recovered from leakage, have discard
set even though nothing gave up. The model decides a reset with the LRU flag as Leakage-reduction
pulses says: a leakage result fires while rounds remain and a leakage herald with none left runs out of
rounds. The assumptions are:

* a measure is held until accepted, and none is presented while a conditional reset waits for its
  release, nor while the member is halted,
* shot starts and ends come only while the engine is not busy and no measure is presented,
* a release comes only while the engine shows ``arrive``, a restart only while it is halted, and a halt
  only while it is not,
* lane causes carry late, timeout, adc and state only,
* the measure and herald windows are 4 cycles (MIN_WINDOW), the pulse slot and settle are 0, the retry
  limit is 0 or 1, the shelve lead is 1 or 2, and heralding is free, all constant over the run,
* the result path takes 4 cycles instead of 19. The proof reads a copy of the package in the build folder
  with RESULT_LATENCY set to 4, which also makes MEAS_INFLIGHT 4. The engine is written for any
  RESULT_LATENCY of 2 or more (its static checks), and the causes and the discard bit do not depend on
  it.

The proof is unbounded, with k = 10. With the full path of 19 cycles, and so 8 windows in flight, the
step did not finish in 5 minutes, so the proof keeps the short path. With these sizes a round takes 13
cycles. The covers reach the earliest reset record with exhausted in step 33 for a limit of 0
(``c_exhausted_0``) and in step 46 for a limit of 1 (``c_exhausted_1``), and a measure record that
follows an exhausted reset in its shot in step 46 (``c_measure_after_exhausted``). The record of a plain
LRU measure that read leakage (``c_lru_measure``) and that of a reset that played the lru pulse and
succeeded with discard set (``c_lru_reset``) are reached in step 20, and the record of a shelved reset
that ran out of rounds with a limit of 1 (``c_shelved_exhausted``) in step 49. The
deliberate test bug runs as a bounded check of depth 50 without the helper invariants, which holds all
six.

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

* the record FIFO has 8 entries instead of RECORD_FIFO_DEPTH = 128. The proof reads a copy of the package
  in the build folder with that one constant changed, because a 128-entry FIFO makes each step of the
  check several times slower, and the FIFO logic does not depend on its depth,
* the ring is 4 KB at address 0, tail stays 0 and full mode is constant,
* descriptors carry only their qubit, and a response comes only for a burst whose address and last beat
  were taken.

Within 23 cycles numbers stay below 128, so the harness compares their low 8 bits. A cover of the same
harness (``make formal-cover``) reaches, in step 22, a failed response with two bursts outstanding, the
restart and an OKAY for a burst that was sent again, so a depth of 23 holds that whole sequence. The
register slice of the W beats and the registered write response moved this cover from step 21 to 22,
and the depth followed.

Fixed feedback latency
^^^^^^^^^^^^^^^^^^^^^^

The engine takes plain measures and conditional resets from a lane stub, each with or without the LRU,
DEPLETE and SHELVE flags. Its triggers, herald shelves included, go through ``aq_drive_if`` with a free
``drive_ready``, and its window requests go to ``aq_readout_if`` with a free ``readout_ready``. The
played report of the drive channel and the fault reports of both channels go back to the engine, and the
engine's shelve cancel goes to the drive channel, as in ``aq_qcu``. The harness asserts that:

* every trigger at the drive port comes exactly FEEDBACK_LATENCY after the last word of a window whose
  result may trigger, with phase reset 0 and the pulse below,
* every plain measure with the LRU flag has its trigger at the port in that cycle unless a halt flushed
  it, whatever its result and whatever errors the shot has seen,
* every round that the decision model fires, and that meets no shot error, halt or restart up to its port
  cycle, has its trigger at the port in that cycle,
* every herald window of a shelved reset whose round fired has its shelve on the port exactly in H(k),
  two cycles after the round's trigger, with ``shelve_pulse`` and phase reset 0, if no shot error was
  found from the reset's acceptance up to H(k) - 1 and no halt came before H(k), and no shelve is on the
  port in any other cycle or with a trigger,
* every window request carries the DEPLETE flag and the shelved bit of its measure, and a herald window
  those of its reset,
* ``readout_valid`` is high in exactly the cycles E + depletion_delay of the windows requested with the
  flag, where E is the window's last word at the ADC port, except those cancelled by a halt in an earlier
  cycle, and then with ``depletion_pulse``. No two of these windows share a port cycle,
* the readout channel reports a fault in the cycle after each port cycle in which ``readout_ready`` was
  low and no halt came, and in no other cycle.

A window requested in cycle c ends in E = c + WINDOW_LEAD + L - 1. The harness keeps its own line of
port cycles, one bit per cycle, and sets the bit of E + depletion_delay at the request. A halt empties
the line after its own cycle has been checked, so the trigger of the halt's cycle still has to be on the
port and every later one has to be missing.

======================================= ======================================= =================
window                                  result that triggers                    pulse
======================================= ======================================= =================
reset or herald                         ground                                  identity
reset or herald                         excited                                 pi
reset or herald of a shelved measure    excited                                 shelved_pi
reset or herald with the LRU flag       leakage without an ADC fault            lru
plain measure with the LRU flag         leakage, with or without an ADC fault   lru
plain measure with the LRU flag         any other, or none                      identity
======================================= ======================================= =================

The assumptions are:

* pulse slot and settle are 0, the herald and measure windows are 4 cycles, the retry limit is 0 or 1,
  heralding is free, the shelve lead is 1 or 2, and the pi, identity, lru, shelved_pi and shelve pulses
  differ from each other, all constant over the run,
* the LRU, DEPLETE and SHELVE flags of every measure are free,
* the depletion delay is 0, 1, 2, 3 or 255 and the depletion pulse is free, both constant over the run,
* a measure is held until accepted and dropped only by a halt, shots start and end only while the engine
  is not busy, a restart comes only after a halt, and no lane plays on the channel.

The latency constants are those of the product. The shortest windows and slots are taken because each
longer one only moves the herald round later. The trigger of a reset's first round reaches the port 23
cycles after its E0, the shelve of a shelved herald 2 cycles after that, and the trigger of the herald
round R = 28 cycles (R' = 28 + D when shelved) after the first. The lane's own shelve of a shelved
measure is a lane play, which this harness does not have, so the lead only moves the window here. The
harness counts time in 12 bits, because the engine reads only the low 12 bits of the cycle count for its
due times, and the timestamps of the records are not checked here.

The proof is unbounded, by k-induction with k = 2 in smtbmc with Bitwuzla, which takes 3 to 5 minutes
on a loaded machine. We use Bitwuzla because yices did not finish the step of an earlier version of
this harness in 10 minutes at k = 2, 4 or 12. Besides the engine's invariants, the helper invariants
follow each window across the feedback network: the network's stages hold exactly the results that the
harness presented at its input, and the harness's record of each decision, with its pulse, matches them.
After the decision they tie the engine's fire stage (and whether it holds a plain slot), its trigger
register and the drive channel's first stage to the record of the same round or slot, and a round that
is still expected to fire has a clean reset, whose attempts equal the model's rounds less the round in
the network. The windows of a reset in the schedule carry the LRU, DEPLETE and SHELVE flags that the
engine keeps for the reset.

Each herald shelve is followed by a line of its own, placed with the round's trigger and two cycles
longer. The helper invariants tie it to the engine's herald point, the lead counter, the two stages of
the shelve and the drive channel's first stage, and the engine's error flag to the errors the line has
seen. They also state that the engine fires a round only where the model expected it, because a shelve
follows every shelved round with heralding on. While a round crosses the feedback network the engine's
attempts lag the model's rounds by the model's decision, or the engine has seen the error that stopped
the model, and while the reset is open the next deciding window is still a round away. A shelved
window that waits out its lead holds the next issue back as in property 1.

For the readout channel the helper invariants tie each of its two queue entries to a window with the
flag in the schedule. An entry is due two cycles before its window's last word, every such window that
has not reached that cycle has its entry, and the valid entries lie from the read pointer on in the
order of their due cycles. The insert stage holds the window that ends in the next cycle, with the
delay. The channel's line holds no trigger beyond the delay, and the harness's line equals the
channel's line with the insert stage and the queue entries placed beyond the delay at their distance.

The delay is limited to 0 to 3 and 255. Below MIN_WINDOW a trigger reaches the port before the next
window of the qubit ends, a delay of 0 puts the insert stage straight onto the port, and 255 is the
last position of the line, where a trigger passes the most windows. The same harness also closes with
every delay from 0 to 255, but that took 383 to 456 seconds of CPU time on the loaded machine against
243 to 266 for this choice and for the harness before the readout channel, and 0 to 7 and 255 took 326.
In the ``make formal`` run above the proof took 186 seconds before shelving, and 130 seconds with
shelving.

The deliberate test bugs run as bounded checks of depth 68 without the helper invariants. The cover
``c_retry`` reaches the herald round's trigger in step 61, ``c_lru_retry`` the lru pulse of a herald
round in step 61, ``c_identity`` a first round with the identity pulse in step 33, and ``c_lru_plain``
and ``c_lru_plain_identity`` the two pulses of a plain slot in step 33. For shelving, ``c_shelved_pi``
reaches the shelved_pi pulse of a first round in step 34, ``c_shelved_retry`` that of a herald round in
step 63 and ``c_herald_shelve`` the shelve of the second herald in step 65, each with a lead of 1. A lead
of 2 adds one cycle to the first window and one to each round, which puts that shelve in step 67. Three
covers reach a shelve whose round fired and which meets its first error just before the port:
``c_shelve_withheld`` in the cycle before its request (H(k) - 3, where the engine withholds it) in step
33, ``c_shelve_request_error`` in its request cycle in step 34 and ``c_shelve_cancelled`` in the cycle
before its port cycle in step 35, where in both cases the drive channel cancels it. So that depth holds
both triggers and both shelves of a reset accepted in the first possible cycle with a lead of 2, for both
limits, with heralding on or off and with or without the LRU and SHELVE flags, and a plain slot that
comes before them. The bug of the plain slot fails ``a_trigger_sent`` in step 33, a shelved window that
plays pi fails ``a_trigger_branch`` in step 34, and a drive channel that ignores the cancel puts a shelve
on the port after an error and fails ``a_trigger_timing`` in step 36. Both bugs of the readout channel
fail ``a_depletion_port`` in step 10, the port cycle of a window requested in the first possible cycle
with a delay of 0. The covers ``c_depletion_two`` (two triggers waiting at once) in step 8,
``c_depletion_dropped`` and ``c_depletion_flush_port`` (a trigger on the port in a halt's cycle) in step
10 and ``c_depletion_herald`` (a herald window requested with the flag) in step 31 show the readout side.

Signal path latency
^^^^^^^^^^^^^^^^^^^

``aq_adc_if`` with one feedline and two qubits feeds ``aq_ddc_bank``, ``aq_integrator``,
``aq_discriminator`` and ``aq_feedback`` as ``aq_qcu`` connects them, with the window tags of adc_if as
the integrator's early tags. Window requests come from the harness. For each qubit the harness keeps a
schedule of its requested windows, each with its tag and the port cycle of its last word, E0 = w +
WINDOW_LEAD + L - 1. It asserts that at every unit boundary of the result timing table in Signal path
the window's last tag or its result appears exactly in the cycle that the table gives, with the window's
tag, and in no other cycle:

============================== =================================== =====================
boundary                       seen                                cycle
============================== =================================== =====================
adc_if                         tag with in_window and last         E0 + ADC_IF_DEPTH
down-converter                 tag with in_window and last         E0 + 6
integrator                     result valid and tag                E0 + 11
discriminator                  result valid and tag                E0 + 16
feedback network               own result valid and tag            E0 + RESULT_LATENCY
============================== =================================== =====================

Each cycle is the sum of the depth constants of the units up to that boundary. A flush removes the
qubit's windows from the schedule, and the feedback network drops a result in its flush cycle too.

The assumptions are:

* window lengths are 4 to 7 (MIN_WINDOW to MIN_WINDOW + 3), and a qubit's next window is requested no
  earlier than its length after the one before, so its first word comes after the earlier window's
  last, which is the rule of adc_if's own assertions. A request in a flush cycle is dropped, as adc_if
  drops it,
* converter samples are 0, while valid and overrange are free and the rotation is free and constant,
* the NCO frequency and phase, the integrator shift and the discriminator's coefficients are 0, the
  kernel RAM is never written by the host, and its read data is free (``fv_kernel_ram.sv`` stands in for
  the macro), because none of these reaches a tag or a valid,
* flushes are free in every cycle after reset.

The proof is unbounded, with k = 37 (the longest window's schedule of 29 cycles and 8 more). Its helper
invariants state that adc_if's pending length, last index and index stay within the longest window. The
covers reach back-to-back windows of the shortest length, the longest window, a flush with a result in
the discriminator and results of both qubits in one cycle. The deliberate test bug runs as a bounded
check of depth 60, two of the longest windows in a row.

Feedforward latency
^^^^^^^^^^^^^^^^^^^

``aq_feedback``, ``aq_feedforward`` and ``aq_drive_if`` with four qubits and all four tables are
connected as ``aq_qcu`` connects them. Results enter the feedback network freely, and each lane is a
stub that acts a PLAY or a FEEDFORWARD, or nothing, in every cycle and presents the request one cycle
later, as the lane does. Engine triggers, flushes, drive ready, the lookups' tables, shots and the
indices of all 16 sources are free. The harness keeps its own copy of the network's entries, built
from the results it presented, and decides every lookup in the cycle after its act on those entries
and on the table's settings of that cycle, as the section Syndrome feedforward gives it. For each act it keeps
the outcome, the syndrome and the pulse until the port cycle, and asserts that:

======= ========================================================================================
check   assertion
======= ========================================================================================
answer  a lookup that no flush cancelled gives a trigger request FEEDFORWARD_DEPTH after the lookup
        on a hit, and in the cycle after its port cycle a timeout on a miss and an adc mark on a
        hit with a faulty source, and nothing else (``a_hit``, ``a_miss``, ``a_fault``)
port    the port carries a trigger exactly when a PLAY, or a FEEDFORWARD that hit, acted
        PLAY_LATENCY earlier and no flush came from its act through the cycle before the port
        cycle, or when an engine trigger is due (``a_port``)
pulse   an engine trigger carries its own request, otherwise a PLAY its pulse and phase reset and a
        FEEDFORWARD the pulse of its code with phase reset 0 (``a_engine_request``,
        ``a_lane_request``)
fault   a fault is reported after a port cycle exactly when ready was low or an engine trigger met
        a lane trigger, so two lane triggers never meet (``a_fault_report``)
open    a table is open only while it is disabled, in this cycle and the one before, and no
        lookup of it is in flight from the cycle after its act through its port cycle (``a_open``)
RAM     no host access reaches a table in a cycle in which it reads its RAM for lookups
        (``a_ram_no_meeting``). While a table was enabled in the cycle before, its RAM is read at
        the syndrome that the harness formed from that cycle's entries, and otherwise it sees
        exactly the host's access or nothing (``a_ram_lookup``, ``a_ram_host``, ``a_ram_idle``)
======= ========================================================================================

A hit uses only entries of the lane's own shot, because the harness's decision compares every
source's shot and index with the lookup. The entries are those after a result that arrived in the act
cycle, so the cover ``c_deadline_hit`` hits on a result that arrived in A, and ``c_late_miss``
misses on one that arrives in A + 1.

The RAM stand-in (``fv_entry_ram.sv``) keeps the word of one address, chosen freely for each table
and fixed for the run, and returns free data for every other address. The pulse check applies when
the syndrome is that address, so it holds for every address. The assumptions are:

* the register block hands a host access to a table two cycles after open_o allowed it, one table
  at a time, and never in the cycle after a write of that table's enable, because a read of the
  entries waits out the execute cycle of an FF_CTRL write,
* the register block changes the mask and the state set only in the cycle after open_o was set and
  never together with the enable, and changes the enable at any time, except that a table is enabled
  only once its mask has been the same for three cycles, which the register bus gives with six
  cycles between two writes,
* no mask has more than eight sources, and mask bits of qubits 4 to 15, which the harness does not
  have, are free,
* a lane keeps its shot and takes no strobe or stop while a result of its own crosses the network,
  which is the rule that ``aq_feedback`` asserts,
* a lane acts at most one PLAY or FEEDFORWARD per cycle, and the pulse IDs are constant over the run.

Without the wait for an FF_CTRL write, one meeting would remain: a write of the enable in the cycle
in which a host access is checked enables the table in the cycle in which the access reaches its RAM.
The table would keep its read and drop the host's access, as ``a_ram_lookup`` states.

The proof is unbounded, with k = PLAY_LATENCY + 2 = 8, in smtbmc with yices. Its helper invariants
state that the network's stages and entries hold exactly the results that the harness presented,
with the shot of their arrival, and that the tables' copies of the enable, and of the mask and the
state set while enabled, are those of the cycle before. The covers reach a hit on all four sources
with the last result arriving in the act cycle (step 5), a miss of a result that arrives one cycle
late (step 4), an engine trigger that takes a hit's port cycle (step 7), a hit that plays ff3 from
an entry that the host wrote (step 8) and the adc mark of a faulty source (step 11). The deliberate test bugs run as
bounded checks of depth 1 + FEEDBACK_DEPTH + PLAY_LATENCY + 2 = 12 without the helper invariants,
which holds a hit on a result that entered the network in the first cycle, its port cycle, its fault
report and its adc mark.

Tracked boundary sets
^^^^^^^^^^^^^^^^^^^^^

``aq_tracker`` runs with two qubits, so the boundary unit reads qubit 0 where NOW mod TRACK_PERIOD is 0
and qubit 1 where it is 64, and reads of the two qubits never overlap. Reloads, shot starts, results
and snapshot requests are free in every cycle. For each qubit the harness keeps a model of Keeping
and applying a set in Centroid tracking: the generation, the pending set or pending alarm, the
coefficients in use, the epoch and the active alarm. It also keeps the qubit's last read while its set
is in the boundary unit, with the generation it was read with and whether a reload has come since,
and the last completed set, with whether it was kept, has met a reload since and has been applied.
The model reads whether the qubit's tracking runs from its own state and cfg_i, never from the
tracker. It asserts that:

=========== ========================================================================================
check       assertion
=========== ========================================================================================
timing      the coefficients change only in G + 1 of a reload G, to the host's set of G, or in c + 3
            of a shot start c without a reload in c + 2, and then the epoch steps by exactly one
            (``a_coef_cycle``, ``a_host_set``)
generation  the epoch steps only in such a c + 3, and only if the qubit's last completed set was
            kept, has met no reload since its read, was read with the generation of the apply cycle
            and has not been applied before (``a_apply_cycle``, ``a_current``)
completion  the boundary unit completes a set exactly TRACK_SET_LATENCY after the model's read, for
            the same qubit, and at no other time (``a_complete``, ``a_done_read``)
model       the coefficients, the epoch, the alarm, the alarm event and the status equal the
            model's in every cycle (``a_coef``, ``a_epoch``, ``a_alarm``, ``a_status``)
=========== ========================================================================================

So a set read in r with a reload in r to r + 40 is never applied, and neither is a set that a reload
meets while it is pending. With the model check, every set that the rules apply does reach the
discriminator, with the coefficients that the boundary unit gave it.

The boundary unit's coefficients and alarm kinds (``done_set`` and ``done_alarm`` in ``aq_tracker``)
are cut points: the sby script drives them freely in every cycle. The multipliers, the drift check and
the centroid updates therefore drop out of the proof, and the proof holds for any values a set can
carry, with or without an alarm. It proves which set reaches the discriminator and when, but not the
recipe of a set or the drift check, which the top-level tests compare with the model bit for bit. The
assumptions are:

* NOW counts up by one per cycle from any value,
* the tracking enable and the host's coefficients of the active set change only in a reload cycle and
  are zero, their reset value, until the first one. The other fields of the active set are free in
  every cycle, because they reach only the centroids and the cut set data.

Nothing else is assumed. Reloads may come in consecutive cycles and in any cycle relative to a shot
start, although an APPLY write takes two cycles and a copy at a shot start c reloads in c + 2, and shot
starts and results may come while results are in flight.

The proof is unbounded, with k = 2, in smtbmc with yices, and takes 10 to 20 seconds. Its helper
invariants state that the registers of each qubit's ``aq_track_qubit`` (generation, epoch,
coefficients, pending set and alarm with its kinds, active alarm and kinds, alarm event and the apply
delay line) equal the model's, and that the boundary unit is busy exactly while the model has a read
in flight, with the same age, qubit and generation. A read in flight sits in its qubit's slot of NOW
and has no pending or active alarm beside it, a read that a reload has met has no pending set beside
it, and while a set or an alarm is pending the last completed set is kept, current and not applied.

The first read can come in step 2, after a reload in step 1 has turned tracking on, so the earliest
set is pending from step 43 and shows on the coefficients in step 44. The covers reach an apply
after a set that a reload dropped in its flight (step 42), a reload in the apply cycle of a pending
set (step 43), an apply in the cycle after a reload that dropped a pending set (step 44), a tracked set
applied on each qubit and an alarm applied (step 44). The deliberate test bugs run as bounded checks
of depth 46 without the helper invariants, one cycle more than these need, because a set that a
reload failed to drop shows on the coefficients one cycle after that last apply. The bug that keeps a
set of any generation fails ``a_status`` in step 42, because the set it keeps was read in the cycle
of the reload that turned tracking on and carries an alarm, so the tracker stops while the model
still runs. The bug that leaves a pending set after a reload fails ``a_current``, ``a_coef`` and
``a_epoch`` in step 45, and the early apply fails ``a_alarm`` and ``a_status`` in step 44. With the
model check left out of a copy of the harness, the first and the last still fail, on ``a_current``
in step 43 and on ``a_coef_cycle`` and ``a_apply_cycle`` in step 44. Each bug takes about 3 minutes in ABC's bmc3.

Decoder beat sequence
^^^^^^^^^^^^^^^^^^^^^

``aq_decoder_port`` runs with four qubits. Results, halts with the windows each engine reports, the
settings, loads of DEC_SEQ and ``dec_tready_i`` are free in every cycle. The unit copies a beat's shot
and decides nothing on it, so the harness drives each qubit's shot input with the count of beats that
have entered the qubit's queue. A halt beat takes the shot of its halt cycle, one cycle before it
enters, so in that cycle the count already includes a halt beat that enters then. Every beat in flight
then carries an identity of its own. The harness decides which beats are offered by the rules of Beats
and Halt beats, takes the drops from the queues (``drop_d`` of the staging queues) and keeps its own
copy of the sequence counter. For every beat between its FIFO write, which is the arbiter's grant, and
the port it keeps the drops counted since the previous write, or after a load the number that the beat
must take. It asserts that:

======= ========================================================================================
check   assertion
======= ========================================================================================
step    a beat taken at the port carries the number of the beat taken before it, plus one, plus
        the drops counted between their writes, modulo 2\ :sup:`16` (``a_seq_step``)
load    the first beat written after a load of DEC_SEQ, or after reset, carries the loaded number
        plus the drops counted since the load (``a_seq_load``)
once    each qubit's beats leave in the order they entered its queue, each exactly once, and no
        beat leaves that has not entered (``a_once``, ``a_taken_written``, ``a_qubit``)
drops   the drops counted in cycle c are those of c - 2, and only an offered beat is dropped,
        only at a queue that holds two beats by the harness's own count of the beats in and out,
        and only when the arbiter does not move one of them in that cycle (``a_drops_counted``,
        ``a_offer_dropped``, ``a_drop_full``)
latency a beat that enters alone while the unit holds no beat is on the port DECODER_LATENCY
        cycles later (``a_latency``)
stream  ``dec_tvalid_o`` is low in reset and in the first cycle after it, and a beat that is not
        taken is still valid in the next cycle with its data unchanged (``a_reset_quiet``,
        ``a_valid_held``, ``a_data_held``)
======= ========================================================================================

The stream checks are clocked concurrent assertions with ``$past``, the form that the formal read
takes, and the others are immediate assertions. Because the harness decides which beats are offered,
a beat that the unit queues against the settings, or leaves out, shows as an identity out of order at
the port, so the once check also covers the enable, mask and herald rules and the choice of window
in a halt beat. For example, a copy of the unit that ignores the herald bit in a halt beat fails in
step 4, where such a beat meets a full queue and its drop is not one of an offered beat.

The assumptions are:

* no result of a qubit arrives in a halt cycle of the qubit or in the cycle after it, because the flush
  keeps it from the engine (the unit asserts the same rule),
* the FIFO holds 8 beats instead of DECODER_FIFO_DEPTH = 32. The proof reads a copy of the package in
  the build folder with that one constant changed, as property 4 does.

Settings and loads may change in every cycle, halts may come in consecutive cycles, and a load may
meet a write and counted drops in the same cycle.

The proof is unbounded, by k-induction with k = 2 in smtbmc with Bitwuzla. Its helper invariants state
that the unit holds, from the port register back through the spare, the FIFO and the move register,
exactly the beats of the harness's shadow with the shadow's numbers, that each qubit's beats in the unit
carry consecutive identities from the port through its queue, that the beats past each queue are exactly
those that the harness counted out of it, that a lone beat is in its queue one cycle after it entered
and in the move register one cycle later, and that the counter, the drop registers, the halt registers
and DEC_STATUS agree with the harness. So DEC_SEQ always reads the next number and DEC_STATUS bit 1 is
high exactly while a beat waits behind the port register. The harness's own records of the numbers
follow each other by the same rule as the beats. With yices the proof took 139 seconds at two qubits and
a FIFO of 4 beats, where Bitwuzla took 7. The FIFO size sets the time. With 8 beats the proof takes 20
to 24 seconds on the shared machine, and with 16 it had not finished after two minutes. We ran it once
with the FIFO as built, 32 beats, and two qubits (``NUM_QUBITS`` of the harness), and it closed in 808
seconds, which is too long for ``make formal``.

The covers reach a lone halt beat on the port, a beat taken with a number loaded through DEC_SEQ, a load
that meets a write and counted drops in one cycle and a halt beat taken in step 5, a beat after one drop
and one after two drops in step 8, and a full FIFO that holds back a waiting queue while the port stalls
in step 12 (``c_latency``, ``c_load``, ``c_load_meets_drops``, ``c_halt_beat``, ``c_gap``, ``c_gap_two``
and ``c_fifo_full``). The deliberate test bugs run as bounded checks of depth 10 without the helper
invariants. A drop that takes no number fails ``a_seq_step`` in step 8. A grant that leaves its beat in
the queue fills the queue while the harness counts it emptied, and fails ``a_drop_full`` in step 3.
Without that check it sent the beat twice and failed ``a_once`` in step 5.

Trace sums
^^^^^^^^^^

``aq_trace`` runs with two qubits, 8 entries per bin, 4-bit samples and 8-bit sums, so each bin has
two RAM words and the RAM wrapper holds them in flops. Samples, causes, flushes, window tags, TRACE_CTRL
writes and window reads are free within the assumptions below. The harness keeps TRACE_CTRL as the
register block does, with the write checks of Host access, and instantiates the checker
``dv/props/aq_trace_props.sv``, which the top-level tests bind into the unit as well. The checker has
its own tap of every qubit, tests every window by the rules of Tap and capture test, and keeps a shadow
of each bin: its counts, length and flags, and the I and Q sums of every entry, which the bin's first
window writes and later windows add to. It asserts that:

======== =======================================================================================
check    assertion
======== =======================================================================================
sums     an accepted window read returns the shadow's sum of its entry, or 0 at or past the bin's
         length or from an empty bin (``a_trace_read_sum``). Reads of an INVALID bin are not
         compared.
reads    a window read is refused exactly when the unit is armed and not done, or BUSY, in its
         cycle 3 (``a_trace_read_refused``)
counts   COUNT, the length, INVALID, TAINTED, SKIPPED and MISMATCH of each bin equal the shadow's
         in every cycle (``a_trace_count``, ``a_trace_length``, ``a_trace_invalid``,
         ``a_trace_tainted``, ``a_trace_skipped``, ``a_trace_mismatch``)
status   ARMED, BUSY and DONE equal the shadow's in every cycle (``a_trace_armed``,
         ``a_trace_busy``, ``a_trace_done``)
RAM port in cycle 3 of an accepted read of a stored entry the RAM port carries one read, of
         that entry's word, and in every other cycle the port is used only while the unit is
         armed and not done, or BUSY (``a_trace_ram_host``, ``a_trace_ram_owner``)
======== =======================================================================================

The sums are seen only through the reads, which the unit accepts once BUSY is low. A sample that is
lost, added twice or added to the wrong entry or bin, and a first window that adds to the RAM's old
contents, all show as a wrong sum in a read after the window. The RAM checks are bound into the RAM
wrapper and compare its port with the harness's view of the read. They are the only checks that are
not in the checker, because the top-level tests cannot bind them to the trace unit's RAM alone.

The assumptions are:

* a qubit has one window at a time, of 4 to 8 samples, with first, last, index, length, flags and tag
  as the converter interface gives them and the same over the window, back to back or apart, and a
  herald window has no CAPTURE flag,
* a flush of a qubit abandons its window, and the next cycle carries no sample of that qubit, because
  the flush also clears the converter interface and the down-converter,
* TRACE_CTRL changes only by writes that pass its checks, with its reset value 0x00011A00 after reset,
* writes are at least 6 cycles apart and window reads at least 7, as Bus behaviour allows, and
  neither comes in the reset cycle.

The proof is unbounded, by k-induction with k = 5 in smtbmc with Bitwuzla, and takes 37 to 64
seconds on the shared machine. Its helper invariants tie the unit's tap, window state, word pipeline
(the word being collected, closed and added, the old word read from the RAM, the sum and the write
buffer) and host read registers to the checker's shadow and to the harness's record of each qubit's
window. The one that carries the proof states that every sum a read could return equals the newest
copy of its word, in the RAM, the buffer or the adder, plus the samples still on their way to the
adder. At k = 4 the step fails on the invariant that bounds the write buffer's backlog, because it
rests on the spacing of group closes and reads. ABC's pdr without the helpers had no answer after 19
minutes. With each of the three deliberate test bugs the step fails on a helper invariant, so the bugs
run as bounded checks instead.

The covers are each seen through a later read of the sums that they touched: a read that takes the
word still being added in step 17, the write buffer holding a word in step 18, a read that takes the
word in the buffer in step 20, and both bins done in step 15 (``c_forward_sum``,
``c_buffer_held``, ``c_forward_buffer`` and ``c_both_done``). These four name the adder's forwarding
terms and its buffer register. Skipped, mismatched, tainted and INVALID windows and a refused read
are reached in steps 2 to 6. The three deliberate test bugs run as bounded checks of depth 26, which
holds two windows of 8 samples back to back in one bin and the read of their sums, and each fails
``a_trace_read_sum``: without forwarding from the word being added in step 18 (32 seconds), without
forwarding from the buffer in step 21 (60 seconds), and with a buffer that drops its word in step 21
(55 seconds).

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

The bugs below are deliberate test bugs. Each is applied by ``make formal-bugs`` as a text replacement
in a copy of one RTL file in the build folder, never in the product RTL, and each must make a bounded
check of its property fail with a trace. Property 1 has two, property 5 has six, properties 7 and 9
have two each and
properties 8 and 10 have three, each in a copy of its own. For the
unbounded proofs that check leaves out the helper invariants and runs to the depth given in the
property's section.

================================ ======================== =====================================================================
property                         file                     deliberate test bug
================================ ======================== =====================================================================
1 group completion bound         ``aq_reset_engine.sv``   one herald round more than the retry limit allows
1 group completion bound         ``aq_reset_engine.sv``   a lead of 2 or more holds a shelved window one cycle too long
2 release after the whole group  ``aq_group_ctrl.sv``     a barrier opens once any member has arrived
3 discard bit                    ``aq_engine_records.sv`` a measure record leaves discard clear when state is its only cause
4 contiguous sequence numbers    ``aq_stream_writer.sv``  the FIFO frees a burst's records on any response
5 fixed feedback latency         ``aq_reset_engine.sv``   an excited result raises its trigger one cycle early
5 fixed feedback latency         ``aq_reset_engine.sv``   a plain measure's LRU slot reaches the port one cycle late
5 fixed feedback latency         ``aq_readout_if.sv``     a depletion trigger is placed one position too far into the delay line
5 fixed feedback latency         ``aq_readout_if.sv``     a flush leaves the depletion triggers in the delay line
5 fixed feedback latency         ``aq_reset_engine.sv``   an excited result of a shelved window plays pi
5 fixed feedback latency         ``aq_drive_if.sv``       the drive channel ignores the engine's cancel of a herald's shelve
6 signal path latency            ``aq_ddc_channel.sv``    the down-converter passes its tags one cycle early
7 feedforward latency            ``aq_feedforward.sv``    a lookup accepts a source entry of another shot
7 feedforward latency            ``aq_drive_if.sv``       a lane play leaves the delay line one cycle early
8 tracked boundary sets          ``aq_track_qubit.sv``    a completed set is kept whatever generation it was read with
8 tracked boundary sets          ``aq_track_qubit.sv``    a reload leaves the pending set in place
8 tracked boundary sets          ``aq_track_qubit.sv``    a pending set is applied one cycle after the shot start
9 decoder beat sequence          ``aq_decoder_port.sv``   a drop is counted but takes no sequence number
9 decoder beat sequence          ``aq_stream_stage.sv``   the arbiter moves a queue's beat without popping it
10 trace sums                    ``aq_trace_adder.sv``    a read ignores the word still being added
10 trace sums                    ``aq_trace_adder.sv``    a read ignores the word in the write buffer
10 trace sums                    ``aq_trace_adder.sv``    the write buffer drops the word it takes
================================ ======================== =====================================================================

Concurrent checks
~~~~~~~~~~~~~~~~~

``dv/props/aq_qcu_props.sv`` states properties 1 to 5 and 7 as concurrent assertions, and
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
                                 word of a window and reaches the port DRIVE_DEPTH later unless flushed.
                                 The engine's result of that window allows it, and its pulse is the
                                 one that the result, the mode and the LRU flag call for (see Fixed
                                 feedback latency above). A plain measure with the LRU flag always
                                 has its trigger request in that cycle. A window requested with the
                                 DEPLETE flag has its trigger on the readout port in E + depletion_delay,
                                 with the delay read in E, and with ``depletion_pulse``, unless the
                                 qubit is flushed in an earlier cycle, and the readout port carries no
                                 other trigger. No two of them share a cycle, and a low readout ready
                                 in a port cycle without a flush, and only that, gives a readout fault
                                 in the next cycle
7 feedforward latency            the tables answer a hit with a trigger request FEEDFORWARD_DEPTH
                                 after the lane presents the lookup, and mark a miss with a timeout
                                 and a hit with a faulty source with adc in the cycle after the port
                                 cycle, decided on the network's entries and the table's settings
                                 of the lookup cycle. The
                                 port carries a trigger exactly when a lane trigger of an act
                                 PLAY_LATENCY earlier or an engine trigger is due, with the engine's
                                 request, the PLAY's request or the pulse of the lane's code in the
                                 word that its table read, and a fault is reported only for a low
                                 ready or an engine meeting. A table is open only while it is
                                 disabled and none of its lookups is in flight, and no host access
                                 reaches a table that reads its RAM for lookups
================================ ==================================================================

``dv/props/aq_lane_play_props.sv`` is bound into every lane and checks the lane's side of property
7: each PLAY and FEEDFORWARD becomes its request exactly LANE_ISSUE_DEPTH after its act, and a lane
acts at most one of them per cycle.

``dv/props/aq_trace_props.sv`` is bound into the trace unit and holds the checker of property 10
(see Trace sums above) at the built size: 1,024 entries per bin, 18-bit samples and 32-bit sums.
Every top-level test therefore compares each accepted window read with the shadow's sum, and the
trace status with the shadow's in every cycle.

Functional bins
~~~~~~~~~~~~~~~

The top-level testbench counts functional bins in ``dv/tb/tb_cover.sv``, and ``make coverage`` needs
every bin hit or waived with its reason in ``dv/coverage/bins.tsv``. Most bins are taken from the
ports: the drive triggers, the records on the ring and the responses on the register bus. Some are
taken from the program words and settings that the host writes, and the cases that the ports cannot
show from ``corners.txt``, which the model writes for each case as lines of a name and a count.

A lookup's trigger is told apart at the drive port by its pulse. The random cases keep the ff pulses
of a qubit apart from its pi, identity and lru pulses and from the pulses of its PLAYs, and the
feedforward bins are:

=================================== ============== ===================================================
bin                                 taken from     hit by
=================================== ============== ===================================================
``ff_hits``: ``identity``, ``ff1``, drive port     a trigger of a lane whose program holds a
``ff2``, ``ff3``                                   FEEDFORWARD, with one of the channel's ff pulses or
                                                   its identity pulse, which no PLAY of the program
                                                   names and no engine trigger can carry (the identity
                                                   pulse only without reset or LRU measures)
``ff_tables``: ``table0`` to        drive port     such a trigger, where every FEEDFORWARD of the
``table3``                                         program names that table
``ff_events``: ``cross_group``      drive port     the same, with a source of the table in another
                                                   group than the lane
``ff_events``: ``play_next_cycle``  drive port     the trigger of a PLAY in the cycle after such a
                                                   trigger
``ff_misses``: ``timeout``          records        cause timeout in a record other than a halt record,
                                                   of a lane whose program has a FEEDFORWARD and no
                                                   BRANCH, because a missing result never reaches a
                                                   record at the ports
``ff_events``: ``adc_mark``         records        cause adc in such a record, of a lane whose program
                                                   has no MEASURE either
``ff_host``: ``refused_enabled``    register bus   SLVERR to a mask, state set or entry access while
                                                   the table is enabled, as the host last wrote it
``ff_host``: ``refused_in_flight``  register bus   SLVERR to such an access while the table is
                                                   disabled, other than a mask of too many bits
``ff_host``: ``wide_mask_refused``  register bus   SLVERR to a mask write with more than eight bits
                                                   set while the table is disabled
``ff_host``: ``accepted_write``,    register bus   OKAY to such a write or read
``accepted_read``
``opcodes``: ``feedforward``,       host writes    a FEEDFORWARD, or an ADVANCE with the table form,
``advance_table``                                  with its reserved bits 0
``ff_misses``: ``absent``,          model          ``ff_miss_absent``, ``ff_miss_stale`` and
``stale``, ``disabled``                            ``ff_miss_disabled`` in ``corners.txt``: a miss of
                                                   an enabled table with a source that has no valid
                                                   entry, a miss where every source has one but some
                                                   of another shot or measure, and a lookup of a
                                                   disabled table
``ff_events``: ``deadline_cycle``   model          ``ff_deadline_cycle``: a hit whose last source
                                                   result arrived in its act cycle
``ff_events``:                      model          ``ff_target_halt_in_flight``: a lookup in flight
``target_halt_in_flight``                          that a halt of its lane's group cancelled
=================================== ============== ===================================================

A source has no valid entry when it never measured, when its lane took a shot strobe or stopped, when
a halt of its group flushed the entry, or when it lies beyond the build.

The tracking bins read the snapshot against every value the host has written since reset to the
qubit's boundaries and references, reset values included. A coefficient or centroid outside those
values can only have come from the tracker. The bins are:

=================================== ============== ===================================================
bin                                 taken from     hit by
=================================== ============== ===================================================
``track_boundaries``:               register bus   a snapshot read of SNAP_Bk_AB or SNAP_Bk_C with a
``boundary0`` to ``boundary2``                     value that no host write of the qubit's BOUNDARYk
                                                   register holds, so an applied tracked set changed
                                                   boundary k
``track_classes``: ``ground``,      register bus   a snapshot read of a centroid whose I or Q differs
``excited``, ``leakage``                           from every reference the host wrote for its class
``track_alarms``: ``drift_i``,      register bus   bit 2, 3 or 4 set in a read of TRACK_STATUS, or of
``drift_q``, ``saturated``                         SNAP_STATUS after a snapshot
``track_records``: ``alarm``        records        the alarm bit in beat 1 of a full record
``track_records``: ``epoch_wrap``   records        a full record whose epoch is below that of the
                                                   qubit's record before it
``track_gains``: ``zero``,          model          ``track_gain_zero`` and ``track_gain_fifteen``: a
``fifteen``                                        result that moved a centroid with k of 0 or 15
``track_copies``: ``in_latency``    model          ``track_copy_latency``: a reload in cycles r to
                                                   r + TRACK_SET_LATENCY of a set read in r
``track_copies``: ``pending``       model          ``track_copy_pending``: a reload that drops a
                                                   complete set or alarm before its apply cycle
``track_copies``: ``apply_cycle``   model          ``track_copy_apply_cycle``: a reload in the apply
                                                   cycle of a pending set or alarm
=================================== ============== ===================================================

A read taken while a TRACK_SNAP write is on its way counts for no snapshot bin, because it may see
either snapshot.

The depletion bins take the delay of a qubit as the host last applied it, and a trigger's window
ends that many cycles before its port cycle. A record names the first word of its window but not its
length, so the window bins try every length of the program's measures with the DEPLETE flag, as the
LRU bins do. Resets with the SHELVE flag are counted apart from the others, with the lead as the host
last applied it. A full record tells by its shelved bit which of the two it is, and a states-only
record tries both. The bins are:

=================================== ============== ===================================================
bin                                 taken from     hit by
=================================== ============== ===================================================
``depletion_delays``: ``zero``,     readout port   a trigger of a qubit whose delay is 0, 1, 2 to 254
``one``, ``between``, ``longest``                  or 255
``depletion_readies``: ``low``,     readout port   a trigger that meets a low or a high ready
``high``
``depletion_windows``: ``plain``    records        a trigger whose window ends where the window of a
                                                   plain record would end with one of those lengths
``depletion_windows``: ``first``    records        the same for the first window of a reset record,
                                                   where a reset that sent a trigger must also have
                                                   it at the drive port FEEDBACK_LATENCY after that
                                                   end
``depletion_windows``: ``herald``   records        a trigger whose window ends k rounds after that
                                                   first window, for k from 1 to the record's
                                                   attempts, in a heralded reset record. A round is
                                                   R, or R + shelve_lead for a measure with the
                                                   SHELVE flag
``depletion_pendings``: ``single``, readout port   the count of windows of one qubit whose last word
``several``, ``most``                              has passed and whose trigger has not, in the port
                                                   cycle of a trigger: 1, 2 to 63, or
                                                   DEPLETION_PENDING (64)
``depletion_events``:               model          ``depletion_halt_pending``: a halt or restart
``halt_pending``                                   flush that cancelled the trigger of a window whose
                                                   last word had passed
=================================== ============== ===================================================

A port cycle's count is final once the delay has passed it, because any later trigger then belongs to
a window that ended after it. With a delay of 0 no trigger is ever pending, so those qubits count for
no pending bin.

The ports do not show the physical class of a window or why a shelve was dropped, so most shelving
bins come from the model's list of what happened in the case. Only the window bins are read from the
ring, from the shelved bit of full records. The bins are:

=================================== ============== ===================================================
bin                                 taken from     hit by
=================================== ============== ===================================================
``shelve_windows``: ``plain``,      records        a full measure or reset record with the shelved
``first``                                          bit set
``shelve_windows``: ``herald``      records        a shelved reset record with heralded set and at
                                                   least one attempt, so a shelved herald window
``shelve_maps``: ``ground``,        model          ``shelve_map_<class>``: a shelved window whose
``excited``, ``leakage``,                          physical class used that entry of the map
``ambiguous``
``shelve_events``: ``pi_played``    model          ``shelve_pi_played``: shelved_pi at the drive port
                                                   after an excited result of a shelved window
``shelve_events``:                  model          ``shelve_dropped_ready``: a shelve of either kind
``dropped_ready``                                  that met a low ready in its port cycle
``shelve_events``:                  model          ``shelve_dropped_engine``: a lane's shelve that met
``dropped_engine``                                 an engine trigger in its port cycle and was dropped
``shelve_events``: ``late``         model          ``shelve_late``: a shelved request that found the
                                                   engine not ready because its shelve would play on
                                                   or before the last word of the previous window
``shelve_events``: ``withheld``     model          ``shelve_withheld``: a herald shelve that the
                                                   engine kept back after a shot error
=================================== ============== ===================================================

The decoder bins take the kind of each beat from the model's list as the testbench matches the beat
at the port, since plain and first windows look alike there. The bins are:

=================================== ============== ===================================================
bin                                 taken from     hit by
=================================== ============== ===================================================
``decoder_beats``: ``plain``,       decoder port   a beat taken at the port that the model lists as
``first``, ``herald``, ``halt``                    that kind
``decoder_events``:                 decoder port   ``dec_tvalid_o`` high and ``dec_tready_i`` low
``ready_low_waiting``                              out of reset
``decoder_events``: ``herald_off``  model          ``decoder_herald_off``: a herald result that
                                                   DEC_HERALD kept off the port
``decoder_events``: ``queue_full``  model          ``decoder_queue_full``: a beat dropped at a full
                                                   queue
``decoder_events``: ``fifo_full``   model          ``decoder_fifo_full``: a cycle in which the full
                                                   FIFO held the arbiter off
``decoder_events``:                 model          ``decoder_sixteen``: 16 results in one cycle
``sixteen_results``
=================================== ============== ===================================================

The trace bins are taken where the unit shows its events: the outcomes, adds and bins from the trace
unit's status and tap, and the interrupt from the register bus. Forwarding and the write buffer show
at no port, because a wrong choice there only changes a sum, so those two bins read the adder's
forwarding terms and its move into the buffer. The bins are:

=================================== ============== ===================================================
bin                                 taken from     hit by
=================================== ============== ===================================================
``trace_outcomes``: ``added``,      unit status    COUNT, SKIPPED, MISMATCH or TAINTED of a bin one
``skipped``, ``mismatch``,                         higher than in the cycle before, or INVALID rising
``tainted``, ``invalid``
``trace_outcomes``: ``full``        unit tap       a window with CAPTURE of the selected qubit at the
                                                   tap of an armed unit, in a bin of the run that
                                                   already holds N windows
``trace_adds``: ``first_write``,    unit status    a COUNT that rises from 0, or from 1 or more
``later_window``
``trace_adds``: ``forwarding``      adder          a RAM read that takes the word being added, the
                                                   sum or the buffer instead of the RAM's answer
``trace_adds``: ``write_buffer``    adder          a write that meets a read and moves into the
                                                   buffer
``trace_bins``: ``bin0``, ``bin1``  unit status    a window added to that bin
``trace_events``: ``done``          unit status    DONE rising
``trace_events``:                   register bus   an INT_STATUS read with bit 4 set
``done_interrupt``
=================================== ============== ===================================================

The nineteen trace cases hit every trace bin (first_write 70 times, later_window 79, forwarding 75,
write_buffer 5, full 13, invalid 2, mismatch 1, skipped 12, tainted 3, done 40 and done_interrupt 17
in ``make coverage`` on those cases alone).

A restart that a halt request drops shows at no port, because the port shows only a restart that
never came. Its bin is therefore taken from the property checks bound into ``aq_qcu``, which also
require that the group is still halted and that no member gets a restart pulse in the next cycle:

=================================== ============== ===================================================
bin                                 taken from     hit by
=================================== ============== ===================================================
``group_events``:                   bound checks   a restart command for a halted group in a cycle
``restart_dropped``                                with a halt request of one of its members, counted
                                                   once per group
=================================== ============== ===================================================

A watchdog trip never drops the restart of a halted group, because the watchdog cannot trip while its
group is halted, and the bin has no watchdog counterpart. ``restart_second_halt`` and
``small_restart_second_halt`` hit it twice each, in their first two shots.

Decoder port cases
~~~~~~~~~~~~~~~~~~

``dv/model/aq_decoder.py`` follows the decoder port cycle by cycle. The control model hands it every
result that reaches an engine and every halt or restart flush, and it judges them by the settings of
their own cycle, then runs the queues, the arbiter, the FIFO and the output slice under the case's
TREADY pattern, with the sequence counter, DEC_DROP_COUNT and DEC_STATUS. It writes the TREADY bit of
every cycle (``dec_ready.mem``) and the beats in port order (``decoder.txt``), each with the cycle
that takes it. The rules of Decoder port fix every stage, so every beat is checked in its cycle. A
run that a global reset cuts is stopped at the reset cycle c, and its list holds exactly the beats
taken up to c - 1. The model also counts where the lost beats were (on the port, in the spare, the
FIFO or the queues), and a case may state the delivered beats, the cycles of the last ones and those
counts by hand under ``reset: decoder``, which the model checks before the case runs.

The testbench (``dv/tb/tb_decoder.sv``) drives ``dec_tready_i`` from the pattern and fails a case on
any of these:

* a beat taken in a cycle other than the model's, or with other data, or one the model does not have,
* a beat of the model that never comes, which for a run cut by a global reset fails in the reset
  cycle,
* ``dec_tvalid_o`` not low in reset or in the first cycle after it, or unknown out of reset,
* a beat that leaves the port, or changes its data, before it is taken,
* a nonzero reserved field.

At the end of every case the host polls DEC_STATUS until the port is empty, and then compares
DEC_DROP_COUNT, DEC_SEQ, DEC_MASK and DEC_HERALD with the model. A case may also read DEC registers during the run with the value ``auto``, which the
model fills in from its state in the read's sample cycle. Each case below also lists beats with their
arrival and port cycles, causes and counts worked out by hand, and the model checks them before the
case runs.

======================== ================================================================================
case                     what it shows
======================== ================================================================================
``dec_fields``           the fields of plain, first and herald beats in two shots, a herald with its
                         DEC_HERALD bit clear, a masked qubit, an ADC fault and cause state
``dec_latency``          windows of 4 to 200 words, each beat taken in E + 22
``dec_causes``           cause channel from a dropped play (the example of Decoder port), a late shot
                         and a timed-out shot, and the arbiter's order for two results of one cycle
``dec_halt``             a halt and a restart of running groups with windows open, a window whose result
                         would arrive in the halt cycle, herald rounds with the herald bit set and
                         clear, and beats of the other groups untouched
``dec_halt_edges``       a MEASURE presented in the halt cycle, a herald window in the first cycle of its
                         round with its herald bit set and clear, and a result in the cycle before the
                         halt
``dec_settings``         DEC_MASK, DEC_HERALD and DEC_CTRL written so that cycle 2 and cycle 3 of a
                         write meet results, and a DEC_STATUS read after the port is disabled
``dec_ready_low``        TREADY low for 400 cycles under 80 results: FIFO, slice and queues full, 14
                         drops, DEC_DROP_COUNT cleared by COUNTER_CLEAR, and the same records, triggers
                         and converter words as ``dec_ready_high``, which the model checks
``dec_counters``         a DEC_DROP_COUNT load whose execute cycle meets drops, a DEC_SEQ load in a
                         cycle that writes a beat and counts drops, the numbers wrapping through 0, and
                         DEC_DROP_COUNT stopping at 0xFFFFFFFF
``dec_reset``            a global reset with 32 beats held behind a low TREADY (one on the port, one in the
                         spare, 30 in the FIFO) and all lost, accesses from the first cycle out of reset,
                         and numbers from 0 again
``dec_reset_stream``     a global reset while beats stream out, the example of Decoder port: the beat
                         taken in the cycle before the reset is delivered, and the one on the port, three
                         in the FIFO and seven in the queues are lost
``small_dec``            the 1 x 4 build, with mask and herald bits beyond the build ignored
``dec_rate266``          16 results in one cycle every 266 cycles under TREADY high on 25% of cycles,
                         none lost
``dec_rate32``           16 results in one cycle every 32 cycles with TREADY high, none lost
``dec_overload``         back-to-back 4-word windows on every qubit, 1,775 of the 2,560 beats of the burst
                         dropped at the queues
======================== ================================================================================

Trace averaging cases
~~~~~~~~~~~~~~~~~~~~~

``dv/model/aq_trace.py`` replays the trace unit over a run of the control model. The control model
hands it every window with the CAPTURE flag, the causes its engine has accumulated before P(0) + 6
(the value the decoder port would read), and every halt or restart flush with its cycle. After the
run the replay steps through the cycles in which anything can change: TRACE_CTRL writes in their
execute cycle, the tests in T(0), the ends of BUSY, TAINTED and INVALID at the end of their cycles,
and the TRACE_DONE bit of INT_STATUS. The sums are integer sums of I18 and Q18 from the converter
words of the case (Mixer and decimation), wrapped to 32 bits, and a read of an INVALID bin is not
checked.

A case names trace registers in its host list, and the model fills in every response and value:
``trace_ctrl@`` writes TRACE_CTRL from its fields, ``trace_status`` reads the settings, the status
and the four registers of each bin, ``trace_dump`` reads the I and Q sums of a range of entries,
``trace_race@`` offers a TRACE_CTRL write and a window read together, and ``trace_int`` reads bit 4
of INT_STATUS. A write must be timed. A read placed without a cycle is accepted only where the unit
does not change between its planned cycle and the next timed access (or 200 cycles), since it may go
out anywhere in that span. At the end of every case with trace accesses the host reads the
settings, the status, every bin register and every entry up to one past each bin's length.

================================== ================================================================
case                               what it shows
================================== ================================================================
``trace_calib``                    a two-bin run of interleaved ground and excited preparations
                                   with the boundaries at reset, finishing with TRACE_DONE, and
                                   both bins read back
``trace_calib_state``              the same with the state cause in the skip mask: the excited
                                   windows are skipped until the program measures them first
``trace_back_to_back``             back-to-back windows of 4, 5, 6, 7 and 8 words, one run each
``trace_long``                     back-to-back windows of 1,023 and of 1,024 words
``trace_cross``                    4 then 1,024 and 1,024 then 5 words back to back across the bins
``trace_qubits``                   every qubit selected in turn, 16 runs read back
``trace_mismatch``                 a window of another length into a bin that holds windows
``trace_skip``                     each skip cause, with the cut-off in P(0) + 5 and P(0) + 6
``trace_taint``                    overrange and a word not valid in captured windows, TAINTED
                                   read before and in its cycle
``trace_halt``                     a halt and a restart flush in the middle of a window, a window
                                   flushed before its test, INVALID on one bin only
``trace_full``                     a full bin while captured windows keep coming, BUSY and DONE
                                   around their edge
``trace_ctrl_busy``                a disarm in every cycle from T(0) - 1 to the first cycle after
                                   BUSY, and a re-arm that meets a window of the old run
``trace_read_arm``                 a window read in each cycle from three before to three after
                                   an arm's cycle 3
``trace_read_busy``                window reads in every cycle of a window being added
``trace_edges``                    arms and disarms around the first and last samples, and a QUBIT
                                   change one cycle before and in T(0)
``trace_reset``                    a global reset while a window is added, and reads from the first
                                   cycle out of reset
``small_trace``                    the 1 x 4 build, with a QUBIT that the build does not have
``trace_off_on``                   capture on, against ``trace_off_on_plain`` without it: the model
                                   requires identical records, triggers, converter words and beats
``trace_host_rules``               the 1 x 4 build: refused settings and disarms, BIN captures in
                                   one-bin runs, counts read in an arm's cycle 3, ignored writes and
                                   the read wait after them, TRACE_DONE through INT_ENABLE and
                                   ``irq_o``, and a run to N = 16,384
``trace_reset_flags``              the first window of a heralded reset with LRU, SHELVE and DEPLETE
                                   beside the decoder port, flushes of other groups, back-to-back
                                   mismatches across the bins, flushes at T(0) - 1, T(0),
                                   T(L - 1) - 1 and T(L - 1)
``trace_full_scale``               samples near both ends of the 18-bit range, and faults through a
                                   rotated feedline
================================== ================================================================

Depletion cases
~~~~~~~~~~~~~~~

The top-level testbench checks the readout ports with a channel model of its own. It drives
``readout_ready_i`` from the case, high in every port cycle that the case does not list as low and
random elsewhere, and compares every cycle in which ``readout_valid_o`` is high with the model's
list of depletion triggers by cycle and pulse. A trigger the model does not have, a missing one, an
unknown valid or pulse and a valid in reset all fail the case. The faults reach the records and the
sticky ERROR bits, which the testbench checks as for every other cause. Each case also states the
port cycles of its triggers as numbers worked out from E + depletion_delay, and the model checks
them before the case runs, so the cases do not only compare the design with the model.

======================== ================================================================================
case                     what it shows
======================== ================================================================================
``depl_plain``           plain measures and conditional resets with two heralds at delays 0, 1 and 255,
                         a trigger after every window of the measure, and none for measures without
                         the flag
``depl_back_to_back``    80 back-to-back windows of 4 words at delay 255 and 72 at delay 254, 64
                         triggers pending at once on one qubit, every one in its cycle
``depl_ready_low``       triggers dropped by a low ready, with cause channel in the window's own record
                         at delay 2 and in a later record or the shot error record at delay 200, resets
                         that give up on an earlier window's fault, on their first window's and on a
                         herald's, and a low ready next to the port cycle that marks nothing
``depl_halt``            a group halt and a restart with triggers pending, which cancel the later
                         triggers and let the one in the flush cycle out without a report, faults
                         reported before and in the flush cycle in the halt record, other groups
                         untouched, and a clean shot after the run
``depl_drain``           a WAIT and a stop right after a measure at delay 255 end the shot in A + 267
                         (the example of Halts and draining), a strobe held meanwhile, and a WAIT
                         after a reset that drains for its last herald trigger
``depl_lru``             the flag with the LRU flag, with both ports in E + 23, a heralded LRU reset
                         with a trigger per window, a readout fault in the LRU record's cycle, and
                         drive and readout faults in one cycle
``small_depl``           the 1 x 4 build with plain, reset and LRU measures and two dropped triggers
``illegal_causes``       MEASURE bits 13 and 14 run as flags, and reserved bits 15 and 17 still halt
======================== ================================================================================

Shelving cases
~~~~~~~~~~~~~~

Each shelving case gives the drive triggers, dropped triggers, withheld herald shelves and windows of
its qubits as cycles after the strobe, worked out from the tables of Excited-state shelving, and the
states of its records in order (``expect_shelve`` and ``expect``). The model checks these numbers
before the case runs, as for the depletion cases. The testbench then compares every trigger with the
model by cycle and pulse, every record field including the shelved bit, and the I and Q of every full
record with the double-precision model, which a window opened one cycle off would miss by far more
than 1 LSB. For example, in ``shelve_plain`` lane 0 acts at ts 20 with a lead of 30, so its shelve is
at the port in T0 + 26 and its window covers T0 + 56 to T0 + 71.

======================== ================================================================================
case                     what it shows
======================== ================================================================================
``shelve_plain``         plain shelved measures reading every physical class through three maps, with
                         leads of 1, 30 and 255, and a lane without the flag whose results are not mapped
``shelve_reset``         heralded shelved resets at retry limits 0 and 3 in one group, with shelves,
                         shelved_pi, identity triggers and windows in their cycles, the feedback
                         latency of both branches at the ports and the release within
                         E0 + (limit + 1) x R' + 32
``shelve_late``          the late rule: measures whose shelve would land inside the previous window or
                         on its last word are late and play no shelve, one cycle later the measure is
                         on time, and each window opens D after c + 5
``shelve_withhold``      on the 1 x 4 build, herald shelves withheld after a drive fault of the round's
                         trigger and after readout faults found in H(k) - 8 and H(k) - 1, a shelve
                         that plays after a fault found in H(k), and each reset giving up at its
                         herald's result
``shelve_drive``         a lane's shelve and a herald's shelve dropped by a low ready, and a lane's
                         shelve dropped for the LRU slot in its port cycle
``shelve_branch``        branches on a shelved result at its earliest deadline E + 19, which hit and
                         test the reported class, and one cycle earlier, which time out
``shelve_lru``           the LRU test on the reported class under the reset map and under a map that
                         keeps leakage, depletion at the shifted E, and all three flags in one reset
``shelve_track``         the tracker following the physical class while the records show the swapped one
``shelve_apply``         a map and pulse change applied in a shot, taken at the next shot start, and a
                         SHELVE write with a lead of 0 refused with SLVERR
``shelve_apply_window``  APPLY written in exactly a cycle in which a shelved window is open, with the
                         copy taken at the next shot start
======================== ================================================================================

The discriminator decides a shelved window through its own copy of the qubit's shelve map, taken
every cycle. The copy is exact because the active map changes only at a shot start or while the
qubit is idle. ``aq_qcu`` checks this in every top-level case with ``a_shelve_map_in_flight``. For
each qubit it counts shelved window requests against shelved decisions, clears the count on a
flush, and asserts that the map is stable while the count is not zero.

A herald's shelve never meets a lane trigger at the ports. The lane acts nothing after a MEASURE in
reset mode until the group is released, and its member arrives only after the last herald's result,
so the rule that the engine's shelve wins is left to the engine unit test. The rule that a lane's
trigger loses to an engine trigger is shown with the LRU slot in ``shelve_drive``.

Random cases
~~~~~~~~~~~~

``dv/model/aq_random.py`` writes a case from a seed. The features that came after release 1.0 draw
from random streams of their own, seeded from the seed and the feature's name, so a new feature
leaves the draws of the earlier ones as they were wherever its own choices do not move a timestamp or
a shot's length. ``--features`` lists what a case holds, and ``--tracking``, ``--depletion``,
``--shelving``, ``--short``, ``--trace`` and ``--halts`` run the model on it and count what the
feature did.
``make sweep-random`` runs many seeds (1000 to 1199 unless SWEEP_SEEDS names others) in Verilator
alone and writes one line per seed with its result and the model's count of its shelving events.

Depletion is drawn in most cases. About 60% of the qubits get a delay and a pulse, and about half of
their plain measures and 60% of their resets carry the flag. The delays are drawn as follows:

========== ====== ==================================================================
delay      share  what it gives
========== ====== ==================================================================
0          15%    the trigger in the port cycle of the window's last word
1          10%    the trigger in the cycle after it
2 to 12    20%    a fault report that the window's own record carries
255        20%    the longest delay, where the triggers of many windows are pending
0 to 255   35%    any delay, most of them past the window's record
========== ====== ==================================================================

A lane with the flag drains until the fault report of its last trigger, so the generator adds the
delay to the time a shot takes. About one case in three ends a shot of one qubit with a burst of
back-to-back 4-word windows at a long delay, and half of those bursts have 64 to 70 windows at a delay
of 255, which keeps DEPLETION_PENDING triggers pending at once. The bursts are placed as the short
windows described below. A restart that the generator draws moves, in 60% of the
cases, into a span in which a trigger of its group is pending. An illegal word that halts a group
follows a measure with the flag just as often where the delay is 24 or more, so that the halt comes
after the window's last word and before its port cycle.

The readout ready of a case with depletion is high throughout in 40% of the cases. In 30% it is low
on a random share of the cycles, which the testbench keeps out of every port cycle, and in up to
three spans of 2 to 40 cycles per shot, which can meet a trigger. In the other 30% a quarter of the
triggers of windows on the strobe's time meet a low ready in their port cycle, and one in three of
those lows sits in the cycle before or after instead, where it marks nothing.

Shelving is drawn in 70% of the cases. Half of the qubits then get shelving settings: two pulses that
neither their engine nor their lookups play, and the reset map in 35% of them or four classes drawn
freely otherwise. About 40% of their plain measures and half of their resets carry the flag, but never
the lead measure of a planned feedforward round, whose deadline would move. A shelved window counts
as one longer by the lead wherever the generator places what follows it, so branches, loops and
barriers stay on time. Of the shelves on the strobe's time, 15% meet a low ready in their port cycle.
The leads are drawn as follows:

========== ====== ==================================================================
lead       share  what it gives
========== ====== ==================================================================
1          30%    SHELVE_LEAD_MIN, the window right after the shelve
2 to 16    40%    a short lead
255        10%    the longest lead
1 to 255   20%    any lead
========== ====== ==================================================================

Windows of 4 and 5 words are placed apart from the other lanes of their feedline. The model's tones
of one feedline are orthogonal over every multiple of 32 samples, so a window of 8 words or more
sees little of another qubit's window that overlaps it, but one of 16 or 20 samples can be moved
across a boundary. The generator therefore writes every lane's shot first and then adds the short
windows at its end. It takes the last word that any other lane of the feedline can still sample in
the shot, counting herald rounds up to the retry limit, and opens the short windows 16 cycles after
it, one lane after the other. A segment after a barrier or a reset can begin earlier than planned,
by the difference between its group's latest and earliest release, and the short windows start
that much later. Strobes that lanes hold would let one lane run behind the others, so a shot with
short windows keeps its strobe, an early strobe comes only after the short windows of the shot
before, and a lost strobe is drawn only where no shot from its own on has short windows. A group
that an illegal word halts runs its programs again from the second strobe after the halt, out of
step with the others, so its lanes draw no short windows and the other lanes keep theirs clear of
what it runs.

Half of the cases draw one to three short pairs from a stream of their own. A pair is an LRU measure
of 4 to 24 words, with two more before it in 30% of the pairs, and a window of 4 or 5 words that
starts 0 to 3 cycles after it and carries the LRU flag in a quarter of the pairs. A plain window
that ends at most 5 cycles after the LRU window has its record deferred behind the LRU record, as in
``lru_back_to_back``. ``--short`` runs the model and counts the short windows, the deferred plain
records, the short windows that another window of their feedline overlaps (there must be none) and
the decisions of the qubit with mixed outcomes by class.

One qubit may read ambiguous throughout (about one case in three), and another one in 40% of the
cases reads every class. Its three boundaries pass through the origin, so a window is decided by
the direction of its result whatever its length, and their votes cut the plane into six sectors of
60 degrees. In turn these read
excited, ambiguous, ground, leakage, ambiguous and excited. Each boundary is normal to the
integrated centre of one point, as follows:

========== ============================ ===========================================
boundary   vote                         normal to
========== ============================ ===========================================
0          excited over ground          the leakage centre, negated
1          leakage over excited         the ground centre
2          leakage over ground          the ambiguous centre
========== ============================ ===========================================

The points are sent at 0, 210, 60 and 120 degrees for ground, excited, leakage and ambiguous. Ground,
leakage and ambiguous sit 30 degrees from their nearest boundary, and they are sent at an amplitude
of 212 rather than 150, which gives them the margin of a point at 150 that is 45 degrees from its
boundaries, as every other qubit's points are. The excited point lies on boundary 2, whose vote
does not change its class, and 60 degrees from the other two.

The decoder port draws from a stream of its own, so the earlier draws of a seed stay as they were.
The port is enabled in 90% of the cases. Every qubit is in the mask with a chance of 80%, or all of
them in 30% of the cases, and each herald bit is set with a chance of 50%. TREADY is high throughout
in 40% of the cases, high on a random share of 5% to 90% of the cycles in 30%, and in the other 30% it
is low in one to three spans of 20 to 400 cycles, placed after a shot's strobe, and high or random
elsewhere.

Trace averaging is drawn in 65% of the cases, last of all and from a stream of its own, so a seed
without it keeps its case and one with it differs only in its flags, its trace accesses and the
overranges aimed at its windows. Every measure of every lane carries CAPTURE with a chance of 50%, and
40% of those also carry BIN, on plain measures and conditional resets alike and with whatever LRU,
SHELVE and DEPLETE flags the measure has. Neither the flags nor the unit change any other path, so
the generator runs the model on the flagged case and takes the tap cycles of the flagged windows from
it. One to four runs follow, each of them armed ahead of one of the next few windows of its qubit. A
run selects the qubit with the most flagged windows, or in 20% of the runs any qubit with flagged
windows. Where a halt or restart stops a flagged window as it is being added, 60% of the runs aim at
that window instead, which sets INVALID. The settings of a run are drawn as follows:

================ ===================================================================================
field            draw
================ ===================================================================================
N                1 to 4 in 70% of the runs, otherwise 5 to 60 or 16,384
TWO_BINS         half of the runs
skip mask        the reset value (25%), the reset value with the state cause (15%), none (30%) or
                 any of the seven causes (30%)
================ ===================================================================================

In 15% of the runs the arm follows a write that the unit refuses (N of 0 or above 16,384, or a qubit
that the build lacks). In 20% a second arm follows it and finds the unit armed, and in another 15% a
window read follows, which the armed unit refuses. A run ends about N windows per bin after its arm,
or at any free time, with its count reads, a disarm in 80% of the runs and one to four window reads
of the sums. The model then runs again with these accesses and gives the windows that each run
captures. Up to three of them per run get one to three probes (status, count and window reads, a
second arm or a disarm) timed from T(0) - 1 to the end of BUSY, so that some are refused while BUSY
is high, and in a third of the runs an overrange falls in one of them, which makes it tainted. Every
trace access is timed, 10 cycles apart within a cluster and clear of the other timed accesses, and
the model gives every response and read value. At the end of the case the testbench reads every
trace register and each defined entry of both bins. ``--trace`` counts the flagged windows by
outcome, the tainted and INVALID windows, the DONE edges, the arms and disarms with the reason of
each refusal, and the reads of the registers and of the sums.

A MEASURE word that the generator halts for a reserved bit draws that bit as it always did, from
bits 13 to 20, and moves a bit of 13 to 16 up by four. Bits 15 and 16 are now CAPTURE and BIN, so
every such word halts on a bit of 17 to 20, and the seeds keep their later draws.

A fifth of the cases that can hold it draw a second halt, from a stream of their own. A group of two
or more qubits gets an illegal word if the case has none, and a second member gets one of its own
1 cycle after the first (sometimes 0 or 2). The restart command is timed so that it reaches the
group in h - 1, h or h + 1 of the first halt h, and GROUP_STATUS and GROUP_HALTED reads follow it,
whose values the model gives from the cycles in which each group's status changes. A read that may
sample in the cycle of a change is not drawn. Both words are then patched and the group runs again.
``--halts`` counts a case's second halts by the gap, the restart's cycle and the outcome.

Mutants
~~~~~~~

The mutant table in ``dv/mutants`` checks that the tests catch one-line faults of the RTL. Each row is
one fault, run against the test named in the row, and the notes of the table (Mutants, sections Drawing
the table and Results) give the rules of the draws and of the results. The table holds 110 rows from
eleven draws. The first two (M01 to M50, two rows left the table) were drawn from release 1.0. The third
(M51 to M60) was drawn from the lines that the leakage-reduction pulses changed: nine from the reset
engine's in-flight list and record modules and one from the record format, which held the only changed
datapath line. The fourth (M61 to M70) was drawn from the lines that syndrome feedforward changed, five
control lines and five datapath lines. The fifth to seventh followed centroid tracking and the
depletion triggers, the eighth draw with two later ones (M93 to M101 and M113 to M118) excited-state
shelving, and the ninth (M103 to M112) the decoder port.

The rows of the third draw ran against the new RTL with these results:

=== ========================================== ============================= ==========
row fault                                      test                          result
=== ========================================== ============================= ==========
M51 list pointers never advance                ``test-top-back_to_back-sim`` killed
M52 list never pops                            ``test-top-cond_reset-sim``   killed
M53 read pointer reset to 7                    ``test-top-cond_reset-sim``   killed
M54 write slot stuck at 0                      ``test-top-cond_reset-sim``   killed
M55 due copy loaded off its cycle              proof                         equivalent
M56 due window copied as 0                     ``test-top-cond_reset-sim``   killed
M57 records lost outside a restart             ``test-top-cond_reset-sim``   killed
M58 every record counted as discarded          ``test-top-cond_reset-sim``   killed
M59 no halt cause event                        ``test-top-group_halt-sim``   killed
M60 I, Q and LRU count of the second beat zero ``test-stream-sim``           killed
=== ========================================== ============================= ==========

M51 and M59 survived the tests they were drawn with, because ``cond_reset`` never has two windows in
flight and never halts, and their rows now name the stronger tests that catch them. M55 loads the due
copy of the in-flight list in every cycle except the one before the pop, instead of in that cycle
only. The engine reads the copy only with the pop, and the head of the list does not change in the
cycle before it, because windows are due at least MIN_WINDOW apart and an entry and its timestamp
are written long before the window is due. A k-induction proof (``make mutants-fv-M55``) keeps the
fault's copy beside the list, with the engine's issue spacing and cycle count, and shows that both
copies agree at every pop. The same harness with the fault of M56 fails, as it must. None of the new
rows is waived.

The rows of the fourth draw ran against the RTL with syndrome feedforward:

=== ================================================ ================================ ==========
row fault                                            test                             result
=== ================================================ ================================ ==========
M61 drive channel not busy in a play's request cycle ``test-engine-sim``              killed
M62 lane trigger select inverted                     ``test-top-drive_not_ready-sim`` killed
M63 ADVANCE of one source leaves its base            ``test-lane-sim``                killed
M64 lookup presented in a halt's cycle               ``test-lane-sim``                killed
M65 no read wait for an FF_CTRL or window write      ``test-regs-sim``                killed
M66 mask bits below a source miscounted              ``test-feedforward-sim``         killed
M67 no syndrome bit has a source                     ``test-feedforward-sim``         killed
M68 every host access writes the entry RAM           ``test-feedforward-sim``         killed
M69 every lookup of an enabled table hits            ``test-feedforward-sim``         killed
M70 adc mark never set                               ``test-feedforward-sim``         killed
=== ================================================ ================================ ==========

M61 survived its top case ``drive_not_ready``, and no top case can see it. The lane reads the drive
channel's busy only to finish a drain, where it has acted nothing in the cycle before, and to report
idle, which a running lane does not. So it never reads busy in the cycle in which a play request
arrives, the only cycle that the fault changes. The engine test checks the channel's busy from the
play request through the fault report and catches it, and the row names that test. None of the new
rows is waived. The earlier rows were not run again on this state.

The rows of the first two draws were run again on the new RTL against their own tests. 44 were killed
and the 4 that are proved equivalent survived, as before. M03 no longer finds its line, because the
engine's busy output now also covers the records that wait for an LRU slot, and by the rules of the
table it leaves the table. Of the other 58 rows, 53 are killed and 5 proved equivalent, and none is
waived.

The rows of the shelving draws that are still in the table ran against the RTL with shelving:

==== ====================================================== ============================= ======
row  fault                                                  test                          result
==== ====================================================== ============================= ======
M93  shot causes for the decoder port stuck at zero         ``test-engine-sim``           killed
M94  a deferred window issued as an empty window            ``test-engine-sim``           killed
M97  the herald view of the decoder port not marked herald  ``test-engine-sim``           killed
M100 the shelved bit of a record stuck at zero              ``test-stream-sim``           killed
M101 the tracker's class match inverted                     ``test-tracker-sim``          killed
M113 every lane window tagged with index 0                  ``test-engine-sim``           killed
M114 a deferred window stored as zero                       ``test-engine-sim``           killed
M115 the shelve map read as zero in the discriminator       ``test-accuracy-sim``         killed
M116 the map applied to the windows without the flag        ``test-accuracy-sim``         killed
M117 a readout fault in H(k) - 1 does not cancel the shelve ``test-engine-sim``           killed
M118 the top's wiring of the shelve map tied to zero        ``test-top-shelve_plain-sim`` killed
==== ====================================================== ============================= ======

M118 survived ``plain_all``, the case that the draw names for the top, because that case sets no
SHELVE flag and the map is wired only in ``aq_qcu``. Its row now names ``shelve_plain``, which measures
shelved windows under maps other than the reset map and catches it. None of these rows is waived.

The rows of the trace averaging draw ran against the RTL of the feature, each against the test it
was drawn with:

==== ====================================================== ============================= ======
row  fault                                                  test                          result
==== ====================================================== ============================= ======
M119 a disarm writes every field, other writes only ARM     ``test-regs-sim``             killed
M120 a TRACE_CTRL write sets QUBIT to 0                     ``test-regs-sim``             killed
M121 the tap loads only in cycles without an input          ``test-trace-sim``            killed
M122 the entry counter steps only outside window samples    ``test-trace-sim``            killed
M123 BUSY stuck low in the status                           ``test-trace-sim``            killed
M124 the collecting group loads only without a sample       ``test-trace-sim``            killed
M125 a group's word and fresh flag load in every cycle but  ``test-trace-sim``            killed
     that of its first sample
M126 reset sets the add stage instead of clearing it        ``test-trace-sim``            killed
M127 a closed group loads in every cycle but its closing    ``test-trace-sim``            killed
     one
M128 every closing group adds to zero, not only a fresh one ``test-trace-sim``            killed
==== ====================================================== ============================= ======

None of the ten rows is waived. M122, M125 and M126 fail the unit's own assertions, the two register
rows the register test's read-back of TRACE_CTRL, and the others the unit test's checks of BUSY and of
window reads against its reference.

The group controller's late latch of a halt's cause, lane and PC has one row of its own, drawn from
the lines changed with the rule that a halt request wins over the restart of a halted group:

==== ====================================================== ==================================== ======
row  fault                                                  test                                 result
==== ====================================================== ==================================== ======
M129 the latch takes every halt event, also one of a group  ``test-top-restart_second_halt-sim`` killed
     already halted
==== ====================================================== ==================================== ======

M129 survived ``group_barrier``, which never halts a group, and every older halt and restart case,
because none of them has a member request its halt after its group has halted.

Deliberate simulation test bugs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Some faults slip past every case although the specification rules them out at the ports. For each
such fault we write a case that shows it, and keep the fault as a deliberate test bug in
``dv/bugs/table.tsv``, applied only to a copy of the RTL. ``make test-bugs`` runs every row's case on
an unchanged copy, which must pass, and on the copy with the fault, which must fail by the testbench's
own checks. A build error or a wall-clock time-out fails the target. The first row removes the
shot comparison of a feedforward lookup, which only ``ff_shot_behind`` catches, because a source's
entry is cleared when its lane takes the next strobe. In that case the target group is a shot behind
its source, and the source has already written its next shot's result under the same measure index
when the target looks it up. The second row copies a qubit's configuration as soon as APPLY is
written, so the shelve map can change while a shelved window is in flight. ``shelve_apply_window``
catches it, both by the model's records and by ``a_shelve_map_in_flight`` (see Shelving cases). The third
row compares only bits 7:0 of the shot in a feedforward lookup. ``ff_shot_high`` catches it: a source
keeps its entry of shot 3 while the target looks it up in every shot up to 8,199, so the shots 259,
515 and so on to 8,195 differ from it only in bits 8 to 13.

The fourth and fifth rows concern GROUP_STATUS around a restart. In the fourth, the late latch of a
halt's cause, lane and PC wins over a restart command in the halt cycle, so the status of a halt that
the restart cleared comes back. ``restart_halt_cycle`` and ``small_restart_halt_cycle`` catch it. In
the fifth, a restart command re-arms the latch of a group that is already halted, so a second
member's halt request in the halt cycle, which wins over that restart, replaces the first halt's
status from h + 2. ``restart_second_halt`` and ``small_restart_second_halt`` catch it, by the model's
GROUP_STATUS reads and by ``a_status_kept``.

Netlist runs
~~~~~~~~~~~~

``make test-netlist`` runs nine small cases of the 1 x 4 build (``small_plain``, ``small_branch``,
``small_cond_reset``, ``small_barrier``, ``small_halt``, ``small_dec``, ``shelve_withhold``,
``small_trace`` and ``small_restart_second_halt``) on the routed netlist, with the ASAP7 cell
models without timing and our own models of the RAM macros. Each case runs twice, once with every
register and RAM word starting unknown (X) and once with the whole netlist starting at random two-state
values. In both runs ``rst_ni`` falls at 0.5 ns, before the first clock edge. The testbench compares the
records and triggers with the model exactly, as it does for the RTL, so a control register that is not
reset, or a result that depends on a start value, shows up as a mismatch where these cases reach it. On a
netlist the testbench also requires every AXI4 and AXI4-Lite valid and ready, ``drive_valid_o``,
``readout_valid_o`` and ``irq_o`` to be known in every cycle from the first cycle out of reset on. The
check that the ports stay quiet in reset is the same as for the RTL.

The netlist is read from ``NETLIST``, which defaults to the router's result for the 1 x 4 build, and the
target fails when it is missing. Before the layout exists, ``make synth-netlist`` writes a synthesized
1 x 4 netlist, which is run with ``make test-netlist NETLIST=build/netlist/synth/aq_qcu.v``.
