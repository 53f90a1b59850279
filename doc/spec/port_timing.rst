Port timing
-----------

The block shares its clock with the blocks around it, and the chip's balanced clock tree gives their
registers the same insertion delay as ours. Every port is therefore timed from the clock edge at the
registers. A neighbour's input arrives 60% of the period (1,125.6 ps) after that edge, which leaves 40%
(750.4 ps) to the block, less the clock uncertainty of 40 ps and the setup time of the register that
takes it. An output leaves a register of the block and must reach the port within the same 40%, so that
the neighbour gets the other 60%. The constraints time the ports against clocks that lag the ideal
edge by the block's measured insertion delay, that of the slow corner for the inputs and that of the
fast corner for the outputs. Our own tree therefore neither adds to nor takes from the input budgets,
and the outputs keep the difference between the two corners as margin at the slow corner.

The port rule
~~~~~~~~~~~~~

Every input port ends in a register, or in at most a register enable or a 2:1 select in front of one,
within the 40% of the period that the constraints give the port. A gate that merges the port with
register outputs into the next state of a flag, such as a valid flag that clears when ready is high,
counts as such a select. No input port drives a FIFO read, a RAM address, a counter, a compare or an
adder in its own cycle, and none leaves its unit before a register. An input that must act in the cycle
it arrives, such as the ready of a channel that the block drives, gets a register slice instead.

Every output port comes straight from a register or is a constant.

============================ ================================================ =======================
input port                   ends in                                          unit
============================ ================================================ =======================
``s_axil_awvalid_i``         the AW ready and hold flags                      register block
``s_axil_awaddr_i``          the write address register, loaded while no      register block
                             address is held
``s_axil_wvalid_i``          the W ready and hold flags                       register block
``s_axil_wdata_i``,          the write data and strobe registers, loaded      register block
``s_axil_wstrb_i``           while no data is held
``s_axil_bready_i``          the B valid flag and the AW, W and write-started register block
                             flags
``s_axil_arvalid_i``         the AR ready and hold flags                      register block
``s_axil_araddr_i``          the read address register, loaded while no       register block
                             address is held
``s_axil_rready_i``          the R valid flag and the AR and read-issued      register block
                             flags
``s_axil_awprot_i``,         nothing (ignored)                                top
``s_axil_arprot_i``
``adc_data_i[f]``,           the port word register of feedline f             ADC interface
``adc_overrange_i[f]``
``adc_valid_i[f]``           the port valid flag of feedline f                ADC interface
``trig_i``                   the trigger register                             timebase
``drive_ready_i[q]``         the fault and played report flags of channel q   drive channel q
``readout_ready_i[q]``       the fault report flag of readout channel q       readout channel q
``m_axi_awready_i``          the AW valid flag                                result stream
``m_axi_wready_i``           the W slice: its two valid flags and the load    result stream
                             enable of its output register
``m_axi_bvalid_i``           the write response valid register                result stream
``m_axi_bresp_i``            the write response code register                 result stream
``m_axi_bid_i``              nothing (the ID is always 0)                     result stream
``dec_tready_i``             the output slice of the decoder port: its valid  decoder port
                             flags and the load enables of its port and spare
                             registers
``rst_ni``                   the reset synchronizer, asynchronously           top
============================ ================================================ =======================

``drive_ready_i[q]`` is registered together with the valid of the port cycle. It only feeds the AND and
OR gates in front of the fault and played report flags of its channel, which the engine and the lane
read one cycle after the port cycle (see the drive channels). It must not reach the request stages, the
busy flag, a lane or an engine in its own cycle.

The ports of a build follow the rule only together with their budgets. The timing reports of every
layout list the worst path from the input ports, and each ends at a register of this table.

Slices of the AXI4 master
~~~~~~~~~~~~~~~~~~~~~~~~~

The result stream's AXI4 master needs two port stages for the rule. The AW channel needs none, because
``m_axi_awready_i`` only clears the AW valid flag, and no burst is planned while that flag is set.

=========== =============================================================================================
channel     stage and cycles
=========== =============================================================================================
W           A register slice with a skid register. Its output register drives ``m_axi_wdata_o``,
            ``m_axi_wlast_o`` and ``m_axi_wvalid_o``, and the stream hands it the next beat while
            ``m_axi_wready_i`` is low. A beat is on the port in the cycle after the stream hands it over,
            as before, and the beats of a burst follow each other as they did without the slice, so the
            W channel's timing at the port is unchanged.
B           A register stage. ``m_axi_bready_o`` stays high, so the stage never stalls, and the stream
            acts on a response one cycle after ``bvalid``. The response adds one cycle to head, to the
            error flag, to busy and to the freeing of the FIFO entries (see the ring protocol).
=========== =============================================================================================
