Host interface (skd_csr)
========================

The host interface terminates AXI4-Lite, keeps the block's own registers and
interrupt status, forwards every other window to its unit, and feeds the
timestamp stream.

AXI4-Lite
---------

- One write (address and data) and one read can be outstanding at once. A
  new write address or data is accepted only after the previous write's
  response has been taken, and likewise for reads.
- ``awprot`` and ``arprot`` are ignored.
- Writes must set every ``wstrb`` bit. A write with any strobe clear returns
  SLVERR and changes nothing.
- Address bits 15:10 select the window, and bits 1:0 are ignored, so every
  access is to the aligned word. Window 0 is this unit, windows 1 to 11
  are forwarded to the units in the order of the register map, and windows 12
  to 63 return SLVERR with read data zero.
- A forwarded access that its unit does not acknowledge within 32 cycles
  returns SLVERR. Units acknowledge within 16 cycles.
- Accesses are served one at a time. When a complete write and a read are
  both waiting, they are served alternately, starting with the write after
  reset. The order of a read and a write issued together is therefore free,
  and the host must not rely on it.
- A local access answers within 8 cycles of its address handshake. A
  forwarded access adds the unit's acknowledge delay.

Interrupts
----------

``irq_status`` is sticky. Each source sets its bit in the cycle after its
event, and writing 1 to a bit clears it. An event that arrives in the cycle in
which the host clears its bit leaves the bit set. ``irq`` is registered and is
high while any enabled status bit is set. The source bits are listed in the
register section. Bit 16 (fiber) gathers the fiber ports, whose own status
bits are in the fiber unit's window.

Timestamp stream
----------------

Records from the routing stage are written to a FIFO of 64 records followed by
an output stage of up to 4 records, so up to 68 records can wait for
``m_axis_tready``. ``stream_level`` holds every record that has been written
and not yet taken on ``m_axis``, including a record that is being moved from
the FIFO to the output stage. It changes in the cycle after the write or the
transfer. Every record offered to the stream takes the next 16-bit
sequence number, also when it is dropped. A record that finds the FIFO full is
dropped and counted, and the next record that is written carries the LOSS
flag. The drop count saturates at 2^32 - 1, and a host clear in the cycle of
a drop wins over it. The stream can be disabled in ``stream_ctrl``, in which case records are
neither written nor numbered. ``m_axis_tlast`` is always high.
