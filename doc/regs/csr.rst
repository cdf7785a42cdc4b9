Window 0x0000: host interface
-----------------------------

=======  ============  ======  ===========  ==============================================
offset   name          access  reset        fields
=======  ============  ======  ===========  ==============================================
0x000    id            R       0x534B4430   block identifier
0x004    version       R       0x00010001   [31:16] major (1), [15:0] minor (1)
0x008    build         R       build        [7:0] N_IN, [15:8] N_OUT, [23:16] N_TAU,
                                                [27:24] N_FIB
0x00C    scratch       RW      0            free for software
0x010    irq_status    RW1C    0            one bit per interrupt source
0x014    irq_enable    RW      0            one bit per interrupt source
0x018    irq_pending   R       0            irq_status AND irq_enable
0x020    stream_ctrl   RW      1            [0] stream enable
0x024    stream_level  R       0            records waiting in the stream
0x028    stream_drops  RW      0            records dropped at a full stream, saturating; a write clears
0x02C    stream_seq    R       0            sequence number of the next record
=======  ============  ======  ===========  ==============================================

Interrupt sources:

===  ==============  ==========================================================
bit  name            event
===  ==============  ==========================================================
0    epoch           epoch tick
1    cal_done        a calibration table was built and swapped in
2    cal_error       a calibration build failed its check
3    lock            the GNSS reference entered tracking
4    holdover        the GNSS reference entered holdover
5    stream_loss     a record was dropped at a full stream FIFO
6    capture_drop    a hit was dropped at a full capture FIFO
7    saturation      the sequencer saturated a result
8    overrun         an epoch program was still running at the next start
9    dac_limit       the DAC code reached its range limit
10   step_done       a time step was applied
11   step_refused    a time step was refused
12   pulse_skipped   a pulse target was jumped by a step
13   lbk_fault       a loopback sample collided, went missing or was skipped
14   member_drop     an ensemble member was dropped
15   config_error    a configuration was refused
16   fiber           a fiber port set one of its interrupt status bits
===  ==============  ==========================================================
