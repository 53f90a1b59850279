Feedback, conditional reset and groups
--------------------------------------

Every qubit has a reset engine that runs all measurements of its qubit. It requests the windows, checks
that each result comes back on time, runs the conditional reset and builds every record of the qubit. The
results of all qubits also go to a feedback network, where any lane can read the latest result of any
qubit for a branch. Lanes and engines of one group meet at barriers, and a group halts as a whole. The
drive channels put the plays of the lanes and the triggers of the engines on the drive ports.

Measurement tags
~~~~~~~~~~~~~~~~

Every window carries a 14-bit tag from its request to its result:

========= ====== ===============================================================
field     bits   meaning
========= ====== ===============================================================
shelved   1      1 for a window of a shelved measure (see Excited-state shelving)
herald    1      1 for a herald window of a conditional reset, 0 otherwise
shot      4      bits 3:0 of the shot number latched at the shot's start
index     8      the measure's count within the shot, from the lane, which stops
                 at 255 (``MEAS_INDEX_NONE``)
========= ====== ===============================================================

A herald window carries the shot and index of the reset measure it belongs to. The 4 shot bits only serve
the engine's check that a result belongs to its window. The feedback network compares whole shot
numbers.

Feedback network
~~~~~~~~~~~~~~~~

A discriminator result enters the feedback network in cycle E0 + 16 and passes three register stages
(FEEDBACK_DEPTH), so it arrives in cycle E0 + 19. In its arrival cycle every result, herald or not, is
handed to its own reset engine. A result with herald 0 also replaces the table entry of its source at the
end of the arrival cycle. Herald results never enter the table, so a branch always sees a measure that a
lane requested. Every lane sees the same table, which holds one entry per source:

=========== ====== ==============================================================================
field       bits   value
=========== ====== ==============================================================================
valid       1      set by a result, cleared by a flush of the source and when its lane takes a
                   shot strobe or stops
state       2      the result's state
adc_fault   1      the result's ADC fault flag
shot        32     the source lane's whole shot number in the arrival cycle
index       8      the result's measure index
=========== ====== ==============================================================================

The shot is taken from the source lane's shot register, not from the tag. This is exact because a lane
never changes its shot while a result of its own is in flight, and a flush empties the entry.

Each lane has one capture port. A request in cycle c names a source, the branching lane's whole shot
number and an 8-bit index, and it is compared with the source's entry as it is in cycle c, which holds
arrivals up to cycle c - 1. The answer comes in cycle c + 1:

=========== ===================================================================================
field       value
=========== ===================================================================================
hit         entry valid, entry shot and index equal to the request's, and the index not 255
state       the entry's state when hit is set, otherwise 0 (ground)
adc_fault   the entry's ADC fault flag when hit is set, otherwise 0
=========== ===================================================================================

A branch that acts in cycle A asks in A + 1, so A is its deadline. A result that arrives in A is taken,
and one that arrives in A + 1 is a timeout. For example, with a result entering the network in cycle 97:

=========================================== ======== =========
request                                     cycle    answer
=========================================== ======== =========
result arrives                              100
branch with deadline 100 asks               101      hit
branch with deadline 99 asks                100      miss
=========================================== ======== =========

Only the latest result of a source is kept. If a source is measured twice in a shot, a branch on the
first measure misses once the second one has arrived, and a branch on the second measure hits. A result
stays in the table until the next result of its source, a flush, or the next shot strobe or stop of the
source's lane, however long ago it arrived.

The entry of source s is cleared when lane s takes a shot strobe or stops. The entry is empty from the
next cycle, so a request in the cycle of the take or the stop still sees it and a later one misses.
A lane takes a strobe or stops only once its own measures have drained, so no result of the source is
in flight at that moment. A consumer in another group that still works on the source's old shot
therefore times out instead of deciding on a result that the source has left behind. For example,
lane 4 measures qubit 4 with index 0 in shot 9, the result arrives in cycle 300 and lane 4 takes the
strobe of shot 10 in cycle 340. A branch of a lane of another group, still in shot 9, that asks for
(4, index 0) in 340 hits, and one that asks in 341 misses and times out.

A loop that measures and branches in every pass names a new index in each pass with ADVANCE (see
Measure bases). Say qubit 0 measures with index 0 in pass 1 and with index 1 in pass 2 of shot 7. If the
result of pass 2 arrives one cycle after the deadline of its branch, the branch asks for (7, 1) while the
entry still holds (7, 0) from pass 1, so it misses and times out. It never decides on the result of
pass 1.

The whole shot number also keeps old results out of later shots when the groups drift apart. Qubit 2
measures with index 0 in shot 0x105, and its group then loses strobes and stays in that shot while a
lane of another group runs on to shot 0x205 and branches on (2, index 0). The entry still holds the
result of shot 0x105. The two numbers agree in their low 8 bits, but the entry does not match, so the
branch times out.

Measurement control
~~~~~~~~~~~~~~~~~~~

A lane hands a measure to its engine with ``meas_valid`` and the request (length, mode, the LRU, SHELVE
and DEPLETE flags and index), and
holds it until ``meas_ready`` is high. ``meas_ready`` is a register. It is high in cycle c when a request
presented in c is accepted and can open its window on time, which needs all of the following:

* the window would start at port cycle c + 5, after the port cycle of the last word of the engine's
  previous window,
* fewer than MEAS_INFLIGHT (8) windows are in flight,
* no conditional reset is in progress,
* the engine is not halted.

A request of length L accepted in cycle c gives this schedule:

============================= ======================
event                         cycle
============================= ======================
window request (win_req)      c + 1
first word at the port        c + 5 (the timestamp)
last word E0                  c + L + 4
result at the engine          E0 + 19
measure record                E0 + 20
============================= ======================

So a measure of length L accepted in cycle c lets the next one in at cycle c + L at the earliest, and its
window starts right after the previous one. Results come back in order. Each must arrive exactly in its
due cycle E0 + 19 and carry the tag of its window. A window whose result is missing in that cycle (after
a flush, for example) is closed with a timeout cause.

The engine's ``busy`` output is high while any window is in flight (requested, open or awaiting its result)
and while a conditional reset is in progress. It is low in the cycle its last measure or reset record
appears, so a lane that waits for it at a WAIT or stop knows that all of them have been handed on.

Conditional reset
~~~~~~~~~~~~~~~~~

A measure with mode MEAS_RESET starts a conditional reset. Its window runs like any other, and the engine
decides on its result in two register stages. The trigger request is raised exactly in cycle E0 + 21 and
reaches the drive port in E0 + 23 (FEEDBACK_LATENCY), for both branches and every qubit:

============================= ================= =========================================
first result                  trigger           outcome
============================= ================= =========================================
ground                        identity_pulse    success, or herald when heralding is on
excited                       pi_pulse          success, or herald when heralding is on
leakage or ambiguous          none              gives up (cause state)
ADC fault                     none              gives up (cause adc)
missing                       none              gives up (cause timeout)
============================= ================= =========================================

The trigger has phase_reset 0. With heralding off there is exactly one round:

============================= ======================
event                         cycle
============================= ======================
result at the engine          E0 + 19
trigger request (trig_valid)  E0 + 21
trigger at the drive port     E0 + 23
drive fault report            E0 + 24
member arrives                E0 + 21
reset record                  E0 + 25
============================= ======================

The member arrives at its barrier ENGINE_LATENCY (2) cycles after the last result the reset uses, whether
it succeeded or gave up. ``arrive`` then stays high until ``release``. The reset record waits until the
fault report of the last trigger is in, so a trigger that met a low drive ready shows in that record as
cause channel.

No other measure is accepted while a reset is in progress, which lasts from its acceptance until its
record. Measures accepted before it finish first because results come back in order.

Heralding and retries
~~~~~~~~~~~~~~~~~~~~~

Heralding measures the qubit again after each trigger and retries while it still reads excited. It is set
per qubit:

================= ===================================================================
field             meaning
================= ===================================================================
herald_enable     herald after every trigger
retry_limit       extra rounds allowed, 0 to 7 (so 1 to 8 rounds)
pulse_slot (P)    cycles reserved for the pulse after the trigger's port cycle
settle (S)        cycles between the pulse slot and the herald window
herald_length (W) length of the herald window, 4 to 1,024
================= ===================================================================

P + S must be at least 1, and a sum of 0 is taken as 1. Let E(0) be the E0 of the first window. Round k
(k = 1, 2, ...) has its trigger at the drive port in E(k-1) + 23, and its herald window ends at
E(k) = E(k-1) + R with R = FEEDBACK_LATENCY + P + S + W. The herald window's request is therefore raised in
E(k) - W - 3, and its first word is at the port in E(k-1) + 24 + P + S. The herald result arrives in
E(k) + 19 and decides the round:

================================== ==============================================================
herald result                      outcome
================================== ==============================================================
ground                             success
excited, fewer than limit+1 rounds retry, pi_pulse at the port in E(k) + 23
excited, limit+1 rounds done       gives up (cause exhausted)
leakage or ambiguous               gives up (cause state)
ADC fault or missing               gives up (cause adc or timeout)
================================== ==============================================================

A herald that does not read ground on time and without an ADC fault counts as a failed herald.

For example, with P = 10, S = 5, W = 6 and E(0) = 1000, R is 44. The first trigger is requested in 1021
and reaches the port in 1023. The herald window is requested in 1035 and covers port cycles 1039 to 1044.
Its result arrives in 1063. If it reads excited and a round is left, the second trigger is requested in
1065 and reaches the port in 1067, and the second herald window ends at 1088.

With a limit of 0 and heralding on, an excited first herald already gives up with exhausted.

A shot error found while the reset is in progress ends the retries. Shot errors are the causes adc,
timeout, channel and late, whether the engine found them or the lane strobed them. State is not one, since
a result of the reset that reads leakage or ambiguous gives up by itself, and a lane's state strobe only
marks the records. The reset is in progress from the cycle it is accepted, so a shot error in the
acceptance cycle counts, and so does the fault of a plain measure whose result comes during the reset.
The engine acts on the shot error at the next result the reset waits for, including that result's own
cycle. It sends no further trigger there and gives up with that cause, but not with exhausted. A drive
fault of round k's trigger comes in E(k-1) + 24, after that round's herald window has been scheduled, so
the herald window is still measured and the member gives up at its result in E(k) + 19, even if it reads
ground. With heralding off a drive fault only marks the record, since no trigger follows anyway.

Whatever the outcome, with E_last the last word of the last window the reset used, the member arrives in
E_last + 21 and the reset record appears in E_last + 25. ``busy`` drops in E_last + 25, so a reset that
gives up delays neither the rest of the shot nor the next one. The error paths are:

============================================= ================ ================ ==================
event                                         found in         gives up in      cause
============================================= ================ ================ ==================
first result missing                          E0 + 19          E0 + 19          timeout
first result with an ADC fault                E0 + 19          E0 + 19          adc
first result leakage or ambiguous             E0 + 19          E0 + 19          state
herald k missing                              E(k) + 19        E(k) + 19        timeout
herald k with an ADC fault (any sample)       E(k) + 19        E(k) + 19        adc
herald k leakage or ambiguous                 E(k) + 19        E(k) + 19        state
drive not ready for round k's trigger         E(k-1) + 24      E(k) + 19 (1)    channel
readout not ready for the depletion trigger   E(k) + d + 1     next result (2)  channel
of window k (first or herald, delay d)
lane strobe late, timeout or adc              its cycle        next result      the strobe's
herald k = limit + 1 excited                  E(k) + 19        E(k) + 19        exhausted
============================================= ================ ================ ==================

(1) With heralding off the reset does not give up, and the fault only marks its record.

(2) The first result the reset waits for in or after E(k) + d + 1. For the first window (k = 0) and a
delay of 18 or less that is the first result itself, so the reset gives up with attempts 0 and sends no
trigger. With a longer delay the round's trigger has gone out and the reset gives up at the next herald
result, and with no result left the fault only marks the record. See Resonator depletion.

A reset that gives up at its first result sends no trigger and has attempts 0. Every reset that gives up
has discard set in its record.

Leakage-reduction pulses
~~~~~~~~~~~~~~~~~~~~~~~~

A qubit that leaks out of the computational subspace can be returned to it by a leakage-reduction pulse
(LRU), whose pulse ID is the qubit's ``lru_pulse``. A MEASURE with the LRU flag asks the engine to play
it on a leakage result, in both modes. The engine takes the result from its own tap of the feedback
network, as it does for heralds, so the lane's capture port stays free for the lane's own branches. The
trigger reaches the drive port at the same fixed latency as a conditional trigger, E + FEEDBACK_LATENCY,
where E is the port cycle of the last word of the window whose result decides it. The lru pulse must fit
into the pulse slot P of a round. This is software's duty, and the hardware does not stretch a round for
it.

Leakage stays an error. A result reading leakage still marks the shot with cause state, sets leakage seen
in a reset record and counts in the LEAKAGE counter, and its record has discard set. The LRU pulse only
returns the qubit to the computational subspace for the rest of the shot.

**Plain measure.** A plain measure with the LRU flag triggers in every case, so its slot is visible at
the port whatever the outcome:

============================================ ==================
result due in E + 19                         trigger
============================================ ==================
leakage (with or without an ADC fault)       ``lru_pulse``
ground, excited or ambiguous                 ``identity_pulse``
missing                                      ``identity_pulse``
============================================ ==================

The lane does not wait for the slot. The slot is a fixed-latency path from the result to the trigger
beside the retry state machine, so a later measure of the lane, a conditional reset among them, can be
accepted while earlier slots are pending. With back-to-back 4-sample windows up to six slots are pending
at once. The record of the measure waits for the drive channel's report on the trigger, so its causes and
its LRU count are final:

============================= ======================
event                         cycle
============================= ======================
result at the engine          E + 19
trigger request (trig_valid)  E + 21
trigger at the drive port     E + 23
drive fault or played report  E + 24
measure record                E + 25
============================= ======================

The record's LRU count is 1 when the lru pulse was taken at the port (``drive_ready_i`` high) and 0
otherwise. A lane's WAIT and stop drain until the record has appeared, because ``busy`` stays high until
then.

A plain measure without the flag keeps its record in E + 20. Records of one engine appear in the order
of their windows, so a record due in E + 20 while the record of an earlier LRU measure has not yet
appeared is deferred to the cycle after that record. This happens only when the windows are less than
six cycles apart, and it defers one record at most. For example, with 4-sample windows ending in 100
(LRU) and 104 (no LRU), the first record appears in 125 and the second, due in 124, in 126.

**Conditional reset.** With the LRU flag a leakage decision no longer ends the attempts. The round plays
``lru_pulse`` in place of ``pi_pulse`` and goes on to its herald, and a leakage herald retries with
``lru_pulse`` while rounds remain. Rounds keep their length R, so the group completion bound is the same.
The tables of the conditional reset change as follows, and every other row stays:

================================== ====================== ============================================
result                             trigger                outcome
================================== ====================== ============================================
first result leakage               ``lru_pulse``          herald when heralding is on, else success
herald leakage, rounds left        ``lru_pulse``          retry, trigger at the port in E(k) + 23
herald leakage, limit+1 rounds     none                   gives up (cause exhausted)
done
ambiguous (first or herald)        none                   gives up (cause state)
================================== ====================== ============================================

Each of these leakage results also marks cause state, so the record has discard set even when a later
herald reads ground. A result with an ADC fault gives up with cause adc as before, whatever its state,
and so plays no lru pulse. A leakage herald is a failed herald and counts in HERALD_FAIL, and every lru
trigger counts in ATTEMPTS like any conditional trigger. Without the LRU flag nothing changes: leakage
ends the attempts with cause state. The reset record's LRU count is the number of its lru pulses taken
at the port, 0 to 8.

For example, with heralding on, a limit of 1 and E(0) = 1000, R = 44: a first result of leakage in 1019
sends lru to the port in 1023. The herald ends in 1044 and reads leakage in 1063, so a round is left and
lru goes to the port in 1067. The second herald ends in 1088 and reads ground in 1107. The member
arrives in 1109 and the record appears in 1113 with attempts 2, LRU count 2, herald state ground,
leakage seen, cause state and discard. Had the second herald read leakage, the member would give up with
exhausted in 1107.

**Meeting triggers.** An engine trigger and a lane trigger can be due at the drive port in the same
cycle, for example a PLAY that lands in a plain measure's LRU slot. The engine's trigger goes out, the
lane's is dropped, and the shot is marked with cause channel, as for a channel that is not ready (see
Drive channels). Inside the engine a conditional trigger would win over a plain measure's slot. Both
follow their own window's result by the same two cycles, and the windows of one qubit end in different
cycles, so the two never meet in practice. The engine asserts that they don't.

Records
~~~~~~~

The engine builds four kinds of records, each a one-cycle strobe of ``record_valid`` with a descriptor.
The result stream takes it unconditionally, and the engine emits at most one per cycle.

================ ===========================================================================
kind             emitted
================ ===========================================================================
REC_MEASURE      in E0 + 20 for every plain measure, also when its result is missing, in E0 + 25
                 with the LRU flag, one cycle later when deferred (see Leakage-reduction pulses)
REC_RESET        in E_last + 25 for every conditional reset
REC_SHOT_ERROR   in the cycle after shot_end, if the shot has causes no record carried yet
REC_HALT         in the cycle after halt, once per halt
================ ===========================================================================

The descriptor fields are:

============== =============== ============== ============== ==============
field          REC_MEASURE     REC_RESET      REC_SHOT_ERROR REC_HALT
============== =============== ============== ============== ==============
qubit          own qubit       own qubit      own qubit      own qubit
shot           shot number     shot number    shot number    shot number
timestamp      first word      first word     now            now
state          result          first result   0              0
i, q           result          first result   0              0
attempts       0               triggers sent  0              0
heralded       0               note 1         0              0
herald_state   0               note 2         0              0
leakage_seen   0               note 3         0              0
lru_count      note 6          note 6         0              0
causes         accumulated     accumulated    not reported   not reported, halt
discard        note 4          note 5         1              1
============== =============== ============== ============== ==============

1. Set when at least one herald window was requested.
2. The state of the last herald result that arrived, ground when none did (always with heralding off).
3. Set when any result of the reset read leakage or ambiguous.
4. Set when any cause is set.
5. Set when the reset gave up or any cause is set.
6. The lru pulses of the measure taken at the drive port, 0 without the LRU flag.

The shot number is the lane's 32-bit ``shot`` latched at the shot's start, which is 0 between a run or a
restart and the first shot start. The timestamp of a measure or reset is the port cycle of its first
window's first word. The timestamp of a shot error or halt record is the cycle count in the cycle of
shot_end or halt. A missing result is reported as state ground with I and Q
of 0. With heralding off a reset record has heralded 0, herald_state ground and attempts 1, or attempts 0
when it gave up before any trigger.

Causes
~~~~~~

Each engine keeps the causes of the current shot:

========= ================================================================================
cause     set by
========= ================================================================================
adc       a result with an ADC fault, or the lane's adc strobe (a branch hit such a result)
timeout   a missing result (window or herald), or the lane's branch timeout strobe
state     a result reading leakage or ambiguous, or the lane's state strobe (a branch hit
          such a result)
channel   a fault report of the qubit's drive channel (from a play or a trigger) or of its
          readout channel (a depletion trigger, see Resonator depletion)
late      the lane's late strobe
halt      only in a halt record
exhausted a conditional reset that ran out of rounds (see Heralding and retries)
========= ================================================================================

The start of a shot clears the accumulator and the set of reported causes. So do a restart and the end of
a shot, once its shot error record has taken what was left, because a run after a stop starts the lane
without a shot start. Every record carries the causes accumulated so far, including those of its own
measurement, and marks them as reported. Precisely, a record carries every cause found before the cycle
in which it appears, and a cause found in that cycle goes to the next record of the shot. For example,
a drive fault reported in E0 + 20 misses the plain measure record that appears in E0 + 20 and is carried
by the next record or the shot error record. At the end of the shot the causes that no record carried go into
a shot error record. A halt record carries the causes not yet reported plus halt.

Exhausted is accumulated like the others. The reset record that gave up carries it, and so does every
later record of the shot, each with discard set.

For example, a lane that acts late in a shot with two plain measures gets records with cause late and
discard set for every measure after the late strobe. No shot error record follows, because the late cause
has been reported. If the late strobe came after the last record instead, the shot would end with a shot
error record carrying late.

``cause_event`` pulses each cause one cycle after it is found, for the sticky status bits. The halt
cause pulses in h + 1 with the halt record, so the sticky HALT bit shows from h + 3, and the ERROR
interrupt of a halt raises ``irq_o`` in h + 4.

Counter events
~~~~~~~~~~~~~~

``counter`` carries one-cycle strobes for the per-qubit event counters:

============== ======================================================================
event          strobe
============== ======================================================================
attempt        with every conditional-reset trigger request (E(k-1) + 21), lru included, but not
               with the trigger of a plain measure's LRU slot
herald_fail    the cycle after a failed herald result (E(k) + 20)
leakage        the cycle after any result reading leakage or ambiguous
discard        with every record that has discard set
lru            two cycles after the port cycle of an lru pulse taken at the port
============== ======================================================================

Groups and barriers
~~~~~~~~~~~~~~~~~~~

Each qubit belongs to one group, given by its group field (0 to N - 1), and lane and engine q act as one
member. The group map is registered, so a change takes effect one cycle later. It must only change while
the members concerned are stopped.

Run and stop commands of a group reach all its members in the next cycle, and so does a restart of a
stopped or halted group (see Restart for a running one). A member has arrived
when its lane or its engine shows ``arrive``, or when its lane is not running. A member waits at a barrier
when its engine shows ``arrive`` or its running lane does. A barrier opens when every member of the group
has arrived and at least one of them waits, so a group of stopped lanes never releases itself. The release
pulses for every member exactly BARRIER_LATENCY (2) cycles after the last arrival. For example, if the
last member arrives in cycle a, all members see the release in cycle a + 2.

Members must drop ``arrive`` in the cycle after their release. The group is not evaluated again in the two
cycles after it opened, to avoid a second release on arrivals that are still up.

Shot strobes are held and lost per group. ``strobe_lose`` is high for every member of a group in each
cycle in which a running member of the group holds a strobe (``strobe_held``). The held flags are
registers, so this includes the cycle in which the held strobe is taken. A strobe that arrives in such a
cycle is lost to all members alike, and they stay on the same shot. A stopped or halted lane holds no
strobe, and its flag is masked as well, so it never makes the other members lose one.

Group completion bound
~~~~~~~~~~~~~~~~~~~~~~

Take a group whose members each run a conditional reset and meet at its implicit barrier. Let E0 be the
last word of the latest member's first window, limit the largest retry limit and R_max the longest round
R = FEEDBACK_LATENCY + P + S + W of the members. Then the last member is released no later than
E0 + (limit + 1) x R_max + 32, whatever the outcome (success, give up or any error path).

The bound follows from the reset timing. A member whose first window ends in E0(q), at or before E0, uses
at most limit + 1 rounds, so its last window ends by E0 + (limit + 1) x R_max. It arrives 21 cycles later
(RESULT_LATENCY + ENGINE_LATENCY) on every outcome, and the release follows the last arrival by
BARRIER_LATENCY, 23 cycles in all and within the margin of 32. A member with heralding off has no herald
round and arrives in E0(q) + 21. The bound does not cover a member that arrives later at a BARRIER of its
lane, because the group waits for it.

For example, member 0 has P = 3, S = 2, W = 8 and a limit of 2, so R is 36, and member 1 has P = 20, S = 0,
W = 16 and a limit of 1, so R is 59:

========= =========== ========================================= ============ ==========
member    E0          herald results                            last E       arrives
========= =========== ========================================= ============ ==========
0         1000        excited in 1055, ground in 1091           1072         1093
1         1010        excited in 1088, excited in 1147          1128         1149
========= =========== ========================================= ============ ==========

Member 1 runs out of rounds in 1147 and gives up with exhausted. Both members are released in 1151, and
the bound is 1010 + 3 x 59 + 32 = 1219. The engine asserts that its member arrives exactly n x R + 21
cycles after its own E0 with n <= limit + 1 herald windows, and the group controller asserts that all
members are released together, BARRIER_LATENCY after all have arrived and never before.

Halts
~~~~~

A halt request of any member halts its whole group. ``halt`` pulses for every member in the cycle after
the request, and the group's halted status is set in the same cycle. The cause, the lane and the PC of the
first halt are latched one cycle later. When several members request in the same cycle, the
lowest-numbered one is recorded, and a halt request wins over a watchdog trip in the same cycle. A halted
group keeps its status and releases nothing, not even a release that was already under way in the halt
cycle. A restart command clears the status (see Restart).

The barrier watchdog of a group is set in cycles (24 bits, 0 turns it off). It counts the consecutive
cycles in which some member waits at a barrier while not every member has arrived. If the group has waited
in every cycle from a to a + L - 1 for a limit of L, ``halt`` pulses in cycle a + L + 1. The status
records cause HALT_WATCHDOG, the lowest-numbered member that had not arrived in cycle a + L - 1 and the PC
of that lane in the same cycle. For example, a group that starts to wait in cycle 500 with a limit of 100
and is still waiting in cycle 599 is halted in cycle 601.

Halt and flush
~~~~~~~~~~~~~~

The group's ``halt`` pulse flushes its qubits along the whole path in the cycle it is high (cycle h):

=============== ==================================================================================
unit            effect of the flush in cycle h
=============== ==================================================================================
feedback        results of the qubit in the stages or on the input are dropped, an arrival in h
                is not handed to the engine, the table entry is empty from h + 1, and a capture
                request of the qubit's lane in h gets no answer
drive channel   requests on the input or in the first stage are dropped. A trigger already in its
                port cycle stays on the port, but no fault is reported for it
reset engine    every window, result and reset in flight is abandoned without a record of its
                own, a halt record appears in h + 1, and meas_ready stays low
=============== ==================================================================================

A lane in another group can still branch on the flushed qubit, and it misses from h + 1. After a halt the
engine ignores its inputs until ``restart``, which clears its causes and its reset state. The engine is
ready again in the cycle after the restart. A record or counter strobe that appears in h itself was
decided in h - 1 and is kept, for example the measure record of a result that arrived in h - 1. Records already handed to the
result stream are never withdrawn.

Restart
~~~~~~~

A restart command returns a group to its start state. For a stopped or halted group, ``restart`` pulses
for every member in the next cycle, and the halted status, cause, lane and PC are cleared in that cycle.
A halt request of a member in the command's cycle wins over the restart of a halted group too: no
``restart`` pulses, and the group stays halted with the status of its first halt.

A group is running when it is not halted and the lane of at least one member is running. The restart
pulse alone would abandon the engines' windows with their results still in the signal path, so a running
group is first flushed exactly like a halt and restarted one cycle later. For a command in cycle c:

=========== ========================================================================================
cycle       event
=========== ========================================================================================
c           restart command
c + 1 (h)   ``halt`` for every member, the flush of the table above
c + 2       halt record of every member (its unreported causes plus halt), ``restart`` for every
            member
c + 3       lanes stopped, engines ready
=========== ========================================================================================

The halted status, cause, lane and PC are not set, so no interrupt follows, but each halt record sets
the qubit's sticky HALT bit as usual. No trigger of the group reaches the drive port after h, except one
that is in its port cycle in h. A release that was under way is dropped, a halt request of a member in h
is ignored (it comes from an instruction that acted before the flush), and so is a watchdog trip in h, so
the group is only restarted, with one halt record per member. The barrier watchdog starts again from 0.
A halt request or a watchdog trip in cycle c wins over the restart, and the group halts as in Halts.

For example, a member whose first reset window ends in E0 = 500 raises its trigger request in 521. A
restart command in 521 flushes the group in 522, which drops the trigger from the channel's first stage,
so nothing reaches the port in 523. The halt records appear in 523 with timestamp 522, and the lanes are
stopped from 524. A command in 522 flushes in 523 instead, where the trigger is already on the port. It
stays there, and no fault is reported for it.

Drive channels
~~~~~~~~~~~~~~

Drive channel q takes the lane triggers of lane q and the triggers of engine q and puts them on the
ports ``drive_valid_o[q]``, ``drive_pulse_o[q]`` and ``drive_phase_reset_o[q]``. A lane trigger is a
play of a PLAY, the shelve of a shelved MEASURE (see Excited-state shelving) or the trigger of a
FEEDFORWARD that hit (see Syndrome feedforward).

A request that enters the channel's stages in cycle c passes two register stages (DRIVE_DEPTH) and is on
the port in cycle c + 2. The channel takes it if ``drive_ready_i`` is high in that cycle. Every trigger is
on the port for exactly one cycle and is never held. A trigger that meets a low ready is dropped, because
a late pulse would shift the qubit's timeline, and the fault is reported to the engine in cycle c + 3.
This holds for lane and engine triggers alike. ``drive_valid_o`` comes straight from a register and does
not depend on ``drive_ready_i``.

Every lane trigger is on the port PLAY_LATENCY (6) cycles after its instruction acts. The lane puts a
play request out in A + 1, and the channel holds it for FEEDFORWARD_DEPTH (3) cycles, so that it enters
the stages in A + 4, the cycle in which the feedforward block hands over the trigger of a FEEDFORWARD
that acted in A. Engine triggers enter the stages in the cycle they are requested.

======================== ================= ================= ========== ==============
trigger                  reaches channel   enters stages     port       fault report
======================== ================= ================= ========== ==============
PLAY acting in A         A + 1             A + 4             A + 6      A + 7
FEEDFORWARD acting in A  A + 4             A + 4             A + 6      A + 7
engine trigger in c      c                 c                 c + 2      c + 3
======================== ================= ================= ========== ==============

A channel is busy from the cycle a request reaches it to the cycle of its fault report, so a lane that
sees its drive channels idle knows that every fault of its triggers has been reported. For a
FEEDFORWARD the feedforward block is busy from A + 1 through A + 7, up to the cycle of the timeout or
adc mark, for every lookup, hit or miss. The lane's drive busy is the OR of the two, which covers A + 1 to
A + 7 for every lane trigger. In reset ``drive_valid_o`` is low.

Two lane triggers never meet in one port cycle, since a lane acts at most one instruction per cycle and
every lane trigger has the same latency. A lane trigger and an engine trigger can meet, for example a
PLAY that lands in an LRU slot. The engine's trigger goes to the port and the lane's is dropped, because
an engine trigger is part of a fixed feedback latency. The channel reports a fault in the cycle after
the port cycle for the dropped trigger, so the lane's shot is marked with cause channel, and the engine's
trigger is taken or not by ``drive_ready_i`` as usual. A low ready in that port cycle gives the same
single fault report. The channel also reports ``played`` in the cycle after the port cycle when an
engine trigger was taken, which the engine needs for its LRU count.

============================================= =========================================================
port cycle                                    outcome
============================================= =========================================================
lane trigger only, ready high                 taken
engine trigger only, ready high               taken, played reported
engine and lane trigger, ready high           engine trigger taken and played reported, lane trigger
                                              dropped, fault reported (cause channel)
any trigger, ready low                        dropped, one fault reported (cause channel)
============================================= =========================================================

A halt of the qubit's group in cycle h flushes the channel. Every trigger whose port cycle is later than
h is cancelled, whether it is still held as a play or already in the stages, and the channel is idle
from h + 1. A trigger that is on the port in h itself goes out, but nothing is reported for it.
