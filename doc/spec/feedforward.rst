Syndrome feedforward
--------------------

Feedforward lets a lane play a correction that depends on the results of several qubits at once, for
example the ancillas of a code round, without a branch per qubit. The block holds FF_TABLES (4) lookup
tables. Each table names up to eight source qubits, turns their latest results into an 8-bit syndrome
and looks up a 32-bit word that holds a 2-bit pulse code for each of the 16 qubits. A lane that acts
FEEDFORWARD on a table plays the pulse that its own two bits of the word select, exactly PLAY_LATENCY
cycles after it acts, provided that every source result belongs to the lane's shot and to the measure
that the lane names. Sources and targets may sit in any groups.

Tables
~~~~~~

=========== ======= ==============================================================================
setting     width   meaning
=========== ======= ==============================================================================
enable      1       the table forms syndromes and answers lookups, a disabled table always misses
mask        16      source qubits, at most eight bits set (bit q is qubit q)
states      4       state set, bit s set means a source whose state is s gives a syndrome bit of 1
entries     256x32  entry e holds the codes for syndrome e, bits 2q + 1:2q for qubit q
=========== ======= ==============================================================================

The syndrome bit j belongs to the j-th source of the mask in ascending qubit order. For a mask of
0x00A6 (qubits 1, 2, 5 and 7) bit 0 comes from qubit 1, bit 1 from qubit 2, bit 2 from qubit 5 and bit 3
from qubit 7, and bits 7:4 are 0. The bit is 1 when the source's entry in the feedback network holds a
state that is in the state set. With a state set of 0010 an excited source gives 1 and every other
state gives 0, and so does a source whose entry is not valid. Whether the entries belong to the lane
is decided by the match below, and a lookup that does not match plays no word.

The code of qubit q picks its pulse:

====== =====================================
code   pulse on drive channel q
====== =====================================
0      ``identity_pulse``
1      ``ff_pulse[0]`` (ff1)
2      ``ff_pulse[1]`` (ff2)
3      ``ff_pulse[2]`` (ff3)
====== =====================================

The three ff pulse IDs are per-qubit configuration fields with the same shadow and apply rule as the
other pulse IDs (see Per-qubit configuration). A feedforward trigger never sets the phase reset.

A mask bit of a qubit that the build does not have (q of N or more) names a source whose entry is never
valid, so every lookup of such a table misses. A table with an empty mask has a syndrome of 0 and hits
every lookup, since no source can disagree.

FEEDFORWARD
~~~~~~~~~~~

FEEDFORWARD t, i is opcode 7 (EXT) with sub-opcode 0. Its operands are the table t in bits 1:0 and the
measure index i in bits 7:4, counted from the lane's measure bases like the index of a BRANCH. Bits 3:2
and 17:8 are reserved. It acts in A like a PLAY: it can be late, then it acts as soon as it can and marks
the shot late, and it does not make the lane wait.

Acting in A, lane q looks up table t on the feedback network's entries as a BRANCH acting in A would
see them. A result that arrives in A counts, and one that arrives in A + 1 does not. The lookup hits
when the table is enabled and every source s of its mask has a valid entry whose shot equals lane q's
shot and whose index equals base(s) + i, where base(s) is lane q's measure base of s in A. The sum stops
at 255, which never matches, as for BRANCH.

=========================================================== ================================================
lookup in A                                                 outcome
=========================================================== ================================================
hit                                                         trigger in A + PLAY_LATENCY with the code's pulse
hit, some source entry carries an ADC fault                 trigger as above, ``cause adc`` for lane q's shot
table disabled, or some source absent, stale or flushed     no trigger, ``cause timeout`` for lane q's shot
=========================================================== ================================================

A hit with the code 0 still triggers the identity pulse, so every hit shows at the port. The trigger is
an ordinary lane trigger at the drive port: a low ready in its port cycle drops it with cause channel, and
an engine trigger in the same port cycle wins over it (see Drive channels). A lookup's timeout or adc
mark is reported in A + PLAY_LATENCY + 1, the cycle of the drive channel's fault report for the same
slot, and is charged to the shot that lane q is in at A. It reaches the records like a branch timeout.

Lane triggers
~~~~~~~~~~~~~

Every lane trigger, a PLAY or a FEEDFORWARD, is at the drive port exactly PLAY_LATENCY (6) cycles after
the instruction acts. The lookup needs that long, and a PLAY waits the same time, so lane triggers leave
in the order their instructions act and two of them never meet in one port cycle. The lane keeps the
port slot A + PLAY_LATENCY from the act on, and a FEEDFORWARD that misses leaves its slot empty.

With A set to the earliest deadline, a correction reaches the drive port FEEDFORWARD_LATENCY =
RESULT_LATENCY + PLAY_LATENCY = 25 cycles after the port cycle of the last word of the last source
window. The specification's limit for this figure is 32 cycles, and the design checks RESULT_LATENCY +
PLAY_LATENCY <= 32 and PLAY_LATENCY <= 8 when it elaborates. For example, with the last source window
ending in E = 1,000 its result arrives in 1,019, a FEEDFORWARD at A = 1,019 hits and its trigger is at the
port in 1,025, while the same FEEDFORWARD at A = 1,018 misses.

A WAIT or stop of lane q drains until every one of its lane triggers has passed its port cycle and its
fault check, as for PLAY.

Measure bases of a table
~~~~~~~~~~~~~~~~~~~~~~~~

ADVANCE has a table form for loops over code rounds. With bit 12 set, ADVANCE t, n adds n to lane q's
measure base of every source in the mask of table t, each sum stopping at 255. Its operands are the
table in bits 1:0 and the count in bits 11:4, and bits 3:2 are reserved. It uses the mask as it is in
the act cycle, whether or not the table is enabled. A FEEDFORWARD or BRANCH that acts in the next cycle
already sees the new bases.

Entries of stopped sources
~~~~~~~~~~~~~~~~~~~~~~~~~~

The feedback network clears the entry of source s when lane s takes a shot strobe or stops, as a halt of
its group does. The entry is cleared from the cycle after the take or the stop, so a BRANCH or
FEEDFORWARD that reads the entries in a later cycle misses it. A consumer in another group that still
works on the source's old shot therefore times out and says so, and a result of a stopped source can
never match again after the shot number wraps. A lane takes a strobe or stops only after its own
measures have drained, so no result of the source is in flight at that moment.

Halts
~~~~~

A halt of a source's group flushes the source's entry, so lookups that read the entries after the flush
miss. A halt of the target lane's group cancels the lane's reserved slots and lookups in flight: no
feedforward trigger of the lane reaches the port after the halt cycle, and no cause of a cancelled
lookup is reported.

Host access
~~~~~~~~~~~

The host writes the enable at any time, and a FEEDFORWARD that acts in A uses the enable as the register
holds it in A + 1. The mask, the state set and the
entries are accepted, for writes and reads, only while the table is disabled and no lookup of the table
is in flight; any other access is refused with SLVERR and changes nothing. A lookup is in flight from
the cycle after its FEEDFORWARD acts through its port cycle, whether it hits, misses or is cancelled by
a halt, and a lookup of a disabled table is in flight as well. A mask write with more than eight bits set
is refused with SLVERR. The register section gives the addresses and the cycle in which each access is
checked.

While a table is enabled it reads its entry RAM in every cycle, and the host never reaches the RAM. The
refusal rule keeps the host off the RAM from the cycle the table is enabled until the last read of a
lookup has passed, in hardware, so no host access can meet a lookup on the RAM.
