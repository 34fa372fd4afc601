Control unit
============

The control unit (``enm_bf_control``) holds the registers of the register map,
answers the APB4 slave, keeps the four counters and the interrupt, and drives
the configuration of the other units through ``enm_bf_ctrl_if``. The shadow
steering table itself is held by the steering unit, and the meter results and
METER_SEQ by the meter. The control unit reaches both through the table port
and the meter result select of ``enm_bf_ctrl_if``.

.. list-table:: Ports
   :header-rows: 1

   * - Port
     - Interface, modport
     - Use
   * - ``paddr``, ``psel``, ``penable``, ``pwrite``, ``pwdata``, ``pstrb``,
       ``pprot``
     - flat inputs
     - APB4 request, ``pprot`` ignored
   * - ``prdata``, ``pready``, ``pslverr``
     - flat outputs
     - APB4 response
   * - ``irq``
     - flat output
     - interrupt, registered
   * - ``ctrl``
     - ``enm_bf_ctrl_if.control``
     - configuration and pulses out, table port, meter results, status and
       events in

Register block
--------------

Every access is decoded in its setup phase, because ``paddr``, ``pwrite``,
``pwdata`` and ``pstrb`` hold from the setup phase to the end of the access.
The unit checks a write after its strobes are merged with the current value, so the range checks of
BEAM_MASK and METER_WINDOW see the value that would be stored. A write with no
strobe set is never refused and changes nothing. A STEER write is refused
unless all four strobes are set, because an entry is written whole. On COMMIT,
IRQ_STATUS and COUNTER_CLEAR only the strobed ones of ``pwdata`` act.

.. list-table:: Registers held in the unit
   :header-rows: 1

   * - Register
     - Drives
     - Notes
   * - CTRL
     - ``enable``, ``enable_rise``
     - ``enable_rise`` is high for one cycle after a write that sets ENABLE
       from clear. Setting ENABLE is refused while ``bank_valid`` is low.
   * - COMMIT
     - ``commit``
     - a one-cycle pulse after an accepted write with bit 0 set
   * - BEAM_MASK, CHAN_MASK
     - ``beam_mask``, ``chan_mask``
     - the shadow masks, read by the steering unit at generation
   * - METER_WINDOW
     - ``meter_k``
     - 4 to 16
   * - IRQ_STATUS, IRQ_ENABLE
     - ``irq``
     - write one to clear, and enable
   * - OVERRUNS, FRAME_ERRS, DROPS, CLIPS
     -
     - 16-bit saturating counters

STATUS reads ``commit_pending`` in bit 0, ``bank_valid`` in bit 1 and
``engine_busy`` with ENABLE clear in bit 2. The unit treats the cycle of its own
``commit`` pulse as pending as well, so STATUS and the pending refusals hold
from the cycle after the COMMIT access even if ``commit_pending`` follows one
cycle late.

A read of METER_CHAN or METER_BEAM drives ``meter_sel`` from the word address
(channel :math:`c` as :math:`c`, beam :math:`b` as :math:`16 + b`) and returns
``meter_value`` of its access cycle. ``meter_sel`` is registered in the setup
phase, so it holds the select of the access from its first access cycle, and
it is zero for an address outside that range.

Access timing
-------------

Every access except a STEER read completes in its first access cycle, with
``pready`` high. A write takes effect in the next cycle.

The APB response is timed from the port, so the decode is registered at the
end of the setup phase and the access phase adds only a short path. The
registers below are loaded in every setup phase and used in the access phase
that follows.

.. list-table:: Setup phase decode
   :header-rows: 1

   * - Register
     - Content
   * - ``error_q``
     - unmapped or unaligned address, or a write to a read-only register or
       with a value out of range
   * - ``refuse_pending_q``
     - a strobed write to STEER, BEAM_MASK or CHAN_MASK, or a COMMIT write
       with bit 0 set, refused if a commit is pending
   * - ``refuse_unbanked_q``
     - a CTRL write that sets ENABLE from clear, refused if ``bank_valid`` is
       low
   * - ``fixed_value_q``
     - the read value of VERSION, CTRL, COMMIT, BEAM_MASK, CHAN_MASK,
       METER_WINDOW, IRQ_ENABLE and COUNTER_CLEAR
   * - ``read_*_q``
     - the selects of the values read live in the access phase: STATUS,
       METER_SEQ, IRQ_STATUS, the counters and the meter results
   * - ``new_value_q``
     - the strobed write value
   * - ``hit_*_q``, ``steer_*_q``, ``steer_pair_q``, ``counter_idx_q``,
       ``meter_sel_q``
     - the register hit, the STEER read or write and its pair, the counter
       index and the meter select

The values held in ``fixed_value_q`` and merged into ``new_value_q`` change
only by an access, so they cannot change between the setup phase and the
access phase. The pending commit, ``bank_valid`` and the live values can, so
they are taken in the access phase. ``pslverr`` is the access phase and
``error_q`` or a refusal whose condition holds in that cycle, and ``prdata`` is
a select among registers.

.. list-table:: STEER read, first access cycle :math:`a`
   :header-rows: 1

   * - Cycle
     - Control unit
     - Steering unit
   * - :math:`a`
     - ``tbl_rd`` high, ``tbl_addr`` from ``paddr``, ``pready`` low
     - takes the request
   * - :math:`a + 1`
     - ``pready`` low
     -
   * - :math:`a + 2`
     - ``pready`` high, ``prdata`` is ``tbl_rdata``
     - ``tbl_rd_valid`` high with the entry

``tbl_rd`` is high in the first access cycle of an aligned STEER read, from
the setup decode and the access phase, so the request reaches the steering
unit without a further register stage. A STEER write registers its pair index and entry and raises
``tbl_wr`` for one cycle after the access phase. ``tbl_addr`` carries the read
address in the cycle of ``tbl_rd`` and the registered write address otherwise.
The two requests never meet, because an APB access takes at least two cycles.

``prdata`` is zero outside a completing read, and ``pslverr`` is high only in
a completing access. An unaligned STEER read is answered at once with
``pslverr``, without a table request.

Counters and causes
-------------------

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
     - Cause
     - Event input
   * - 0
     - OVERRUNS
     - OVERRUN
     - ``ev_overrun``
   * - 1
     - FRAME_ERRS
     - FRAME_ERR
     - ``ev_frame_err``
   * - 2
     - DROPS
     - DROP
     - ``ev_drop``
   * - 3
     - CLIPS
     - CLIP
     - ``ev_clip``
   * - 4
     -
     - COMMIT_DONE
     - ``ev_commit_done``
   * - 5
     -
     - METER_READY
     - ``ev_meter_ready``

Each event input is a one-cycle pulse in its event cycle, and the counter and
cause change in the next cycle. A counter adds one and holds at 0xFFFF. A
COUNTER_CLEAR write zeroes the counter in the next cycle and drops an event of
its own access cycle, while IRQ_STATUS takes the events of a cycle after its
write-one-to-clear, so a cause is never lost to a clear. ``irq`` is
registered from the next IRQ_STATUS and IRQ_ENABLE values, so it changes in the
same cycle as the registers it is computed from.

Reset
-----

Reset loads every register with its reset value, clears the counters and the
causes, and holds ``pready`` low. A flag registered from ``psel`` and not
``penable`` marks a setup phase seen out of reset and is cleared by reset.
An access phase without it, whether its setup phase fell in reset or it was
waiting in a STEER read when reset came, completes in the first cycle after
reset with ``pslverr`` low and ``prdata`` zero. It writes nothing, raises no
pulse and makes no table request. The two wait-state flags of a STEER read and
the flags of the setup phase decode are cleared by reset as well. The decoded
values, the pair and counter index and ``meter_sel`` are not cleared, because
they are loaded in every setup phase and used only in the access phase after
it.
