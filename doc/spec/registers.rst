Registers
---------

The host configures and watches the block through a 32-bit AXI4-Lite slave with an 18-bit byte address.
Every register is one aligned 32-bit word. The map is split into a global block, one block per qubit for
configuration, counters and status, one block per group, one block per feedforward table, and windows
onto the instruction, kernel and feedforward table RAMs. The C header ``sw/aq_regs.h`` carries the same
addresses, field positions and reset values, and the register testbench reads its expected values
through that header.

Reserved bits read as 0 and ignore writes. Registers of qubits and groups that a build does not have
(index N or more) are unmapped, so the 1 x 4 build has the same map with blocks 4 to 15 missing. Every
build has all four feedforward tables.

Address map
~~~~~~~~~~~

=========== ======== ============ ==================================================================
base        stride   instances    contents
=========== ======== ============ ==================================================================
0x00000                           global registers
0x01000     0x100    N qubits     configuration shadows, APPLY, APPLIED_SHOT
0x03000     0x20     N groups     group commands, halt status, barrier watchdog
0x04000     0x20     N qubits     counters
0x05000     0x10     N qubits     sticky error status and lane status
0x06000     0x10     4 tables     feedforward table settings and status
0x07000                           tracking snapshot
0x10000     0x1000   N qubits     instruction RAM window (512 instructions)
0x20000     0x1000   N qubits     kernel RAM window (1,024 weights)
0x30000     0x400    4 tables     feedforward entry window (256 entries)
0x38000     0x2000   2 bins       trace window (1,024 entries of two words)
=========== ======== ============ ==================================================================

Everything else in the 256 KiB space is unmapped. The register tables below use these access types:

====== ==========================================================================================
type   behaviour
====== ==========================================================================================
RO     read only, writes are ignored and complete with OKAY
RW     read and write
W1C    a bit written with 1 is cleared, a bit written with 0 is left alone
W1S    a bit written with 1 is set, writing 0 has no effect, hardware clears it
WO     command, reads return 0
====== ==========================================================================================

Bus behaviour
~~~~~~~~~~~~~

The slave takes one write and one read at a time, and the two proceed independently. AWPROT and ARPROT
are ignored. A write starts once both its address and its data have been taken, in either order. We
count cycles from the cycle in which the later of the two handshakes completes (cycle 0):

* cycle 1, the address is decoded
* cycle 2, the write is executed, and the register holds the new value from cycle 3
* cycle 3, BVALID is asserted and stays asserted until BREADY

The one exception is a write that commits an instruction and reaches the lane (see RAM windows). It waits
for the lane's answer, so its BVALID is asserted in cycle 6. A commit that the block refuses in its check
cycle never reaches the lane and answers in cycle 3.

For a read, cycle 0 is the cycle of the AR handshake:

* cycle 1, the address is decoded, a RAM window read is issued and a read of NOW_LO latches NOW
* cycle 2, the register is sampled, or a RAM window read is on the RAM ports
* cycle 6, RVALID is asserted with the data and stays asserted until RREADY

The RAM ports return read data two cycles after the request, because the top registers each request
once more next to its RAM. Every read takes the same six cycles, whether it reaches a RAM or not.

AWREADY, WREADY and ARREADY are low while a transfer of their direction is in progress, up to and
including the cycle of the B or R handshake. The next address can be taken one cycle after that
handshake. A read in the window space (0x10000 to 0x3FFFF) whose cycle 1 meets the execute cycle of a
RAM window write waits one cycle, because both use the same RAM ports, so its later cycles move back by
one. A read there waits in the same way for the execute cycle of an FF_CTRL write, for the reason given
under Feedforward tables.

All ready and valid outputs are registers that reset to 0, so no transfer is accepted while ``rst_ni`` is
low. The readies rise at the first clock edge after the reset is released, and a transfer offered in the
first cycle out of reset is taken one cycle later as usual. A reset in the middle of a transfer drops it
without a response, and the master must not wait for one.

Every access gets one of three responses. A refused write changes nothing and issues no command. A
refused read returns 0.

======== =======================================================================================
resp     cases
======== =======================================================================================
OKAY     every other access, including writes to RO registers and reads of WO registers
SLVERR   address not a multiple of 4 (inside a mapped word)
SLVERR   WSTRB other than 0xF
SLVERR   RAM window access while the owning qubit is not idle
SLVERR   FF_MASK, FF_STATES or feedforward entry access while the table is not open
SLVERR   FF_MASK write with more than eight of bits 15:0 set
SLVERR   instruction window read or commit that the lane refuses
SLVERR   configuration shadow write while that qubit's APPLY is pending
SLVERR   GROUP value not below the number of groups
SLVERR   TRACK_SNAP qubit field (bits 3:0) not below the number of qubits
SLVERR   TB_SOURCE value 3
SLVERR   TB_CMD or GROUP_CMD with more than one command bit set
SLVERR   STREAM_CTRL write that changes FULL_MODE while the stream is enabled
SLVERR   STREAM_CTRL write that enables the stream while RING_BASE is not aligned to RING_SIZE
SLVERR   RING_BASE_LO, RING_BASE_HI or RING_SIZE write while the stream is enabled
SLVERR   RING_SIZE value outside 12 to 24
SLVERR   SHELVE write with a shelve lead below SHELVE_LEAD_MIN
SLVERR   TRACE_CTRL write refused by the trace unit's rules (see Trace averaging)
SLVERR   trace window read while the trace unit is not idle in the read's cycle 3, or of a bin
         whose INVALID bit is set
DECERR   no register at the address, or a qubit or group index the build does not have
======== =======================================================================================

DECERR takes precedence over the SLVERR cases, and an unaligned address counts as the word that
contains it.

Event inputs
~~~~~~~~~~~~

The block registers these inputs on entry: ``counter_event_i``, ``cause_event_i``, ``drop_i`` with
``drop_qubit_i``, ``track_alarm_i``, ``shot_start_i`` with ``shot_i``, ``group_halted_i``,
``stream_error_i``, ``stream_busy_i``, ``tail_error_i``, ``timebase_running_i``, ``timebase_done_i``,
and ``qubit_idle_i`` where it decides a configuration copy. An event on one of them in cycle c acts at the end of cycle c + 1,
together with a write whose execute cycle is c + 1, and shows in the counters, ERROR bits and interrupts
from cycle c + 2. TB_STATUS, STREAM_STATUS and GROUP_HALTED show the registered copy of their inputs as a
level, so they show a change of their input in cycle c to a read whose cycle 2 is c + 1 or later. The other
inputs are read as they are in the read's cycle 2. ``qubit_idle_i`` and ``ff_open_i`` are used
unregistered for the window and table checks, and ``instr_error_i`` is taken with the read data of its
request.

A qubit is idle when its lane is stopped or halted and nothing of the qubit is in flight, which is what
the lane reports on ``idle_o``. A lane that waits for a shot strobe is not idle.

Global registers
~~~~~~~~~~~~~~~~

Registers marked as input show the named port of the block.

======= ================ ====== ============ ====================================================
offset  name             type   reset        fields
======= ================ ====== ============ ====================================================
0x000   ID               RO     0x41514355   "AQCU"
0x004   VERSION          RO     0x00010007   [31:16] major, [15:0] minor
0x008   CONFIG           RO     0x00100802   [7:0] feedlines, [15:8] qubits per feedline,
                                             [23:16] qubits (value of the 2 x 8 build)
0x00C   SCRATCH          RW     0            free for software
0x010   CMD              WO                  [0] COUNTER_CLEAR, [1] ERROR_CLEAR
0x020   TB_SOURCE        RW     0            [1:0] shot source: 0 software, 1 external, 2 periodic
0x024   TB_PERIOD        RW     0            shot period in cycles
0x028   TB_REPEAT        RW     0            number of shots
0x02C   TB_CMD           WO                  [0] START, [1] STOP, [2] SOFT_SHOT
0x030   TB_STATUS        RO     input        [0] running, [1] done
0x034   NOW_LO           RO     input        NOW[31:0], latches NOW[47:32] into NOW_HI
0x038   NOW_HI           RO     0            [15:0] NOW[47:32] latched by the last NOW_LO read
0x03C   SHOT_NUMBER      RO     input        number of the last strobe sent, from that strobe's
                                             cycle on, and 0 after reset and from a start until
                                             the run's first strobe
0x040   ROTATION         RW     0            [2f+1:2f] sample rotation of feedline f, the bits
                                             of a feedline that the build lacks read 0 and
                                             ignore writes
0x080   STREAM_CTRL      RW     0            [0] ENABLE, [1] FULL_MODE
0x084   RING_BASE_LO     RW     0            [31:12] ring base bits 31:12
0x088   RING_BASE_HI     RW     0            [7:0] ring base bits 39:32
0x08C   RING_SIZE        RW     12           [4:0] log2 of the ring size in bytes
0x090   STREAM_HEAD      RO     input        head pointer of the result stream
0x094   STREAM_TAIL      RW     0            tail pointer, owned by software
0x098   STREAM_STATUS    RO     input        [0] error, [1] busy, [2] tail error
0x09C   DROP_COUNT       RW     0            dropped records, saturating counter
0x0C0   ERROR_CAUSE      W1C    0            causes seen on any qubit, bits as ERROR below
0x0C4   ERROR_QUBIT      RO     0            [q] qubit q has a sticky error bit set
0x0C8   INT_STATUS       W1C    0            interrupt sources, see below
0x0CC   INT_ENABLE       RW     0            one enable per INT_STATUS bit
0x0D0   GROUP_HALTED     RO     input        [g] group g is halted
0x0D4   QUBIT_IDLE       RO     input        [q] qubit q is idle
0x0E0   DEC_CTRL ...     RW/RO               decoder port settings, counter and status, 0x0E0 to
                                             0x0F4 (see Decoder port)
0x100   TRACE_CTRL ...   RW/RO               trace averaging settings, status and bin counts, 0x100
                                             to 0x12C (see Trace averaging)
======= ================ ====== ============ ====================================================

TB_SOURCE, TB_PERIOD and TB_REPEAT drive the timebase configuration directly, and the timebase defines
what they mean. ROTATION drives the feedlines' rotation from cycle 3 of the write.

The 48-bit cycle counter NOW is read low word first. A read of NOW_LO returns NOW as it was in the read's
cycle 1 and keeps all 48 bits of that value, and a later read of NOW_HI returns the upper 16 bits of the
same value. So a carry between the two reads does no harm. If two masters interleave NOW reads, NOW_HI
belongs to whichever NOW_LO read came last.

Commands
~~~~~~~~

A command bit written with 1 acts once. The two CMD bits act in the write's execute cycle like any
register write, and the others produce a pulse of exactly one cycle on their output in cycle 3 of the
write.

========== ========== ==========================================================================
register   bit        effect
========== ========== ==========================================================================
CMD        0          clears every counter of every qubit, DROP_COUNT and DEC_DROP_COUNT
CMD        1          clears every per-qubit ERROR bit and ERROR_CAUSE
TB_CMD     0, 1, 2    ``timebase_cmd_o`` start, stop or soft_shot
GROUP_CMD  0, 1, 2    ``run_cmd_o``, ``stop_cmd_o`` or ``restart_cmd_o`` of the group
========== ========== ==========================================================================

The two CMD bits may be combined. TB_CMD and GROUP_CMD take one command per write, because run, stop and
restart (or start and stop) contradict each other. A write with no bit set completes with OKAY and does
nothing.

Result stream
~~~~~~~~~~~~~

The ring is 2\ :sup:`RING_SIZE` bytes at a 40-bit base, which must be aligned to the ring size, so base
bits below RING_SIZE must be 0. RING_BASE_LO always reads 0 in bits 11:0 since the smallest ring is 4 KiB.
The base, the size and FULL_MODE can change only while ENABLE is 0. Disabling the stream is a write of
ENABLE = 0 with FULL_MODE unchanged, after which the mode can be changed by a second write. For example,
to move a running stream to the full I/Q mode software writes STREAM_CTRL = 0x0, then 0x2, then 0x3. The
head and tail pointers are defined by the result stream, which owns the head. Software owns the tail and
may write it at any time. A tail ahead of head, or more than a ring behind it, sets the tail error bit of
STREAM_STATUS until the next start of the stream.

Errors and interrupts
~~~~~~~~~~~~~~~~~~~~~

Every qubit has a sticky ERROR register whose bits are set by the shot error causes the reset engine
reports on ``cause_event_i``, by records of that qubit that the result stream drops and by alarms of
its tracking. ERROR_CAUSE
collects the same bits over all qubits.

===== ============ =========================================================
bit   name         set by
===== ============ =========================================================
0     ADC          ``cause_event_i[q].adc``
1     TIMEOUT      ``cause_event_i[q].timeout``
2     STATE        ``cause_event_i[q].state``
3     CHANNEL      ``cause_event_i[q].channel``
4     LATE         ``cause_event_i[q].late``
5     HALT         ``cause_event_i[q].halt``
6     EXHAUSTED    ``cause_event_i[q].exhausted``
7     OVERFLOW     ``drop_i`` with ``drop_qubit_i`` = q
8     TRACK        ``track_alarm_i[q]``, an alarm of the qubit's tracking applied
===== ============ =========================================================

Bits 0 to 6 are the causes of record word 0 in the same order.

An event on an input in cycle c sets its bit from cycle c + 2. The interrupt sources are events as well,
and each sets its INT_STATUS bit from cycle c + 2:

===== ================ =============================================================
bit   name             event
===== ================ =============================================================
0     ERROR            any ERROR bit of any qubit set (any cause event, drop or tracking alarm)
1     GROUP_HALT       ``group_halted_i`` of some group rises
2     STREAM_ERROR     ``stream_error_i`` or ``tail_error_i`` rises
3     TIMEBASE_DONE    ``timebase_done_i`` rises
4     TRACE_DONE       the trace unit's DONE rises (see Trace averaging)
===== ================ =============================================================

GROUP_HALT, STREAM_ERROR, TIMEBASE_DONE and TRACE_DONE follow the rising edge, so a level that stays high does not set
the bit again after software clears it. ``irq_o`` is a level. It is the OR of INT_STATUS AND INT_ENABLE
one cycle earlier, so an event on its port in cycle c raises ``irq_o`` in cycle c + 3, and a W1C write
that clears the last enabled bit lowers it in cycle 4 of the write.

Per-qubit configuration
~~~~~~~~~~~~~~~~~~~~~~~

Block base 0x01000 + q x 0x100. All fields feed ``qubit_cfg_o[q]`` (type ``qubit_cfg_t``) through the
shadow and apply rule below. Reads return the shadow, not the active copy.

======= ================== ====== ======= =========================================================
offset  name               type   reset   fields
======= ================== ====== ======= =========================================================
0x00    NCO_FREQ           RW     0       NCO frequency word
0x04    NCO_PHASE          RW     0       NCO phase offset
0x08    SHIFT              RW     0       [5:0] integrator shift, [12:8] discriminator shift
0x0C    PULSE              RW     0       [7:0] pi pulse ID, [15:8] identity pulse ID,
                                          [23:16] lru pulse ID, [31:24] depletion pulse ID
0x10    BOUNDARY0_AB       RW     0       [15:0] a0, [31:16] b0 (signed)
0x14    BOUNDARY0_C        RW     0       [15:0] c0 (signed)
0x18    BOUNDARY1_AB       RW     0       [15:0] a1, [31:16] b1
0x1C    BOUNDARY1_C        RW     0       [15:0] c1
0x20    BOUNDARY2_AB       RW     0       [15:0] a2, [31:16] b2
0x24    BOUNDARY2_C        RW     0       [15:0] c2
0x28    TIMING             RW     0       [15:0] pulse slot, [31:16] settle time
0x2C    HERALD             RW     0       [10:0] herald window length, [16] herald enable
0x30    RETRY              RW     0       [2:0] retry limit
0x34    GROUP              RW     q       [3:0] group of the qubit
0x38    APPLY              W1S    0       [0] copy the shadows to the active set
0x3C    APPLIED_SHOT       RO     0       shot number latched by the last copy
0x40    FF_PULSE           RW     0       [7:0] ff1 pulse ID, [15:8] ff2 pulse ID,
                                          [23:16] ff3 pulse ID
0x44    TRACK_CTRL         RW     0       [0] tracking enable, [7:4] gain shift k,
                                          [26:16] tracking window length
0x48    TRACK_LIMIT_I      RW     0       drift limit in I, unsigned
0x4C    TRACK_LIMIT_Q      RW     0       drift limit in Q, unsigned
0x50    TRACK_MARGIN01     RW     0       [15:0] m0, [31:16] m1 (signed)
0x54    TRACK_MARGIN2      RW     0       [15:0] m2 (signed)
0x58    REF_GROUND_I       RW     0       reference centroid of ground, I
0x5C    REF_GROUND_Q       RW     0       reference centroid of ground, Q
0x60    REF_EXCITED_I      RW     0       reference centroid of excited, I
0x64    REF_EXCITED_Q      RW     0       reference centroid of excited, Q
0x68    REF_LEAKAGE_I      RW     0       reference centroid of leakage, I
0x6C    REF_LEAKAGE_Q      RW     0       reference centroid of leakage, Q
0x70    DEPLETION          RW     0       [7:0] depletion delay, 0 to 255 cycles
0x74    SHELVE             RW     below   [7:0] shelve pulse ID, [15:8] shelved_pi pulse ID,
                                          [23:16] shelve lead, [31:24] shelved class map
======= ================== ====== ======= =========================================================

The active set resets to the same values as the shadows: every field 0 except the group, which is the
qubit's own index, and the fields of SHELVE, which reset to 0xD4010000. So after reset a qubit has herald off, no retries, pulse IDs 0 and all boundary
coefficients 0, and each qubit is a group of its own. FF_PULSE holds the pulses that the feedforward
codes 1 to 3 select, in ``ff_pulse[0]`` to ``ff_pulse[2]``. TRACK_CTRL to REF_LEAKAGE_Q hold the
tracking settings of the Centroid tracking section (``track_*`` fields, references in ``track_ref[j]``
for class j). Every copy also reloads the qubit's tracking one cycle later. PULSE bits 31:24 and
DEPLETION hold ``depletion_pulse`` and ``depletion_delay`` (see Resonator depletion). SHELVE resets to
0xD4010000 and refuses a lead below SHELVE_LEAD_MIN with SLVERR (see Excited-state shelving).

Software writes the shadows in any order and then sets APPLY. The whole set is copied to the active set
in one cycle. A busy qubit takes it at the start of its next shot and an idle qubit takes it at once (by
the time the write response arrives). A lane that waits for a strobe is busy in this sense, so it takes
the copy with its next shot start. Both inputs are registered (see Event inputs), so the copy is made
at the end of the first cycle c + 1, from the APPLY write's execute cycle on, for which
``shot_start_i[q]`` or ``qubit_idle_i[q]`` was high in cycle c. In that cycle APPLY clears and the shot
number is latched into APPLIED_SHOT, and ``qubit_cfg_o[q]`` shows the new set from cycle c + 2. For
example, with a shot start in cycle 100 an APPLY write that executes in cycle 101 or earlier takes that
shot, and the new set is on ``qubit_cfg_o[q]`` from cycle 102. A lane acts no earlier than STROBE_GAP (2)
cycles after its shot start, so the shot's first instruction already sees the new set.

While APPLY is pending the shadows refuse writes with SLVERR, so the set that is copied is exactly the one
software had when it set APPLY. A shot therefore sees either the old set or the new one, never a mixture.
Software polls APPLY until it reads 0 before it starts on the next set. Writing APPLY with 0 does not
withdraw a pending copy.

APPLIED_SHOT is taken from ``shot_i[q]`` as it was at the qubit's last shot start, so after an idle copy
it holds the number of the last shot the lane started (0 if none since reset). The group field follows
the same rule, but group membership may only change while both the old and the new group are stopped.

Per-group registers
~~~~~~~~~~~~~~~~~~~

Block base 0x03000 + g x 0x20.

======= ================ ====== ======= =============================================================
offset  name             type   reset   fields
======= ================ ====== ======= =============================================================
0x00    GROUP_CMD        WO             [0] RUN, [1] STOP, [2] RESTART
0x04    GROUP_STATUS     RO     input   [0] halted, [6:4] halt cause, [11:8] halting lane,
                                        [24:16] PC of the halting instruction
0x08    GROUP_WATCHDOG   RW     0       [23:0] barrier watchdog limit in cycles (0 disables)
======= ================ ====== ======= =============================================================

The halt cause is ``halt_cause_e``: 0 none, 1 opcode, 2 reserved field, 3 window length, 4 target,
5 run-off, 6 watchdog.

Counters
~~~~~~~~

Block base 0x04000 + q x 0x20. Each counter is 32 bits, counts one per cycle in which its bit of
``counter_event_i[q]`` is high and stops at 0xFFFFFFFF.

======= ================ ====== ======= ===========================================
offset  name             type   reset   event
======= ================ ====== ======= ===========================================
0x0     ATTEMPTS         RW     0       ``counter_event_i[q].attempt``
0x4     HERALD_FAIL      RW     0       ``counter_event_i[q].herald_fail``
0x8     LEAKAGE          RW     0       ``counter_event_i[q].leakage``
0xC     DISCARD          RW     0       ``counter_event_i[q].discard``
0x10    LRU              RW     0       ``counter_event_i[q].lru``
======= ================ ====== ======= ===========================================

A write loads the counter with any 32-bit value, so writing 0 clears one counter and a value near
0xFFFFFFFF lets software check the saturation. The COUNTER_CLEAR command clears all five of every qubit and
DROP_COUNT, which counts ``drop_i`` in the same way. An event that acts in the same cycle as a load or a
clear is counted on top, so no event is ever lost, and the sum stops at 0xFFFFFFFF as well. A clear that
meets an event leaves 1, a load of 0x100 that meets one leaves 0x101, and a load of 0xFFFFFFFF that meets
one leaves 0xFFFFFFFF.

Qubit status
~~~~~~~~~~~~

Block base 0x05000 + q x 0x10.

======= ================ ====== ======= ====================================================
offset  name             type   reset   fields
======= ================ ====== ======= ====================================================
0x0     ERROR            W1C    0       [8:0] sticky error causes, bits as listed above
0x4     LANE_STATUS      RO     input   [0] running, [1] halted, [2] idle, [24:16] PC
0x8     TRACK_STATUS     RO     input   [0] running, [1] alarm, [2] drift in I, [3] drift in Q,
                                        [4] saturated, [15:8] epoch, [23:16] generation
======= ================ ====== ======= ====================================================

TRACK_STATUS shows ``track_status_i[q]`` (type ``track_status_t``) as it is in the read's sample cycle.
Bits 4:2 are the kinds of the active alarm and read 0 without one.

Tracking snapshot
~~~~~~~~~~~~~~~~~

Block base 0x07000. A write of TRACK_SNAP takes a snapshot of one qubit as the Centroid tracking section
describes. The request leaves on ``track_snap_o`` with the qubit on ``track_snap_qubit_o`` in the
write's execute cycle, and the snapshot is back on ``track_snap_i`` (type ``track_snap_t``) from the
second cycle after it, so a read whose AR handshake follows the write's response sees it.

======= ================ ====== ======= ==========================================================
offset  name             type   reset   fields
======= ================ ====== ======= ==========================================================
0x00    TRACK_SNAP       RW     0       [3:0] qubit, writing takes the snapshot, reads return the
                                        qubit of the snapshot
0x04    SNAP_STATUS      RO     0       the qubit's TRACK_STATUS in the snapshot cycle
0x08    SNAP_TIME        RO     0       NOW[31:0] of the snapshot cycle
0x10    SNAP_GROUND_I    RO     0       centroid of ground, I
0x14    SNAP_GROUND_Q    RO     0       centroid of ground, Q
0x18    SNAP_EXCITED_I   RO     0       centroid of excited, I
0x1C    SNAP_EXCITED_Q   RO     0       centroid of excited, Q
0x20    SNAP_LEAKAGE_I   RO     0       centroid of leakage, I
0x24    SNAP_LEAKAGE_Q   RO     0       centroid of leakage, Q
0x28    SNAP_B0_AB       RO     0       [15:0] a0, [31:16] b0 of the coefficients in use
0x2C    SNAP_B0_C        RO     0       [15:0] c0
0x30    SNAP_B1_AB       RO     0       [15:0] a1, [31:16] b1
0x34    SNAP_B1_C        RO     0       [15:0] c1
0x38    SNAP_B2_AB       RO     0       [15:0] a2, [31:16] b2
0x3C    SNAP_B2_C        RO     0       [15:0] c2
======= ================ ====== ======= ==========================================================

A TRACK_SNAP write whose bits 3:0 name a qubit that the build does not have is refused with SLVERR and
takes no snapshot. Bits 31:4 are reserved and ignored, as for GROUP. The snapshot registers read 0
until the first snapshot.

RAM windows
~~~~~~~~~~~

Each qubit has a window onto its lane's instruction RAM at 0x10000 + q x 0x1000 and onto its kernel RAM at
0x20000 + q x 0x1000. A window access is allowed only while ``qubit_idle_i[q]`` is high in the access's
check cycle (cycle 1 of a read, cycle 2 of a write). Otherwise it is refused with SLVERR, a write does
not reach the RAM and a read returns 0. The block drives the RAM port in the following cycle.

The lane owns its instruction RAM port and makes the last check itself. It refuses a request that reaches
it while it is not stopped or halted, or while its ``run_i`` is high, and reports the refusal on
``instr_error_i[q]`` with the read data. A request reaches the lane in cycle 3 of a read and in cycle 4
of a commit write. A refused read returns 0 with SLVERR in cycle 6 as usual, and a refused commit writes
nothing and answers SLVERR. A commit that reaches the lane therefore answers in cycle 6 whether the lane
refuses it or not. The kernel RAM needs no such check, because a run that starts after the check cycle reaches the kernel with
its first window many cycles after the access.

A host access can meet a lane event in one cycle. The outcome is fixed in each case:

=============================================================== =========================================
case                                                            outcome
=============================================================== =========================================
lane runs or waits for a strobe in the check cycle              refused with SLVERR by the block
shot strobe while the lane is stopped or halted                 ignored by the lane, the access completes
``run_i`` in the cycle the request reaches the lane             refused with SLVERR by the lane
``run_i`` between the check cycle and that cycle                refused with SLVERR by the lane
``run_i`` after the request reached the lane                    the access completes before the first
                                                                fetch of the run
instruction fetch                                               cannot meet an access, because a stopped
                                                                or halted lane does not fetch
kernel window access and a run of the same qubit                the access completes
=============================================================== =========================================

So software need not order its window accesses against strobes or run commands. An access refused by a
race is simply repeated once the lane is stopped again.

Instruction i (0 to 511) sits at +8i. The low 32 bits are written at +0 into a staging register, and the
write of the upper 16 bits at +4 (bits 15:0 of the data) commits the whole 48-bit word to the RAM. Bits
31:16 of that write are ignored. One staging register serves all lanes, so software writes the low and
then the high word of the same instruction without another instruction window write in between. Reads
of +0 and +4 return the two halves of the word in the RAM, and the staging register cannot be read back.

Weight i (0 to 1,023) sits at +4i as one word, with I in bits 15:0 and Q in bits 31:16. For example the
weight I = -2, Q = 3 of qubit 5 at index 10 is written as 0x0003FFFE to 0x25028.

Feedforward tables
~~~~~~~~~~~~~~~~~~

Block base 0x06000 + t x 0x10 for table t (0 to 3). The registers drive ``ff_cfg_o[t]`` (type
``ff_table_cfg_t``) directly, without a shadow, from cycle 3 of a write. Their meaning is given under
Syndrome feedforward.

======= ================ ====== ======= ==========================================================
offset  name             type   reset   fields
======= ================ ====== ======= ==========================================================
0x0     FF_CTRL          RW     0       [0] ENABLE
0x4     FF_MASK          RW     0       [15:0] source qubits, bit q is qubit q, at most eight set
0x8     FF_STATES        RW     0       [3:0] state set, bit s is state s
0xC     FF_STATUS        RO     input   [0] OPEN, ``ff_open_i[t]``
======= ================ ====== ======= ==========================================================

The entries of table t are in a window at 0x30000 + t x 0x400. Entry e (0 to 255) is the word for
syndrome e at +4e, with the code of qubit q in bits 2q + 1:2q. For example, entry 0x15 of table 2 with
code 1 (ff1) for qubit 3, code 2 (ff2) for qubit 9 and code 0 for every other qubit is written as
0x00080040 to 0x30854.

The mask, the state set and the entries belong to the table's lookups while the table is enabled or a
lookup of it is in flight. The feedforward unit reports on ``ff_open_i[t]`` when they are free, and
FF_STATUS shows that input. An access to FF_MASK, FF_STATES or the entry window is accepted only while
``ff_open_i[t]`` is high in the access's check cycle. Otherwise it is refused with SLVERR, a write
changes nothing and a read returns 0. FF_CTRL and FF_STATUS take every access, so software can disable
a table at any time.

========================================= ============ ======================================
access                                    check cycle  which is
========================================= ============ ======================================
write of FF_MASK, FF_STATES or an entry   2            the execute cycle
read of FF_MASK or FF_STATES              2            the cycle in which the register is
                                                       sampled
read of an entry                          1            the cycle in which the RAM request is
                                                       issued, as for the kernel window
========================================= ============ ======================================

An entry access that passes its check is on ``ff_req_o[t]`` in the next cycle, with ``ff_we_o``,
``ff_addr_o`` (the entry) and ``ff_wdata_o`` on the ports that all tables share. The top registers it
once more, so the feedforward unit sees it two cycles after the check (cycle 3 of a read, cycle 4 of a
write), and the read data is back on ``ff_rdata_i[t]`` one cycle later. An entry read answers in cycle
6 like every other read.

An FF_MASK write with more than eight of bits 15:0 set is refused with SLVERR as well, whether the table
is open or not, and bits 31:16 are not counted. A mask bit of a qubit that the build does not have is
accepted. It names a source that makes every lookup of the table miss, so the 1 x 4 build takes the
same table settings as the 2 x 8 build.

To change a table, software disables it, polls FF_STATUS until OPEN reads 1, writes the mask, the state
set and the entries, and then enables it again. For example, to load table 1 with sources 0 to 6 and
the excited state it writes 0 to FF_CTRL (0x06010), waits for FF_STATUS (0x0601C) to read 1, writes
0x007F to FF_MASK (0x06014) and 0x2 to FF_STATES (0x06018), fills the entries at 0x30400 to 0x307FC and
writes 1 to FF_CTRL.

A table that an FF_CTRL write enables starts reading its RAM for lookups two cycles after the write's
execute cycle, which is the cycle in which an entry read checked in the execute cycle would reach the
RAM. That read therefore waits one cycle (see Bus behaviour) and is checked against the new enable. The
feedforward unit holds ``ff_open_i[t]`` low in every cycle in which ``ff_cfg_o[t]`` shows the table
enabled, so no host access reaches a table's RAM in a cycle in which a lookup reads it.

Host and hardware on one register
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Software and hardware often meet on one register in one cycle. An event input acts one cycle after it is
on its port (see Event inputs), and the cases below name the cycle in which it acts. The outcome is fixed
in each case:

============================================================= =========================================
case                                                          outcome
============================================================= =========================================
counter event in the execute cycle of a load or write of 0    counted on top, a clear leaves 1
counter event in the execute cycle of COUNTER_CLEAR           the counter reads 1 afterwards
counter event at 0xFFFFFFFF                                   the counter stays at 0xFFFFFFFF
ERROR or ERROR_CAUSE bit set and cleared by W1C in one cycle  the bit stays set
ERROR bit set in the execute cycle of ERROR_CLEAR             the bit stays set
INT_STATUS event in the execute cycle of its W1C              the bit stays set
cause event and drop of one qubit in one cycle                both bits are set
shot start acting in the execute cycle of APPLY               that shot start takes the copy
shot start acting while APPLY is pending                      copied, APPLY clears
shadow write while APPLY is pending                           refused with SLVERR
``qubit_idle_i[q]`` rises while APPLY is pending              copied one cycle later
read sampled in the execute cycle of a write to the register  the read returns the old value
read whose AR handshake is one cycle after the write's        the read returns the new value
window read issued in the execute cycle of a window write     the read waits one cycle
window read issued in the execute cycle of an FF_CTRL write   the read waits one cycle
``qubit_idle_i[q]`` low in a window access's check cycle      refused with SLVERR
``ff_open_i[t]`` low in a table access's check cycle          refused with SLVERR
lane refuses an instruction window request                    SLVERR, nothing written, a read returns 0
NOW_LO read                                                   NOW_HI keeps the upper bits of that value
============================================================= =========================================
