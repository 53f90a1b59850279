Resonator depletion
-------------------

After a readout the resonator keeps ringing for a while, and a qubit that is driven again before the
photons have left sees a shifted frequency. A depletion pulse on the readout line empties the resonator
faster. A MEASURE with the DEPLETE flag (bit 14) asks the readout channel of its qubit for that pulse
after every window of the measure: the window of a plain measure, and the first window and every herald
window of a conditional reset. The trigger goes to the qubit's readout trigger port a fixed delay after
the window's last word, so the readout channel can play the pulse at an exact time. The flag combines
freely with the mode and the LRU flag.

Settings
~~~~~~~~

Both settings are part of the qubit's shadowed configuration and are applied with APPLY like the rest of
it. ``qubit_cfg_t`` carries them:

================= ======== ==========================================================================
field             width    meaning
================= ======== ==========================================================================
depletion_pulse   8        pulse ID on ``readout_pulse_o[q]`` (PULSE bits 31:24)
depletion_delay   8        delay d from the window's last word to the port cycle, 0 to 255
                           (DEPLETION bits 7:0)
================= ======== ==========================================================================

Timing
~~~~~~

Let the engine request a window in cycle c (its ``win_req`` cycle), so that the window's first word is
at the ADC port in c + WINDOW_LEAD (c + 4), and let L be its length. Its last word is at the port in
E = c + WINDOW_LEAD + L - 1, and its depletion trigger is on the readout port in the port cycle

    T = E + depletion_delay.

E is known when the window is requested, so the trigger is scheduled from the request and a delay of 0 is
exact. For a plain measure that acts in A and is accepted in A + 1, E = A + MEAS_LEAD + L - 1. The
herald windows of a conditional
reset follow the round timing of Heralding and retries, and each gets its own trigger in its own E + d.
For example, a MEASURE of 8 words that acts in 1000 has its window on the port from 1006 to 1013:

================ =============== ===============
delay            port cycle      fault report
================ =============== ===============
0                1013            1014
1                1014            1015
255              1268            1269
================ =============== ===============

A window whose result is missing or carries an ADC fault still has its trigger, because the trigger
depends only on the window's timing. A halt cancels only the triggers whose port cycle is later than the
halt (see below), so a window that the halt abandons keeps a trigger that was already on the port.

Readout trigger port
~~~~~~~~~~~~~~~~~~~~

Each qubit has its own port: ``readout_valid_o[q]``, ``readout_pulse_o[q]`` and ``readout_ready_i[q]``.
``readout_valid_o[q]`` is high for exactly one cycle, the port cycle T, with ``depletion_pulse`` on
``readout_pulse_o[q]``. Both outputs come straight from registers and do not depend on the ready input.
The trigger is taken if ``readout_ready_i[q]`` is high in T. A trigger that meets a low ready is dropped
and never held, because a late pulse would overlap what the program does next. The channel reports the
fault to the engine in T + 1, and the engine marks the current shot with cause channel in that cycle,
exactly as it does for a drive fault reported in that cycle (see Causes). A channel fault of either port
is a shot error, so it also ends the retries of a conditional reset in progress.

The causes of a shot reach the records as the Causes section describes: a record carries every cause
found before the cycle in which it appears. A plain measure's record appears in E + 20, so it carries the
fault of its own trigger for a delay of 18 or less. The record of a measure with the LRU flag appears in
E + 25 and carries it for a delay of 23 or less, and a reset record, in E_last + 25, carries the faults
found up to E_last + 24. With a longer delay the next record of the shot or its shot error record
carries the fault. The shot cannot end first, because the lane drains until the report (see below). A
fault found in the cycle of a halt goes into the halt record, as for the drive channel.

``readout_ready_i[q]`` ends in the fault flag of its channel, like ``drive_ready_i[q]`` (see Port
timing). In reset ``readout_valid_o`` is low and nothing is pending.

Pending triggers
~~~~~~~~~~~~~~~~

The windows of one qubit never overlap and are at least MIN_WINDOW (4) words long, so their last words
are at least 4 cycles apart and so are the port cycles of their triggers. With back-to-back 4-word windows
and a delay of 255, DEPLETION_PENDING (64) triggers are between their window's end and their port cycle at
once, beside at most two requested windows whose last word has not yet arrived, so up to 66 triggers
are between their window's request and their port cycle. The channel keeps a short queue of requested
windows and a line of one bit for every cycle of the delay, and moves each trigger into the line at its
own port cycle shortly before its window ends, so every pattern of windows fits. No trigger is lost,
merged with another or moved to another cycle.

The channel reads ``depletion_delay`` and ``depletion_pulse`` between a window's request and its
trigger's port cycle. A configuration copy reaches a qubit only at its shot start or while it is idle,
and both come after the lane has drained, so neither setting changes while a trigger of the qubit is
pending. The channel asserts this.

Halts and draining
~~~~~~~~~~~~~~~~~~

A halt or a restart of the qubit's group in cycle h flushes the readout channel like the drive channel.
Every trigger whose port cycle is later than h is cancelled, including those of windows that have not yet
ended, and the channel is idle from h + 1. A trigger that is on the port in h itself goes out, and nothing
is reported for it. The channels of other groups are not touched.

The channel is busy from the cycle a window with the flag is requested through the fault report of its
trigger in T + 1. Its busy is part of the lane's ``drive_busy_i``, so a WAIT or a stop drains until the
last depletion trigger of the qubit has passed its port cycle and been checked, and an idle copy waits for
it too. For example, a plain MEASURE of 4 words with the flag acting in 1000 and a delay of 255, followed
by a WAIT in 1001, has its window end in 1009 and its trigger in 1264. The channel is busy until 1265, so
t is 1266 and ``shot_end_o`` is high in 1267.

The engine's arrival at the implicit barrier of a conditional reset does not wait for depletion triggers,
so the group completion bound is unchanged, and triggers of a reset that is already released can still
be pending while the lane goes on. The hardware never stretches a round or moves a window for a depletion
pulse. Choosing the delay, the pulse and the settle time S of the round so that the pulse ends before the
next window of the qubit opens is the duty of software.
