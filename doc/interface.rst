Enamel-HARQ interface specification
===================================

Enamel-HARQ is the coded-link back end of a hub acoustic modem serving 8 remote
nodes. It takes soft bits from the demodulator one burst at a time, combines each
burst into the soft buffer of its HARQ process, decodes the frame with a
CRC-aided list Viterbi decoder and reports a decision for every burst. On the
transmit side it stores payloads and regenerates any coded increment on request.
This document specifies what is seen at the ports and registers. The code, the
decoder's arithmetic and the unit structure are in the microarchitecture
document.

Clock and reset
---------------

The block has one clock (``clk``, 96 MHz) and one active-low reset (``rst_n``),
sampled on the rising edge of ``clk``. While ``rst_n`` is low every ``tready``
output is low, every ``tvalid`` output is low and ``irq`` is low. APB accesses
during reset complete with ``pready`` high, read zero and have no effect. The
first clock edge with ``rst_n`` high is the first cycle of normal operation.
``s_llr_tready`` and ``s_pay_tready`` are high in that cycle, so a beat offered
on either input stream is accepted in it.

The block sees no setup phase during reset. An access whose setup phase falls in
reset and whose access phase falls in the first cycle after it is therefore
answered like an access in reset. Its access phase completes in that cycle with
``pready`` high and ``pslverr`` low, reads zero and changes nothing. An access
whose setup phase is in the first cycle after reset is a normal access.

Reset returns every unit to idle. The soft-buffer pool is free, every HARQ
process is idle with no delivery record, every transmit slot is empty, every
register holds its reset value and every counter is zero. RAM contents survive a
reset but are never used before they are written again, because valid bits,
received masks and ownership records guard every read. A packet that was in
flight on any stream when reset was asserted is abandoned on both sides. Every
receiver then discards beats until the next start beat.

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
     - clock
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_llr_tvalid``, ``s_llr_tready``, ``s_llr_tlast``
     - in, out, in
     - 1
     - LLR bursts from the demodulator
   * - ``s_llr_tdata``
     - in
     - 32
     - burst header or LLRs
   * - ``s_llr_tuser``
     - in
     - 2
     - bit 0 start, bit 1 erasure flag of the symbol
   * - ``m_mod_tvalid``, ``m_mod_tready``, ``m_mod_tlast``
     - out, in, out
     - 1
     - coded increments to the modulator
   * - ``m_mod_tdata``
     - out
     - 32
     - increment header or coded bits
   * - ``m_mod_tuser``
     - out
     - 1
     - start
   * - ``s_pay_tvalid``, ``s_pay_tready``, ``s_pay_tlast``
     - in, out, in
     - 1
     - transmit commands from the host
   * - ``s_pay_tdata``
     - in
     - 32
     - command header or payload word
   * - ``s_pay_tuser``
     - in
     - 1
     - start
   * - ``m_pay_tvalid``, ``m_pay_tready``, ``m_pay_tlast``
     - out, in, out
     - 1
     - decisions and payloads to the host
   * - ``m_pay_tdata``
     - out
     - 32
     - decision header or payload word
   * - ``m_pay_tuser``
     - out
     - 1
     - start
   * - ``paddr``
     - in
     - 12
     - APB4 byte address
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1
     - APB4 control
   * - ``pwdata``, ``prdata``
     - in, out
     - 32
     - APB4 data
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes
   * - ``pprot``
     - in
     - 3
     - APB4 protection, ignored
   * - ``pready``, ``pslverr``
     - out
     - 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - interrupt, active high, level

Streams
-------

All four streams follow AXI4-Stream. A beat is transferred in a cycle where
``tvalid`` and ``tready`` are both high. Once ``tvalid`` is high, the source
holds it and the beat's data until the transfer. The first beat of every packet
carries ``tuser[0]`` (start) and the last carries ``tlast``. A receiver that sees
a start beat in the middle of a packet treats the earlier packet as cut and the
start beat as the header of a new packet. After reset, and after a cut or
malformed packet, a receiver discards beats until the next start beat.

Bits are numbered from 0 at the least significant end. Reserved header fields
are sent as zero and ignored on input.

Code and frame
--------------

A frame carries 1,024 payload bits :math:`u_0 \ldots u_{1023}`, a CRC-24 in
:math:`u_{1024} \ldots u_{1047}` and six zero tail bits
:math:`u_{1048} \ldots u_{1053}`, 1,054 trellis steps in all. Payload word
:math:`i` on ``s_pay`` and ``m_pay`` carries :math:`u_{32i+j}` in bit :math:`j`.

The CRC has generator 0x864CFB. Its 24-bit register is preset to 0xFFFFFF and
takes the payload bits in order, most significant register bit first (for each
bit, the feedback is register bit 23 XOR the data bit, the register shifts left
by one and is XORed with 0x864CFB when the feedback is one). The final register
is appended without inversion, bit 23 first, so :math:`u_{1024}` is register
bit 23. A received frame passes when the 1,048 bits run through the same
register leave it zero. The all-ones preset makes an all-zero frame fail.

The mother code is rate 1/3 with constraint length 7 and generators 133, 171
and 165 (octal). Mother position :math:`3t + j` carries output :math:`j` of step
:math:`t`. The most significant generator bit taps the current input
:math:`u_t` and the least significant taps :math:`u_{t-6}`. The encoder starts
in the all-zero state, so :math:`u_{t} = 0` for :math:`t < 0`. There are 3,162
mother positions.

Puncturing has a period of 8 steps (24 positions). Pattern position
:math:`q = 3 (t \bmod 8) + j` belongs to exactly one of the five increments, as
given by the table below. Increment :math:`k` consists of every mother position
whose pattern position belongs to :math:`k`, in ascending order. The last period
holds steps 1,048 to 1,053 only, so pattern positions 18 to 23 do not occur in
it.

.. include:: code_tables.rst

Each increment is interleaved on its own. Element :math:`i` of the transmitted
increment (``m_mod`` bit order, ``s_llr`` LLR order) is element
:math:`\pi_k(i) = (b_k + a_k i) \bmod N_k` of the increment in mother order,
with the constants :math:`a_k` and :math:`b_k` of the table and :math:`N_k` the
increment's length.

Receive stream (s_llr)
----------------------

A burst is one packet: a header beat followed by LLR beats, the last with
``tlast``.

.. list-table:: Burst header (start beat)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 2:0
     - link
     - remote node, 0 to 7
   * - 7:3
     - process
     - HARQ process of the link, 0 to 31
   * - 10:8
     - seq
     - frame sequence number
   * - 13:11
     - inc
     - increment index, 0 to 4
   * - 14
     - fmt
     - symbol format, 0 BPSK (one LLR a beat), 1 QPSK (two LLRs a beat)
   * - 23:16
     - scale
     - noise scale, unsigned
   * - 15, 31:24
     - reserved
     -

An LLR beat carries LLR :math:`2m` of the burst in ``tdata[7:0]`` and, for QPSK,
LLR :math:`2m + 1` in ``tdata[15:8]`` (BPSK carries LLR :math:`m` in
``tdata[7:0]``). LLRs are 8-bit two's complement, positive for a transmitted
zero. ``tuser[1]`` flags the beat's symbol as erased, and both of its LLRs are
then taken as zero. A burst of increment :math:`k` has :math:`N_k` LLRs, in
:math:`N_k` BPSK beats or :math:`N_k / 2` QPSK beats. Every :math:`N_k` is
even, because each increment takes an even number of pattern positions from
every full period and from the shortened last one, so both LLRs of every QPSK
beat belong to the burst.

Each LLR :math:`x` of a symbol not erased is scaled by the header's scale
:math:`s` to a 6-bit value :math:`y = \operatorname{sign}(x)
\min(31, \lfloor (|x| s + 128) / 256 \rfloor)`. A scale of 64 maps the input
range to about a quarter. An erased symbol gives :math:`y = 0`.

A burst is malformed when its increment index exceeds 4, when it has more or
fewer LLR beats than its increment needs, or when it is cut by a start beat. A
header with ``tlast`` is malformed. Too many beats are detected at the beat
that should have carried ``tlast``, and too few at an early ``tlast``. A
malformed burst is discarded, counted in the malformed counter and raises the
malformed interrupt cause, and it gets no feedback. The rest of its packet is
discarded up to the next start beat, and a start beat that cuts a burst is
taken as the header of the next one. Beats outside a packet are discarded
without being counted. A burst whose scaled LLRs are all zero (every symbol erased, or scale
zero) is erased.

Last-beat admission
~~~~~~~~~~~~~~~~~~~

The decoder serves one burst at a time. The block accepts every beat of a burst
but the last as fast as it can write them, one LLR a cycle, so a QPSK beat takes
two cycles. A header waits while both staging banks hold bursts. It accepts the last beat of a burst
(``tlast`` with ``tready``) only when no earlier burst is still being resolved,
combined or decoded and the output can hold one more decision packet and one
payload. The decision packet of every burst therefore starts on ``m_pay`` within
30,000 cycles of the transfer of the burst's last beat, provided that
``m_pay_tready`` is high from then on. The hold is seen only when bursts end
closer together than one decode, about 23,000 cycles.

HARQ processes
--------------

Each link has 32 HARQ processes (256 in all). A process is idle, counting or
active.

.. list-table:: Process states
   :header-rows: 1

   * - State
     - Holds
   * - idle
     - optionally a delivery record (the sequence number of the last frame
       delivered)
   * - counting
     - a sequence number and a transmission count, no buffer. Entered when the
       first transmission of a new frame is erased
   * - active
     - a sequence number, a buffer, a transmission count, a received mask of
       increments and the last increment named in a NACK

Every burst that is not malformed is resolved against its process by the first
row of the table below that matches. "Same" and "other" compare the burst's
sequence number with the process's. A burst whose sequence number differs from a
delivery record clears that record, whatever row it matches.

.. list-table:: HARQ rules
   :header-rows: 1

   * - Process
     - Burst
     - Action
     - Feedback
   * - idle with a record equal to the burst's seq
     - any
     - dropped, counted as duplicate
     - DUP
   * - idle, or counting with other seq
     - inc 1 to 4
     - dropped, counted as late
     - NACK naming inc 0, late flag
   * - idle, or counting with other seq
     - inc 0, erased
     - enters counting with count 1 unless it fails, counted as erased
     - NACK naming inc 0, or FAIL if the maximum count is 1
   * - idle, or counting with other seq
     - inc 0, not erased
     - new frame: a buffer is allocated, count 1, decoded
     - decision after decode
   * - idle, or counting with other seq
     - inc 0, not erased, no buffer for the link
     - refused, counted as busy, process unchanged
     - BUSY naming inc 0
   * - counting, same seq
     - inc 1 to 4
     - dropped, counted as late
     - NACK naming inc 0, late flag
   * - counting, same seq
     - inc 0, erased
     - count incremented, counted as erased
     - NACK naming inc 0, or FAIL at the maximum count
   * - counting, same seq
     - inc 0, not erased
     - a buffer is allocated, count incremented, decoded
     - decision after decode
   * - counting, same seq
     - inc 0, not erased, no buffer for the link
     - refused, counted as busy, count kept
     - BUSY naming inc 0
   * - active, same seq
     - erased
     - count incremented, not combined, not decoded, counted as erased
     - NACK naming the next increment, or FAIL at the maximum count
   * - active, same seq
     - not erased
     - combined, count incremented, decoded
     - decision after decode
   * - active, other seq
     - inc 1 to 4
     - dropped, counted as late
     - NACK naming inc 0, late flag
   * - active, other seq
     - inc 0, erased
     - old frame abandoned and counted, buffer freed, enters counting with count
       1 unless it fails
     - NACK naming inc 0, or FAIL if the maximum count is 1
   * - active, other seq
     - inc 0, not erased
     - old frame abandoned and counted, the buffer restarts with the new frame
       (age, count and received mask reset), decoded
     - decision after decode

A "counting with other seq" process behaves as idle, and the counting state is
left when the new frame's first row is applied. A busy refusal in the counting
state keeps the count because nothing was combined and the node will repeat the
increment.

After a decode the outcome is decided as follows.

.. list-table:: Decode outcome
   :header-rows: 1

   * - CRC
     - Condition
     - Action
     - Feedback
   * - pass
     - any
     - payload delivered, buffer freed, process idle with a delivery record of
       its seq, counted as delivered and by list rank
     - ACK with payload
   * - fail
     - count equals the maximum, or the lifetime passed during the decode
     - buffer freed, process idle without record, counted as failed
     - FAIL
   * - fail
     - otherwise
     - buffer unlocked, process stays active, counted as NACK
     - NACK naming the next increment

A NACK names the lowest increment not yet received. When all five have been
received it names them again in order, starting after the increment it last
named (4 is followed by 0). The transmission count increments on every erased or
combined burst of the frame. When it reaches the maximum (register MAX_TX) and
the decode fails or the burst was erased, the frame fails. A FAIL, also one on
an erased burst, leaves the process idle without a delivery record and frees
its buffer if it holds one.

Combining
~~~~~~~~~

The first arrival of an increment writes its positions into the buffer. A repeat
of an increment adds to them with saturation to :math:`\pm 31`. Increments not
yet received read as zero in the decoder. Combining touches only the buffer of
the burst's own process.

Pool and shares
~~~~~~~~~~~~~~~

The 32 soft buffers are shared by all links. A new frame gets a buffer when one
is free and either its link holds fewer buffers than the share (register SHARE)
or the free buffers exceed the sum, over the other links, of what each is still
owed (share minus buffers held, where positive). Otherwise the burst is refused
as busy. The buffer with the lowest number among the free ones is allocated.

Lifetime and timeouts
~~~~~~~~~~~~~~~~~~~~~

A buffer has an age in timebase ticks from its allocation or restart. One tick
is TICK_DIV cycles. When the age reaches LIFETIME and the buffer is not locked
by a decode, the buffer is freed, the process becomes idle without a delivery
record, the timeout is counted and a TIMEOUT notice is queued. A buffer is
locked from its burst's grant until the decode's outcome, which takes at most
one combine and one decode. Every allocated buffer is therefore freed within
LIFETIME ticks plus 30,000 cycles. If the lifetime passes while the buffer is
locked, a failed decode reports FAIL and a passed one still delivers.

TIMEOUT notices wait for room on ``m_pay`` but never delay the free. Up to 32
notices are held. A notice that finds the queue full is dropped and counted in
NOTICE_LOST, and raises the notice-lost interrupt cause. The timeout is counted
in the link's counter whether or not its notice is sent.

Ordering
~~~~~~~~

The manager applies one operation per cycle to the process table and the pool,
in this order of priority when several are ready: release after a decode, then
a new burst, then a timeout. Two operations on one process are applied in that
order, each seeing the result of the earlier one. A burst that meets a timeout
of its own process's buffer in the same cycle is resolved before the timeout and
therefore locks the buffer, so the timeout is not taken while the lock lasts. A
timeout that becomes due while the buffer is locked waits for the decode's
outcome.

Duplicates and sequence numbers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Only a retransmission of the frame just delivered on a process is taken for a
duplicate. A new frame is mistaken for a duplicate only if it reuses the last
delivered sequence number and every burst sent on the process since that
delivery was lost before reaching the hub. A node that restarts its sequence
numbering can meet this case too, so software must flush the link before it
takes traffic from a restarted node.

The rules rely on two properties of the link, which the message model of the
HARQ rules assumes and checks against. Bursts of one process reach the hub in
the order in which they were sent, as they do on one acoustic channel, while
decisions may reach the node in any order. A node never reuses a sequence
number on a process while a burst or decision of the older frame with that
number is still in flight or that frame is still held by the hub. A counting
process has no lifetime, so a node that gives up a frame while its process is
counting leaves the count behind, and a later frame with the same sequence
number continues it. This is a residual case like the one above.

The count is compared with MAX_TX as at least, so a frame whose count has
reached a lowered MAX_TX fails at its next erased burst or failed decode. The
erased flag of a decision is set only on bursts counted as erased, and the
expired flag on ACK and FAIL when the lifetime passed during the decode.

A flush (register FLUSH) visits the 32 processes of one link in order. Each
loses its delivery record and becomes idle. An active process's buffer is freed
and its frame counted as abandoned. A process whose buffer is locked by a decode
is visited after the decode's outcome, so that outcome's packet is sent first.
Flushes send no packet. Bursts of the link that are resolved during a flush see
each process either before or after its visit.

Decision stream (m_pay)
-----------------------

Every burst that is not malformed produces exactly one decision packet, in the
order in which the bursts were admitted. TIMEOUT notices are packets of their
own and can come between decisions. An ACK packet is a header followed by the 32
payload words, the last with ``tlast``. Every other packet is the header alone,
with ``tlast``.

.. list-table:: Decision header (start beat)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 3:0
     - type
     - 1 ACK, 2 DUP (ACK without payload), 3 NACK, 4 FAIL, 5 BUSY, 6 TIMEOUT
   * - 6:4
     - link
     -
   * - 11:7
     - process
     -
   * - 14:12
     - seq
     - the burst's sequence number, for TIMEOUT the timed-out frame's
   * - 17:15
     - next_inc
     - increment named by NACK and BUSY, zero otherwise
   * - 19:18
     - rank
     - list rank of the passing candidate minus one (ACK), zero otherwise
   * - 23:20
     - count
     - the frame's transmission count after this burst (zero for DUP, late
       NACK, BUSY and TIMEOUT)
   * - 24
     - late
     - NACK for a late burst
   * - 25
     - erased
     - the burst was erased and counted as a transmission (not set on DUP,
       late NACK or BUSY)
   * - 26
     - abandoned
     - the burst abandoned an older frame of the process
   * - 27
     - expired
     - the lifetime passed during the decode
   * - 31:28
     - reserved
     -

Transmit commands (s_pay)
-------------------------

.. list-table:: Command header (start beat)
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - 1:0
     - cmd
     - 1 LOAD, 2 SEND, 3 RELEASE, 0 reserved
   * - 6:2
     - slot
     - payload slot, 0 to 31
   * - 9:7
     - link
     - LOAD only
   * - 14:10
     - process
     - LOAD only
   * - 17:15
     - seq
     - LOAD only
   * - 20:18
     - inc
     - increment to send (LOAD and SEND)
   * - 31:21
     - reserved
     -

A LOAD is the header followed by exactly 32 payload words, the last with
``tlast``. It stores the payload, link, process and sequence number in the slot
and sends the named increment. The slot is marked empty when the header is
accepted and valid only after the 32nd word, so a cut or wrong-length LOAD
leaves the slot empty and sends nothing. SEND regenerates the named increment
from a valid slot. RELEASE empties a slot. SEND and RELEASE are one beat with
``tlast``.

A command with cmd 0, an increment above 4 (LOAD and SEND), a SEND or RELEASE
naming an empty slot, a SEND or RELEASE without ``tlast``, or a LOAD that is cut
or does not end with ``tlast`` on its 32nd word is a command error. It is
dropped, counted in TX_ERROR and raises the transmit-error interrupt cause.
The rest of a packet that caused an error is discarded up to the next start
beat, and a start beat that cuts a LOAD is taken as a new header. A LOAD with an
increment above 4 leaves its slot as it was. Beats outside a packet are
discarded without being counted.

Commands take effect in order, and each increment is sent in command order. A
SEND copies the slot's link, process and sequence number when it is accepted,
so a later LOAD or RELEASE of the slot does not change an increment already
queued. A LOAD waits at its header while an earlier command still reads the
slot.

Modulator stream (m_mod)
------------------------

Each increment is a header beat followed by :math:`\lceil N_k / 32 \rceil` data
beats, the last with ``tlast``. Data beat :math:`m` carries transmitted bits
:math:`32m` to :math:`32m + 31` of the interleaved increment, bit :math:`i` of
the increment in bit :math:`i \bmod 32`. Bits past :math:`N_k` in the last beat
are zero.

.. list-table:: Increment header (start beat)
   :header-rows: 1

   * - Bits
     - Field
   * - 2:0
     - link
   * - 7:3
     - process
   * - 10:8
     - seq
   * - 13:11
     - inc
   * - 18:14
     - slot
   * - 19
     - reserved
   * - 31:20
     - length :math:`N_k` in bits

Registers
---------

The registers are 32 bits wide at word addresses. Accesses complete in their
access phase (``pready`` high). ``pstrb`` is honoured per byte on writable
registers, and a value is checked after the strobes are applied, so a write
with no strobe set to a writable register changes nothing and succeeds, except
a write to FLUSH while a flush runs. A write to a read-only register is refused
whatever its strobes. An access to an unmapped or unaligned address, a write to
a read-only register, or a write of an illegal value completes with ``pslverr``
high and changes nothing. Bits outside a register's fields read zero and are
ignored on write. Reading COUNTER_CLEAR returns zero. ``pprot`` is ignored.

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
   * - 0x008
     - MAX_TX
     - RW
     - 5
     - maximum transmission count in 3:0, 1 to 15 (0 is illegal)
   * - 0x00C
     - LIFETIME
     - RW
     - 30000
     - buffer lifetime in ticks, 15:0, 1 to 65535 (0 is illegal)
   * - 0x010
     - TICK_DIV
     - RW
     - 96000
     - cycles per tick, 23:0, 1 to 16777215 (0 is illegal)
   * - 0x014
     - SHARE
     - RW
     - 2
     - guaranteed buffers per link, 5:0, 0 to 32
   * - 0x018
     - IRQ_STATUS
     - RW1C
     - 0
     - interrupt causes, write one to clear
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - one enable per cause
   * - 0x020
     - POOL
     - RO
     - 0
     - buffers allocated in 5:0, high-water mark in 13:8 (cleared by reset only)
   * - 0x024
     - MALFORMED
     - RO
     - 0
     - malformed bursts
   * - 0x028
     - TX_ERROR
     - RO
     - 0
     - transmit command errors
   * - 0x02C
     - NOTICE_LOST
     - RO
     - 0
     - TIMEOUT notices dropped
   * - 0x030
     - COUNTER_CLEAR
     - WO
     -
     - writing 1 to bit 0 clears every counter
   * - 0x034
     - FLUSH
     - RW
     - 0
     - write bit 8 with the link in 2:0 to flush that link, bit 8 reads high
       while a flush runs (a write then is refused with ``pslverr``)
   * - 0x100 + 0x40 l + 4 c
     - LINK_COUNTER
     - RO
     - 0
     - counter c of link l

.. list-table:: Per-link counters
   :header-rows: 1

   * - c
     - Counts
   * - 0
     - frames delivered (ACK)
   * - 1
     - frames failed (FAIL)
   * - 2
     - timeouts
   * - 3
     - NACK packets, late ones included
   * - 4
     - late bursts
   * - 5
     - duplicates (DUP)
   * - 6
     - busy refusals (BUSY)
   * - 7
     - erased bursts counted as transmissions
   * - 8
     - frames abandoned by a new frame on the same process
   * - 9 to 12
     - frames delivered at list rank 1 to 4

Counters are 16 bits and saturate at 0xFFFF. Reads of counter indices 13 to 15
return zero without error.

.. list-table:: Interrupt causes
   :header-rows: 1

   * - Bit
     - Cause
   * - 0
     - malformed burst
   * - 1
     - transmit command error
   * - 2
     - timeout
   * - 3
     - frame failed
   * - 4
     - busy refusal
   * - 5
     - late burst
   * - 6
     - TIMEOUT notice lost
   * - 7
     - frame delivered

``irq`` is high in exactly the cycles in which a bit of IRQ_STATUS AND
IRQ_ENABLE is set. It is driven from a register that is loaded with the next
state of both registers, so it rises with the status bit and falls with the
write that clears the bit or its enable. A cause that occurs in the same cycle
as a write clearing it stays set.

A write to FLUSH with bit 8 zero only sets the link field, which reads back in
bits 2:0. Bit 8 reads high from the cycle after the write that starts a flush
until the last process of the link has been visited. A write to FLUSH while
bit 8 reads high is refused with ``pslverr`` whatever its strobes. The
high-water mark of POOL never reads below the occupancy in the same read.

The counter events and the interrupt cause of one burst, command or decision
occur in the same cycle. A write to COUNTER_CLEAR in the same cycle as a
counter event clears the counter, and the event is lost, while an IRQ_STATUS
write in that cycle leaves the cause set. A read that follows a COUNTER_CLEAR
write, back to back or later, returns zero for every counter that has not
counted an event since. The timebase counts cycles up to TICK_DIV, so a
TICK_DIV written below the running count gives a tick in the next cycle. A
configuration write takes effect for operations that start after it. A
decode's outcome uses MAX_TX of the cycle in which it is decided, so MAX_TX
lowered during a decode already applies to that decode. A lifetime
lowered below a buffer's age times that buffer out at the next opportunity.
