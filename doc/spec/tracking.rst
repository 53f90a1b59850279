Centroid tracking
-----------------

The I/Q response of a qubit drifts over a run, so boundaries that were right at calibration slowly go
wrong. With tracking on, the block keeps three centroids per qubit (ground, excited and leakage), moves
them with every result it classifies, and derives the qubit's three boundaries from them between shots.
Each qubit updates its own centroids, and one boundary unit shared by all qubits computes the sets in turn.
A new set takes effect only at a shot start, so every window of a shot is classified with one set.

Settings
~~~~~~~~

Every setting is part of the qubit's shadowed configuration and is applied with APPLY like the rest of it
(see the per-qubit configuration registers). ``qubit_cfg_t`` carries them:

================= ======== ==========================================================================
field             width    meaning
================= ======== ==========================================================================
track_enable      1        tracking on
track_shift       4        gain shift k, 0 to 15
track_length      11       window length whose results move the centroids
track_limit_i     32       drift limit in I, unsigned
track_limit_q     32       drift limit in Q, unsigned
track_margin[k]   16       signed margin m_k added to the tracked c of boundary k
track_ref[j]      2 x 32   reference centroid of class j (I and Q, two's complement)
================= ======== ==========================================================================

Class j is the state's code: 0 ground, 1 excited, 2 leakage. Boundary k compares the pair (u, v) of
classes (0, 1), (1, 2) and (0, 2) for k = 0, 1 and 2, which is the order the discriminator already uses
(a vote of 1 on boundary k means nearer to v).

Reload, generation and the running state
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every copy of the shadows to the active set reloads the qubit's tracking in the next cycle, the reload
cycle G. If the copy is made at the end of cycle a (see the APPLY rule), G = a + 1. From G + 1 on:

* each centroid equals its reference,
* the discriminator uses the host's coefficients of the new set,
* the qubit's generation number has stepped by one (8 bits, wrapping),
* a pending set or pending alarm is gone, and an active alarm is cleared.

This holds whether tracking is on or off in the new set, so switching tracking on or off between shots is
an ordinary APPLY. The generation counts copies since reset and is never cleared. An APPLY write takes at
least two cycles, so no more than 20 copies fall into the 40 cycles between a set's read and its
completion, and a reload drops a pending set outright, so 8 bits never wrap onto a stale set.

A qubit's tracking runs in a cycle when track_enable is set in its active set and it has no alarm,
pending or active.

Centroid updates
~~~~~~~~~~~~~~~~

The tracker takes each result of qubit q where the reset engine takes it, at the end of the feedback
network, RESULT_LATENCY cycles after its window's last sample at the ADC port. A result abandoned by a halt
of its group never gets there and moves nothing. A result taken in cycle t moves the centroid of its class
if, in cycle t, the qubit's tracking runs, the window's length equals track_length, the state is ground,
excited or leakage, and the result has no ADC fault. Ambiguous results and results with an ADC fault move
nothing. Heralds count like any other window.

With x the result's I (or Q) and c the centroid's I (or Q), both 32-bit two's complement, and d = x - c
computed in 33 bits, the move is

   delta = floor((d + 2^(k-1)) / 2^k) for k >= 1, and delta = d for k = 0

   c_new = c + delta

so delta rounds d / 2^k to nearest with halves rounded up. c_new always lies between c and x, so it fits
in 32 bits and nothing saturates. With k = 0 the centroid jumps to the result. For example, c = 100,
x = 103 and k = 1 give d = 3 and delta = floor(4 / 2) = 2, so c_new = 102, and c = 100, x = 97 give
d = -3 and delta = floor(-2 / 2) = -1, so c_new = 99.

The new value shows from cycle t + TRACK_UPDATE_DEPTH (3). A qubit's results are at least MIN_WINDOW (4)
cycles apart, so each update sees the one before it. Every qubit has its own update pipeline, so sixteen
results in one cycle all move their centroids.

Boundary sets
~~~~~~~~~~~~~

The shared boundary unit reads qubit q in every cycle r in which NOW mod TRACK_PERIOD (1,024) equals
q x TRACK_SLOT (64) and the qubit's tracking runs. It takes the centroids as they are in r, and the
references, limits, margins, threshold shift s and generation of the active set in r. The set is complete
in cycle r + TRACK_SET_LATENCY (40). Every tracked qubit is therefore recomputed once every 1,024 cycles.
A build with fewer qubits leaves the other slots unused.

For boundary k with the pair (u, v), where (Iu, Qu) and (Iv, Qv) are the read centroids:

1. A = Iv - Iu and B = Qv - Qu in 33 bits.
2. p is the smallest value, 0 or more, for which both floor(A / 2^p) and floor(B / 2^p) lie in
   -32,768 to 32,767. Then a = floor(A / 2^p) and b = floor(B / 2^p), 16-bit signed.
3. SI = Iu + Iv and SQ = Qu + Qv in 33 bits.
4. P = a x SI + b x SQ, exact.
5. R = floor((P + 2^s) / 2^(s+1)), that is P / 2^(s+1) rounded to nearest with halves rounded up.
6. C = R + m_k. If C lies outside -32,768 to 32,767, the set saturates.
7. The set's coefficients are a_k = a, b_k = b and c_k = C.

All divisions by powers of two round toward minus infinity (an arithmetic shift). The discriminator's
vote a_k x I + b_k x Q >= c_k x 2^s then holds on v's side of the perpendicular bisector of u and v, moved
by m_k x 2^s. As an example, take s = 0, ground at (1000, 0), excited at (3000, 0) and m_0 = 0. Boundary 0
has A = 2000, B = 0, p = 0, SI = 4000, SQ = 0, P = 8,000,000 and R = 4,000,000, which saturates. With
s = 8 the same pair gives R = floor(8,000,256 / 512) = 15,625, and the vote is 2000 x I >= 15,625 x 256,
that is I >= 2000, the midpoint.

The unit also checks every centroid against its reference. If the magnitude of I - I_ref of any class
is larger than track_limit_i, the set raises a drift alarm in I, and likewise in Q with track_limit_q
(the differences are taken in 33 bits and compared unsigned). A set that saturates raises a saturation
alarm. A set can raise several kinds at once.

Three exact perpendicular bisectors meet in one point, and their votes are never cyclic, so without
margins a tracked set leaves no ambiguous class. The rounding of a, b and C moves each boundary by less
than one step of its own scale, and with zero margins a result is ambiguous only inside the small triangle
that this rounding opens near the meeting point. The margins put the host's ambiguous region back: with
the three m_k chosen so that the boundaries no longer meet, the votes are cyclic inside the triangle they
enclose. The host picks the margins' signs and sizes from the same geometry it used for its own set.

Keeping and applying a set
~~~~~~~~~~~~~~~~~~~~~~~~~~

A set read in cycle r is kept only if no reload of the qubit falls in cycles r to r + TRACK_SET_LATENCY.
A kept set without an alarm becomes the qubit's pending set from r + TRACK_SET_LATENCY + 1 and replaces
an older pending set. A kept set with an alarm becomes a pending alarm instead, drops the pending set, and
stops the qubit's tracking from the same cycle: no centroid moves and no set is read until a reload.

Sets and alarms are applied at the qubit's shot starts. For a shot start in cycle c (the cycle the lane
takes its strobe) the apply cycle is c + TRACK_APPLY_DELAY (c + 2), which is also the reload cycle of a
copy that takes that shot. In the apply cycle:

* if a reload falls in the same cycle, the host's set wins and the pending set and alarm are dropped,
* otherwise a pending alarm becomes active, the pending set, if any, is dropped, and the boundaries stay,
* otherwise a pending set is applied: the discriminator uses its coefficients from c + 3 and the epoch
  steps by one from c + 3.

Every set that is applied was read after the qubit's last reload, which is the generation rule of the
design review: a set and its alarm are kept only while the generation they were read with is still the
qubit's generation, both at completion and at application. The discriminator's coefficients change only
in cycle c + 3 of a shot start c or in cycle G + 1 of a reload G. Since the lane has drained every window
of the qubit before it takes a strobe, no window is ever classified with two sets.

The boundary epoch counts applied tracked sets, 8 bits wrapping, and is never cleared, so the host can
tell which set classified a record. An applied alarm is active from c + 3 until the next reload. While it is active
the qubit's full records carry the alarm bit and its tracking status shows the alarm and its kinds. The
tracker reports the alarm to the register block on ``track_alarm_i[q]`` in cycle c + 3, so the qubit's
sticky TRACK error bit is set from c + 5 and raises the ERROR interrupt like every error bit. The
boundaries stay those of the last set applied before the alarm.

Records
~~~~~~~

Beat 1 of a full record carries the qubit's epoch (word 2 bits 15:8) and alarm (word 2 bit 16) as they are
when the reset engine builds the record. Both change only at a shot start or a reload, when the qubit has
nothing in flight, so every record of a shot carries the epoch and alarm that the shot started with.

Host readback
~~~~~~~~~~~~~

The host reads a qubit's live tracking state through a snapshot. A write of the qubit's index to
TRACK_SNAP, executing in cycle e, copies in cycle e + TRACK_SNAP_DELAY (e + 1) the qubit's three
centroids, the nine coefficients its discriminator uses, its status and NOW[31:0] of that cycle into the
snapshot registers. All of them come from the same cycle, so the host never sees half of an update or
half of an applied set. Software writes TRACK_SNAP, waits for its response, and then reads the snapshot,
which stays until the next TRACK_SNAP write. TRACK_STATUS shows the status of every qubit live in one
word.

Unit structure
~~~~~~~~~~~~~~

The update pipeline of a qubit has three stages with one 32-bit add each: the difference d, the rounding
shift, and the sum. The boundary unit is one pipeline with 16 x 16 multipliers, each in a stage of its own
with a register on both sides. It builds the 16 x 33 products from 16 x 16 partial products over several
stages, which its 64-cycle slot leaves ample time for, and pads its result to exactly TRACK_SET_LATENCY.
