Control unit
============

The control unit (``enm_control``) is the APB4 slave of the block. It holds
the configuration and interrupt registers and the three global counters,
generates the timebase tick and drives ``irq``. The per-link counters are kept
in the feedback unit and read through ``enm_ctrl_if``. The register map and
the access rules are given in the interface specification, section
"Registers".

APB access
----------

``pready`` is tied high, so every access completes in its first access cycle
and no wait state is inserted. The read data and ``pslverr`` are decoded
combinationally from ``paddr`` in the access phase. ``prdata`` is zero outside
a read access phase and during reset, and a write takes effect at the end of
its access cycle.

An access phase counts only when a setup phase was seen in the cycle before it
out of reset. A register (``setup_q``), cleared by reset, holds ``psel`` and not
``penable`` of the previous cycle. An access phase in the first cycle after
reset, whose setup phase fell in reset, therefore completes with ``pready``
high, ``pslverr`` low and zero read data and has no effect. The counter clear
and the counter read, which both act in the setup phase, could not be
completed for such an access in any case.

The counter address (``cnt_link``, ``cnt_index``) is decoded from ``paddr``
directly, so it is already valid in the setup phase. The feedback unit
registers ``cnt_data`` at the end of the setup cycle, and the access phase
returns it. A counter read therefore needs no wait state either.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Access
     - Response
   * - any access with ``paddr[1:0]`` not zero
     - ``pslverr``
   * - any access outside the register map (0x004, 0x038 to 0x0FC, 0x300 and
       above)
     - ``pslverr``, read data zero
   * - write to VERSION, POOL, MALFORMED, TX_ERROR, NOTICE_LOST or a link
       counter
     - ``pslverr``, no change
   * - write of an illegal value to MAX_TX, LIFETIME, TICK_DIV or SHARE
     - ``pslverr``, no change
   * - write to FLUSH while a flush runs, whatever the strobes
     - ``pslverr``, no change
   * - read of COUNTER_CLEAR
     - zero, no error

A write is merged with the current value byte by byte under ``pstrb``, and
the merged field is checked. A write with ``pstrb`` zero to a writable
register is therefore legal and changes nothing, except a write to FLUSH while
a flush runs. A write to a read-only register is refused whatever its strobes. Bits outside a register's fields are ignored on write
and read as zero.

Configuration
-------------

MAX_TX, LIFETIME, TICK_DIV and SHARE drive ``ctrl.max_tx``,
``ctrl.lifetime``, ``ctrl.share`` and the timebase straight from their
registers. The legal ranges are 1 to 15, 1 to 65535, 1 to 16777215 and 0 to
32.

A write to FLUSH updates the link field (bits 2 to 0). When it also writes
bit 8 as one, ``ctrl.flush_start`` pulses for one cycle in the next cycle with
``ctrl.flush_link``. Bit 8 reads ``ctrl.flush_busy`` ORed with that pulse, so
a second flush cannot be started before the manager has raised its busy flag.
The manager raises the flag in the cycle after the pulse, so bit 8 is high
without a gap from the cycle after the write.

Writing one to bit 0 of COUNTER_CLEAR clears MALFORMED, TX_ERROR and
NOTICE_LOST at the end of the access cycle, and ``ctrl.cnt_clear`` clears the
per-link counters at the same clock edge, so a counter read that follows back
to back sees zero. The write is decoded in its setup phase into a register
that drives the clear during the access phase, which always follows. No APB
input therefore lies in front of the 1,712 counter bits that the clear
reaches. POOL and IRQ_STATUS are not affected.

Timebase
--------

A 24-bit counter runs from 1 up to TICK_DIV. When it reaches TICK_DIV it
restarts at 1 and ``ctrl.tick`` is high for the next cycle, so a tick comes
every TICK_DIV cycles and every cycle for a TICK_DIV of 1. The counter is
compared with TICK_DIV by magnitude, so a TICK_DIV lowered below the running
count gives a tick in the next cycle and the new period from then on.

Counters and pool
-----------------

MALFORMED, TX_ERROR and NOTICE_LOST are 16-bit saturating counters of
``ctrl.malformed``, ``ctrl.tx_error`` and ``ctrl.cause[6]``. A clear in the
same cycle as a pulse wins. POOL reads ``ctrl.pool_used`` in bits 5 to 0 and
the high-water mark in bits 13 to 8. The mark is the larger of its register
and the current ``ctrl.pool_used``, and the register takes that value every
cycle, so the mark never reads below the occupancy beside it.

Interrupt
---------

IRQ_STATUS collects the cause pulses.

.. list-table::
   :header-rows: 1

   * - Bit
     - Set by
   * - 0
     - ``ctrl.malformed``
   * - 1
     - ``ctrl.tx_error``
   * - 2 to 7
     - ``ctrl.cause[7:2]`` from the feedback unit

A write to IRQ_STATUS clears the bits written as one in byte 0, and a cause in
the same cycle sets its bit again, so it stays set. ``irq`` is registered from
the OR of the next values of IRQ_STATUS AND IRQ_ENABLE, so it is a flop output
and still changes in the same cycle as the registers. ``irq`` is gated with
``rst_n`` and is low in every reset cycle.

Reset
-----

Every register returns to its reset value, the timebase counter restarts and
the pulses are low. An APB access during reset returns zero without an error
and changes nothing, and so does the access phase of an access whose setup
phase fell in reset.

Assertions
----------

The bound checker (``enm_control_chk``) asserts ``penable`` only with
``psel``, an access phase after every setup phase, ``pready`` high,
``pslverr`` only in an access phase, zero read data outside a read access,
legal configuration values at all times, single-cycle ``flush_start`` and
``cnt_clear`` pulses, no flush start while busy, a single cycle tick for a
TICK_DIV above 1, ``irq`` equal to the OR of the enabled status bits in every
cycle, and ``irq``, ``pslverr`` and ``prdata`` low during reset.
