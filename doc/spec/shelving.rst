Excited-state shelving
----------------------

A transmon that relaxes during its readout window is read as ground although it was excited. Shelving
moves the excited population to a higher level with a short pulse just before the window, where it
relaxes more slowly, and maps the class that the discriminator finds back to the computational state.
A MEASURE with the SHELVE flag (bit 13) precedes each of its windows by the qubit's shelve pulse on the
drive channel: the window of a plain measure, and the first window and every herald window of a
conditional reset. The flag combines freely with the mode and with the LRU and DEPLETE flags.

Settings
~~~~~~~~

The settings are part of the qubit's shadowed configuration, in the SHELVE register, and are applied with
APPLY like the rest of it. ``qubit_cfg_t`` carries them:

================= ======== ==========================================================================
field             width    meaning
================= ======== ==========================================================================
shelve_pulse      8        pulse ID of the shelve trigger (SHELVE bits 7:0)
shelved_pi_pulse  8        pulse ID that replaces pi after an excited decision of a shelved window
                           (SHELVE bits 15:8)
shelve_lead       8        cycles from the shelve trigger's port cycle to the window's first word,
                           SHELVE_LEAD_MIN (1) to 255 (SHELVE bits 23:16)
shelve_map        4 x 2    reported class for each physical class, entry j in bits 2j + 25:2j + 24
                           of SHELVE
================= ======== ==========================================================================

The reset value of SHELVE is 0xD4010000: pulses 0, a lead of 1 and the map ground to ground, excited to
excited, leakage to excited and ambiguous to ambiguous. A write whose lead field is below
SHELVE_LEAD_MIN is refused with SLVERR and changes nothing. SHELVE_LEAD_MIN is the smallest lead that
keeps the window at or after A + MEAS_LEAD and still puts the shelve ahead of the window, which is
max(1, MEAS_LEAD - PLAY_LATENCY), so 1 with the constants of this release. The package checks that
PLAY_LATENCY + SHELVE_LEAD_MIN >= MEAS_LEAD.

Plain measure
~~~~~~~~~~~~~

A shelved measure that acts in A and is accepted in A + 1 reserves its drive slot in A + 1 like a PLAY,
and its shelve trigger is on the drive port in A + PLAY_LATENCY with ``shelve_pulse`` and phase reset 0.
The lane hands the measure to the engine as usual, and the engine holds the window request back by the
lead. For a measure accepted in c = A + 1 and a lead of D:

============================= ======================== =========================
event                         cycle                    example (A = 1000, D = 30,
                                                       L = 8)
============================= ======================== =========================
shelve trigger at the port    A + 6                    1006
shelve fault report           A + 7                    1007
window request (win_req)      A + 2 + D                1032
first word at the port        A + 6 + D (timestamp)    1036
last word E                   A + 5 + D + L            1043
result at the network         E + 19                   1062
measure record                E + 20 (E + 25 with LRU) 1063
============================= ======================== =========================

A measure without the flag keeps its window at A + MEAS_LEAD. Everything that follows the window is
counted from its own E as for any other measure, so the earliest deadline of a BRANCH or FEEDFORWARD on
the shelved result is E + 19 = A + L + D + 24 (1062 above), and a deadline one cycle earlier times out.
A depletion trigger of the window is in E + depletion_delay.

A shelved measure's first port action is its shelve, so it is on time only if the shelve's port cycle
A + 6 comes after the last word of the qubit's previous window. The engine's ``meas_ready`` already
asks exactly that of every request (the window would start at c + 5, after the previous last word), and
c + 5 is the shelve's port cycle for a shelved request, so one rule serves both. A shelved measure that
misses it is late like an overlapping window, and the lane raises ``cause_o.late`` in A + 2. It reserves
no drive slot, because a shelve in A + 6 would land in the previous window and corrupt its result and
the tracker's centroid. When the request is accepted in a later cycle c, its window opens in c + 5 + D
without a shelve, its result still passes through the map, and its records carry the late cause. For
example, a MEASURE of 64 words at ts 10 in a
shot whose T0 is 1000 has its window from 1016 to 1079. A MEASURE SHELVE of 64 words with a lead of 30
at ts 44 would play its shelve in 1050, inside that window, so it is late, plays no shelve, is accepted
in 1075 and has its window from 1110 to 1173. At ts 73 its shelve would be in 1079, the last word, and it
is still late. At ts 74 its shelve is in 1080 and the measure is on time, with its window from 1110 to
1173.

The window of a shelved measure is in flight from the cycle its request is accepted, while the engine
holds it back, exactly as from its request for a window without the flag. So it counts toward
MEAS_INFLIGHT, keeps the engine's ``busy`` high (and so the lane's drain at a WAIT or stop and the
qubit's idle), and a halt or restart in that time abandons it like any window in flight, so its request
never reaches the ADC interface.

Conditional reset
~~~~~~~~~~~~~~~~~

The first window of a shelved conditional reset is placed like that of a plain shelved measure, so
E(0) = A + 5 + D + L. Every herald window is shelved too. The engine sends the herald's shelve, an
engine trigger with ``shelve_pulse``, to the port in the cycle where the herald window would have
opened, and opens the window D cycles later. A shelved round is therefore R' = R + D long, with
R = FEEDBACK_LATENCY + P + S + W as in Heralding and retries:

============================= ================================ ==================================
event of round k              cycle                            example (E(0) = 1000, P = 10,
                                                               S = 5, W = 6, D = 20, R' = 64)
============================= ================================ ==================================
trigger request               E(k-1) + 21                      1021
trigger at the port           E(k-1) + 23                      1023
shelve request                E(k-1) + 22 + P + S              1037
shelve at the port H(k)       E(k-1) + 24 + P + S              1039
herald window request         H(k) + D - 4                     1055
herald window first word      H(k) + D                         1059
herald window last word E(k)  E(k-1) + R'                      1064
herald result                 E(k) + 19                        1083
next trigger at the port      E(k) + 23                        1087
============================= ================================ ==================================

P + S is at least 1, so a herald's shelve is always at least two cycles after the round's trigger. The
decisions are those of the conditional reset with one change: an excited decision of a shelved window,
first or herald, plays ``shelved_pi_pulse`` in place of ``pi_pulse``, at the same FEEDBACK_LATENCY as
every other trigger. Ground still plays ``identity_pulse`` and leakage with the LRU flag ``lru_pulse``.
The decision is taken on the reported class, as below. A herald's shelve is not a conditional trigger:
it counts neither in the record's attempts nor in the ATTEMPTS counter, which count only the round
triggers requested in E(k-1) + 21.

A shelved member arrives at its barrier n x R' + 21 cycles after its own E(0), with n the number of
herald windows it used. The group completion bound uses the shelved round: a group whose members run
conditional resets is released no later than E0 + (limit + 1) x R'_max + 32, with R'_max the longest
round of the members, R' for a shelved member and R for one without the flag. The margin of 32 cycles
is unchanged, because the shelve only lengthens the round.

No herald's shelve follows a shot error that ends the retries. These are the shot errors of Heralding
and retries, found from the cycle the reset is accepted on. The engine withholds a herald's shelve once
such an error has been found, and the drive channel cancels a shelve still in its stages when one is
found there. Precisely, a herald's shelve is on the port in H(k) only if no such error was found in any
cycle from the reset's acceptance up to H(k) - 1. An error found before the acceptance ends nothing, so
the reset runs its heralds shelved as usual. The round's own trigger in E(k-1) + 23 follows the rules of
Heralding and retries unchanged. The herald window is still measured, and
the member gives up at its result in E(k) + 19, so the round length and the group bound do not move.
For example, with the round above, round 1's trigger meets a low ready in 1023, the fault is found in
1024, no shelve is on the port in 1039, the window covers 1059 to 1064 and the member gives up with
cause channel in 1083. An error found in H(k) itself comes too late to stop the shelve.

Sharing the drive channel
~~~~~~~~~~~~~~~~~~~~~~~~~

The measure's own shelve is a lane trigger and a herald's shelve is an engine trigger, and each follows
Drive channels. A herald's shelve that meets a lane trigger in one port cycle goes out, and the lane's
trigger is dropped and marks the shot with cause channel. A shelve of either kind that meets a low ready
is dropped and marks the shot with cause channel, which is a shot error, so a conditional reset in
progress gives up at its next result. A shelved window whose shelve was dropped is still measured, and
its result still passes through the map.

Class map
~~~~~~~~~

Every window tag carries a shelved bit, set for each window of a shelved measure. The discriminator
classifies the window as usual (the physical class) and, in the same stage, replaces the class of a
shelved window by ``shelve_map[physical]`` (the reported class), so the latency of the signal path does
not change. Everything after the discriminator sees the reported class: the feedback network and so the
lanes' branches and feedforward, the engine's conditional decision and herald check, the LRU test, the
state cause, the leakage seen flag, the LEAKAGE counter, the records and the decoder port. Only the
tracker takes the physical class, so a shelved window moves the centroid of the class it was measured
in. With the reset map, a shelved window measured in the leakage region is reported excited, so it
marks no state cause and a shelved LRU measure plays no lru pulse for it. A window without the flag is
never mapped.

The map is part of the shadowed configuration, and a copy reaches a qubit only at its shot start or
while it is idle, when no window of the qubit is in flight. So every window of a shot is mapped with the
map that was active at the shot's start.

Records
~~~~~~~

Beat 1 word 2 bit 4 is the shelved bit. It is set in the record of a shelved plain measure and in the
reset record of a shelved conditional reset, and it is 0 in every other record. Its state and herald
state are reported classes, and its timestamp is the first word of the first window, A + 6 + D for an
on-time measure. States-only records have no beat 1 and carry no shelved bit, so software that needs to
tell shelved results apart runs the stream in full mode.
