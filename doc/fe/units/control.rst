Control unit
============

``enm_fe_control`` holds every register of the register map, answers the APB4
slave and drives the configuration of the other units through
``enm_fe_ctrl_if``. It decodes an access in its access phase (``psel`` and
``penable``) and answers in the same cycle, so ``pready`` is high whenever the
block is out of reset. A write is checked after its strobes are merged with
the current value, and an illegal value, a write to a read-only register or
an unmapped or unaligned address answers ``pslverr`` and changes nothing. A
write to IRQ_STATUS or COUNTER_CLEAR takes only the strobed ones of
``pwdata``, so an unstrobed byte clears nothing.

The unit registers the replica load and the sample count load before they
leave it. A REPLICA_DATA write reaches the replica RAM one cycle after its
access phase, with the address that REPLICA_ADDR held at the access, and a
SAMPLE_COUNT write reaches the ddc one cycle after its access phase.
REPLICA_COUNT advances when the loaded address equals it. While ENABLE is
set, every replica and sample count write with a strobe set is refused and
one without changes nothing, so the correlator's RAM port is never shared
between a load and a correlation.

Counters and interrupt
----------------------

Each of the five counters adds its events in the cycle after they are
signalled and saturates at 0xFFFF. CUT takes two sources, a queued record
dropped by the sync unit and a burst cut or dropped by the resampler, and
adds both when they coincide. A COUNTER_CLEAR write zeroes the counter in the
next cycle and drops an event of the same cycle. IRQ_STATUS takes the events
of a cycle after its write-one-to-clear, so an event is never lost to a clear.
``irq`` is registered from the next IRQ_STATUS and IRQ_ENABLE values, so it
changes in the same cycle as the registers it is computed from.

Reset
-----

Reset loads every register with its reset value, including format class 0
(spacing 4,096, offset 64, length 2,944), clears the counters and the
interrupt status, and holds ``pready`` low, so no access completes in reset.
A flag registered from ``psel`` and not ``penable`` marks a setup phase seen
out of reset, and it is cleared by reset. An access phase without it is
answered like an access in reset: in the first cycle after reset it completes
with ``pslverr`` low and ``prdata`` zero, and it writes nothing, loads no
replica entry or sample count and clears no counter or cause.
