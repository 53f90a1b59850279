Trace averaging
---------------

We calibrate the integration kernels, the NCO settings and the time of flight from the mean
down-converted trace of a qubit prepared in each state. The trace unit gives the host that mean. It
watches the down-converter output of one selected qubit and adds sample n of every captured window
into entry n of one of two bins, so after N windows entry n of a bin holds N times the mean of sample
n. A program marks the measures to capture with the CAPTURE flag and picks the bin with the BIN flag,
typically bin 0 after a ground preparation and bin 1 after an excited one. The unit has one tap for the
whole block and adds no stage, no constant and no wait to any other path, so records, triggers,
results and decoder beats are the same whether a run is armed or not.

Capture flags
~~~~~~~~~~~~~

MEASURE bit 15 (CAPTURE) and bit 16 (BIN) are legal in both modes and with every other flag. In a plain
measure they mark its window, in a conditional reset its first window only. A herald window is never
captured. The flags ride with the window's tag from the request to the down-converter output, together
with the window length, so the unit makes every decision at the window's first sample. A CAPTURE flag
on a measure of a qubit that is not selected is legal and ignored, so one program can serve all qubits
while the host steps the QUBIT field of TRACE_CTRL between runs.

Tap and capture test
~~~~~~~~~~~~~~~~~~~~

Let P(n) be the port cycle of word n of a window (see Windows). Sample n reaches the unit's tap in
T(n) = P(n) + TRACE_TAP_LATENCY (7), one cycle after it leaves the down-converter, because the unit
first registers the selected qubit's sample, tag and causes. The window is tested in T(0), and a window
whose sample 0 never reaches the tap is never tested. It is a candidate when all of these hold in
T(0):

* its measure has CAPTURE and the window is a plain window or the first window of a conditional reset,
* its qubit is the one in the QUBIT field of TRACE_CTRL,
* the unit is armed,
* its bin is in the run (bin 0 always, bin 1 when TWO_BINS is set),
* its bin holds fewer than N windows (a bin never holds more).

A window that is not a candidate is ignored and counts nowhere. A candidate is then judged in this
order:

============ ================================================================ ===================
outcome      condition                                                        effect
============ ================================================================ ===================
skipped      the shot carries a cause of the skip mask                         SKIPPED + 1
mismatch     the bin holds a window and its length differs from this one's     MISMATCH + 1
captured     otherwise                                                        COUNT + 1, added
============ ================================================================ ===================

The causes are those the qubit's engine has accumulated in the shot before P(0) + 6, by the cut-off rule
of Causes, which is the value the decoder port reads in its arrival cycles. The first captured window of
a bin fixes the bin's length. The counts of a bin change at the end of T(0), so a window tested in the
next cycle sees them.

The skip mask's reset value holds the channel, late and timeout causes and leaves out the state cause.
A calibration run starts before the boundaries are trained, when every result reads leakage or
ambiguous. A mask with the state cause would then skip every later window of a shot whose first
sample leaves the down-converter after the previous result has marked the shot, such as the excited
preparation's window of a shot that measured the ground preparation first. The mask may hold any of
the seven causes.

Sums
~~~~

Each bin has 1,024 entries, and entry n holds two signed 32-bit sums, I and Q, of the decimated samples
I18[n] and Q18[n] of the bin's captured windows (see Mixer and decimation). N is at most 16,384, so no
sum can overflow. Every sample of every captured window is added exactly once, at one sample per
clock, for back-to-back windows of any length in one bin at equal lengths and across the two bins at
any lengths.

A captured window whose samples carry an ADC fault (overrange or a word not valid) on any sample is
added all the same, because a sum cannot be undone, and counts in TAINTED at the end of its last
sample's tap cycle T(L - 1). A stopped window (below) never counts in TAINTED.

A halt of the selected qubit's group in cycle h, or the flush of its restart, stops a captured window
that is being added: no sample with T(n) > h is added, and if T(0) <= h < T(L - 1) the bin's sticky
INVALID bit is set at the end of h. The window stays counted. Once INVALID is set the bin's entries hold
unequal numbers of windows until the next arm, so window reads of the bin are refused and the host must
discard the run. A window with T(0) > h is flushed
before its test and counts nowhere.

RAM and write buffer
~~~~~~~~~~~~~~~~~~~~

The sums sit in one-port RAM as 512 words of four consecutive entries (256 bits, words 0 to 255 for bin
0 and 256 to 511 for bin 1). A captured window reads a word at the first sample of each group of four
and writes it back after the group's last sample, which is two accesses per four samples. The first
captured window of a bin writes its samples in place of the old contents and zero in the entries of its
last word past its length, so the RAM needs neither reset nor clear pass, and later windows add.

Two things make back-to-back windows harder. The write of a window's last, partial group and the first
read of the next window can fall in one cycle, and a window of 4 to 8 samples can read a word whose
previous write has not reached the RAM yet. A one-word write buffer takes a write that meets a read,
and a read of a word that is in the buffer or still being summed takes that word instead of the RAM's.
The host reads the RAM only while no window is being added, so it never meets a capture on the port.

Status and done
~~~~~~~~~~~~~~~

BUSY is high while a window is being added, from T(0) + 1 of a captured window through
T + TRACE_ADD_DEPTH (6), where T is the tap cycle of its last added sample (T(L - 1), or h for a
stopped window). The run is done when the unit is armed, every bin in the run holds N windows and BUSY
is low. DONE is high exactly then, and its rising edge sets INT_STATUS bit 4. A done run captures no
more windows, because every bin is full. A disarm clears DONE, and since the settings can change only
while the unit is disarmed, DONE always refers to the N and bins of the run that was armed.

Host access
~~~~~~~~~~~

The unit's settings and status are global registers:

======= ================ ====== ============ ===========================================================
offset  name             type   reset        fields
======= ================ ====== ============ ===========================================================
0x100   TRACE_CTRL       RW     0x00011A00   [0] ARM, [1] TWO_BINS, [7:4] QUBIT, [14:8] skip mask
                                             (bits of ``cause_t``, adc in bit 8 to exhausted in bit 14),
                                             [30:16] N, 1 to 16,384
0x104   TRACE_STATUS     RO     0            [0] ARMED, [1] BUSY, [2] DONE
0x110   TRACE_COUNT0     RO     0            bin 0: [14:0] windows added, [26:16] length (0 while
                                             empty), [31] INVALID
0x114   TRACE_TAINTED0   RO     0            [15:0] tainted windows of bin 0, saturating
0x118   TRACE_SKIPPED0   RO     0            [15:0] skipped windows of bin 0, saturating
0x11C   TRACE_MISMATCH0  RO     0            [15:0] length mismatches of bin 0, saturating
0x120   TRACE_COUNT1 ... RO     0            bin 1, as bin 0, 0x120 to 0x12C
======= ================ ====== ============ ===========================================================

The other offsets from 0x100 to 0x12C (0x108 and 0x10C) have no register, so they give DECERR.

A write of TRACE_CTRL is checked in its execute cycle (cycle 2). A write that clears ARM while ARM is
set is a disarm. It changes ARM alone and is refused with SLVERR only when BUSY is high in that cycle.
Every other write is refused with SLVERR when BUSY is high in that cycle, when ARM is set in the
register (so the write would arm again or change a setting of the run), when N is 0 or above 16,384,
or when QUBIT is not below the number of qubits. Otherwise it writes every field. The unit takes the
new settings in cycle 3.

A write that sets ARM while the unit is disarmed arms a new run in cycle 3: a window tested in cycle 3
or later is tested in the new run, and DONE in cycle 3 already belongs to it. Every count, length and
INVALID bit is cleared at the end of cycle 3, so a register read that takes them in cycle 3 (its cycle
2) still returns the old run's values and one that takes them in cycle 4 or later the new run's. The tap
registers the new qubit's samples from cycle 3, so after a change of QUBIT the first window that can
be captured has T(0) = 4 at the earliest. A disarm stops new captures from cycle 3, and the counts
and sums stay for the host. No write is accepted while a window is being added, which keeps a re-arm
from meeting a window of the old run. Because back-to-back windows keep BUSY high, the host stops the
lanes that capture before it disarms a run that has not finished.

ARMED in TRACE_STATUS is the unit's own view of ARM (from cycle 3 of the write), and BUSY and DONE are as
above. The counts, lengths and flags show from the cycle after the event that changes them. The
register block reads all of them in cycle 2 of a read, like its other inputs.

Trace window
~~~~~~~~~~~~

The sums are read through a window at 0x38000. Entry n of bin b is at 0x38000 + b x 0x2000 + n x 8,
with the I sum in the first word and the Q sum in the second. For example, the Q sum of entry 5 of bin
1 is at 0x3A02C. A read of an entry at or past its bin's length, or of an empty bin, returns 0. Writes
to the window are ignored and complete with OKAY, and for the wait rule of Bus behaviour they count as
RAM window writes.

A window read follows the RAM window timing of Bus behaviour, and the unit decides it in cycle 3 of the
read, the cycle in which it would use the RAM. The unit is idle in that cycle when it is not armed or
the run is done, and BUSY is low. An idle unit returns the entry with OKAY, and a busy or armed one
refuses the read (SLVERR, data 0). A read of a bin whose INVALID bit is set is refused in the same way,
and it does not reach the RAM. Windows use the RAM only while the unit is armed or BUSY, so a read
never shares a RAM cycle with a capture.

Host and hardware meetings
~~~~~~~~~~~~~~~~~~~~~~~~~~

============================================ =========================================================
meeting                                      outcome
============================================ =========================================================
an arm write and a window read               the read is decided in its cycle 3: before the arm's
                                             cycle 3 it returns the old run's entry, from the arm's
                                             cycle 3 on it is refused
an arm and a window whose T(0) is cycle 3    the window is tested in the new run
of the write
a disarm while a window is being added       refused with SLVERR, the run goes on
a disarm and a window tested in its execute  the window is tested and captured with the old
cycle                                        settings, the disarm is accepted because BUSY rises
                                             only in the next cycle, and the window finishes with
                                             the qubit and bin it started with
a global reset                               counts, lengths, flags, status and TRACE_CTRL return
                                             to their reset values, and the RAM is left as it is
============================================ =========================================================

For example, the host arms a two-bin run of N = 1,000 for qubit 3 with the reset skip mask (TRACE_CTRL
= 0x03E81A33), runs 1,000 shots that prepare ground and measure with CAPTURE and BIN 0, then prepare
excited and measure with CAPTURE and BIN 1, waits for DONE, and reads TRACE_COUNT0 and TRACE_COUNT1,
which both hold 1,000 windows of the same length with INVALID clear. The mean of entry n of bin b is
then its I and Q sums divided by 1,000.
