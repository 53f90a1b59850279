Result stream and records
-------------------------

Every record descriptor that a reset engine builds goes to the result stream, which writes it as a
record into a ring in host memory over the AXI4 write port. Each qubit has a staging queue of two
descriptors. A round-robin arbiter moves one record per cycle from the queues into a record FIFO of 128
entries, and the record takes its sequence number there. It takes the qubits in turn, starting from the
qubit after the one it served last (qubit 0 after reset), as the decoder port's arbiter does. An AXI4
write master drains the FIFO in bursts into the ring and reports how many bytes of the ring hold
acknowledged records (head). Software reads records behind head and returns the space by moving tail.

================== ====== ===============================================================================
port               dir    meaning
================== ====== ===============================================================================
cfg_i              in     enable, full_mode, ring_base, ring_size_log2 and tail (stream_cfg_t)
record_valid_i[q]  in     one-cycle strobe, a descriptor of qubit q on record_i[q]
record_i[q]        in     record_desc_t, whose qubit field must equal q
drop_o             out    one drop reported in this cycle
drop_qubit_o       out    the qubit of that drop
head_o             out    acknowledged bytes of the current run, free-running
error_o            out    a write response failed, set until the next start
tail_error_o       out    tail was ahead of head or more than a ring behind it, set until the next start
busy_o             out    a burst is planned or issued and its response has not come back
m_axi_*            both   AXI4 write channels, one ID (0), bready always high
================== ====== ===============================================================================

The unit has no back-pressure toward the engines. A descriptor is either taken into its queue or
dropped, and every drop is counted in the sequence numbers and reported on the drop port.

Record layout
~~~~~~~~~~~~~

A record is one 128-bit beat in states-only mode and two beats in full mode, so it takes 16 or 32 bytes
of the ring. Words are 32 bits and little-endian in the beat, word 0 holding bits 31:0. Beat 0 is the
same for every record type:

====== ======= =================================================================================
word   bits    field
====== ======= =================================================================================
0      23:0    sequence number
0      30:24   causes (cause_t: bit 24 adc, 25 timeout, 26 state, 27 channel, 28 late, 29 halt,
               30 exhausted)
0      31      heralded
1      31:0    shot number
2      31:0    timestamp bits 31:0
3      15:0    timestamp bits 47:32
3      19:16   qubit
3      21:20   record type (record_type_e)
3      23:22   state (qstate_e)
3      25:24   herald state (qstate_e)
3      29:26   attempts
3      30      leakage seen
3      31      discard
====== ======= =================================================================================

Beat 1 follows in full mode only:

====== ======= =================================================================================
word   bits    field
====== ======= =================================================================================
0      31:0    I, two's complement
1      31:0    Q, two's complement
2      3:0     LRU pulses taken at the drive port for this record (0 to 8)
2      4       shelved (see Excited-state shelving)
2      7:5     reserved, 0
2      15:8    boundary epoch (see Centroid tracking)
2      16      tracking alarm active
2      31:17   reserved, 0
3      31:0    reserved, 0
====== ======= =================================================================================

Words 2 and 3 of beat 1 carry the extensions of the later features. A field whose feature this release
does not contain reads 0. States-only records have no beat 1 and carry none of the extensions, so
software that needs the LRU count runs the stream in full mode.

The record type tells what built the record:

===== ============== ==============================================================================
value name           record
===== ============== ==============================================================================
0     REC_MEASURE    a plain measurement
1     REC_RESET      a conditional reset, with its attempts and herald state
2     REC_SHOT_ERROR a shot that ended with causes that no record had reported
3     REC_HALT       the group of the qubit halted
===== ============== ==============================================================================

All types share the layout. The stream copies the descriptor's fields as they are, and the engines set
the fields that do not apply to a type to 0. For example, a plain measure of qubit 5 with state 1 at
timestamp 0x0000_1234_5678 in shot 7, sequence number 0x00002a and no cause has beat 0 words
0x0000002a, 0x00000007, 0x12345678 and 0x00450000 (type 0, qubit 5, state 1 in bit 22).

Sequence numbers and drops
~~~~~~~~~~~~~~~~~~~~~~~~~~

A descriptor that arrives in cycle t enters its qubit's queue at the end of t. The arbiter can move it
in t + 1 at the earliest, and it is written into the FIFO in t + 2. A descriptor finds its queue full
when both entries are taken and the arbiter does not move one of them in the same cycle. It is then
dropped. Records of one qubit keep their order through the queue, the FIFO and the ring.

The sequence counter is 24 bits wide and wraps. It steps by one for every record written into the FIFO
and by one for every dropped descriptor, so consecutive records in the ring differ by one plus the
drops counted between them. A drop in cycle t is counted in cycle t + 2. When a record is written and
drops are counted in the same cycle, the record takes the counter's value and the drops take the next
numbers. In this example the queue of qubit 9 is full in cycle 100 and the counter stands at 41:

========= ========================================= ==========================================
cycle     event                                     sequence numbers
========= ========================================= ==========================================
100       qubit 3 sends a descriptor, qubit 9 drops
102       qubit 3's record is written, drop counted record 41, drop 42
103       qubit 6's record is written               record 43
========= ========================================= ==========================================

Software sees 41 and 43 and knows that one record was lost between them.

Up to 16 queues can drop in one cycle, while drop_o carries one drop per cycle. Every qubit has a
32-bit backlog of drops not yet reported, and a round-robin picks one qubit with a backlog each cycle.
It takes the qubits in turn, starting from the qubit after the one reported last (qubit 0 after reset).
A drop in cycle t appears on drop_o in t + 3 at the earliest. Under a long overload the reports lag the
drops, but none is lost, and the drop counters see the same total as the sequence numbers.

Ring protocol
~~~~~~~~~~~~~

The ring is described by three fields of cfg_i:

=============== =================================================================================
field           meaning
=============== =================================================================================
ring_base       byte address of the ring, aligned to its size (lower bits are ignored)
ring_size_log2  ring size in bytes as a power of two, 12 to 24 (other values are clamped)
tail            bytes that software has read, free-running, written by software only
=============== =================================================================================

Head and tail count bytes from the start of a run and wrap at 2^32, so the ring holds
used = head - tail bytes (mod 2^32), and the pointer p is at address ring_base + (p mod size). The
stream keeps a third count, issue, which is head plus the bytes of the bursts in flight. A burst is
planned only if issue - tail stays within the ring size after it. Head moves by a burst's bytes when
that burst's OKAY response arrives, and responses come in order, so every byte below head holds a
finished record. The stream sees tail about three cycles late, which only delays the room it finds.

The write response is registered at the port, and the stream acts on it one cycle later. For a response
with bvalid high in cycle t, the stream moves head and frees the burst's FIFO entries in t + 1, head_o
shows the new value from t + 2, and busy_o falls in t + 2 when it was the last response. The FIFO counts
a record from the cycle in which the arbiter moves it, and the burst's entries leave that count at the
end of t + 1, so the arbiter can move a record into them from t + 2, and that record is written in t + 3.
The W beats leave through a register slice, whose timing at the port is that of a plain output register
(see the port timing section).

A burst is an INCR burst of 1 to 16 beats of 16 bytes (awsize 4, awid 0, all strobes set). It never
leaves the 256-byte block in which it starts. Ring sizes are multiples of 4 KB and the base is aligned,
so no burst crosses a 4 KB boundary or the ring end. In full mode a burst holds whole records only.

We send what the FIFO holds rather than wait for full bursts. A burst takes as many waiting records as
fit into 16 beats, the rest of the block and the room of the ring. It goes out at once when it reaches
that limit, or when no descriptor is waiting in the staging queues. While descriptors are still waiting
it is held for at most 15 cycles to collect them. While 8 or more bursts are in flight, a short burst is
held for at most 31 cycles, whether descriptors are waiting or not, so that records which come one at a
time share bursts. At most one burst is planned every second cycle, and up to 16 bursts can be in
flight. The W beats of a burst can start once its address is on the AW channel,
and the write data follow the bursts in order.

A software loop reads the record at tail while head - tail is at least one record, then adds the record
size to tail. For example, with a 4 KB ring at 0x12_3456_7000 in states-only mode, tail 0x1ff0 and head
0x2020, the records are at 0x12_3456_7ff0, 0x12_3456_7000 and 0x12_3456_7010.

Records stay in the FIFO until their burst's OKAY arrives. A full ring therefore fills the FIFO first
and then the staging queues, and only then do descriptors drop. The stream picks up again as soon as
tail moves. A memory that answers slowly also leaves fewer FIFO entries for new records, which the next
section puts in figures.

Throughput
~~~~~~~~~~

The stream loses no record with full records of all 16 qubits every 266 cycles (one measurement per
qubit every 500 ns) while the memory takes a W beat on a random 25% of cycles, as long as every write
response comes within 256 cycles (480 ns) of its burst's last beat. That latency is counted from the
cycle in which wvalid, wready and wlast are high together to the cycle in which bvalid is high, so a
memory that answers in the next cycle has a latency of 1. To hold this load the record FIFO has 128
entries and up to 16 bursts can be in flight. The qubits may send their records in the same cycle or
spread over the period, and awready may be low on a random half of the cycles.

The budget of one period of 266 cycles is:

=================================== ==================================================================
item                                figure
=================================== ==================================================================
records in                          16 full records, 32 beats, 512 bytes
W beats taken at 25% ready          66.5 on average, fewer than 32 in one period of 2 x 10^7
cycles to send 32 beats             128 on average, more than 240 in one period of 3 x 10^5
time a record is held               up to 18 to enter the FIFO and collect its burst, 240 for the
                                    beats, 256 for the response and 3 to free the entry, 517 cycles
records held at once                two periods' records, 32, since 517 cycles is less than two
                                    periods
bursts in flight                    two or three a period when the records come together (a burst
                                    stops at a 256-byte block), so 6 at most, and about 8 when they
                                    are spread over the period
=================================== ==================================================================

The FIFO therefore holds four times the 32 records that the budget needs. When the records of a period are spread out, each one alone would go
out as a burst of its own and keep about 16 bursts in flight at 256 cycles. The longer hold of short
bursts while 8 or more are in flight makes them share bursts instead, so the number in flight stays
near 8, well below 16. Should all 16 be in flight, the records that come meanwhile wait in the FIFO
and leave together as one burst when the next response frees a place, so bursts grow instead of
records being lost.

The figure holds only while the W channel keeps up on average. With write ready on 10% of cycles the
memory takes about 27 beats a period of the 32 it is sent, so the FIFO fills and records drop, each one
counted in the sequence numbers as described above.

Enable, disable and mode
~~~~~~~~~~~~~~~~~~~~~~~~

A run starts when enable is set, no burst is in flight and the stream was not stopped by an error that
software has not yet acknowledged. At the start the stream takes full_mode, ring_base and ring_size_log2,
and clears head to 0. Software must write tail to 0 before it sets enable, and read what it wants from
the previous run first. Changes of these three fields during a run have no effect until the next start.

When enable is cleared, no new burst is planned from the next cycle on. Bursts in flight finish and
busy_o stays high until the last response has arrived. Descriptors keep flowing into the FIFO while the
stream is disabled and drop once FIFO and queues are full. Records left in the FIFO go into the next
run, in that run's mode.

Errors
~~~~~~

A response other than OKAY (SLVERR, DECERR, or an EXOKAY that a plain write must not get) stops the
stream. For a failed response with bvalid high in cycle t, error_o is set from t + 2, no burst is
planned from t + 1 on, and head keeps the value it had before the failed burst. A burst planned in
cycle t itself still goes out. Bursts that were already planned still send their data, and their
responses are taken without moving head, even when they are OKAY.

The records of the failed burst and of every later burst stay in the FIFO. To recover, software clears
enable, waits for busy_o to fall, reads the ring up to head, writes tail to 0 and sets enable again.
error_o clears at the start, and the stream writes the kept records from ring offset 0 with their
original sequence numbers, so nothing is lost unless the queues overflowed meanwhile. Setting enable
again without clearing it first does not restart the stream.

For example, take three bursts A, B and C of eight full records each (256 bytes) in flight from head
0x400. A gets SLVERR, then B and C get OKAY. Head stays at 0x400 through all three responses, and the 24
records stay in the FIFO. After the recovery they are at ring offsets 0 to 0x2ff with the same sequence
numbers as before. Had A and B got OKAY and C failed, head would have moved to 0x600, and only C's eight
records would be written again from offset 0.

Software owns tail but must keep it between head minus the ring size and head. A tail outside that range
on cfg_i in cycle c sets tail_error_o from cycle c + 4, and the stream plans no burst while a tail ahead
of the bursts in flight leaves no room. Bursts go out again once tail is back in range, but
tail_error_o stays set until the next start, so the fault is never lost.

When requests meet
~~~~~~~~~~~~~~~~~~

============================================ =======================================================
case                                         outcome
============================================ =======================================================
descriptor arrives at a full queue while     taken, no drop
the arbiter moves a record out of that queue
record written and drops counted in a cycle  the record takes the lower number
drops of several qubits in one cycle         all counted at once, reported one per cycle
FIFO full                                    the arbiter waits, queues fill, then descriptors drop
OKAY taken and a new burst in one cycle      both happen, head moves, the room is updated next cycle
failed response and a planned burst          the burst planned in the cycle of the failed response
                                             goes out, and none is planned after it
tail written while a burst is planned        the burst uses the older tail, which is conservative
enable cleared while a burst waits for       the burst stays valid until accepted, then drains
awready
enable set again before the bursts drained   the new run starts after the last response
failed response with later bursts in flight  their responses, OKAY or not, leave head alone, and their
                                             records stay in the FIFO for the next run
============================================ =======================================================
