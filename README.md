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
and simulation tests, and the mutants whose units have passing tests. Each
target can also be run alone.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the shipped build, and a check that the generated code tables match their generator |
| `make elab` | elaboration checks for latches, combinational loops and undriven or multiply driven nets |
| `make test` | reference model tests, then every test of the top-level list in the simulator |
| `make mutants` | every row of the mutant table, each applied to a copy of the design |
| `make model` | the Murphi models (outside CI) |
| `make ber` | error-rate targets from the bit-exact and floating-point models (outside CI) |

The tools and their versions are listed in `tools/`.
