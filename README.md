# Enamel-HARQ

Enamel-HARQ is an IP for a hub underwater acoustic modem, with three blocks
that can be used alone. All three run on one 96 MHz clock with one synchronous
reset and target IHP SG13G2.

- The HARQ back end (`enm_harq_top`) is the coded-link back end. It serves 8
  remote nodes with a rate-compatible punctured K = 7 convolutional code (rate
  4/5 down to 1/3), a CRC-aided list Viterbi decoder (L = 4) and
  incremental-redundancy HARQ over a shared pool of 32 soft buffers. Its
  transmit path keeps payloads only and regenerates any coded increment on
  request. This is its release 1.0.1 (its VERSION register reads 0x00010001).
- The Doppler front end (`enm_fe_top`) takes real passband samples from a
  converter at 96 kHz, finds the two chirps that frame each burst, estimates
  the burst's Doppler time scale from their spacing and delivers the burst
  resampled to its transmitted time base with the residual carrier removed.
  This is its release 1.0.1 (its VERSION register reads 0x00010001).
- The array beamformer (`enm_bf_top`) takes 16 hydrophone channels at 96 kHz
  and forms up to 8 beams at once, each steered by software to one bearing by
  true time delay, and each a real 16-bit stream that can feed a front end. It
  is feature complete at its top level and not yet released (its VERSION
  register reads 0x00000100): it has no layout, netlist proofs, formal proofs
  or gate-level run yet.

Every figure below was measured on the RTL of this revision by the make target
named beside it, except where a row says otherwise.

## HARQ back end

```
             +--------+  burst   +--------------+   job    +------+  trace  +--------------+
 s_llr ----> | ingest | -------> | soft-buffer  | -------> | list | <-----> | Viterbi core |
             +--------+          |   manager    |          +------+         +--------------+
                                 | (table, pool,|   cand      |                    |
                                 |  soft RAM)   | <--+        v         soft reads |
                                 +--------------+    |   +----------+            |
                                   |  events  ^      +-- | feedback | <----------+
                                   v          |release   |  output  | ----> m_pay
                                   +----------+--------> +----------+
 s_pay ----> +----------+ ----> m_mod
             | transmit |                      control: APB4 registers, timebase, irq
             +----------+
```

### Features

- Four AXI4-Stream ports with 32-bit data (demodulator LLRs, modulator bits,
  host commands, host decisions), an APB4 register slave and one interrupt.
- Burst ingest with per-symbol erasure flags, noise scaling to 6-bit LLRs with
  saturation, length checks and per-increment de-interleaving.
- 256 HARQ processes (32 per link) in a table RAM, a pool of 32 soft buffers of
  3,162 LLRs shared on demand with a per-link guaranteed share, lifetimes in
  timebase ticks, chase combining of repeated increments and duplicate
  detection.
- Viterbi core with 16 add-compare-select units, modulo path metrics,
  checkpoints every 32 steps and a windowed traceback memory.
- Serial list Viterbi with four candidates, each checked against the CRC-24
  before a frame is released.
- Transmit path with 32 payload slots that regenerates any increment through
  CRC, encoder, puncturing and interleaver.
- Register map with configuration, interrupt status and enable, pool
  occupancy and high-water mark, global and per-link 16-bit saturating
  counters, counter clear and per-link flush, and a C register header
  (`sw/enm_harq_regs.h`).

## Doppler front end

```
 s_adc --> +-----+ baseband +------+  window  +------+ metrics +------+ records +--------+ samples +-----+
 96 kHz    | ddc | -------> | ring | -------> | corr | ------> | sync | ------> | resamp | ------> | out | --> m_bb
 real      +-----+  24 kHz  +------+          +------+         +------+         +--------+         +-----+  header,
                               |                  ^                                  ^                         {Q, I}
                               +------------------|----------------------------------+ ring reads
                                            replica RAM      control: APB4 registers, format table, counters, irq
```

### Features

- Converter stream of 16-bit real samples (ready whenever out of reset), an
  output stream of 32-bit beats with start and abort flags, an APB4 register
  slave and one interrupt.
- Down-conversion with a 32-bit carrier NCO, a serial CORDIC mixer and a
  48-tap decimate-by-4 filter to 16-bit I and Q at 24 kHz, a 32-bit sample
  count that software can set, and a four-entry input FIFO that drops and
  counts overruns.
- A sample ring of 8,192 baseband samples in four 1,024 x 64 SRAM macros, with
  one port shared in fixed slots by the writer, the correlator and the
  resampler, and a fill count that bounds every reader after reset.
- A correlator with a 1,024-entry replica RAM loaded over APB, one complex
  multiply-accumulate a cycle over the newest replica-length samples, the
  window and replica energies and a normalized threshold.
- Sync on clusters of arrivals: reference arrivals by a power ratio, a
  history of 8 clusters with ageing, pairing against an 8-class format table
  with a Doppler tolerance and the earliest-fitting rule, refinement of each
  reference arrival on a half-sample grid of correlation values from a
  unity-gain interpolator with a correction table, and the step, Doppler scale, start (with the
  range-Doppler correction K) and rotator frequency from one serial divider.
- A resampler with a 10-tap, order-4 Farrow interpolator that runs ahead of
  real time when the data waits in the ring, waits for samples not yet
  written and cuts a burst whose samples were overwritten.
- An output unit that rotates each sample by the residual carrier phase and
  sends an eight-beat header (class, sequence number, refined arrival, step,
  Doppler scale, metrics, energy) ahead of the samples.
- Registers for the carrier, threshold, tolerance, replica, format table,
  cluster span, reference ratio and sample count, all of which reset to the
  operating point of the default format, five saturating counters and
  interrupt causes, and a C register header (`sw/enm_fe_regs.h`).

## Array beamformer

```
 s_arr --> +----+ frames +------+ 4 samples a cycle +--------+  beam   +-----+
 16 ch     | in | -----> | line | ----------------> | engine | ------> | out | --> m_beam
 TDM       +----+        +------+                   +--------+ samples +-----+     TDEST beam,
             |              ^ fill                    ^   ^ taps, delays  |         TUSER mark
             |              |                         |   |               |
             |              |                +-------+    +-------+       |
             +--------------+--------------> | meter |    | steer | <-- shadow table, masks, COMMIT
                 channel samples             +-------+    +-------+
                                             control: APB4 registers, counters, causes, irq
```

### Features

- A time-division array stream of 16-bit samples (16 beats a frame, TLAST on
  channel 15, ready whenever out of reset), a beam stream with the beam index
  in TDEST, a discontinuity mark in TUSER and TLAST on the last beam of a
  group, an APB4 register slave and one interrupt.
- A receiver with framing checks (early TLAST, TLAST on the first beat,
  missing TLAST), alignment after enable, two frame buffers claimed at a
  frame's first beat and the overrun decision at that beat.
- A delay line of 256 frames for every channel in four 1,024 x 16 SRAM
  macros, sample n in bank n mod 4, so four consecutive samples of a channel
  are read in one cycle, with a fill count that bounds every read.
- A shadow steering set of a delay (1/256 sample, up to 192 samples) and a
  weight (Q1.15) for every beam and channel, beam and channel masks, and a
  COMMIT that expands every delay and weight into 16 taps by a sixth-order
  Farrow polynomial on one registered multiplier in 14,400 cycles, into the
  inactive one of two 512 x 64 tap banks. The banks swap only between passes.
- An engine that runs one pass of 512 cycles for every frame, four lanes of
  multiply-accumulate with exact 40-bit sums, rounding and saturation to 16
  bits and a clip count, the same for every mask.
- An output FIFO of four groups with a place reserved for the whole group at
  the pass start or the group dropped and counted, and a sticky mark on the
  first group after a swap, an enable, an overrun, a framing error or a drop.
- A meter of the mean square of every channel and every beam over 2^k passes,
  latched with a sequence count, and restarted by a swap or an enable.
- Registers for enable, commit and status, the steering table, the masks and
  the meter window, four 16-bit saturating counters, six interrupt causes, and
  a C register header (`sw/enm_bf_regs.h`).

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the HARQ back end, one file list per unit, `rtl/enm_harq.f` for the block; `rtl/fe/` the front end, `rtl/enm_fe.f` for that block; `rtl/bf/` the beamformer, `rtl/enm_bf.f` for that block; `rtl/common/` the RAM wrapper and macro tile all three use |
| `dv/` | testbenches (HARQ top level, soft-buffer manager, decoder, gate level; `dv/fe/`: the front end's top level, sync unit, CORDIC and gate level; `dv/bf/`: the beamformer's top level, steering unit and engine), reference models, bound checkers, macro models, test lists, test inputs and mutant tables |
| `doc/` | the HARQ back end's interface specification, microarchitecture, unit sections, design review, test plans, formal proofs, synthesis, layout and netlist checks; `doc/fe/` the same for the front end; `doc/bf/` the beamformer's specification, microarchitecture, unit sections, design review, model, test plan, mutants and synthesis |
| `model/` | Murphi models of the HARQ rules and the manager pipeline |
| `formal/` | proof harness and properties of the soft-buffer manager; `formal/fe/` the front end's record and ring proofs |
| `scripts/` | code design and the design scripts of the front end and the beamformer, test runner, mutants, coverage, error-rate and model-target measurement, layout and regression reports |
| `syn/` | constraints of the three blocks, synthesis settings and the layout configuration |
| `sw/` | register headers |
| `tools/` | everything that names the commercial tools, with their versions |

## Running

`make ci` is the test command. It runs lint and the elaboration checks, then
the model and simulation tests, the mutants, coverage and the formal proofs of
the three blocks side by side. Each target can also be run alone.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the three shipped builds, Verible formatting, and a check that the generated constant tables of the three blocks match their generators |
| `make elab` | elaboration checks of the three blocks for latches, combinational loops and undriven or multiply driven nets |
| `make test` | reference model tests of both blocks, the register headers against the register maps, the decoder testbench against the bit-exact model, the soft-buffer manager testbench against its own model of the HARQ rules, every HARQ top-level test, the front end's CORDIC and sync unit testbenches, every front end top-level test, each generated by the front end's bit-exact model, the beamformer's model tests, its steering unit and engine testbenches on the bit-exact model, and every beamformer top-level test, each generated by the beamformer's bit-exact model |
| `make mutants-ci`, `make mutants-fe-ci`, `make mutants-bf-ci` | the mutant tables of the three blocks, each row applied to a copy of the design and run against its test |
| `make coverage`, `make coverage-fe` | line and branch coverage of each block's RTL over its top-level tests, in Verilator |
| `make formal` | SymbiYosys proofs of the soft-buffer manager at reduced sizes, then of the front end's record flow, ring rule and count compares (about five minutes) |
| `make formal-fe-reach` | cover statements of the front end's record proofs, each outcome of a record reached from reset (outside CI) |
| `make model` | the Murphi models (outside CI, with the Debian package rumur) |
| `make ber` | error-rate targets of the HARQ back end from the bit-exact and floating-point models (outside CI, about 30 minutes on 2 jobs) |
| `make fe-targets` | the front end's model targets from the bit-exact and floating-point models (outside CI, about 15 minutes on 3 jobs) |
| `make fe-tables-report` | the front end's filter and interpolator figures from its design script |
| `make bf-targets` | the beamformer's model targets from the bit-exact and floating-point models, reports in `build/bf-targets` (outside CI, about 6 minutes on 2 jobs) |
| `make bf-tables-report` | the beamformer's Farrow figures by polynomial order from its design script |
| `make regress` | long random runs on 60 fixed seeds: clean, noisy, deep, backpressure and transmit loop-back (outside CI, about 26 minutes on 3 jobs) |
| `make test-saturation` | a per-link counter driven to saturation (outside CI, about 4 minutes) |
| `make sbm-plant` | deliberate test bugs in copies of the manager's RTL, each of which must fail the manager testbench (outside CI) |
| `make mutants-equiv`, `make mutants-fe-equiv`, `make mutants-bf-equiv` | eqy and SymbiYosys proofs that the equivalent mutant rows cannot change an output (outside CI) |
| `make mutants-fe-pins` | the pin check of F05's eqy proof on the partitions of eqy's setup step, and on a copy with one pin left out, which must fail (outside CI) |
| `make synth`, `make synth-fe`, `make synth-bf` | synthesis of each block at the slow corner with its SRAM macros (outside CI) |
| `make pnr` | synthesis, layout of the HARQ back end's seven units at the slow and fast corners, timing of the whole block from the routed units, the results tables, the equivalence proofs (`make pnr-equiv`) and the gate-level tests (`make gls`) (outside CI, about 30 minutes) |
| `make pnr-fe` | the same steps for the front end's seven units (`make layout-fe`, `make pnr-equiv-fe`, `make gls-fe`) (outside CI, about 10 minutes) |

Each simulation starts from a random register state drawn from its seed, except
the gate-level runs, which start from x. CI installs what it uses (`.ci/run`)
and runs `make ci`.

The tools and their versions, and which tool runs each step, are listed in
`tools/`.

## Measured results

### HARQ back end

| Target | Result | Limit | Measured by |
| --- | --- | --- | --- |
| decision after the last LLR of a burst, all four candidates failing and eight links ending bursts together | 22,522 cycles | 30,000 cycles | `make test` (`latency`) |
| decision after the last LLR of a burst, worst over every top-level test | 22,522 cycles | 30,000 cycles | `make test` |
| fixed point against floating point at 1% FER, worst of the five rates | 0.06 dB (rate 4/5) | 0.25 dB | `make ber` |
| frames decoded within five transmissions, 10% of each erased in bursts, at the model's required Eb/N0 of -0.18 dB | 99.63% | at least 99% | `make ber` |
| delivered payloads that differ from the one sent | none in 8,219 frames delivered on 60 seeds | none | `make regress` |
| delivered payloads that differ from the one sent, CI random runs | none | none | `make test` |
| RTL decoder against the bit-exact model | every frame equal (2,168 decodes, five rates, chase-combined frames, jobs offered during a decode), no candidate repeated within a decode, every decode step within its cycle budget plus refused reads | equal | `make test` (decoder list) |
| list decoding of both models against an exhaustive search on short terminated frames | the four least-metric paths, in order, on all 252 frames of 12 to 22 steps | the four best paths | `make test` (`test-models`) |
| line and branch coverage of the RTL | 99.6% lines, 99.1% branches, 113 of 113 cover bins | 90% | `make coverage` |
| mutants | 27 of 30 killed by their tests, 3 proved equivalent with eqy, none waived | every row killed or proved equivalent, at most two waived | `make mutants-ci`, `make mutants-equiv` |
| per-link counter saturation (late and NACK after 65,535 late bursts), MALFORMED and TX_ERROR | hold at 0xFFFF, no wrap | saturate | `make test-saturation`, `make test` (`regs_saturate`) |
| setup slack of the synthesized netlist at 96 MHz, slow corner | +0.82 ns (120,493 cells, 5.70 mm² with 3.68 mm² of macros) | no negative slack | `make synth` |
| layout of every unit at 96 MHz, slow and fast corners | every unit met, worst setup +2.00 ns (`enm_sbm`, slow), worst hold +0.157 ns (`enm_vit_core`, fast), no router violation, no unrouted net | every net routed, no router violation, no negative setup or hold slack | `make pnr` |
| whole block timed from the routed units | setup +2.005 ns (slow), hold +0.157 ns (fast) | no negative slack | `make pnr` |
| netlist equivalence | RTL equal to the synthesized netlist (5,501 points, 23 macros compared at their pins, no x of the RTL taken as a don't-care), and each of the seven routed units equal to its synthesized module | equal, no undecided proof | `make pnr` (`pnr-equiv`) |
| gate-level tests of the synthesized netlist from x | `smoke` and `harq_chase` (a NACK, then an ACK after a chase combine) pass, every control output known in every cycle after reset (11,772 and 29,799 cycles); a netlist with an x held on `irq` fails both checks | pass, every control output known after reset | `make pnr` (`gls`) |
| formal proofs of the soft-buffer manager at reduced sizes | exclusive ownership, locks, decisions and their bounds proved unbounded; freeing after the lifetime proved unbounded at two buffers (49 cycles), bounded to 80 cycles from reset at four | every allocated buffer freed within its bound | `make formal` |

Layout of the units at this release, from the steps of `make pnr` (slacks in ns):

| Unit | Cells | Macros | Die (µm) | Utilization | Setup slow | Setup fast | Hold slow | Hold fast | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `enm_sbm` | 19,449 | 11 | 2300 x 2200 | 60.9% | +2.002 | +3.211 | +0.331 | +0.191 | 0 | 0 |
| `enm_vit_core` | 44,051 | 7 | 1700 x 1600 | 50.8% | +3.903 | +5.797 | +0.315 | +0.157 | 0 | 0 |
| `enm_transmit` | 36,255 | 1 | 1150 x 1100 | 56.0% | +3.135 | +3.612 | +0.287 | +0.183 | 0 | 0 |
| `enm_list` | 30,733 | 0 | 996 x 996 | 51.5% | +3.457 | +3.751 | +0.324 | +0.180 | 0 | 0 |
| `enm_feedback` | 24,506 | 0 | 883 x 883 | 50.4% | +3.495 | +3.763 | +0.285 | +0.191 | 0 | 0 |
| `enm_ingest` | 1,917 | 4 | 800 x 700 | 45.3% | +3.130 | +3.616 | +0.200 | +0.191 | 0 | 0 |
| `enm_control` | 1,274 | 0 | 244 x 244 | 40.2% | +2.005 | +3.155 | +0.489 | +0.189 | 0 | 0 |

The block is laid out unit by unit, each unit at full size, because the whole
design (about 120,000 cells) is past the 40,000 cells up to which the
requirements take a block whole. The cell counts include the buffers, hold
cells and clock tree that layout adds.

The per-rate error figures are in the code design section of the documents,
the synthesis figures by unit in the synthesis section, the layouts by unit in
the layout section and the proofs in the formal and netlist sections.

`make regress`, `make test-saturation` and `make ber` were run again on the
RTL of release 1.0.1 and give the same figures as on release 1.0.

### Doppler front end

| Target | Result | Limit | Measured by |
| --- | --- | --- | --- |
| every m_bb beat, counter and interrupt cause equal to the bit-exact model, no burst lost, duplicated or reordered | equal in all 65 top-level tests (bursts at five Doppler scales, every format class, a class with N at 0, both layouts, multipath, noise, clicks, busy, cut, overrun, enable, replica, REPLICA_DATA strobes while enabled, wrap, SAMPLE_COUNT loads that meet a completing or waiting sample with FILL read in the cycle after, resets, an APB access across reset, registers, same-cycle counter and cause clears, STATUS, saturated and flat peaks, the correlator wait, random bursts) | equal | `make test` (`test-fe`) |
| flat correlation peak (arrival and both neighbours equal after the normalizing shift) | fraction 0 in the model tests of flat peaks, and in `saturated_flat_pair` a header with a fraction of 0, a step of exactly 1 and every beat equal to the model (release 1.0 placed this peak half a sample early) | fraction 0 | `make test` (`test-fe-models`, `test-fe`) |
| sync unit against the bit-exact model | every record, event and history count equal in 28 tests, among them a pairing that meets a full queue in the cycle the head is taken (`sync_full_take`, record queued) and classes with N at 0 (`sync_unused_length`, `sync_unused_span`) | equal | `make test` (`test-fe-sync`) |
| the ring's wait on the correlator while detection is active | 934 cycles at most over 6 waits with the longest replica (`corr_wait`), asserted in every top-level test | at most R + 636 cycles (1,660) | `make test` (`test-fe`) |
| input rate with bursts being output, largest replica | a beat every 960 cycles over 45,976 beats, two bursts output, none dropped | 960 cycles, none dropped | `make test` (`target_cycles`) |
| header after the input sample that completes the second chirp's cluster, m_bb ready | 1,713 cycles | 8,000 cycles | `make test` (`target_cycles`) |
| output sample rate while the data is in the ring, m_bb ready | one sample every 52 cycles at most | 64 cycles | `make test` (`target_cycles`) |
| bursts synced at -12 dB in-band SNR, a uniform in +-4 x 10^-3 | 1,998 of 2,000 (99.90%) | at least 99% | `make fe-targets` |
| fixed point against floating point, SNR for 99% synced | 0.00 dB (-12.64 dB for both) | at most 0.5 dB | `make fe-targets` |
| false sync in 60 s of noise, and in 60 s of clicks 20 dB above the noise at 100 per second | none, none | none | `make fe-targets` |
| data samples within 0.25 samples of their true position at -9 dB (FR-1) | 1,984 of 2,000 synced bursts (99.20%), floating-point model 99.20% | at least 99% | `make fe-targets` |
| ddc, resampler and rotator against the ideal baseband, true scale and start (FR-7) | -50.8 dB | at most -45 dB | `make fe-targets` |
| decimating filter | 0.028 dB passband ripple, 64.3 dB rejection from 16 kHz | | `make fe-tables-report` |
| interpolator alone, worst fraction, flat +-8 kHz band | -58.6 dB | | `make fe-tables-report` |
| formal proofs at full control sizes | no record lost or duplicated, queue and burst order, SYNCS, BUSY and CUT against their events, the sync sequencer idle within 594 cycles of a sample and a taken record's header within 18 cycles, the ring rule, and the modular compares of the ring, resampler and history: all proved unbounded by k-induction (depth 3 to 6) | proved, none undecided | `make formal` |
| record outcomes reached from reset in the model of the record proofs | a queued record dropped (step 60) and a taken record dropped (step 61) reached; a full burst, a cut burst and a BUSY drop not reached, the search stopped after step 61 (not met) | every outcome reached | `make formal-fe-reach` |
| setup slack of the synthesized netlist at 96 MHz, slow corner | +0.29 ns (88,862 cells, 2.55 mm² with 1.14 mm² of macros), no endpoint failing, the same netlist from both targets | no negative slack | `make synth-fe`, `make pnr-fe` |
| setup slack of the CORDIC's x and y iteration, slow corner | +2.58 ns (ddc), +2.92 ns (out), +2.80 ns (sync); +1.91 ns at the high effort | no negative slack | `make synth-fe` |
| layout of every unit at 96 MHz, slow and fast corners | every unit met, worst setup +0.793 ns (`enm_fe_resamp`, slow, `stat.newest` to `rd.req` with both port budgets), worst hold +0.168 ns (`enm_fe_ring`, fast), no router violation, no unrouted net, 4 + 1 SRAM macros placed | every net routed, no router violation, no negative setup or hold slack | `make pnr-fe` |
| whole block timed from the routed units | setup +0.818 ns (slow), hold +0.168 ns (fast) | no negative slack | `make pnr-fe` |
| netlist equivalence | RTL equal to the synthesized netlist (1,310 points, 5 macros compared at their pins), and each of the seven routed units equal to its synthesized module | equal, no undecided proof | `make pnr-fe` (`pnr-equiv-fe`) |
| gate-level test of the synthesized netlist from x | `burst_a0` passes, 648 beats equal to the model, every control output known in all 1,796,942 cycles after reset; a netlist with an x held on `irq` fails the check | pass, every control output known after reset | `make pnr-fe` (`gls-fe`) |
| mutants of the front end | 25 of 30 killed by their tests, 3 proved equivalent (F05 and F22 with eqy, F13 with eqy on the resampler and a SymbiYosys miter of the output unit), 2 waived (F07, F09) | every row killed or proved equivalent, at most two waived | `make mutants-fe-ci`, `make mutants-fe-equiv` |
| line and branch coverage of the front end RTL | 99.1% lines, 99.1% branches, 20 of 20 cover points, over all 65 tests | 90% | `make coverage-fe` |

Layout of the front end's units, from the steps of `make pnr-fe` (slacks in ns):

| Unit | Cells | Macros | Die (µm) | Utilization | Setup slow | Setup fast | Hold slow | Hold fast | DRC | Unrouted |
| --- | --- | --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `enm_fe_sync` | 46,606 | 0 | 1207 x 1207 | 50.4% | +3.292 | +3.678 | +0.252 | +0.187 | 0 | 0 |
| `enm_fe_resamp` | 20,238 | 0 | 770 x 770 | 49.8% | +0.793 | +2.641 | +0.271 | +0.190 | 0 | 0 |
| `enm_fe_ddc` | 16,494 | 0 | 725 x 725 | 50.1% | +4.411 | +6.108 | +0.318 | +0.190 | 0 | 0 |
| `enm_fe_corr` | 15,256 | 1 | 900 x 850 | 42.0% | +2.380 | +3.320 | +0.235 | +0.186 | 0 | 0 |
| `enm_fe_control` | 4,963 | 0 | 403 x 403 | 51.6% | +0.976 | +2.726 | +0.402 | +0.193 | 0 | 0 |
| `enm_fe_out` | 4,818 | 0 | 390 x 390 | 51.5% | +2.982 | +3.559 | +0.405 | +0.195 | 0 | 0 |
| `enm_fe_ring` | 2,307 | 4 | 1900 x 1100 | 55.9% | +2.663 | +3.410 | +0.243 | +0.168 | 0 | 0 |

The front end is laid out unit by unit, each unit at full size, because the
block (about 89,000 cells) is past the 40,000 cells up to which the
requirements take a block whole.

`make fe-targets` runs at the reset value of every register other than the
replica, REPLICA_LEN and REPLICA_K, and prints every register it writes and
reads back. All six of its figures were measured on the models of this
revision, which follow the fill and format class rules, and are those that
the models of release 1.0.1 gave.

The layouts, the block timing, the equivalence proofs and the gate-level test
above come from one run of `make pnr-fe` on the RTL of commit 4c75005, with
all seven units laid out from one synthesized netlist, two at a time. The run
took 9 minutes.

### Array beamformer

| Target | Result | Limit | Measured by |
| --- | --- | --- | --- |
| every m_beam beat with its handshake cycle, every APB response and every irq change equal to the bit-exact, cycle-exact model, no group lost, duplicated or reordered | equal in all 49 top-level tests (broadside, steered and swept beams, one beam, more than 256 frames after an enable, a dead element, commits in mid-stream, every design review case, framing faults, overruns, drops, clipping, refused writes, resets in mid-pass, mid-generation and mid-group, APB accesses across reset, same-cycle counter and cause clears, meter reads, requests that meet in one cycle, twelve random seeds) | equal | `make test` (`test-bf`) |
| steering unit against the bit-exact model | every tap of every committed set equal, exact commit and swap cycles, in 13 tests | equal | `make test` (`test-bf-steer`) |
| engine against the bit-exact model | every beam sample, clip flag and cycle equal, in 13 tests | equal | `make test` (`test-bf-engine`) |
| a frame every 960 cycles, 16 channels and 8 beams, m_beam ready | 45 frames taken, 45 groups out, none dropped, no overrun | none dropped | `make test` (`targets`) |
| every beam sample of a frame on m_beam after the frame's last input beat, m_beam ready | 540 cycles at most over 360 beats | 640 cycles | `make test` (`targets`) |
| commit swapped after its COMMIT write, frames every 960 cycles | 14,426 cycles | 16,384 cycles | `make test` (`targets`) |
| a beam steered on its signal against the ideal true-time-delay beam of the same 16-bit input, 1,000 steerings | -70.4 dB worst, -74.5 dB mean | at most -60 dB | `make bf-targets` |
| the same with independent signals on every channel and weights of 1/16 | -61.4 dB worst, -62.4 dB mean | reported | `make bf-targets` |
| array gain with 16 channels, uniform weights, a plane wave from the steered bearing and independent in-band noise, 25 bearings in +-60 degrees | 11.91 dB worst, 12.05 dB mean | at least 11.8 dB | `make bf-targets` |
| bursts of the front end's default format as a plane wave from +-60 degrees on a 16-element line array, a Doppler scale uniform in +-4 x 10^-3, -21 dB in-band SNR per element, synced by the front end's bit-exact model on the steered beam | 2,000 of 2,000 (100%) | at least 99% | `make bf-targets` |
| Farrow polynomial of order 6 against the 16-tap least-squares fractional delay, 16 to 32 kHz | -96.6 dB at the worst fraction (the least-squares filter's own error), fit error -109 dB | | `make bf-tables-report` |
| line and branch coverage of the beamformer RTL | 99.4% lines, 99.3% branches, 28 of 28 cover points (the four lines missed are the tap saturation of the steering multiplier, which no legal weight reaches) | 90% | `make coverage-bf` |
| setup slack of the synthesized netlist at 96 MHz, slow corner | +0.48 ns (61,331 cells, 1.66 mm² with six SRAM macros), no endpoint failing | no negative slack | `make synth-bf` |
| mutants of the beamformer | 23 of 30 killed by their tests, 6 proved equivalent (B24 and B29 with eqy, B10 with eqy and a SymbiYosys proof of the control unit, B18, B20 and B28 with SymbiYosys miters), 1 waived (B21) | every row killed or proved equivalent, at most two waived | `make mutants-bf-ci`, `make mutants-bf-equiv` |

`make bf-targets` writes its table to `build/bf-targets/bf_targets.txt` and
every figure to `build/bf-targets/bf_targets.json`. The rounding budget of
taps and beams is in the beamformer's microarchitecture document, and the
figures by unit in its synthesis document.

## Known issues

### HARQ back end

- The freeing of a buffer after its lifetime is proved unbounded only at two
  buffers (49 cycles, k-induction of length 33). At four buffers it is checked
  to 80 cycles from reset (48 cycles), and induction there reaches states that
  meet every proved invariant with unlocked waits of 41 cycles, so that bound
  is not claimed past 80 cycles. Timeouts are taken lowest buffer first, so a
  buffer can wait behind others that time out; the wait stays far inside the
  specification's 30,000 cycles (`make formal`).
- The units are laid out one at a time and not assembled on one die. The block
  timing of `make pnr` takes the wires between units as ideal and leaves the
  clock insertion delays of the units unbalanced. Sign-off DRC, LVS and metal
  fill are not part of `make pnr`.
- The elaboration check warns about the 33-word path-buffer lanes, whose
  indices the design bounds.
- The timing report of `make synth` moves by several tenths of a nanosecond
  between runs, and its worst paths (the manager's buffer ages and the per-link
  counter update of the feedback unit) keep about half a nanosecond. The
  routed layouts keep at least 2.00 ns on every unit.
- In decoder runs with random refused reads the budget check allows every
  refused cycle, although the decoder's word FIFO absorbs most of them. Only
  the runs that refuse the first read of each pass hold the decoder to within
  a cycle.
- The manager testbench predicts the exact cycle of every delay that the
  manager's unit document fixes. Where the specification leaves the order free
  (a flush visit or a timeout against a burst) it accepts either order, and it
  does not predict the cycle of a flush visit or of a timeout.
- Saturation is driven for MALFORMED, TX_ERROR and the late and NACK counters
  only. NOTICE_LOST needs 33 buffers held and timed out for every event, which
  is too long to drive to 65,535.
- A reset in the middle of the random runs is not tested.
- The combine engine's length table gives 0 for increment numbers 5 to 7, so
  a combine of such a burst would run past its buffer. The ingest discards
  every such burst, so the manager relies on its neighbour here. The manager's
  bound checker asserts that no burst names such an increment, and the combine
  engine's checker that no combine starts with one. The case is not simulated.

- The top-level reference model decides every outcome when the decision
  arrives, with the MAX_TX that the test last gave it. The block decides an
  erased burst when the burst is resolved, which is earlier, so a MAX_TX write
  between the two would be predicted wrongly. No top-level test writes MAX_TX
  in that window; the test plan leaves it to the manager testbench's
  `sbm_config_race`.

### Doppler front end

- The timing target of FR-1 is met by a small margin: 99.20% of synced bursts
  against 99% (`make fe-targets`, 2,000 bursts, one standard error about
  0.2%). The unity-gain interpolator of release 1.0.1 placed one burst fewer
  than that of release 1.0 (99.25%). Refining on the exact maximum of the
  correlation magnitude gives 99.35% on the same bursts, so the misses left
  are noise on the two peak times, which the start rule weighs by 1.23 on the
  first peak.
- The units are laid out one at a time and not assembled on one die. The block
  timing of `make pnr-fe` takes the wires between units as ideal and leaves
  the clock insertion delays of the units unbalanced. Sign-off DRC, LVS and
  metal fill are not part of `make pnr-fe`.
- At `SYN_EFFORT=high`, which is not the project's setting, `make synth-fe`
  misses by 0.22 ns and 0.02 ns on two products of the ddc's filter from its
  coefficient register (`u_filter.coef[2]` to `part_i[48]` and `part_q[15]`).
  The CORDIC's x and y iteration keeps at least +1.91 ns there, and at least
  +2.58 ns at the default effort.
- The pairing that meets a full queue in the cycle the resampler takes the
  head is tested in the sync unit testbench (`sync_full_take`) and proved
  (`make formal`, task `count`), but no top-level test reaches it.
- The record proofs replace the calculator, the Farrow datapath and the
  rotator by stand-ins that keep their interface rules. Their cover task
  (`make formal-fe-reach`) reaches a queued record dropped and a taken record
  dropped from reset, but not a full burst, a cut burst or a BUSY drop,
  which need about 90 to 200 cycles. Bounded model checking in Bitwuzla did
  not decide step 62 within 15 minutes, so the task fails and is not part of
  `make formal`. A run in BtorMC reported even the two reached covers as
  unreachable up to bound 89, which was not explained. The simulation
  reaches all five outcomes from reset. The ring proof assumes that the true
  age of the next window sample stays below 2^31 samples during a burst.
- The eqy proof of mutant F05 (78 minutes) was run on release 1.0 and not
  again. The Farrow unit it changes is unchanged since, the assertion
  `a_flush_hold` checks its assumption in every top-level test. The pin
  check, which now matches name patterns, passes on its pin list over the
  partitions of eqy's setup step (`make mutants-fe-pins`), but the pinned
  strategies were not run again.
- The bound on the ring's wait for the correlator (R + 636 cycles) follows
  from the cycle budgets of the correlator and the sync unit, and is asserted
  in every top-level test but not proved. It is measured only with the longest
  replica (934 cycles in `corr_wait`), where the correlator's own time sets the
  wait. No test holds a sample back behind a cluster completion with a short
  replica.
- The cut count of a burst whose stall ended while m_bb stayed ready part of
  the time is checked only within the specification's bounds.
- A SAMPLE_COUNT write with some strobes clear takes its other bytes from the
  count read in its access phase. When a sample completes in that cycle, the
  count has moved on by one when the load acts, so the loaded value keeps the
  bytes of the completed sample's count. The specification does not say which
  count the unwritten bytes come from, and no test writes such a value in a
  completion cycle.
- The ring checker's assertions on the cycle after an acceptance or a load
  (`a_newest_stable`, `a_fill_step`) fire falsely across a reset of exactly
  one cycle. Every reset of the test suites lasts at least two cycles.

### Array beamformer

- The block is not released. It has no formal proofs (bank ownership, the
  swap between passes, no group lost, duplicated or reordered, commit and
  group bounds), no layout, no netlist equivalence and no gate-level run, and
  its hold timing is not checked.
- The steering unit decides the swap from a registered copy of the engine's
  running flag and counts a pass as 512 cycles, because the engine's flag
  already includes the take that the swap blocks. The swap is right only while
  every pass runs exactly 512 cycles, which the engine's checker asserts.
- The steering unit's worst synthesis path moved between +0.48 ns and +1.00 ns
  in two runs of the same RTL.
- The array gain target is met by 0.11 dB at the worst of 25 bearings (11.91
  dB against 11.8 dB), and the figure moves by about 0.2 dB between bearings.
- The least-squares fractional-delay filter that the Farrow table fits has a
  gain of up to 1.00004 at some frequencies and fractions, slightly above one.
- Mutant B21 is waived: it reorders the sixteen channel squares that the
  meter commits at a pass start, which changes no sum, and no proof was
  written for it.
- The directed test of STEER reads during generation reads in every cycle of
  three windows of the generation, but the cycles of the generator's own table
  fetches are not visible at the ports, so a read that meets a fetch is not
  shown to have happened.
