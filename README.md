# Etna-BDT

Etna-BDT is a fixed-latency boosted-decision-tree trigger classifier for a
trigger-processor ASIC in ASAP7. It runs at 400 MHz, ten cycles per 40 MHz bunch
crossing. Every crossing it bins 64 signed 16-bit features into 7-bit bins,
evaluates 160 trees of depth 6 on 16 time-multiplexed engines, sums the leaves
per class, decides, and releases a 128-bit trigger word exactly 9 crossings
(90 cycles) after the event arrived. A model image is loaded over AXI4 with a
CRC-32 check. A spy captures features and trigger words into circular frame
stores in host memory, and playback feeds stored events back into the input at
crossing cadence. Software sees AXI4-Lite registers. The interface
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
              ▲  ▲
              │  └──── playback ──► lines into event_in (32-line buffer)
              └─────── spy ◄── features from event_in, words from latency_seq
                              (256-beat buffer, frame stores, status records)
 s_axil ──► regs (CTRL, STATUS, counters, rates, interrupts) ──► irq
```

## Build and test

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default build and three corner builds |
| `make elab` | Yosys (read_slang) elaboration: no latch, loop, undriven or multiply driven net |
| `make test SEED=11` | tool self-test, unit testbenches, top-level harness runs, onnxruntime check |
| `make synth` | OpenROAD flow synthesis of the default build on ASAP7 |
| `make mutants` | planted-fault runs against their tests, and the proof of the one proved equivalent |
| `make formal` | SymbiYosys equivalence proof of planted fault m01 alone |

`bash .ci/run` installs what it needs (Debian packages, and NumPy, onnx and
onnxruntime in a virtual environment under build/) and runs lint, elab,
`make test SEED=11` and `make mutants` side by side, each into
build/logs/ci_TARGET.log. The EDA tools (Verilator, slang, Yosys, sby, Verible
and the OpenROAD flow in `$FLOW_HOME`) must be on the machine.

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
- spy capture in full mode (features and word) or scores mode, up to 32 frame
  stores with park mode, admission of whole line slots into a 256-beat buffer,
  truncated and skipped frames, bursts split at 4 KB, up to 32 write responses
  outstanding with the owning frame of each, status records, SPY_START,
  SPY_DONE and SPY_ERR
- playback of stored lines into the event input, two contiguous lines per
  read, a 32-line buffer reserved at issue, switch at a crossing boundary once
  24 lines are buffered, playmiss for late or failed lines, catch-up past
  missed lines, drain before a new enable, PLAY_START, PLAY_DONE and PLAY_ERR
- AXI4 port with round-robin read arbitration between the loader and
  playback, 16 reads outstanding in all, ID routing, spy write channels,
  AXI4-Lite registers with error counters, rate counters, interrupts
- builds from FEATURES 16 to 64, ENGINES 4 to 16, DEPTH 4 to 8 and CLASSES 1
  to 4

## Measured results

The results below were measured on this design. Each names the command that
measured it.

| Figure | Target | Measured | Command |
|---|---|---|---|
| Latency of every word, every test | exactly 90 cycles | 90 to 90 cycles in 73 runs | `make test SEED=11` |
| Events accepted | one every crossing | one word per crossing in every run, spy and playback runs included | `make test SEED=11` |
| Full spy capture on the stream, responses at 400 ns | no truncated or skipped frame | none in 124 frames (15 rings of 8), 9.12 write beats per crossing | `make test SEED=11` (spy_full_rate) |
| Playback, contiguous lines at 400 ns | no lost crossing | 0 playmiss in 1,500 crossings | `make test SEED=11` (play_contig) |
| Playback, strided lines at 375 ns, no line across 4 KB | no lost crossing | 0 playmiss in 1,500 crossings | `make test SEED=11` (play_strided) |
| Playback with a full-mode spy and a second load, backpressure on every channel | every word right | 20,097 words, 1.04 spy write beats and 7.89 playback read beats per crossing, playmiss 0 before the load, 689 during it, 147 after it | `make test SEED=11` (all_at_once) |
| Score error against onnxruntime | at most 80 LSB per class | 10.1 LSB worst class, 1.2 to 1.6 LSB mean | `make test SEED=11` (ort_check on 20,000 crossings) |
| Decision agreement | at least 99.5 % | 100 %, no disagreement | `make test SEED=11` |
| Standard cells outside RAM macros, default build | at most 60,000 | 60,406, a miss of 406 (measured before the last playback area change, which took about 230 cells off the unit alone), 208 RAM macros | `make synth` |
| Worst setup slack at 400 MHz, slow corner | 0 ps or more | +116 ps before placement, no wire parasitics, 0 failing of 12,897 endpoints | `make synth` |
| Planted faults | every row caught or proved equivalent | 36 rows: 33 caught, 1 proved equivalent (m01), 2 waived by argument (m10, m11) | `make mutants` |

The cells of each unit from the same synthesis run are given in the
following table.

| Unit | Cells | Flops | RAM macros |
|---|---|---|---|
| etn_event_in | 1,092 | 137 | 3 |
| etn_binning | 5,168 | 1,020 | 64 |
| etn_bin_bank | 5,351 | 1,476 | 0 |
| engines (16) | 27,065 | 496 | 128 |
| etn_score_reduce | 2,883 | 461 | 0 |
| etn_decision | 1,633 | 408 | 0 |
| etn_latency_seq | 562 | 498 | 0 |
| etn_model_loader | 3,881 | 463 | 0 |
| etn_spy | 4,077 | 469 | 9 |
| etn_playback | 1,964 | 359 | 4 |
| etn_axi_port | 2,418 | 509 | 0 |
| etn_regs | 4,312 | 1,024 | 0 |
| total | 60,406 | 7,320 | 208 |

Timing exceptions: `rst_n` has a maximum input delay of 10 % of the period
instead of 50 %, because it comes from the synchronizer flop beside the block
and gates the valids, readies and `irq` combinationally (they must be low in
every cycle in which `rst_n` is low). Port delays are taken against a virtual
clock with a source latency of 300 ps, which stands for the clock tree of the
logic on the far side of each port, and the same figure is the ideal latency
of the core clock before clock tree synthesis.

## Known issues

Each line gives an open item and its reason.

- The default build is 406 cells over the 60,000-cell limit (60,406 in
  `make synth`, on the design before the last playback area change). The
  register block was taken from 5,636 to 4,312 cells and playback from about
  2,120 to 1,900 cells alone, and the spy needs 4,077. The next candidates
  are the 2-deep W slice of the AXI4 port, which repeats the spy's own output
  stage, and the spy's frame records.
- Coverage is not run, and no coverage target exists. Formal covers one
  proof, the equivalence of planted fault m01 (`make formal`, also run by
  `make mutants`). The constant latency property and the spy frame property
  are asserted in simulation, and one-expression forms of both exist for
  SymbiYosys, but no bounded or full proof of either was completed.
- `make pnr` does not exist yet. A reduced-size trial of the design before the
  spy and playback (FEATURES 16, ENGINES 4, DEPTH 4, CLASSES 1, the flow run by
  hand from syn/config.mk) with the virtual-clock port budget reached global
  routing with no setup violation (worst slack +420 ps) and no hold violation
  at the slow corner after 1,378 hold buffers. Detailed routing was stopped at
  20 % for lack of memory on the machine, so routing, the fast corner and the
  gate-level run from X are not done.
- Timing of the full design is checked before placement only, with no wire
  parasitics, and hold is not checked there.
- The spy presents the W beats of a burst only after its AW has been
  accepted, as the specification requires. An AXI4 subordinate that waits for
  WVALID before it raises AWREADY, which AXI4 allows, would stall the spy.
- Strided playback covers 375 ns only while no line crosses 4 KB. A line read
  in two bursts at that latency delays every later line by one read, so those
  crossings become playmiss (seen in a probe at stride 0x537 with 325 playmiss
  crossings of 1,066). play_strided uses a stride with no such line.
- After a model load that shares the read port, playback catches up at the
  spare read rate, so about 150 to 190 crossings after the commit are
  playmiss (all_at_once, play_load).
- Full capture needs SPY_LINES of 2 or more. With one-line frames each crossing
  needs a status write beside its 9 line beats, and about one frame in ten is
  skipped at 400 ns.
- The spy and playback interrupts are never enabled on the `irq` pin
  in a run. Their IRQ_STATUS bits are checked by register reads.
- The spy reads its buffer RAM through the macro's output register and
  relies on that output holding while the read enable is low, as the
  simulation models of the macros do. The macro data sheets were not checked
  for this.
- m10 and m11 are waived as equivalent by a written argument, because the eqy
  run did not complete.
- Only small rate windows have been simulated, not the 40,000,000-word
  default.
- A MODEL_LINE of 16 bytes gives one-beat bursts, and a load then runs about
  2.8 times slower than a contiguous one at 40 cycles of read latency.
