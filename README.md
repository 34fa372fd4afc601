# Enamel-HARQ

Enamel-HARQ is the coded-link back end of a hub underwater acoustic modem. It
serves 8 remote nodes with a rate-compatible punctured K = 7 convolutional code
(rate 4/5 down to 1/3), a CRC-aided list Viterbi decoder (L = 4) and
incremental-redundancy HARQ over a shared pool of 32 soft buffers. Its transmit
path keeps payloads only and regenerates any coded increment on request. The
block runs on one 96 MHz clock and targets IHP SG13G2.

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

## Features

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

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the design, one file list per unit, `rtl/enm_harq.f` for the whole block |
| `dv/` | testbench, reference model, bound checkers, macro models, tests and test inputs |
| `doc/` | interface specification, microarchitecture, unit sections, design review, test plan |
| `model/` | Murphi models of the HARQ rules and the manager pipeline |
| `scripts/` | code design, test runner, mutants, error-rate measurement |
| `syn/` | constraints |
| `sw/` | register header |
| `tools/` | everything that names the commercial tools, with their versions |

## Running

`make ci` is the test command. It runs lint, the elaboration checks, the model
and simulation tests, the mutants, coverage and the formal proofs. Each
target can also be run alone.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, Verible formatting, and a check that the generated code tables match their generator |
| `make elab` | elaboration checks for latches, combinational loops and undriven or multiply driven nets |
| `make test` | reference model tests, the decoder testbench against the bit-exact model, then every top-level test in the simulator |
| `make mutants-ci` | the mutant table, each row applied to a copy of the design and run against its test |
| `make coverage` | line and branch coverage of the RTL over the top-level tests, in Verilator |
| `make model` | the Murphi models (outside CI) |
| `make ber` | error-rate targets from the bit-exact and floating-point models (outside CI, about 40 minutes) |
| `make mutants-equiv` | eqy proofs that the three equivalent mutant rows cannot change an output (outside CI, about 9 minutes) |
| `make formal` | SymbiYosys proofs of the soft-buffer manager at reduced sizes |
| `make synth` | synthesis of the whole design at the slow corner with the SRAM macros (outside CI) |

Each simulation starts from a random register state drawn from its seed. CI
installs what it uses (`.ci/run`) and runs `make ci`.

The tools and their versions are listed in `tools/`.

## Measured results

| Target | Result | Limit | Measured by |
| --- | --- | --- | --- |
| decision after the last LLR of a burst, all four candidates failing and eight links ending bursts together | 21,734 cycles | 30,000 cycles | `make test` (`latency`) |
| decision after the last LLR of a burst, worst over every top-level test | 22,342 cycles | 30,000 cycles | `make test` |
| fixed point against floating point at 1% FER, worst of the five rates | 0.06 dB (rate 4/5) | 0.25 dB | `make ber` |
| frames decoded within five transmissions, 10% of each erased in bursts, at the model's required Eb/N0 of -0.18 dB | 99.63% | at least 99% | `make ber` |
| delivered payloads that differ from the one sent | none | none | `make test` (random runs), `make ber` |
| RTL decoder against the bit-exact model | every frame equal (1,500 noisy frames, five rates) | equal | `make test` (decoder list) |
| line and branch coverage of the RTL | 99.5% lines, 99.0% branches, 105 of 105 cover bins | 90% | `make coverage` |
| mutants | 27 of 30 killed by their tests, 3 proved equivalent with eqy, none waived | every row killed or proved equivalent, at most two waived | `make mutants-ci`, `make mutants-equiv` |
| setup slack at 96 MHz, slow corner | +0.39 ns (120,569 cells, 5.70 mm² with 3.68 mm² of macros) | no negative slack | `make synth` |

The per-rate error figures are in the code design section of the documents, and
the synthesis figures by unit in the synthesis section.

## Known issues

- A burst meeting a timeout of its own buffer in the same cycle (design review
  DR-2) cannot be placed from the ports. It is covered by the Murphi pipeline
  model and by the ownership proofs, not by a simulation.
- The proof that every allocated buffer is freed within its bound after the
  lifetime is bounded to 80 cycles from reset at reduced sizes (`make formal`);
  the ownership, lock and decision proofs are unbounded.
- Place and route, equivalence checks of netlists and the gate-level
  simulation (`make pnr`) are not set up. Hold timing has not been checked;
  a static timing run of the synthesized netlist showed about 0.6 ns of hold
  shortfall at the macro data inputs, which layout must repair.
- The elaboration check warns twice about array reads that could pass the
  end of an array (the manager's received mask indexed by the increment, and
  the 33-word path-buffer lanes). Both indices are bounded by the design.
- No test resolves a burst while a flush runs, writes configuration while
  buffers age, or drives a counter to saturation. Random runs never place a
  burst in the same cycle as a timeout or a release, and timeouts occur only in
  the directed tests.
- A later list path that merges back onto its parent's route offers the
  parent's nodes again, so two candidates can start at the same node and take
  two of the three list entries. The reference model does the same, so
  results stay bit-exact, but the list can be less useful than it could be.
- The decoder testbench checks the decode budget exactly only in runs without
  refused reads, it sees repeated increments only as saturated LLRs, and no
  test offers a job while a decode runs.
- Every increment of the current code tables has an even length, so the odd
  last beat of a QPSK burst cannot be tested at the top level.
