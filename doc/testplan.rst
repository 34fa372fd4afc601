Enamel-HARQ top-level test plan
===============================

The top-level testbench drives ``enm_harq_top`` through its four streams, its
APB port and its interrupt, and checks every output against a transaction-level
reference model. The model and the tests are written from the interface
specification and the decoder arithmetic of the microarchitecture document.
The decoder outcome comes from the bit-exact decoder model, which is called
from the reference model through DPI.

Testbench
---------

The testbench is plain SystemVerilog with classes, and it runs in Verilator and
in the simulator. A test is selected with ``+TEST=<name>``, and the simulator's
seed seeds every random choice. A test ends with ``TEST PASSED``, or with
``TEST FAILED`` and ``$error``. A cycle watchdog (``+WATCHDOG=<cycles>``,
6,000,000 by default) fails a test that hangs.

.. list-table:: Components
   :header-rows: 1

   * - Component
     - Role
   * - demodulator
     - Sends bursts on ``s_llr`` in BPSK or QPSK. It adds AWGN to the coded
       bits, forms LLRs as :math:`2y/\sigma^2` scaled to 8 bits with
       saturation, fades a burst on request, and flags impulse bursts with the
       erasure bit while their LLRs carry random values. Beats come with random
       gaps, and ``tvalid`` is never withdrawn before a transfer.
   * - remote nodes
     - One a link, each running its own HARQ over 32 processes. A node starts
       frames with random payloads, encodes them with the reference model's
       encoder, answers each decision after a random delay, sends the named
       increment on NACK, repeats increment 0 after a back-off on BUSY and
       stops on ACK, DUP, FAIL or TIMEOUT.
   * - host driver
     - Sends LOAD, SEND and RELEASE on ``s_pay`` with random gaps, and every
       kind of command error.
   * - modulator monitor
     - Takes increments from ``m_mod`` with random backpressure and compares
       each with the model. In loop-back mode it passes each increment through
       the demodulator to ``s_llr``, so the transmit path is checked end to end
       by the decoder.
   * - host sink
     - Takes packets from ``m_pay`` with random backpressure or a full stall.
   * - APB host
     - Read and write tasks with byte strobes and a ``pslverr`` check.
   * - scoreboard
     - Resolves each admitted burst in the model when its decision packet
       arrives, compares every header field and the payload, checks the
       latency and matches TIMEOUT notices.

Checks
------

Every test applies these checks throughout:

- Every burst that is not malformed gets exactly one decision packet, in
  admission order, with every header field as the model predicts.
- Every ACK payload equals the decoder model's result, and that result equals
  the payload that was sent.
- Every packet on ``m_pay`` and ``m_mod`` has its start bit on the first beat
  only, ``tlast`` on the right beat, and zero padding past :math:`N_k`.
- Every increment on ``m_mod`` equals the model's header and bits, in command
  order.
- A decision packet starts within 30,000 cycles of the transfer of its
  burst's last beat whenever ``m_pay_tready`` was high over that time.
- No unexpected packet arrives, and every predicted TIMEOUT notice arrives.
- At the end of a test every per-link counter, MALFORMED, TX_ERROR,
  NOTICE_LOST, POOL and IRQ_STATUS read over APB equal the model, and ``irq``
  equals the enabled causes.
- Assertions on the output streams require a beat to be held until it is
  taken. From the second edge of reset on, no ``tready`` or ``tvalid`` output
  and no ``irq`` is high, and handshake outputs are never unknown after reset.

Timeouts depend on the tick phase and on when the timeout is taken, which the
ports do not show. The model therefore gives each buffer a lifetime window from
(LIFETIME - 1) x TICK_DIV - 16 to LIFETIME x TICK_DIV + 200 cycles after its
burst's last beat. A test that admits a burst inside that window, or whose
decode straddles it, fails as badly built. Tests that time buffers out keep
every burst at least 5,000 cycles from a window, and the random runs use a
lifetime longer than the run.

The race tests and ``harq_random_timeouts`` place bursts inside these windows
and inside flushes on purpose. They use a model that settles each race from the
packet seen. Where a timeout or a flush visit can come before or after a burst,
the model tries each order on a copy of itself and keeps the first that gives
that packet, and where the lifetime ends within a decode's window it takes the
expired flag from the packet. A packet that no order explains is still an
error, and the race tests check the outcome on each side of the boundary
themselves. A lifetime lowered by a register write moves the window of the
buffers it concerns to the cycles after the write.

Tests
-----

The list of tests, seeds and plusargs is the top-level test list in the test
folder. The review cases are those of the design review record.

.. list-table:: Tests
   :header-rows: 1

   * - Test
     - What it checks
     - Covers
   * - smoke
     - One clean frame gives ACK at rank 1 with the payload.
     -
   * - model_check
     - The reference model's CRC, encoder, puncturing, interleaver and scaling
       agree with the decoder model's own.
     - both models
   * - tx_loopback
     - LOAD, SEND of every increment and RELEASE with loop-back. A clean frame
       is delivered and its repeats are DUP. A frame with a weak first
       increment is delivered from the increments regenerated from its slot.
       A QPSK frame under backpressure on both outputs. SEND after RELEASE is
       an error.
     - transmit path end to end
   * - tx_errors
     - Every command error: cmd 0, increment above 4 on LOAD and SEND, SEND
       and RELEASE of an empty slot, SEND and RELEASE without ``tlast``, LOAD
       of 31 and 33 words, a cut LOAD that empties a valid slot, and a LOAD
       with a bad increment that leaves a valid slot as it was. Payload words
       outside a packet are ignored and not counted. Checks TX_ERROR, the
       interrupt and that no increment is sent for an error.
     - DR-4
   * - harq_dup
     - DUP for every increment of a delivered frame, erased or not, and a
       burst with another sequence number clearing the record.
     - DR-3
   * - harq_late
     - Late NACK on an idle process and on an active process with another
       sequence number, and chase combining of a repeated increment.
     - a retransmission after its frame is gone
   * - harq_erased
     - Erased first transmissions (erasure flags and scale zero) on idle and
       counting processes, a counting process with another sequence number, a
       late burst on a counting process, and an erased burst on an active
       process naming the next increment.
     - a burst that is entirely erased
   * - harq_max_count
     - FAIL at MAX_TX for erased bursts (MAX_TX 3 and 1), for a failed decode
       (MAX_TX 2), and for an erased last transmission after four failed
       decodes.
     - DR-7
   * - harq_naming
     - NACK naming: lowest increment not received, out-of-order increments,
       and naming in order after all five, with an erased burst in between.
     - DR-7
   * - harq_restart
     - A new frame abandoning an active one, clean and erased, with the
       abandoned flag, the count reset and the buffer freed.
     - DR-9
   * - harq_busy
     - BUSY above the share, a link below its share still served, a counting
       process refused as busy keeping its count, and a share change.
     - DR-5
   * - pool_exhaust
     - 32 failing frames fill the pool with a share of zero, the next new
       frame is BUSY, and a delivery frees a buffer for it.
     - pool exhaustion while a new frame arrives
   * - seq_wrap
     - A delivered sequence number, seven frames failing on the same process,
       then the same sequence number again is a new frame.
     - DR-3
   * - flush
     - FLUSH clears records, frees an active buffer, counts it abandoned,
       returns a counting process to idle, sends no packet and leaves other
       links alone. A second write while a flush runs is refused, and a flush
       that meets a running decode lets that decode's NACK out first.
     -
   * - timeout
     - A buffer times out with a TIMEOUT notice and interrupt, is reassigned,
       and the old frame's next increment is late. A restart resets the age.
       A lifetime lowered below a buffer's age times it out at once.
     - DR-9, a retransmission after its buffer was reassigned
   * - expiry
     - The lifetime passes during the decode: a passing frame is still
       delivered with the expired flag and a failing one reports FAIL.
     - DR-8
   * - wrong_sign
     - Saturated LLRs of the wrong sign in BPSK and QPSK bursts.
     - strongly saturated LLRs of the wrong sign
   * - list_rank
     - Noisy frames, found with the decoder model, whose best path fails the
       CRC and whose candidate of rank 2, 3 or 4 passes, one of each.
     - a CRC pass on a list candidate other than the best
   * - malformed
     - Increment above 4, too few and too many beats, a burst cut by a start
       beat, a header with ``tlast`` and a short QPSK burst. None gets a
       packet, MALFORMED counts them and the burst after each is decoded. LLR
       beats outside a packet are ignored and not counted.
     -
   * - latency
     - Eight links end failing bursts back to back, then eight clean bursts.
       Every decision starts within 30,000 cycles of its last beat.
     - DR-1
   * - mpay_stall
     - ``m_pay`` stalled past the lifetime: the buffers are freed while the
       output is stalled, and the decision and three TIMEOUT notices arrive
       once it moves.
     - DR-6
   * - notice_lost
     - 32 failing frames fill the pool, ``m_pay`` is stalled until all 32
       buffers time out, and one more frame times out while the 32 notices
       wait. That notice is lost, counted in NOTICE_LOST and in the link's
       timeout counter, and raises its interrupt cause. The 32 held notices
       arrive once ``m_pay`` moves.
     - DR-6
   * - reset_traffic
     - Reset while a burst, a LOAD, an increment and an ACK packet are all in
       flight, and an APB read during reset. In the first cycle after reset a
       burst and a LOAD start, both outputs are ready and an APB read begins.
       The start beats must be taken in that cycle, and nothing from before
       the reset may appear.
     - DR-4
   * - reset_storm
     - Three resets at random points of back-to-back bursts and random host
       commands, each followed by new traffic, and a last round that runs to
       the end and compares the counters. Nothing from before a reset may
       appear after it.
     - DR-4
   * - reset_mid_burst
     - Reset after a random number of the 1,318 beats of a BPSK burst.
     - DR-4
   * - reset_mid_combine
     - Reset 20 to 1,200 cycles after the last beat of a rate-4/5 burst, while
       its combine runs.
     - DR-4
   * - reset_mid_decode
     - Reset at a random point of the decode of a burst whose four candidates
       fail.
     - DR-4
   * - reset_mid_load
     - Reset after the header and 0 to 31 payload words of a LOAD.
     - DR-4
   * - reset_mid_payload
     - Reset while an ACK is on ``m_pay`` with 1 to 31 of its payload words
       taken and two late NACKs queued behind it.
     - DR-4
   * - reset_mid_increment
     - Reset while an increment is on ``m_mod`` with 0 to 41 of its 42 data
       beats taken and a SEND queued behind it.
     - DR-4
   * - reset_mid_flush
     - Reset within 24 cycles of a FLUSH write, and reset while a flush waits
       for a running decode of its link, 1,500 to 6,500 cycles after the
       burst's last beat.
     - DR-4
   * - reset_resync
     - Reset in the middle of a burst and of a LOAD whose words are SEND
       headers. Both sources then send the rest of their packets without a
       start beat, which the block must drop without counting, before new
       packets.
     - DR-4
   * - reset_apb_across
     - Thirteen APB accesses, each with its setup phase in the last cycle of
       a reset and its access phase in the first cycle after it: writes to
       every writable register, COUNTER_CLEAR, VERSION and an unmapped
       address, and reads of VERSION, a link counter and an unaligned
       address. Each must complete in that cycle without ``pslverr``, read
       zero and change nothing, and a read back to back behind it must be
       answered as a normal access.
     - DR-4
   * - regs
     - Reset values, ``pslverr`` for unmapped, unaligned and read-only
       addresses and illegal values, byte strobes, a write without strobes,
       IRQ_STATUS write-one-to-clear, the interrupt, COUNTER_CLEAR and counter
       indices 13 to 15.
     -
   * - tx_storm
     - 80 commands back to back on three slots behind a slow ``m_mod``, with
       SEND, LOAD, RELEASE and cut LOADs mixed, so that a SEND is queued while
       its slot is loaded again or released.
     - transmit command order
   * - storm
     - 120 bursts back to back on six processes of two links with two
       sequence numbers, mixing clean, failing, erased and noisy bursts, BPSK
       and QPSK, every increment and malformed bursts, under ``m_pay``
       backpressure, with MAX_TX and SHARE drawn at random. Operations on one
       process follow each other as closely as admission allows.
     - DR-2 as far as the ports reach, every HARQ rules row
   * - regs_read_only
     - Writes of all ones and all zeros to every read-only register, and of
       all ones without strobes, with the counters non-zero: each write
       completes with ``pslverr`` and changes nothing.
     -
   * - regs_map
     - Reset value of every register and of every counter address of the
       eight links, indices 13 to 15 included. Writes to every read-only
       register and counter address, with each of the 16 strobe patterns,
       none included, complete with ``pslverr`` and change nothing. Random
       legal values round trip through MAX_TX, LIFETIME,
       TICK_DIV, SHARE and IRQ_ENABLE, and bits outside the fields read zero.
       Illegal values are refused, also when they come from bits outside the
       field or from a byte merge: MAX_TX, LIFETIME and TICK_DIV of zero and
       SHARE of 33 to 63. Byte writes are merged before the check, and a write
       without strobes succeeds and changes nothing on every writable register,
       FLUSH and COUNTER_CLEAR included, whether its value would be illegal,
       legal and new, or all ones. Every ``pprot`` value is used. Every
       unmapped word of the address space and every unaligned address of a
       mapped word completes with ``pslverr`` and reads zero. COUNTER_CLEAR
       reads zero and acts on bit 0 only, and counters read right behind it
       read zero. IRQ_STATUS clears only the bits
       written as one in byte 0, and FLUSH keeps its link field, reads bit 8
       high from the cycle after a start and refuses a write while it runs,
       whatever the strobes. ``irq`` is compared with IRQ_STATUS AND
       IRQ_ENABLE at every read of IRQ_STATUS.
     - register map
   * - regs_counters
     - Single bursts on processes 16 to 23 of every link (late, duplicate,
       erased, restarting, failing and malformed bursts, and frames that keep
       their buffer), compared with the model and cleared at a quiet point.
       Then remote nodes on processes 0 to 15 of all eight links with noisy,
       faded and erased bursts, more single bursts, host commands with errors,
       frames passing at list ranks 2 to 4 where the decoder model finds them
       within 3,000 tries, busy refusals on link 7 with a share of 4, and a
       lowered lifetime that times out every held buffer.
       Every counter, POOL and IRQ_STATUS equal the model. POOL is read every
       few hundred cycles under traffic: the occupancy stays within the pool
       and the high-water mark never falls or reads below the occupancy.
     - per-link and global counters
   * - regs_saturate
     - 65,534 one-beat malformed bursts and as many command errors back to
       back, then one more and 300 more. MALFORMED and TX_ERROR read 0xFFFE,
       then 0xFFFF, and stay at 0xFFFF. A frame still decodes, and after
       COUNTER_CLEAR both count from zero.
     - counter saturation
   * - regs_saturate_link
     - 65,539 late bursts on one link. Its late and NACK counters read
       0xFFFE, then 0xFFFF, stay at 0xFFFF and count from zero after
       COUNTER_CLEAR. About 18 million cycles, so it runs in ``make
       test-saturation`` and not in CI. It passes on the RTL of release
       1.0.1.
     - counter saturation
   * - regs_clear_race
     - A malformed burst, a command error and a late burst, each repeated with
       a COUNTER_CLEAR write and then an IRQ_STATUS clear placed in every cycle
       of a window around the event. The cause is taken in the last cycle whose
       clear leaves it set, and ``irq`` must first read high one cycle later.
       The counter must read 1 after an earlier clear and 0 from the cause's
       cycle on. The ports do not show the counter's own cycle, so the test
       takes the cause's cycle for it, because one event updates both.
     - clears racing events
   * - regs_pool
     - Five failing frames back to back, a frame abandoned by an erased new
       frame, a delivery, a flush and three more failing frames. POOL
       occupancy and high-water mark are checked after each step, and POOL is
       read every few hundred cycles meanwhile. The mark survives two
       COUNTER_CLEAR writes and is cleared by reset.
     - POOL
   * - irq_causes
     - Every interrupt cause in turn: a malformed burst, a command error, a
       late burst, a delivery, a failure at MAX_TX 1, a busy refusal with the
       pool full and a share of zero, a timeout with ``m_pay`` stalled, and a
       lost notice once 32 notices wait. Each cause is set with its enable off
       and ``irq`` stays low. ``irq`` rises in the cycle after the write that
       enables the cause and falls in the cycle after the write that clears
       it, and writes of zero, of other bits or without byte 0 leave the cause
       set. IRQ_STATUS is read throughout the test, every reading is compared
       with ``irq``, and ``irq`` must not change twice between two readings
       without a write.
     - interrupt causes
   * - tx_ready_after_valid
     - A sink that raises ``m_mod_tready`` only after it sees ``tvalid``, as
       AXI4-Stream allows, receives a loaded frame and its other four
       increments.
     - transmit path end to end
   * - harq_stale_buffer
     - A buffer that held a delivered frame is reused by a frame with another
       payload and noisy later increments, so first arrivals must overwrite
       the stale words.
     - combining never touches another process's buffer
   * - harq_chase
     - Two weak copies of increment 0, chosen with the decoder model so that
       only their sum decodes: NACK after the first, ACK after the repeat.
     - chase combining of repeated increments
   * - random_clean
     - Eight nodes, three frames each, Es/N0 from 3 to 8 dB, random host
       commands with errors, backpressure on both outputs.
     - no delivered payload differs from the one sent
   * - random_noisy
     - Eight nodes, five frames each, Es/N0 from 1 to 4 dB, with 15% of
       symbols in impulse bursts, fades on 30% of bursts, 10% of bursts fully
       erased, ``m_pay`` ready half the time and random host commands. The
       pool runs out now and then, so BUSY and the shares are exercised.
     - DR-5, no delivered payload differs from the one sent
   * - random_deep
     - Two nodes with twelve frames each started close together, so more
       than eight frames are in flight on a link.
     - DR-11
   * - harq_late_reassigned
     - A frame times out and its buffer goes to another process, whose faint
       frame (found with the decoder model) decodes from its increments 0 to 2
       but not once a strong copy of another frame's increment is combined
       into it. A retransmission of the old frame in between is a late NACK
       naming increment 0, and the faint frame is still delivered.
     - a retransmission after its buffer was reassigned
   * - harq_erased_cases
     - Fully erased first transmissions take no buffer and are answered
       without a decode. On an active frame an erased repeat and an erased new
       increment are counted, leave the received mask alone and are not
       decoded, and the frame then decodes from increments 0 and 1, which it
       needs both. After all five increments at MAX_TX 7, an erased repeat
       names increment 1 and the next erased burst fails the frame.
     - DR-7
   * - harq_share_mixed
     - SHARE 3 with two faded links, whose decodes fail, and six clear links.
       The faded links get seven buffers each and are then refused, every
       clear link is served, a clear link is refused above its share, and the
       buffer of a failed faded frame goes back to a faded link.
     - DR-5
   * - harq_sbm_cases
     - The top-level cases of the manager's unit document: a delivery record
       cleared by a busy refusal, a sequence number reused while active
       (combined, count 2), a count carried from counting (count 3), duplicates
       of every increment, and a sequence number reused after seven failed
       decodes, which is a new frame.
     - DR-3, the manager's counterexamples
   * - harq_restart_mask
     - A restart 50,000 cycles into an 80,000-cycle lifetime resets the count
       and the received mask, outlives the old frame's lifetime and times out
       80,000 cycles after the restart.
     - DR-9
   * - harq_config_aging
     - MAX_TX lowered below the count of an active and a counting frame fails
       them at their next transmission. LIFETIME lowered below a buffer's age
       during its decode gives FAIL or ACK with the expired flag and no
       TIMEOUT. SHARE changed while a link holds buffers moves its refusal.
     - DR-5, DR-8
   * - harq_max_tx_decode
     - MAX_TX written 4,000 cycles after a burst's last beat, while its decode
       runs, and kept until the outcome, which must come at least 2,000
       cycles after the write. Failing decodes at counts 3 and 1 with MAX_TX
       lowered from 5 to the count, and at count 3 with MAX_TX lowered to 2,
       give FAIL and free the buffer, and the process takes the next frame as
       new. At counts 2 and 3, MAX_TX lowered from 5 to 3 and raised from 3
       to 9 gives NACK, and lowered from 9 to 4 at count 4 gives FAIL. A
       passing decode at count 1 with MAX_TX lowered to 1 is delivered.
     - a configuration write during a decode
     - Eight flushes, each written while a decode of the link's process 0
       runs, with bursts queued behind the decode on counting processes 1 to
       31. FLUSH reads busy until the decode's NACK, each burst gives the
       packet of its process before or after that process's visit, bursts
       fall on both sides, and POOL returns to 0.
     - bursts resolved during a flush, flush of a locked process
   * - harq_mpay_stall
     - ``m_pay`` stalled past the lifetime with an ACK waiting and a DUP
       behind it while three buffers time out. The buffers are freed during
       the stall, and every decision and notice arrives exactly once after it.
     - DR-6
   * - race_release_grant
     - Eighteen bursts queued back to back on seven processes. Each burst that
       follows a decode of its own process is admitted within 100 cycles of
       that decision: a combine after NACK, a new frame after FAIL, DUP after
       ACK, and a restart and erased bursts after NACK.
     - DR-2, DR-9
   * - race_release_timeout
     - LIFETIME in cycles (TICK_DIV 1) swept by bisection across the end of a
       failing decode, until two lifetimes one cycle apart give FAIL with the
       expired flag and NACK followed by TIMEOUT, each twice. The TIMEOUT
       never precedes the NACK, and POOL returns to 0.
     - DR-2, DR-8
   * - race_burst_timeout
     - The last beat of an active frame's increment swept by bisection, to
       one cycle, across the cycle in which its buffer reaches the lifetime.
       Before it the burst locks the buffer and gets FAIL (ACK for a clean
       repeat) with the expired flag and no TIMEOUT. After it the TIMEOUT
       comes and the burst is late.
     - DR-2, DR-8
   * - race_free_grant
     - Link 0 at its share of 3 while links 2 to 7 are owed every free buffer,
       and a lowered LIFETIME forces the timeout of a buffer of link 1. A new
       frame of link 0 swept by bisection across the write is refused before
       the free and granted after it, to one cycle. Every frame of link 1
       then decodes from its own buffer.
     - DR-2, DR-5
   * - harq_random_timeouts
     - Two nodes with ten frames each started close together, a lifetime of
       4 s and answers delayed by 1 to 3 s, so that frames time out and late
       bursts follow. Fails unless a frame times out and a link has more than
       eight frames in flight.
     - DR-11, timeouts in random traffic

Reset tests
-----------

Each ``reset_mid_`` test and ``reset_resync`` first leaves state that reset
must clear: registers away from their reset values, a delivered frame, an
active and a counting process, a loaded transmit slot, counters and interrupt
causes. The reset is then placed and held for at least 8 cycles, with an APB
write of MAX_TX and a read of VERSION inside it, which must complete without
``pslverr``, read zero and change nothing. At every edge of reset, the first
included, both ``tready`` inputs and both ``tvalid`` outputs must be low. The
first cycle after reset carries a start beat on ``s_llr`` and on ``s_pay``,
``tready`` on ``m_pay`` and ``m_mod`` and the setup phase of an APB write to
IRQ_ENABLE, which is read back next. Both start beats must be taken in that
cycle and neither output may offer a beat. In ``reset_resync`` the first beats
after reset are the rest of the cut packets instead.

Every register then reads its reset value, every counter zero and POOL zero,
high-water mark included. The model and the scoreboard are checked to hold no
process, buffer, slot, packet or counter from before the reset. Traffic after
the reset shows that no record, count, buffer or slot survived: the delivered
frame is new again and gets an ACK, the active frame's next increment is late,
the counting frame's count starts at one, a SEND of the loaded slot is a
command error, and the burst and LOAD of the first cycle are decoded and sent.
The sink and the modulator monitor fail on a packet that does not start with a
start beat, so a packet cut by the reset cannot be joined to a later one.

The combine, the decode and the flush sweep cannot be seen at the ports, so
those resets are placed by cycle counts. By the cycle budget of the
microarchitecture document, the combine of a rate-4/5 burst runs from about 11
to 1,335 cycles after its last beat. A decode whose four candidates fail ends
between about 9,600 cycles (the time of a pass at rank 1) and 22,500 cycles
after it, depending on where the later candidates diverge. The decode time
depends on the LLRs alone, so ``reset_mid_decode`` first decodes the burst on
one process to time it and then places the reset 1,500 cycles or more into
the decode of an identical burst on another process, at least 600 cycles
before its end. A flush sweep takes at least 32 cycles, because the manager
applies one operation a cycle. The tests check that no decision has appeared
before the reset and that FLUSH still reads busy.

``reset_apb_across`` drives the APB port by hand, because the host model
starts every access on its own edge. The block saw no setup phase for these
accesses, so the interface specification has them answered like an access in
reset. A write that took effect would show in the read behind it (FLUSH would
also read busy), and a read or a refused write would show in ``prdata`` or
``pslverr`` of the access itself. The test ends with two decoded frames and
the final check of every counter and register.

Long random runs
----------------

``make regress`` runs the random traffic of the regression list on 60 fixed
seeds, outside CI. It uses the remote nodes of the random tests, with one
second of node time as 1,000 ticks. Each node checks every ACK of its own frames
against the payload it sent, besides the scoreboard's check against the model.
A run fails on any scoreboard error, a burst without exactly one decision (the
decision count is compared with the bursts sent at the end), a timeout, an
assertion, or the cycle watchdog.

.. list-table:: Regression runs
   :header-rows: 1

   * - Run
     - Traffic
   * - regress_clean
     - Eight nodes, 32 frames each, Es/N0 from 3 to 8 dB, delays of 1 to 3 s.
   * - regress_noisy
     - Eight nodes, 5 frames each, Es/N0 from 2 to 5 dB, 15% of symbols in
       flagged impulse bursts, fades on 30% of bursts, 10% of bursts fully
       erased, ``m_pay`` ready half the time.
   * - regress_deep
     - Four nodes, 16 frames each started close together, delays of 2 to 4 s,
       and at least 9 frames in flight on a link.
   * - regress_ready
     - Five nodes and three loop-back nodes, ``m_pay`` ready a quarter and
       ``m_mod`` ready 15% of the time, and host commands with errors.
   * - regress_loop
     - Four nodes and four loop-back nodes whose frames are loaded and sent by
       host commands, checked against the model's encoder on ``m_mod`` and
       looped back through a channel at 2 dB into ``s_llr``, and host
       commands with errors on the slots they leave free.

The list is sized from measured costs. A frame of ``regress_clean``, where the
decoder is about two-thirds loaded, takes about 16,700 cycles, and a frame of
``regress_noisy`` about 119,000, because it needs three to four bursts and many
of its decodes fail. The simulator ran 25,000 to 55,000 cycles a second per job,
depending on the load of the machine, so the 60 seeds take 4,600 to 10,000
job-seconds, which would be 10 to 21 minutes on 8 jobs. It was run on 3 jobs,
in 26 minutes, and on 2 jobs of a more heavily loaded machine, in 84 minutes.
The results below were measured on the RTL of release 1.0.1, on 2 jobs of a
loaded machine, in 55 minutes.

.. list-table:: Results of make regress
   :header-rows: 1

   * - Run
     - Seeds passed
     - Frames delivered
     - Frames failed
     - Bursts
     - Increments
   * - regress_clean
     - 12 of 12
     - 3,072
     - 0
     - 3,079
     - 0
   * - regress_noisy
     - 12 of 12
     - 390
     - 90
     - 1,502
     - 0
   * - regress_deep
     - 12 of 12
     - 725
     - 43
     - 1,967
     - 0
   * - regress_ready
     - 12 of 12
     - 1,920
     - 0
     - 2,079
     - 809
   * - regress_loop
     - 12 of 12
     - 2,112
     - 0
     - 2,679
     - 1,558
   * - total
     - 60 of 60
     - 8,219
     - 133
     - 11,306
     - 2,367

No delivered payload differed from the one sent, every burst got exactly one
decision, no assertion failed and no watchdog expired. The failed frames
reached MAX_TX without a CRC pass, as the model predicted, and
``regress_deep`` had up to 16 frames in flight on a link.

Cover points
------------

The scoreboard samples these covergroups. Their bins are read from the coverage
database, because Verilator does not report coverage from the testbench.

.. list-table:: Covergroups
   :header-rows: 1

   * - Covergroup
     - Bins
   * - rule
     - each row of the HARQ rules table, and each decode outcome (pass, FAIL,
       NACK, NACK naming after all five)
   * - decision
     - each packet type, each ACK rank, each increment named by NACK, counts 0
       to 5 and above, the late, erased, abandoned and expired flags, and the
       flag combinations that the rules allow (NACK and FAIL erased, NACK and
       ACK abandoned, NACK erased and abandoned, ACK and FAIL expired)
   * - burst
     - each increment and an index above 4 crossed with BPSK and QPSK, each
       malformed kind, bursts with erasures
   * - command
     - each command with and without error, cmd 0, cut LOADs
   * - flow
     - frames in flight on a link (up to 8 and more than 8), pool empty,
       partly used and full at a decision, latency up to 12,000 cycles, up to
       30,000 and beyond
   * - irq
     - each interrupt cause seen on ``irq`` with only its own enable set

Not covered
-----------

These cases are left to unit tests, formal proofs or later work:

- The exact cycle in which the manager decides a race (DR-2) is not seen at
  the ports. The race tests bring the two operations within one cycle of
  each other, and ``sbm_expiry_race`` of the manager test list places the
  tick and the burst at the manager's own ports.
- A write of MAX_TX or SHARE in the cycles of a burst's resolution, which
  ``sbm_config_race`` of the manager test list covers, and TICK_DIV written
  below the running count.
- Timeouts in the random runs other than ``harq_random_timeouts``.
- A reset in the middle of the random runs, because the remote nodes do not
  recover frames lost to it.
- Saturation of a per-link counter runs only in ``make test-saturation``,
  outside CI, because it takes about 18 million cycles.
