Sequencer lanes and timebase
----------------------------

Every qubit has a sequencer lane that runs its own program from an instruction RAM of DEPTH 48-bit words
(512 in the full build). Each instruction carries a 24-bit timestamp ts, counted in cycles from the lane's
reference cycle T0, and acts in cycle A = T0 + ts. The lane moves T0 when it starts a shot, when a barrier
or a conditional reset is released and when it takes a jump, so a program is written as one shot with
loops in it, and the same timestamps serve every shot. The timebase counts cycles and gives every lane the
shot strobes.

The lane puts the requests of an instruction that acts in cycle A on its outputs in A + 1
(LANE_ISSUE_DEPTH). It can act one instruction per cycle in straight-line code, so consecutive timestamps
give requests in consecutive cycles.

Instruction encoding
~~~~~~~~~~~~~~~~~~~~

========= ======= ==============================================================
bits      field   meaning
========= ======= ==============================================================
47:45     opcode  operation, see below
44:21     ts      timestamp, cycles after T0 (0 to 16,777,215)
20:0      ops     operands, laid out per opcode
========= ======= ==============================================================

The operands are:

======== =========== ========= ============================================================
opcode   name        bits      operand
======== =========== ========= ============================================================
0        WAIT        0         stop: 0 waits for the next shot strobe, 1 ends the run
                     20:1      reserved
1        PLAY        7:0       pulse ID
                     8         phase reset
                     20:9      reserved
2        MEASURE     10:0      window length, 4 to 1,024
                     11        mode: 0 plain, 1 conditional reset
                     12        LRU: leakage-reduction pulse (see Leakage-reduction pulses)
                     13        SHELVE: shelve pulse before each window (see Excited-state
                               shelving)
                     14        DEPLETE: depletion triggers (see Resonator depletion)
                     15        CAPTURE: add the window to a trace bin (see Trace
                               averaging)
                     16        BIN: the trace bin, 0 or 1
                     20:17     reserved
3        BRANCH      3:0       source qubit
                     7:4       measure index of the source's measure, counted from the
                               lane's measure base of that source
                     11:8      state set, bit s set means taken when the result's state is s
                     20:12     target PC
4        COUNT       1:0       loop counter
                     11:2      iterations, 1 to 1,023
                     20:12     target PC
5        BARRIER     20:0      reserved
6        ADVANCE     3:0       source qubit
                     11:4      count, 0 to 255, added to the lane's measure base of the source
                     12        table form, 0
                     20:13     reserved
6        ADVANCE     1:0       table
         (table      3:2       reserved
         form)       11:4      count, 0 to 255, added to the lane's measure base of every
                               source of the table
                     12        table form, 1
                     20:13     reserved
7        FEEDFORWARD 1:0       table
                     3:2       reserved
                     7:4       measure index, counted from the lane's measure bases of the
                               table's sources
                     17:8      reserved
                     20:18     sub-opcode, 0
7        EXT         20:18     sub-opcode 1 to 7, undefined
======== =========== ========= ============================================================

Reserved bits must be 0, and a reserved bit that is set halts the group with HALT_RESERVED. An EXT
instruction with a sub-opcode other than 0 halts it with HALT_OPCODE. A program therefore never runs with an
instruction that the lane does not carry out. The state numbers of a state set are those of
``qstate_e`` (0 ground, 1 excited, 2 leakage, 3 ambiguous), so a state set of 0010 branches on an
excited result. For example, PLAY of pulse 0x11 at ts 10 is 0x2000_0140_0011, a BRANCH at ts 10 on
source 3, index 2, state set 0010 with target 5 is 0x6000_0140_5223, an ADVANCE at ts 12 of source 0 by
1 is 0xC000_0180_0010, a FEEDFORWARD at ts 20 on table 2 with index 3 is 0xE000_0280_0032, and an
ADVANCE at ts 21 of table 1 by 2 is 0xC000_02A0_1021.

When instructions act
~~~~~~~~~~~~~~~~~~~~~

An instruction acts in A = T0 + ts if the lane can act it then. If A has already passed, or the lane cannot
act in A for one of the reasons below, the instruction acts in the first cycle it can and is late. The
lane then raises ``cause_o.late`` for one cycle, in the cycle after the late act. Timestamps keep
counting from T0, so a late lane catches up as soon as the following timestamps allow it. A WAIT is never
late. A FEEDFORWARD acts like a PLAY. It can be late, and the lane goes on to the next instruction
without waiting for the lookup.

The first cycle in which an instruction can act is the latest of these:

========================================================= ==========================================
condition                                                 earliest act cycle
========================================================= ==========================================
the instruction before it acted in cycle p                p + 1
it is the first instruction after ``run_i`` in cycle r    r + 5
the lane took a shot strobe in cycle k                    k + STROBE_GAP (k + 2)
the lane was released in cycle r                          r + RELEASE_GAP (r + 2)
it is the target of a jump taken in cycle j               j + REFETCH_GAP (j + 6)
it follows a BRANCH in cycle j that was not taken         j + 3
it is a MEASURE and the lane's previous measure request   the cycle ``meas_ready_i`` accepts the
is still waiting for ``meas_ready_i``                     previous request
========================================================= ==========================================

The requests of an instruction that acts in cycle A are:

=========== ============================================= ==============================================
instruction requests in A + 1                                  later
=========== ============================================= ==============================================
PLAY        ``play_valid_o``, ``play_o`` = {pulse, phase   trigger at the drive port in A + PLAY_LATENCY
            reset}                                         (A + 6)
FEEDFORWARD ``ff_valid_o``, ``ff_o`` = {table,             on a hit, trigger at the drive port in
            ``shot_o``, base(s) + index for each of the    A + PLAY_LATENCY (A + 6), see Syndrome
            16 sources s}                                  feedforward
MEASURE     ``meas_valid_o``, ``meas_o`` = {length, mode,  first window word at the ADC port in
            lru, shelve, deplete, capture, bin, index},    A + MEAS_LEAD (A + 6) if accepted in A + 1
            held until ``meas_ready_i``, and with the      (A + 6 + shelve_lead with the SHELVE flag)
            SHELVE flag ``play_valid_o`` with              and the shelve at the drive port in A + 6
            {shelve_pulse, 0} if accepted in A + 1
BRANCH      ``capture_valid_o``, ``capture_o`` = {source,  answer in A + 2
            ``shot_o``, base + index}
BARRIER     ``arrive_o`` rises                             held until the release
COUNT, WAIT none
ADVANCE     none
=========== ============================================= ==============================================

A measure request is a handshake. If ``meas_ready_i`` is low in the first cycle the request is presented,
the shot is late and the lane raises ``cause_o.late`` in the next cycle. The request stays on the outputs
until it is accepted. Instructions other than MEASURE keep acting meanwhile. The measure index is 8 bits
wide. It counts the MEASURE instructions acted in the current shot from 0 and stops at 255
(``MEAS_INDEX_NONE``), so the 256th measure of a shot and every later one carry 255. The feedback network
never matches index 255, so a branch on such a measure always times out.

For example, a lane that takes a strobe in cycle 1000 and then meets PLAY at ts 10, PLAY at ts 11, PLAY
at ts 5 and MEASURE at ts 20 acts them in 1010, 1011, 1012 and 1020. Its plays are on its outputs in 1011,
1012 and 1013, the third with a late strobe in 1013, and the measure request in 1021.

Shots
~~~~~

A WAIT that acts in cycle A ends the shot. The lane acts nothing more and drains. Let t be the first
cycle from A + 2 on in which ``engine_busy_i`` and ``drive_busy_i`` are low and the lane has no measure
request waiting for ``meas_ready_i``. The lane raises ``shot_end_o`` in t + 1 and then either stops or
waits for a strobe from t + 2 on. The engine and the drive channel must raise their busy outputs no later
than the cycle after they take a request, so that t comes after every request has been handed on.
``drive_busy_i`` is the OR of the drive channel's busy, the feedforward block's and the readout
channel's. The first two together stay high from the request of a lane trigger in A + 1 through its
fault report in A + PLAY_LATENCY + 1, and the readout channel's stays high until the fault report of the
qubit's last depletion trigger (see Resonator depletion). For
example, a PLAY that acts in 1010 followed by a WAIT in 1011 keeps the lane draining until its fault
report in 1017, so t is 1018 and ``shot_end_o`` is high in 1019.

The lane takes a strobe in cycle k, which is the cycle the strobe arrives, or t + 2 if a strobe was held
(see below). In cycle k it does the following:

* T0 becomes the cycle the strobe arrived,
* ``shot_start_o`` is high and ``shot_o`` shows the strobe's ``shot_number_i`` from k on,
* ``entry_clear_o`` is high, so the feedback network drops the lane's own entry from k + 1,
* the measure index, the measure bases and the four loop counters are cleared.

The next instruction acts in T0 + ts, but not before k + 2. The segment from ``run_i`` to the first WAIT
is handled like a shot without a start. Its ``shot_o`` is 0 and its WAIT raises ``shot_end_o`` as usual.

For example, with ``run_i`` in cycle 100 and a WAIT at PC 0 with ts 0:

======================================= =========
event                                   cycle
======================================= =========
``run_i``, T0                           100
WAIT acts                               105
``shot_end_o``                          108
lane waits for the strobe               from 109
strobe arrives and is taken, new T0     120
PLAY at ts 10 acts                      130
``play_valid_o``                        131
trigger at the drive port               136
======================================= =========

Held and lost strobes
~~~~~~~~~~~~~~~~~~~~~

The lane keeps one strobe. A strobe that arrives while the lane runs and does not wait for a strobe is
held, with its cycle and shot number, and marks nothing. The next WAIT takes it in its first waiting
cycle, and T0 is the cycle the held strobe arrived, so the instructions after the WAIT act in their usual
place after that strobe if they can. Strobes that arrive while the lane is stopped or halted are ignored.

Strobes are held or lost per group, so that the members of a group stay on the same shot. Each lane shows
its held flag on ``strobe_held_o``, and the group controller raises ``strobe_lose_i`` of every member of a
group in which some member holds a strobe. The held flags are registers, so ``strobe_lose_i`` is still
high in the cycle a held strobe is taken. A strobe that arrives while ``strobe_lose_i`` is high is lost to
that lane. It is neither taken nor held, even by a lane that waits for a strobe, and the lane raises
``cause_o.late`` in the cycle after it takes its next strobe. This marks the next shot, and only that one,
as late. A strobe lost in the cycle of a take marks the shot of the following take, so the shot taken in
that cycle is clean. A lane also loses a strobe while it holds one itself.

For example, take lanes 0 and 1 of one group. Both take strobe 40 in cycle 1000, and both still run when
strobe 41 arrives in 1015, so both hold it. Strobe 42 arrives in 1017 and is lost to both. Lane 0 takes
strobe 41 at its WAIT in 1034 and raises late in 1035. Lane 1 takes it in 1044 and raises late in 1045.
Both have T0 = 1015 and run shot 41 on the same timeline. A lane that waits for a strobe while another
member holds one loses an arriving strobe in the same way and waits for the next.

Loops and branches
~~~~~~~~~~~~~~~~~~

COUNT with counter c, iterations N and target T acts as follows. If counter c + 1 is less than N, the
counter is incremented and the lane jumps to T. Otherwise the counter is cleared and the lane falls
through. So a loop body that ends in the COUNT runs N times. The four 10-bit counters are cleared at
``run_i`` and at every shot start, so a COUNT loop around a WAIT for the strobe never ends by itself.

A BRANCH that acts in A asks the feedback network in A + 1 and gets the answer in A + 2:

============================================= ============================================
answer in A + 2                               outcome
============================================= ============================================
hit, the result's state is in the state set    jump to the target
hit, the state is not in the state set         fall through
no hit, or no answer                           fall through, ``cause_o.timeout`` in A + 3
============================================= ============================================

A hit on a result with ``adc_fault`` set raises ``cause_o.adc`` in A + 3, and a hit on a result reading
leakage or ambiguous raises ``cause_o.state`` in A + 3. The branch still jumps or falls through by its
state set as usual.

Nothing acts in the two cycles after a BRANCH, and nothing acts in the two cycles after a COUNT that jumps.
The target of a jump taken in cycle j acts in j + 6 at the earliest. If the target's timestamp is not later
than the jump's own timestamp, T0 moves to j + 6 - ts(target), so the target acts in exactly j + 6 and a
loop body keeps its programmed spacing on every pass. If the target's timestamp is later, T0 stays, and a
target whose act cycle has passed acts late in j + 6.

For example, this loop plays two pulses five times:

===== ======== ========================================
PC    ts       instruction
===== ======== ========================================
0     0        WAIT for the strobe
1     10       PLAY pulse 0x21
2     14       PLAY pulse 0x22
3     16       COUNT counter 1, 5 iterations, target 1
4     40       WAIT, stop
===== ======== ========================================

With the strobe taken in cycle 1000, the first pass acts in 1010, 1014 and 1016. The COUNT jumps, T0 moves
to 1016 + 6 - 10 = 1012, and the next pass acts in 1022, 1026 and 1028. Every pass starts 12 cycles after
the one before it, and none is late. The fifth COUNT, in 1064, falls through, and the WAIT acts in
1048 + 40 = 1088.

Measure bases
~~~~~~~~~~~~~

A measure index counts the measures of the whole shot, so a loop body that measures and then branches
on that measure needs a different index in every pass. Each lane keeps an 8-bit measure base per source
qubit (16 in all) for this. ADVANCE adds its count to the base of its source, and a BRANCH names the
measure at base + index, with the 4-bit index of its operands. A FEEDFORWARD names base(s) + index for
every source s at once, and the lane forms all 16 sums in the act cycle. Every sum stops at 255, and a
branch or lookup on index 255 always misses. The bases are cleared at ``run_i``, at every shot start and
at ``restart_i``.

The table form ADVANCE t, n adds n to the base of every source in the mask of table t, as ``ff_mask_i``
holds it in the act cycle and whether or not the table is enabled. With a mask of 0x00A6 for table 1,
ADVANCE 1, 2 moves the bases of qubits 1, 2, 5 and 7 by 2 and leaves the others. This keeps the
sources of a code round in step with one instruction per round.

ADVANCE acts at its timestamp like any other instruction. It takes one act cycle, can be late, and
requests nothing. A BRANCH or FEEDFORWARD that acts in the cycle after an ADVANCE already uses the new
bases.

For example, this loop measures its own qubit 0 and branches on that measure in every pass:

===== ======== =================================================
PC    ts       instruction
===== ======== =================================================
0     0        WAIT for the strobe
1     10       MEASURE, length 4
2     40       BRANCH on qubit 0, index 0, state set 0010, target 4
3     50       WAIT, stop
4     36       ADVANCE qubit 0 by 1
5     37       PLAY pulse 0x5a
6     39       COUNT counter 0, 6 iterations, target 1
7     60       WAIT, stop
===== ======== =================================================

Pass k makes measure k and branches on base k + 0, so every branch asks for the measure of its own pass.
With the strobe taken in cycle 1000, pass 0 measures in 1010 and branches in 1040. An excited result
jumps to the ADVANCE, which acts in 1046, and the COUNT in 1049 moves T0 to 1045, so pass 1 measures in
1055 and branches in 1085. A ground result, or a miss, ends the loop at the WAIT of PC 3. If a result
comes too late, the branch misses and times out, even though the result of the pass before is still in
the table.

Barriers and conditional reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A BARRIER that acts in A raises ``arrive_o`` from A + 1 and waits. When ``release_i`` comes in cycle r,
T0 becomes r and ``arrive_o`` is low from r + 1. The next instruction acts in r + ts, but not before
r + 2. A release while the lane does not wait at a barrier is ignored.

A MEASURE in conditional reset mode acts like any measure and then starts an implicit barrier. The lane
acts nothing more until ``release_i``, which it takes only after the engine has accepted the request. Its
``arrive_o`` stays low, because the engine arrives for the member when the reset is done. The release
sets T0 as at a barrier.

Run, stop, halt and restart
~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============== ============= ============ =========== ==============================================
state           ``arrive_o``  running_o    halted_o    left by
=============== ============= ============ =========== ==============================================
stopped         1             0            0           ``run_i``
running         at barriers   1            0           a WAIT that stops, ``halt_i``, ``restart_i``
halt requested  0             1            0           ``halt_i``, ``restart_i``
halted          1             0            1           ``restart_i``
=============== ============= ============ =========== ==============================================

The lane is stopped after reset. ``run_i`` in the stopped state starts the program at PC 0 with T0 = the
cycle of ``run_i``. The shot number, the measure index, the measure bases and the loop counters start
at 0. ``run_i`` in any other state is ignored.

``stop_i`` asks the lane to stop at the end of its shot. The next WAIT for the strobe acts as a WAIT that
stops, and a ``stop_i`` that reaches the lane while it drains after a WAIT for the strobe turns that WAIT
into one that stops. A lane that already waits for a strobe stops in the next cycle, and a strobe in the same cycle as
``stop_i`` is not taken. A WAIT that stops drains like any WAIT, raises ``shot_end_o`` in t + 1 and is
stopped from t + 2. The lane raises ``entry_clear_o`` in the last cycle before it is stopped, which is
t + 1 after a WAIT that stops and the cycle of ``stop_i`` for a lane that waits for a strobe.

``halt_i`` halts the lane in the next cycle from any state. The lane drops its measure request, its
pending capture and its held strobe, and raises nothing further. ``restart_i`` returns it to the stopped
state in the next cycle with PC 0 and every count, base, request and flag cleared. A ``halt_i`` in the same cycle
as ``restart_i`` wins.

Illegal instructions
~~~~~~~~~~~~~~~~~~~~

An illegal instruction acts in its act cycle A like any other, but in place of its requests the lane
raises ``halt_req_o`` for one cycle in A + 1, with ``halt_cause_o`` and ``halt_pc_o`` (its PC). The lane
then acts nothing more and waits for ``halt_i`` from the group controller. A measure request already on
its outputs stays there until the halt. The checks are made in this order, and the first that fails
gives the cause:

================= ==================================================================================
cause             instruction
================= ==================================================================================
HALT_OPCODE       opcode 7 (EXT) with a sub-opcode other than 0, whatever its other bits
HALT_RESERVED     a reserved bit set (MEASURE bits 20:17, ADVANCE bits 20:13 and bits 3:2 of its
                  table form, and FEEDFORWARD bits 17:8 and 3:2 among them), or COUNT with 0 iterations
HALT_WINDOW       MEASURE with a length below 4 or above 1,024
HALT_TARGET       BRANCH or COUNT with a target of DEPTH or more, whether it would be taken or not
HALT_RUNOFF       the lane ran past PC DEPTH - 1
================= ==================================================================================

HALT_TARGET can only occur in builds with fewer than 512 words. A lane runs off the end when the word at
DEPTH - 1 acts and neither jumps nor stops. The run-off has no timestamp and acts in the first cycle it can,
which is the cycle after that word acted, or k + 2 and r + 2 after a WAIT or BARRIER there. Its
``halt_pc_o`` is DEPTH - 1, and it is never late.

Status and host access
~~~~~~~~~~~~~~~~~~~~~~

``pc_o`` is the PC of the last instruction that acted or raised a halt, and 0 after reset, ``run_i`` and
``restart_i``. ``idle_o`` is high when ``engine_busy_i`` and ``drive_busy_i`` are low and the lane is
stopped or halted. A lane that waits for a strobe is not idle.

The host reads and writes the instruction RAM through ``host_req_i``, ``host_we_i``, ``host_addr_i`` and
``host_wdata_i``, one word per request. The lane owns the RAM port and decides in the cycle the request
reaches it. It takes the request if it is stopped or halted and ``run_i`` is low in that cycle, and
refuses it otherwise. A refused write leaves the RAM unchanged, and a refused read returns undefined
data. In the cycle after the request, ``host_rdata_o`` has the read data and ``host_error_o`` is high for
a refusal. The register block answers a refused access with SLVERR. Since the lane refuses instead of
waiting, a host access never meets an instruction fetch:

============================================== ==================================================
request in cycle c                             outcome
============================================== ==================================================
lane stopped or halted, ``run_i`` low           taken, ``host_error_o`` low in c + 1
lane stopped, ``run_i`` high                    refused, and the run starts as usual
a strobe arrives while the lane waits for it    refused, and the strobe is taken as usual
lane running, draining or waiting otherwise     refused
============================================== ==================================================

For example, a lane that waits for a strobe and takes it in cycle 200 refuses host requests in 199,
200, 201 and every later cycle until it is stopped or halted, and it fetches and acts the words of the
shot as they were before.

Lane ports
~~~~~~~~~~

========================= ====== ===================================================================
port                      dir    function
========================= ====== ===================================================================
now_i                     in     cycle count of the timebase, which must step by one every cycle
shot_strobe_i             in     shot strobe, with its number on shot_number_i
strobe_held_o             out    the lane holds a strobe
strobe_lose_i             in     a member of the lane's group holds a strobe
run_i, stop_i             in     group commands, one-cycle pulses
halt_i, restart_i         in     group halt and restart, one-cycle pulses
release_i                 in     barrier release, one-cycle pulse
capture_valid_o           out    capture request with capture_o, answered in the next cycle on
                                 capture_rsp_valid_i and capture_rsp_i
meas_valid_o              out    measure request with meas_o, held until meas_ready_i
engine_busy_i             in     the engine has work in flight
shot_start_o, shot_end_o  out    one-cycle strobes, with the shot number on shot_o
cause_o                   out    one-cycle strobes of late, timeout, adc and state, other bits
                                 always 0
play_valid_o              out    play request with play_o, one cycle (a PLAY, or the shelve of a
                                 shelved MEASURE accepted in A + 1)
shelve_pulse_i            in     the qubit's active shelve_pulse, read in the act cycle of a shelved
                                 MEASURE
ff_valid_o                out    feedforward lookup with ff_o, one cycle
ff_mask_i                 in     source masks of the feedforward tables, for the table form of
                                 ADVANCE
drive_busy_i              in     the drive channel, the feedforward block or the readout channel
                                 has work of the lane in flight
entry_clear_o             out    the lane takes a strobe or stops in this cycle, so its own entry
                                 in the feedback network is dropped from the next cycle
arrive_o                  out    the lane waits at a barrier, or is stopped or halted
halt_req_o                out    one-cycle halt request with halt_cause_o and halt_pc_o
running_o, halted_o       out    state, see the table above
idle_o, pc_o              out    status
host_*                    in/out instruction RAM access, taken only while stopped or halted
host_error_o              out    refusal of the request of the cycle before, with host_rdata_o
========================= ====== ===================================================================

Timebase
~~~~~~~~

``now_o`` is a 48-bit cycle count. It is 0 in the first cycle after reset and counts up by one in every
cycle after that. The timebase sends shot strobes between a start and the end of a run:

============================ ======================================================================
port                         function
============================ ======================================================================
cfg_i.source                 SHOT_SOFTWARE, SHOT_EXTERNAL or SHOT_PERIODIC
cfg_i.period                 cycles between periodic strobes, values below 2 act as 2
cfg_i.repetitions            strobes in a run, 0 for no limit
cmd_i.start, cmd_i.stop      one-cycle commands that start and end a run
cmd_i.soft_shot              one-cycle request for a software strobe
trig_i                       external trigger, synchronous to clk_i
shot_strobe_o                one-cycle strobe, with its number on shot_number_o
running_o                    a run is on
done_o                       the last run ended after its repetitions
============================ ======================================================================

A start in cycle s begins a run. ``running_o`` is high from s + 1, and the strobes of the run are numbered
0, 1 and so on. The strobe cycles are:

============== ==================================================================================
source         strobe
============== ==================================================================================
SHOT_SOFTWARE  in c + 1 for ``cmd_i.soft_shot`` in cycle c
SHOT_EXTERNAL  in t + TRIG_CAPTURE_LATENCY (t + 2) for a rising edge sampled in t, which means
               ``trig_i`` low in t - 1 and high in t
SHOT_PERIODIC  in s + 1, s + 1 + P, s + 1 + 2P and so on, with P the period
============== ==================================================================================

A strobe request counts only while the run is on, so a ``soft_shot`` in the start cycle is ignored, and
for an external edge ``running_o`` must be high in t + 1. A stop in cycle x ends the run. No strobe is
requested in x, and ``running_o`` is low from x + 1. With a limit of R repetitions, the run ends by itself
after strobe R - 1. If that strobe is in cycle y, ``running_o`` is low and ``done_o`` is high from y + 1.
``done_o`` holds until the next start. A run ended by a stop leaves ``done_o`` low. A start in the same
cycle as a stop or a strobe request wins over them. The configuration is registered, so it must be set at
least one cycle before the start and kept for the whole run.

For example, a periodic run with a period of 5 and 3 repetitions started in cycle 200 gives strobes 0, 1
and 2 in cycles 201, 206 and 211, and ``running_o`` falls and ``done_o`` rises in 212.
