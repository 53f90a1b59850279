Autun-QCU interface specification
=================================

Autun-QCU measures and resets up to 16 superconducting qubits on an exact timeline. Two ADC feedlines of
eight qubits each are mixed down per qubit, integrated against a weight kernel and classified. Sixteen
sequencer lanes issue measurements and drive triggers at exact timestamps, a reset engine per qubit runs
the conditional reset, and every measurement ends as a record in a host memory ring. This document gives
what is seen at the ports and in the registers, fully enough to build a reference model and tests from
it. Unit internals are left to the RTL.

Configuration
-------------

The top module is ``aq_qcu`` with two parameters. ``NUM_FEEDLINES`` is 1 or 2 and ``QUBITS_PER_FEEDLINE``
is 1 to 8, so the block has N = NUM_FEEDLINES x QUBITS_PER_FEEDLINE qubits. Qubit q sits on feedline
q / QUBITS_PER_FEEDLINE (integer division), and lane q, reset engine q and drive channel q belong to it.
The full build is 2 x 8 and the layout build is 1 x 4.

There is one clock, ``clk_i``, at 533 MHz. Every input is sampled and every output changes on its rising
edge.

Ports
-----

============================ ====== ========== ==================================================
port                         dir    width      function
============================ ====== ========== ==================================================
clk_i                        in     1          clock
rst_ni                       in     1          asynchronous reset, active low
s_axil_aw*                   in/out            AXI4-Lite write address (awaddr 18 bits, awprot ignored)
s_axil_w*                    in/out            AXI4-Lite write data (32 bits, wstrb)
s_axil_b*                    in/out            AXI4-Lite write response
s_axil_ar*                   in/out            AXI4-Lite read address (araddr 18 bits, arprot ignored)
s_axil_r*                    in/out            AXI4-Lite read data and response
adc_data_i[f]                in     48         four 12-bit samples of feedline f, sample 0 first
adc_valid_i[f]               in     1          word of feedline f is valid
adc_overrange_i[f]           in     4          overrange flag per sample
trig_i                       in     1          external shot trigger, synchronous to clk_i
drive_valid_o[q]             out    1          trigger of drive channel q
drive_pulse_o[q]             out    8          pulse ID
drive_phase_reset_o[q]       out    1          phase reset with the trigger
drive_ready_i[q]             in     1          channel q can take a trigger in this cycle
readout_valid_o[q]           out    1          depletion trigger of readout channel q
readout_pulse_o[q]           out    8          pulse ID
readout_ready_i[q]           in     1          readout channel q can take a trigger in this cycle
dec_tvalid_o                 out    1          decoder stream beat valid (see Decoder port)
dec_tready_i                 in     1          decoder takes the beat
dec_tdata_o                  out    128        decoder stream beat
m_axi_aw*                    out/in            AXI4 write address (40 bits, one ID, INCR, 16-byte beats)
m_axi_w*                     out/in            AXI4 write data (128 bits)
m_axi_b*                     in/out            AXI4 write response
irq_o                        out    1          level interrupt
============================ ====== ========== ==================================================

The master always drives awid 0, awsize 4 (16 bytes), awburst INCR, awcache 0011 and awprot 000, and it
never reads. A drive trigger is a transfer when ``drive_valid_o`` and ``drive_ready_i`` are both high in
the same cycle, and a readout trigger when ``readout_valid_o`` and ``readout_ready_i`` are. The block
never holds a trigger that was not taken (see Drive channels and Resonator depletion).

Reset
-----

``rst_ni`` clears every control register of the block asynchronously. Its release is synchronized by two
flip-flops, so the logic leaves reset in the cycle that begins with the second rising edge at which
``rst_ni`` is high. While the logic is in reset no port accepts or offers a transfer: the AXI4-Lite ready
and valid outputs are low, the AXI4 master's valid outputs are low, no drive or readout trigger is raised,
``dec_tvalid_o`` is low, the ADC inputs are ignored and ``irq_o`` is low. A reset ends the decoder stream, and
Decoder port gives the beats that it loses. A register access presented in the first cycle out of reset is
accepted normally.

``rst_ni`` is also the reset of the memory side of the AXI4 write port (its ARESETn). So no write response
is offered while the block is in reset, and no response of a burst issued before a reset arrives after
it. The bursts in flight and the records in the FIFO are lost at a reset, and ``m_axi_bready_o`` is high
in reset.

The cycle counter ``NOW`` reads 0 in the first cycle out of reset and counts every cycle after that, so it
reads n in the cycle that begins with the (n + 2)-th rising edge at which ``rst_ni`` is high. Record
timestamps use this counter.

Two soft resets exist as register commands. A group restart returns the lanes, engines and barrier of one
group to their start state, and disabling the result stream stops new bursts. Neither touches any other
group or unit, and neither clears a record that has already been handed to the result stream.

Timing constants
----------------

Every latency is fixed, and the constants below are the ones the tests use.

===================== ======= =====================================================================
constant              cycles  meaning
===================== ======= =====================================================================
WINDOW_LEAD           4       window request to the port cycle of the window's first word
MEAS_LEAD             6       act cycle of a measure to the port cycle of its window's first word
PLAY_LATENCY          6       act cycle of a lane trigger (PLAY, FEEDFORWARD or a measure's shelve)
                              to the drive port
RESULT_LATENCY        19      port cycle of a window's last word to the result at the feedback network
FEEDBACK_LATENCY      23      port cycle of a first window's last word to the conditional trigger
FEEDFORWARD_LATENCY   25      port cycle of the last source window's last word to the correction,
                              with FEEDFORWARD acting at the earliest deadline
REFETCH_GAP           6       act cycle of a taken jump to the earliest act cycle of its target
STROBE_GAP            2       cycle a lane takes a shot strobe to its earliest next act cycle
RELEASE_GAP           2       barrier release to the earliest next act cycle
TRIG_CAPTURE_LATENCY  2       cycle trig_i rises to the shot strobe
BARRIER_LATENCY       2       last arrival at a barrier to the release, at most
DECODER_LATENCY       3       result at the feedback network to its beat on the decoder port, with
                              the port's queue and FIFO empty and TREADY high
TRACE_TAP_LATENCY     7       port cycle of a window word to its sample at the trace unit's tap
TRACE_ADD_DEPTH       6       tap cycle of a window's last added sample to the last cycle of the
                              trace unit's BUSY
===================== ======= =====================================================================

FEEDBACK_LATENCY is the specification's limit of 32 cycles or less, and it is the same for every qubit and
both branches of a conditional reset. RESULT_LATENCY + ENGINE_LATENCY (2) + BARRIER_LATENCY is also held
at 32 or less, so a group always finishes within (limit + 1) rounds plus 32 cycles. FEEDFORWARD_LATENCY,
which is RESULT_LATENCY + PLAY_LATENCY, is held at 32 or less and PLAY_LATENCY at 8 or less. These rules
are checked when the design elaborates. The testbenches and the reference model take every constant of
this table from the design's package, never from a copy.

.. include:: spec/signal_path.rst

.. include:: spec/sequencer.rst

.. include:: spec/feedback_reset.rst

.. include:: spec/feedforward.rst

.. include:: spec/tracking.rst

.. include:: spec/depletion.rst

.. include:: spec/shelving.rst

.. include:: spec/decoder_port.rst

.. include:: spec/trace.rst

.. include:: spec/records.rst

.. include:: spec/port_timing.rst

.. include:: spec/registers.rst

.. include:: spec/verification.rst
