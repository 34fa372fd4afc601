Doppler front end interface specification
=========================================

The Doppler front end takes real passband samples from a converter at 96 kHz,
mixes them to complex baseband at 24 kHz, finds the two chirps that frame each
burst, estimates the burst's time scale from their spacing and delivers the
burst resampled to its transmitted time base, with the residual carrier
removed and a header that describes the sync. It runs on one clock (``clk``,
96 MHz) with one synchronous active-low reset (``rst_n``) and needs no other
block. The arithmetic of every stage is defined bit for bit in the fixed-point
section of this specification, and the unit structure and cycle budget in the
microarchitecture document.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - clock, 96 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_adc_tvalid``
     - in
     - 1
     - converter sample valid
   * - ``s_adc_tready``
     - out
     - 1
     - high whenever the block is out of reset
   * - ``s_adc_tdata``
     - in
     - 16
     - real passband sample, two's complement
   * - ``m_bb_tvalid``
     - out
     - 1
     - output beat valid
   * - ``m_bb_tready``
     - in
     - 1
     - demodulator ready
   * - ``m_bb_tdata``
     - out
     - 32
     - header word or sample {Q, I}
   * - ``m_bb_tuser``
     - out
     - 2
     - bit 0 start (first header beat), bit 1 abort (last beat of a cut burst)
   * - ``m_bb_tlast``
     - out
     - 1
     - last beat of a burst
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``
     - in
     - 32
     - write data
   * - ``pstrb``
     - in
     - 4
     - byte strobes
   * - ``pprot``
     - in
     - 3
     - ignored
   * - ``prdata``
     - out
     - 32
     - read data
   * - ``pready``
     - out
     - 1
     - high out of reset, every access completes in its access phase
   * - ``pslverr``
     - out
     - 1
     - error response
   * - ``irq``
     - out
     - 1
     - interrupt, the OR of IRQ_STATUS AND IRQ_ENABLE, registered

Converter stream (s_adc)
------------------------

Each beat carries one real sample. ``s_adc_tready`` is high in every cycle out
of reset, because a converter cannot wait, and low in reset. An accepted beat
enters a four-entry input FIFO. A beat that arrives while the FIFO holds four
samples is dropped, counts in OVERRUN and raises the OVERRUN interrupt cause.
A beat is dropped when the FIFO holds four samples in its cycle, even if a
sample leaves the FIFO in the same cycle. The block is built for a beat every
960 cycles or more. Nothing else limits the
spacing of beats, and beats closer than that can fill the FIFO.

The ddc takes the samples out of the FIFO one at a time in arrival order. The
FIFO holds, in a cycle, the beats kept before that cycle less the samples
taken before it, so a beat kept in cycle :math:`a` can be taken from cycle
:math:`a + 1`. The ddc takes a sample in every cycle in which the FIFO holds
one and the ddc is free. After it takes the :math:`k`-th kept beat since
reset in cycle :math:`p`, it is free again as follows.

.. list-table::
   :header-rows: 1

   * - Beat taken
     - Free again
   * - :math:`k` not a multiple of 4
     - from cycle :math:`p + 18`
   * - :math:`k` a multiple of 4, which completes a baseband sample
     - from the cycle after the ring accepts that sample. The sample is
       offered to the ring from cycle :math:`p + 73`.

The ring accepts a sample with an even count in the first cycle in which it
is offered. A sample with an odd count is accepted only in a write slot,
which is every fourth cycle (cycles 1, 5, 9 and so on, counting the first
cycle after reset as cycle 0), so it waits up to 3 cycles. Neither ENABLE nor
a SAMPLE_COUNT write changes :math:`k` or the slots. With STATUS bit 0 clear,
the beats kept therefore follow from their arrival cycles and the sample
counts alone. For example, when beats arrive in every cycle from cycle
:math:`a` on, the FIFO is empty and the ddc is free, the beats in :math:`a`
to :math:`a + 4` are kept and those in :math:`a + 5` to :math:`a + 19` are
dropped, provided the beat taken in :math:`a + 1` does not complete a
baseband sample. The second sample is taken in :math:`a + 19`, which makes
room from :math:`a + 20`.

While STATUS bit 0 is set, the ring also waits with a sample while the
correlator has not yet taken the previous baseband sample for processing. The
correlator takes a sample when it has finished the one before, which needs
at most :math:`R + 41` cycles for a replica length :math:`R`, and can wait for
the sync unit, which spends at most 595 cycles on a cluster completion
(microarchitecture document, section "Cycle budget"). The ring therefore
holds a sample back for at most :math:`R + 636` cycles. This wait cannot be
seen at the ports, so an exact test of which beats are kept either keeps
STATUS bit 0 clear or spaces the baseband samples so that the correlator is
idle when each one is offered.

The baseband samples are numbered by a 32-bit sample count. The first
baseband sample after reset has count 0, and each later one the next count,
modulo :math:`2^{32}`. A write to SAMPLE_COUNT (allowed only while ENABLE is
clear) loads the count in the cycle after its access phase, and gives its
value to the next baseband sample that the ddc completes after that cycle. The
ddc completes the sample of a beat taken in cycle :math:`p` in cycle
:math:`p + 72` and offers it to the ring from :math:`p + 73`. A sample already
waiting on the ddc's output, or waiting there for its write slot, keeps its
count, and a load in the cycle a sample completes applies to the sample after
it. Such a sample of the old numbering is still written to the ring, but FILL
does not count it, so it is never readable under the ring rule, which
admits only samples counted by the fill (Doppler front end microarchitecture,
section "Sample ring"). SAMPLE_COUNT reads the count that the next completed sample will
carry. A SAMPLE_COUNT write with no strobe set loads nothing. Every comparison
of two sample counts in the block is modular: the difference is taken modulo
:math:`2^{32}` and read as a signed number.

Output stream (m_bb)
--------------------

A burst is a header of eight beats followed by :math:`N` sample beats, where
:math:`N` is the length of the burst's format class. The first header beat has
``m_bb_tuser[0]`` set. The last sample beat has ``m_bb_tlast`` set. A sample
beat carries Q in bits 31:16 and I in bits 15:0, both two's complement.

.. list-table:: Header beats
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 31:24
     - marker, 0xF5
   * - 0
     - 18:16
     - format class
   * - 0
     - 15:0
     - sequence number
   * - 1
     - 31:0
     - integer part of the refined first arrival :math:`T_1` (bits 47:16, so
       a negative fraction :math:`f` shows as the count before the arrival
       with the fraction :math:`2^{16} + f`)
   * - 2
     - 31:16
     - fraction of :math:`T_1` in units of :math:`2^{-16}` sample
   * - 2
     - 15:0
     - :math:`N`, the number of sample beats
   * - 3
     - 31:0
     - step, unsigned, 30 fraction bits
   * - 4
     - 31:0
     - Doppler scale :math:`a`, two's complement, 30 fraction bits
   * - 5
     - 31:0
     - strongest metric of the first chirp's cluster, bits 35:4
   * - 6
     - 31:0
     - strongest metric of the second chirp's cluster, bits 35:4
   * - 7
     - 31:0
     - window energy at the first chirp's reference arrival, bits 41:10

Unused header bits are zero. The sequence number counts pairings modulo
:math:`2^{16}`, starting at 0 after reset, and is advanced by every pairing,
including one whose record is dropped, so a gap shows a drop.

A cut burst ends with one extra beat after the samples already delivered. It
has ``m_bb_tlast`` and ``m_bb_tuser[1]`` set and carries the number of sample
beats delivered in bits 15:0 (bits 31:16 are zero). The header is always
delivered in full, so a cut beat follows at least the eight header beats. A
burst delivered in full is never followed by such a beat. Bursts are output in the order in which
their second chirps were found, and no sample beat is repeated or skipped
inside a burst. ``m_bb_tvalid`` follows the AXI4-Stream rules: once high it
stays high with stable data until accepted.

Cut bursts
----------

The resampler applies the ring rule to each sample of a burst once, when the
sample enters its interpolation window. Output :math:`j` uses the samples
:math:`i_j - T/2 + 1` to :math:`i_j + T/2`, where :math:`i_j` is the integer
part of :math:`P_j` (fixed-point section, "Resampling"), and the window takes
the :math:`i_{j+1} - i_j` new samples of output :math:`j + 1` after output
:math:`j` has started. A burst is cut when a sample that must enter the
window fails the ring rule at that time. Samples already in the window are
not checked again, so a stalled ``m_bb`` alone never cuts a burst while it is
stalled, and the cut shows after the stall ends.

While ``m_bb_tready`` is low the block keeps computing until it holds, besides
the beat waiting on ``m_bb``, four further samples of the burst and the full
window of the next output. When the burst's samples are already in the ring,
this takes at most 500 cycles from the start of the stall. Let :math:`q` be the number of beats of the burst
(header beats included) accepted before ``m_bb_tready`` fell for the stall,
:math:`D = \max(q, 7) - 3`, and :math:`z` be 1 when output :math:`D + 1`
needs no new sample (:math:`i_{D+1} = i_D`) and 0 otherwise. Suppose that the
samples up to :math:`i_D + T/2` entered the window while they were readable
and that sample :math:`i_D + T/2 + 1` has been overwritten when it is needed
after the stall. Then:

* the burst is delivered in full when :math:`N \leq D + 1 + z`,
* otherwise it is cut, and its cut beat carries a count :math:`d` with
  :math:`D - 1 \leq d \leq D + z`,
* with ``m_bb_tready`` high in every cycle from the end of the stall until
  the cut beat is accepted, :math:`d = D + z` exactly.

Between these bounds the count depends on the resampler's internal timing
after the stall and is not specified. For example, a stall that begins after
beat 12 of a burst (:math:`q = 13`) and lasts until the whole burst has been
overwritten ends, with ``m_bb_tready`` high after it, with samples 0 to 9 and
a cut beat with :math:`d = 10`, or with samples 0 to 10 and :math:`d = 11`
when :math:`i_{11} = i_{10}`.

Registers
---------

The registers are 32 bits wide at word addresses. Every access completes in
its access phase (``pready`` high out of reset). ``pstrb`` is honoured per
byte on writable registers, and a value is checked after the strobes are
applied, so a write with no strobe set to a writable register changes nothing
and succeeds, also where ENABLE would refuse the value. A write to a read-only
register is refused whatever its strobes. On IRQ_STATUS, REPLICA_DATA and
COUNTER_CLEAR a byte without its strobe counts as zero. An access
to an unmapped or unaligned address, a write to a read-only register, or a
write of an illegal value completes with ``pslverr`` high and changes nothing.
Bits outside a register's fields read zero and are ignored on write. ``pprot``
is ignored. A write takes effect in the cycle after its access phase.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Description
   * - 0x000
     - VERSION
     - RO
     - 0x00010001
     - major version in 31:16, minor in 15:0
   * - 0x004
     - CTRL
     - RW
     - 0
     - bit 0 ENABLE
   * - 0x008
     - STATUS
     - RO
     - 0
     - bit 0 detection active, bits 2:1 records queued (not counting a burst
       in progress), bits 6:3 clusters in the history, bit 7 burst in
       progress
   * - 0x00C
     - CARRIER
     - RW
     - 0x40000000
     - NCO phase increment per input sample, a full turn is :math:`2^{32}`
   * - 0x010
     - THRESHOLD
     - RW
     - 1100
     - bits 15:0, normalized metric threshold times :math:`2^{16}`
   * - 0x014
     - DOPPLER_TOL
     - RW
     - 4211
     - bits 15:0, :math:`a_{max}/(1 - a_{max})` times :math:`2^{20}`
   * - 0x018
     - REPLICA_LEN
     - RW
     - 64
     - bits 10:0, replica length, 64 to 1,024 and at most REPLICA_COUNT
   * - 0x01C
     - REPLICA_ADDR
     - RW
     - 0
     - bits 9:0, next replica entry to load
   * - 0x020
     - REPLICA_DATA
     - WO
     - 
     - bits 7:0 I, bits 15:8 Q of the entry at REPLICA_ADDR, which then
       advances by one (wrapping at 1,024). Reads return zero.
   * - 0x024
     - REPLICA_COUNT
     - RO
     - 0
     - bits 10:0, entries loaded since reset
   * - 0x028
     - REPLICA_K
     - RW
     - 1024
     - bits 15:0, range-Doppler correction :math:`K` in samples, two's
       complement
   * - 0x02C
     - CLUSTER_SPAN
     - RW
     - 480
     - bits 15:0, cluster span in samples, at least 8
   * - 0x030
     - REF_RATIO
     - RW
     - 26090
     - bits 15:0, reference arrival power ratio times :math:`2^{16}`
   * - 0x034
     - SAMPLE_COUNT
     - RW
     - 0
     - count that the next baseband sample will carry
   * - 0x038
     - FILL
     - RO
     - 0
     - bits 13:0, samples of the current numbering written to the ring:
       since reset, or since the last SAMPLE_COUNT load those that completed
       after the load's cycle, saturating at 8,192. A sample that keeps a
       count of the old numbering (section "Converter stream") is written but
       not counted. FILL reads 0 from the cycle after the load.
   * - 0x03C
     - IRQ_STATUS
     - RW1C
     - 0
     - causes: bit 0 SYNC, bit 1 UNPAIRED, bit 2 BUSY, bit 3 CUT, bit 4
       OVERRUN
   * - 0x040
     - IRQ_ENABLE
     - RW
     - 0
     - bits 4:0, one per cause
   * - 0x044
     - COUNTER_CLEAR
     - WO
     - 
     - bits 4:0, a one clears the counter of that index. Reads return zero.
   * - 0x048
     - SYNCS
     - RO
     - 0
     - records queued
   * - 0x04C
     - UNPAIRED
     - RO
     - 0
     - clusters that left the history unpaired
   * - 0x050
     - BUSY
     - RO
     - 0
     - records dropped because the queue was full
   * - 0x054
     - CUT
     - RO
     - 0
     - bursts cut and queued records dropped
   * - 0x058
     - OVERRUN
     - RO
     - 0
     - input samples dropped
   * - 0x080 + 16c
     - FORMAT_D[c]
     - RW
     - 4096 (c = 0), 0
     - bits 12:0, chirp spacing :math:`D` of class c, 0 (class unused) or 64
       to 6,144. A class is in use when both its :math:`D` and its
       :math:`N` are non-zero.
   * - 0x084 + 16c
     - FORMAT_L[c]
     - RW
     - 64 (c = 0), 0
     - bits 15:0, offset :math:`L` of the first data sample from the first
       chirp's peak
   * - 0x088 + 16c
     - FORMAT_N[c]
     - RW
     - 2944 (c = 0), 0
     - bits 15:0, number of output samples :math:`N`, 1 to 65,535. A class
       whose :math:`N` is 0 (the reset value of classes 1 to 7) is unused
       whatever its :math:`D`: it pairs no arrivals and does not count in the
       ageing span. The table is read at each cluster completion.

Illegal writes, answered with ``pslverr``:

.. list-table::
   :header-rows: 1

   * - Write
     - Refused when
   * - CTRL with ENABLE set (from clear)
     - REPLICA_COUNT is below REPLICA_LEN
   * - REPLICA_LEN
     - the value is below 64, above 1,024 or above REPLICA_COUNT
   * - REPLICA_LEN, REPLICA_ADDR, REPLICA_DATA, SAMPLE_COUNT
     - ENABLE is set
   * - CLUSTER_SPAN
     - the value is below 8
   * - FORMAT_D[c]
     - the value is neither 0 nor within 64 to 6,144
   * - FORMAT_N[c]
     - the value is 0

While ENABLE is set, every REPLICA_DATA write with a strobe set is refused.
While it is clear, a REPLICA_DATA write with neither of ``pstrb[1:0]`` set
changes nothing and does not advance REPLICA_ADDR, and a byte without its
strobe is loaded as zero. REPLICA_COUNT counts the leading entries loaded: a
REPLICA_DATA write at an address equal to REPLICA_COUNT increments it, and a
write at any other address leaves it unchanged. It is cleared only by reset.

When registers take effect
--------------------------

A register is read by the event that uses it, and a write in the same cycle as
that event is seen by the next event only.

.. list-table::
   :header-rows: 1

   * - Register
     - Read by
   * - CARRIER
     - the NCO as each input sample leaves the input FIFO, and each cluster
       completion (rotator frequency)
   * - THRESHOLD
     - the correlator at each processed sample
   * - REPLICA_LEN
     - the energy measurement and the correlator (it cannot change while
       ENABLE is set)
   * - REPLICA_K, DOPPLER_TOL, FORMAT_*
     - each cluster completion, and the start of detection (ageing span)
   * - CLUSTER_SPAN
     - the opening of each cluster
   * - REF_RATIO
     - each cluster completion

A cluster completion takes a copy of the format table, DOPPLER_TOL, REPLICA_K,
CARRIER and REF_RATIO in the cycle that it is decided, and its pairing and record use
that copy, so a write in the cycles around a pairing is seen by that pairing
entirely or not at all. The order of a write and a completion decided in the
same cycle is free. For the ageing span the start of detection is the sync unit's
taking of the first correlator result after ENABLE is set, and the span is
computed from the registers at that time.

Records wait in a queue of two. A record leaves the queue when the resampler
takes it to start its burst, so two records can wait while a third is output.

Counters and interrupt
----------------------

The five counters are 16 bits wide and saturate at 0xFFFF. Each counts the
events listed below, and the interrupt cause of the same name (SYNC for SYNCS)
is set by every event that the counter counts. A counter is cleared by a
COUNTER_CLEAR write of a one to its bit, and a cause by an IRQ_STATUS write
of a one to its bit. CUT counts two in one cycle when a burst is cut, or a
taken record is dropped, in the same cycle as a queued record is dropped.

Every event is seen by the control unit in one cycle, called its event cycle
:math:`e` below. The counter and the cause change in cycle :math:`e + 1`, the
first cycle in which a read returns the new values. ``irq`` is driven by a
register and equals, in every cycle, the OR of IRQ_STATUS AND IRQ_ENABLE as a
read in the same cycle returns them. It therefore rises in cycle :math:`e + 1`
for an event of an enabled cause that was clear, and a write of IRQ_STATUS or
IRQ_ENABLE whose access phase is in cycle :math:`t` changes it in cycle
:math:`t + 1`.

A clear acts in the cycle after its access phase, like every write, and meets
an event of the same counter or cause as follows.

.. list-table::
   :header-rows: 1

   * - Access phase of the clear
     - Counter (COUNTER_CLEAR)
     - Cause (IRQ_STATUS)
   * - cycle :math:`t` before :math:`e`
     - zero from :math:`t + 1`, the event counted from :math:`e + 1`
     - clear from :math:`t + 1`, set again from :math:`e + 1`
   * - cycle :math:`e`
     - zero from :math:`e + 1`, the event is not counted
     - set from :math:`e + 1`, the event is not lost
   * - cycle :math:`t` after :math:`e`
     - the event counted in :math:`e + 1`, zero from :math:`t + 1`
     - set in :math:`e + 1`, clear from :math:`t + 1`

.. list-table:: Events
   :header-rows: 1

   * - Counter
     - Event
     - Event cycle :math:`e`
   * - SYNCS
     - a record enters the queue
     - STATUS bits 2:1 count the record from cycle :math:`e`. When the
       resampler and the output unit are idle and ``m_bb_tready`` is high,
       the first header beat of its burst is valid from cycle :math:`e + 4`.
   * - UNPAIRED
     - a cluster leaves the history without a pair
     - seen at the ports only through ``irq`` or a read
   * - BUSY
     - a pairing is dropped because the queue holds two records
     - seen at the ports only through ``irq`` or a read
   * - CUT
     - a queued record is dropped, a record is dropped by the resampler
       before its start beat, or a burst is cut
     - For ENABLE cleared by a write with its access phase in cycle
       :math:`w`: the queued records in :math:`w + 2` and :math:`w + 3`
       (head first), a record that the resampler takes in cycle :math:`w`
       in :math:`w + 2`, and a burst in progress in :math:`w + 3` or later,
       once the resampler's beat register is free. A cut burst's
       event cycle is at least one cycle before its cut beat is valid on
       ``m_bb``.
   * - OVERRUN
     - a converter beat is dropped
     - the cycle after the dropped beat, so OVERRUN and its cause change
       two cycles after the beat

The cycle of every event depends only on the reset, the converter beats,
``m_bb_tready`` and the register writes other than IRQ_STATUS, IRQ_ENABLE and
COUNTER_CLEAR. Reads and those three writes never move an event, so a test can
find the event cycle of an enabled cause as the cycle before ``irq`` rises,
and a rerun of the same stimulus with a clear added in that cycle meets the
event.

Detection
---------

Setting ENABLE starts a measurement of the replica energy over REPLICA_LEN
entries, which takes :math:`R + 10` cycles for a replica length :math:`R` and
uses no baseband sample. STATUS bit 0 (detection active) is set when the
measurement ends. If the write that sets ENABLE has its access phase in cycle
:math:`w`, STATUS bit 0 reads one from cycle :math:`w + R + 10`, whatever the
converter beats and FILL. A write that leaves ENABLE set does not restart the
measurement. If the write that clears ENABLE has its access phase in cycle
:math:`c`, STATUS bit 0 reads zero from cycle :math:`c + 1`, also when it
comes before the measurement has ended.

While STATUS bit 0 is set, the correlator processes every baseband sample
written to the ring whose window is complete, that is with FILL at least
REPLICA_LEN in the cycle the sample is written (FILL then counts the sample).
A sample is written in the cycle after the ring accepts it (section
"Converter stream"), so the first sample that can be processed is the first
one accepted in cycle :math:`w + R + 9` or later. A sample accepted earlier
is never processed.

In terms of converter beats, with beats at least 960 cycles apart, a
baseband sample whose last input beat arrives in cycle :math:`a` is accepted
in cycle :math:`a + 74 + s`, where :math:`s` is 0 for an even sample count and
for an odd count the wait (0 to 3 cycles) for the ring's write slot, given in
section "Converter stream". It is therefore a candidate for processing when
:math:`a + s \geq w + R - 65`.

Clearing ENABLE stops detection at once, and a correlator result not yet
taken by the sync unit is dropped. The open cluster and the history are
cleared without counting, a burst in progress is cut (its cut beat follows the
samples already delivered), and every queued record is dropped. The cut burst and
each dropped record count in CUT and raise the CUT cause. A record that the
resampler takes in the cycle of the write's access phase has no start beat
yet, so it is dropped without output and counted in CUT. A burst whose
last sample has already been passed on to the output is complete and is not
cut. A pairing in progress when ENABLE is cleared is abandoned
without a record or a count. The sequence number keeps its value.

The cut burst keeps the samples that have reached the resampler's beat
register by cycle :math:`w + 1`, where :math:`w` is the access phase of the
write, and loses those still in the interpolator or its queue. Besides the
sample beats accepted on ``m_bb`` up to cycle :math:`w + 1`, say :math:`a` of
them, the block holds at most three such samples (the beat waiting on
``m_bb``, one in the rotator and one in the beat register), or two while a
header beat is still waiting. The cut beat therefore carries a count
:math:`d` with :math:`a \leq d \leq a + 3`, or :math:`d \leq 2` when a
header beat is waiting. If ``m_bb_tready`` has been low since :math:`q` beats
of the burst were accepted and the block has filled as described in section
"Cut bursts" before cycle :math:`w`, then :math:`d = \max(q, 7) - 5`
exactly.

Errors and corner cases
-----------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - input beat while the input FIFO holds 4 samples
     - dropped, OVERRUN counted, OVERRUN cause
   * - cluster that pairs with no earlier cluster
     - kept in the history, counted in UNPAIRED when it ages out
   * - cluster completes while the history holds 8
     - the oldest entry leaves and is counted in UNPAIRED, UNPAIRED cause
   * - pairing while two records are queued
     - record dropped, BUSY counted, BUSY cause, sequence number advanced
   * - pairing while two records are queued and the resampler takes the head
       in the same cycle
     - record queued
   * - two or more earlier clusters fit
     - the earliest is taken, and it and every later history entry leave the
       history without counting
   * - queued record whose first needed sample is overwritten when it reaches
       the head
     - dropped without output, CUT counted, CUT cause
   * - resampler needs a sample already overwritten (a sample that must
       enter the interpolation window fails the ring rule, section "Cut
       bursts")
     - burst cut (cut beat), CUT counted, CUT cause
   * - resampler needs a sample not yet written
     - waits
   * - cluster with no arrival
     - discarded without counting

Reset
-----

Reset returns every register to its reset value, clears the counters, the
input FIFO, the filter delay line, the NCO phase, the ring fill, the replica
count, the history, the open cluster and the queue, and ends any burst without
a cut beat. Neither RAM is cleared: the ring fill and REPLICA_COUNT bound what
may be read. ``s_adc_tready`` is low in reset, and in the first cycle after
reset a beat is accepted.

``pready`` is low in reset, so no APB access completes in reset and an access
in progress waits for the first cycle after it. An access phase counts only
when the cycle before it was its setup phase and out of reset. An access whose
setup phase fell in reset, or whose access phase had begun when reset was
asserted, therefore completes in the first cycle after reset with ``pready``
high and ``pslverr`` low, reads zero and changes nothing. An access whose
setup phase is in the first cycle after reset is a normal access.
