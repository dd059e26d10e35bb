# Etna-BDT

Etna-BDT is a fixed-latency boosted-decision-tree trigger classifier for a
trigger-processor ASIC in ASAP7. It runs at 400 MHz, ten cycles per 40 MHz bunch
crossing. Every crossing it bins 64 signed 16-bit features into 7-bit bins,
evaluates 160 trees of depth 6 on 16 time-multiplexed engines, sums the leaves
per class, decides, and releases a 128-bit trigger word exactly 9 crossings
(90 cycles) after the event arrived. A model image is loaded over AXI4 with a
CRC-32 check, and software sees AXI4-Lite registers. The interface
specification is doc/interface.rst.

```
 orbit ─┐
 stream ┴► event_in ──► binning ──► bin_bank ──► engines x16 ──► score_reduce
 (128b)    timebase     8 lanes     3 banks      10 trees each     adder tree
           framer       7 steps     in flops     node/leaf RAMs    18-bit sat
           buffer                                                      │
                                                                       ▼
 trig_word ◄── latency_seq ◄───────────────────────────────────── decision
 (cycle 90)    6 words                                           mask, prescale
                                                                      
 m_axi ◄──► axi_port ◄── model_loader ──► row writes to every table
 s_axil ──► regs (CTRL, STATUS, counters, rates, interrupts) ──► irq
```

## Build and test

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default build and three corner builds |
| `make elab` | Yosys (read_slang) elaboration: no latch, loop, undriven or multiply driven net |
| `make test SEED=11` | tool self-test, unit testbenches, top-level harness runs, onnxruntime check |
| `make synth` | OpenROAD flow synthesis of the default build on ASAP7 |
| `make mutants` | planted-fault runs against their tests |

`bash .ci/run` installs what it needs (Debian packages, and NumPy, onnx and
onnxruntime in a virtual environment under build/) and runs lint, elab and
`make test SEED=11`. The EDA tools (Verilator, slang, Yosys, Verible and the
OpenROAD flow in `$FLOW_HOME`) must be on the machine.

## Features

The following features are built and run in the top-level tests:

- timebase locked by the first orbit marker, BX and orbit counting, checks on
  later markers (phase-0 reload at an unexpected BX, off-phase and missing
  markers)
- event framing on the 128-bit stream with valid, short, long, late, missing,
  extra and stray cases, the known invalid event and per-case counters
- event buffer, 8 binning lanes with a 7-step binary search over up to 127 cuts
  per feature, three clock-gated bin banks
- 16 tree engines of depth 6, one level a cycle, one-hot bin select, ten trees
  per engine per crossing, shallower trees padded
- exact adder tree, per-class 18-bit saturating accumulation from the base
  score by the slot class map, thresholds, masks (RUN, MODEL_OK held over the
  evaluation, event status), prescale 0, 1 and N
- latency sequencer releasing every word at cycle 90 for every build
- model loader: AXI4 reads of lines and strides in INCR bursts that never cross
  4 KB, up to 16 reads outstanding, CRC-32, header and length checks, commit,
  SLVERR, DECERR and ABORT with drain
- AXI4 port with round-robin read arbitration and ID routing, AXI4-Lite
  registers with error counters, rate counters, interrupts
- builds from FEATURES 16 to 64, ENGINES 4 to 16, DEPTH 4 to 8 and CLASSES 1
  to 4

## Measured results

The results below were measured on the committed design. Each names the
command that measured it.

| Figure | Target | Measured | Command |
|---|---|---|---|
| Latency of every word, every test | exactly 90 cycles | 90 to 90 cycles in 46 runs | `make test SEED=11` |
| Events accepted | one every crossing | one word per crossing in every run | `make test SEED=11` |
| Score error against onnxruntime | at most 80 LSB per class | 10.1 LSB worst class, 1.2 to 1.6 LSB mean | `make test SEED=11` (ort_check on 20,000 crossings) |
| Decision agreement | at least 99.5 % | 100 %, no disagreement | `make test SEED=11` |
| Standard cells outside RAM macros, default build | at most 60,000 | 55,861 (engines 27,316, bin banks 5,351, registers 5,636, binning 5,240), 195 RAM macros | `make synth` |
| Worst setup slack at 400 MHz, slow corner | 0 ps or more | +457 ps before placement, no wire parasitics, 0 failing of 11,075 endpoints | `make synth` |
| Planted faults | 30 drawn, each caught or proved equivalent | 26 caught, 2 waived by argument, 2 not caught | `make mutants` |

Timing exceptions: `rst_n` has a maximum input delay of 10 % of the period
instead of 50 %, because it comes from the synchronizer flop beside the block
and gates the valids, readies and `irq` combinationally (they must be low in
every cycle in which `rst_n` is low).

## Known issues

Each line gives an open item and its reason.

- The spy and playback units are not built. Spy capture into frame stores,
  park mode, playback into the event input, their interrupts and the
  SPY_FRAME, SPY_SKIPPED, PLAY_FRAME and STATUS bits 9 to 11 are missing; those
  registers are storage or read 0, and the AXI4 write channel stays idle. The
  rules are in the specification, and the planned cases are in
  doc/test_plan.rst. Review findings DR-1, DR-2, DR-3, DR-5, DR-11, DR-12,
  DR-13 and DR-14 have no covering test for that reason.
- Coverage, formal and the gate-level run from X are not run. The constant
  latency property is asserted in simulation, and a one-expression form of it
  exists for SymbiYosys, but no bounded or full proof was completed (a BMC run
  was stopped at step 39 of 110). The frame-store property waits for the spy.
- `make pnr` has not been run. A reduced-size trial (FEATURES 16, ENGINES 4,
  DEPTH 4, CLASSES 1) reached global routing with hold violations of up to
  331 ps at input-fed flops, because the 125 ps minimum input delay is below
  the clock insertion delay. The I/O hold budget is not settled.
- Timing is checked before placement only, with no wire parasitics, and
  hold is not checked. The cell count is before placement buffering, so the
  laid-out count will be somewhat higher.
- Two planted faults are not caught. m01 (the accumulator valid taken one
  adder stage early) survives every run: the leaf valid is continuous from the
  first evaluated crossing until reset, so the early update is overwritten at
  slot 0, but no proof of equivalence was made. m05 (the playback read pick)
  cannot be reached while playback is not built.
- m10 and m11 are waived as equivalent by a written argument, because the eqy
  run did not complete.
- Only small rate windows have been simulated, not the 40,000,000-word
  default.
- A MODEL_LINE of 16 bytes gives one-beat bursts, and a load then runs about
  2.8 times slower than a contiguous one at 40 cycles of read latency.
