Decoder port
------------

An error-correcting experiment needs the syndrome results in an external decoder while the shots still
run, long before the host reads the ring. The decoder port is an AXI4-Stream master that sends one beat
for every result of a lane-requested window of the qubits it serves, with enough of the shot's state
that the decoder never takes a result of a marked shot for a clean one. It runs beside the result
stream and takes nothing from it: records, triggers and the timeline are the same whatever the decoder
does with TREADY.

Port
~~~~

============================ ====== ========== ==================================================
port                         dir    width      function
============================ ====== ========== ==================================================
dec_tvalid_o                 out    1          a beat is on dec_tdata_o
dec_tready_i                 in     1          the decoder takes the beat in this cycle
dec_tdata_o                  out    128        the beat, laid out below
============================ ====== ========== ==================================================

A beat is taken in a cycle where ``dec_tvalid_o`` and ``dec_tready_i`` are both high. Once valid, a beat
stays on the port with its data unchanged until it is taken. ``dec_tvalid_o`` and ``dec_tdata_o`` come
from registers, and ``dec_tready_i`` keeps the port timing rule of Port timing: it ends in the register
slice at the output and reaches no FIFO read in its own cycle. In reset and in the first cycle out of
reset ``dec_tvalid_o`` is low.

Beats
~~~~~

A result arrives at the feedback network in cycle t = E + 19 (see Feedback network). It gives a beat
when all of these hold in t:

* the port is enabled (DEC_CTRL bit 0) and the qubit's bit of DEC_MASK is set,
* the window is the window of a plain measure or the first window of a conditional reset, or it is a
  herald window and the qubit's bit of DEC_HERALD is set,
* the result reaches its engine, so a result that a flush drops in t gives none.

The beat is in its qubit's queue at the end of t. Each qubit has a queue of two beats. In every cycle
in which the FIFO of DECODER_FIFO_DEPTH (32) beats is not full, as it stands at the start of the cycle,
the arbiter moves the oldest beat of one queue into it. It takes the qubits in turn, starting from the
qubit after the one it moved last (from qubit 0 after reset), so a beat that enters its queue in t is
written into the FIFO in t + 1 at the earliest. A FIFO read in the same cycle does not make room for
that cycle's write.

The FIFO feeds an output slice that holds the beat on the port and one spare. In every cycle in which the
spare is empty at the start of the cycle and the FIFO holds a beat, the FIFO's oldest beat is read. It
is on the port from the next cycle if the port holds no beat or its beat is taken in this cycle, and it
goes into the spare otherwise. The spare's beat moves onto the port in the cycle after the port's beat
is taken. So with the queue and the FIFO empty and TREADY high, the beat is written into the FIFO in
t + 1, read in t + 2 and on the port in t + DECODER_LATENCY (3). Beats of one qubit keep their order.

=========== ====== =====================================================================================
bits        width  field
=========== ====== =====================================================================================
47:0        48     timestamp: the port cycle of the window's first word, t - RESULT_LATENCY - L + 1 for
                   a window of L words, or the halt cycle h for a halt beat
79:48       32     the lane's shot number in t (as in records)
83:80       4      qubit
91:84       8      measure index of the window (255 when the lane's count stopped there)
93:92       2      reported state (``qstate_e``), 0 in a halt beat
94          1      ADC fault of the result, 0 in a halt beat
95          1      herald: the beat belongs to a herald window
96          1      shelved: the window was shelved (see Excited-state shelving)
103:97      7      the shot's causes (``cause_t``, bit 97 adc to bit 103 exhausted)
104         1      halt beat
111:105     7      reserved, 0
127:112     16     sequence number
=========== ====== =====================================================================================

The causes are those the qubit's engine has accumulated in the shot before t, by the cut-off rule of
Causes: every cause found before the arrival cycle, whether a record has carried it yet or not. The
result's own ADC fault and state, found in t, are in their own fields and not among the causes. For
example, lane 3 plays at ts 100 into a drive channel whose ready is low and measures at ts 110 with a
window of 8 words. In a shot with T0 = 1000 the play's fault is found in 1107, the window covers 1116 to
1123 and the result arrives in 1142, so its beat has cause channel. A result whose shot is already late
or timed out carries late or timeout in the same way.

Halt beats
~~~~~~~~~~

A halt of a group in cycle h, or the flush of a restart of a running group, abandons the windows of its
qubits. In h + 1, with the halt records, every member whose qubit has an outstanding window in h sends
one halt beat, if the port is enabled and the qubit is in the mask in h + 1. A lane's window is
outstanding in h when the lane presented its measure request in or before h and the window's result
did not reach the engine before h, so a request still waiting for ``meas_ready`` counts, and so does a
window whose result would arrive in h itself, because the flush drops that result. A herald window is
outstanding in h, if the qubit's herald bit is set in h + 1, when the result that schedules it (the
previous result of the reset) reached the engine before h and the herald's own result did not. The halt
beat carries the halt cycle as its
timestamp, the lane's shot number, the index of the oldest outstanding window, its herald and shelved
flags, the causes accumulated before h plus halt, and bit 104 set. It is numbered in the sequence like
any beat. A member with no window outstanding sends none, and the other groups' qubits are not touched.
A restart of a stopped or halted group has no window outstanding and sends nothing.

Sequence numbers and drops
~~~~~~~~~~~~~~~~~~~~~~~~~~

The arbiter finds a full queue when both entries are taken and it does not move one of them in the same
cycle. A beat that meets a full queue is dropped. The FIFO holds the arbiter off when it is full, so
beats are lost only at the queues, and no beat is ever sent twice.

The 16-bit sequence counter works like the record stream's, and it is 0 after reset. It steps by one for
every beat written into the FIFO and by one for every drop, so consecutive beats on the port differ by
one plus the drops between them, modulo 2\ :sup:`16`. A drop in t is counted in t + 2, and when a beat is
written and drops are counted in the same cycle, the beat takes the counter's value and the drops take
the next numbers. For example, with the counter at 41, a drop in 100 and a beat that arrives in 101
(written in 102), the beat takes 41 and the drop 42. Every drop also counts in DEC_DROP_COUNT, which
stops at 0xFFFFFFFF and so gives the whole number of drops where the 16-bit gap only gives it modulo
2\ :sup:`16`.

Nothing else waits for the port. With TREADY low for a long time the FIFO and then the queues fill, and
every later beat is dropped and counted until the decoder takes beats again.

Settings and host access
~~~~~~~~~~~~~~~~~~~~~~~~

The port has its registers in the global block:

======= ================ ====== ======= ===========================================================
offset  name             type   reset   fields
======= ================ ====== ======= ===========================================================
0x0E0   DEC_CTRL         RW     0       [0] ENABLE
0x0E4   DEC_MASK         RW     0       [15:0] qubits served by the port
0x0E8   DEC_HERALD       RW     0       [15:0] send the herald windows of the qubit
0x0EC   DEC_DROP_COUNT   RW     0       beats dropped at a full queue, saturating
0x0F0   DEC_SEQ          RW     0       [15:0] the next sequence number
0x0F4   DEC_STATUS       RO     input   [0] a beat is waiting on the port, [1] a queue or the FIFO
                                        holds a beat
======= ================ ====== ======= ===========================================================

Mask and herald bits of qubits the build does not have read as 0 and ignore writes. DEC_CTRL, DEC_MASK
and DEC_HERALD reach the port in cycle 3 of their write. A result or halt beat is judged by the settings
as they are in its own cycle (t, or h + 1 for a halt beat), so one in cycle 2 of the write follows the
old settings and one in cycle 3 the new ones. A change never touches beats already in a queue, the FIFO
or on the port: they are all sent. Disabling the port therefore stops new beats, and DEC_STATUS bit 1
shows when the last queued beat has left.

The drops counted in a cycle (up to 16) reach the register block as an event input, with the rule of
Event inputs: drops counted in cycle c act at the end of c + 1, together with a write whose execute
cycle is c + 1. DEC_DROP_COUNT is loaded by a write and cleared by the COUNTER_CLEAR command like
DROP_COUNT, with the drops that act in the same cycle added on top, and the sum stops at 0xFFFFFFFF.
For example, a write of 0 whose execute cycle meets three drops leaves 3.

A write of DEC_SEQ loads the sequence counter in cycle 3 of the write. A beat written into the FIFO in
that cycle takes the loaded value, and drops counted in that cycle take the numbers after it, so the
numbers after a load follow on from the loaded value without a gap or a repeat until they wrap.
DEC_STATUS bit 1 is high while a beat is in a queue, the FIFO or the spare of the output slice.

Global reset
~~~~~~~~~~~~

``rst_ni`` clears the port asynchronously like the rest of the block. A beat is delivered if the
decoder takes it in a cycle that ends before ``rst_ni`` falls. When ``rst_ni`` falls in cycle c, after
the rising edge that begins c and before the one that ends it, the beats taken up to c - 1 are
delivered and every other beat is lost. This includes the beat on the port, the one in the spare,
those in the FIFO and the queues, and the results that arrive from c on, which give no beat at all.
``dec_tvalid_o`` is low from the fall of ``rst_ni``, so no beat is taken in c even with
``dec_tready_i`` high. Nothing that was lost is sent again. The sequence counter, DEC_DROP_COUNT, the
settings and the arbiter's turn return to their reset values, so the first beat after the reset has
number 0 and comes only once DEC_CTRL is written again. A decoder should therefore take a global
reset as the end of the stream, whatever the numbers of the last beats were.

For example, every qubit measures a window of 16 words at ts 20 in a shot with T0 = 1000, so 16 results
arrive in 1060 and their beats are on the port from 1063, one per cycle. TREADY is low in 1066 and
1067, and ``rst_ni`` falls just after the rising edge that begins 1070. The beats of qubits 0 to 4,
taken in 1063, 1064, 1065, 1068 and 1069, are delivered. The beat of qubit 5 on the port, those of
qubits 6 to 8 in the FIFO and those of qubits 9 to 15, which are still in their queues, are lost.
