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
| `make coverage` | line, branch and cover-point coverage over the test list and unit testbenches, from instrumented builds |
| `make formal` | SymbiYosys proofs of latency, tree path, AXI4 port, playback buffer and spy frames |
| `make mutants` | planted-fault runs against their tests, and the proof of the one proved equivalent (m01) |
| `make synth` | OpenROAD flow synthesis of the default build on ASAP7, cells per unit and setup timing |
| `make pnr` | OpenROAD flow layout of the reduced build F16_E4_D4_C1, routing, DRC and timing at both corners |
| `make gate` | the synthesized or routed netlist of F16_E4_D4_C1 in one top-level run, and from X through reset in Icarus |

`bash .ci/run` installs what it needs (Debian packages, and NumPy, onnx and
onnxruntime in a virtual environment under build/) and runs lint, elab,
`make test SEED=11`, coverage, formal and mutants side by side, each into
build/logs/ci_TARGET.log. The EDA tools (Verilator, slang, Yosys, sby, Verible
and the OpenROAD flow in `$FLOW_HOME`) must be on the machine. `make synth`,
`make pnr` and `make gate` run outside CI.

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
  truncated and skipped frames, bursts split at 4 KB, W beats that may lead or
  follow their AW in burst order, up to 32 write responses outstanding with
  the owning frame of each, status records, SPY_START, SPY_DONE and SPY_ERR
- playback of stored lines into the event input, two contiguous lines per
  read, a 32-line buffer reserved at issue, switch at a crossing boundary once
  24 lines are buffered, playmiss for late or failed lines, catch-up past
  missed lines, withdrawal of an unshown read and drain before a new enable,
  PLAY_START, PLAY_DONE and PLAY_ERR
- AXI4 port with playback reads ahead of loader reads (one of the 16 places
  kept for a waiting loader read), 16 reads outstanding in all, ID routing,
  spy write channels
- AXI4-Lite registers with error counters, rate counters and interrupts
- builds from FEATURES 16 to 64, ENGINES 4 to 16, DEPTH 4 to 8 and CLASSES 1
  to 4

## Measured results

The results below were measured on this design. Each names the command that
measured it.

| Figure | Target | Measured | Command |
|---|---|---|---|
| Latency of every word, every test | exactly 90 cycles | 90 to 90 cycles in all 84 runs, play_load_f16 (known issue) included | `make test SEED=11` |
| Events accepted | one every crossing | one word per crossing in every run, spy and playback runs included | `make test SEED=11` |
| Full spy capture, responses at 400 ns | no truncated or skipped frame | none in 124 frames (15 rings of 8), 9.12 write beats per crossing, also with AWREADY waiting for WVALID or for WLAST and with WREADY waiting for the AW | `make test SEED=11` (spy_full_rate, spy_wfirst, spy_wlast, spy_afirst) |
| Playback, contiguous lines at 400 ns | no lost crossing | 0 playmiss | `make test SEED=11` (play_contig) |
| Playback, strided lines at 375 ns, no line across 4 KB | no lost crossing | 0 playmiss | `make test SEED=11` (play_strided) |
| Model load beside contiguous playback at 400 ns | no lost crossing | 0 playmiss, load in 23,586 cycles (3,894 without playback) | `make test SEED=11` (play_load) |
| Playback with a full-mode spy and a second load, backpressure on every channel | every word right, no lost crossing | 20,098 words, 0 playmiss, load in 23,332 cycles | `make test SEED=11` (all_at_once) |
| Score error against onnxruntime | at most 80 LSB per class | 10.1 LSB worst class, 1.2 to 1.6 LSB mean | `make test SEED=11` (ort_check on 20,000 crossings) |
| Decision agreement | at least 99.5 % | 100 %, no disagreement | `make test SEED=11` |
| Line and branch coverage of the shipped RTL | at least 90 % each | lines 1,092 of 1,092 (100.0 %), branches 583 of 585 (99.7 %), no exclusion beyond constant functions | `make coverage` |
| Cover points of the test plan | every point hit | 43 of 43 hit | `make coverage` |
| Formal proofs | every proof passes | 26 of 26 pass: 16 unbounded (k-induction or PDR), 4 bounded spy-frame proofs (50 to 64 cycles), 6 cover tasks, 850 s | `make formal` |
| Planted faults | every row caught or proved equivalent | 34 rows: 31 caught, 1 proved equivalent (m01), 2 waived by argument (m10, m11) | `make mutants` |
| Standard cells outside RAM macros, default build | at most 60,000 | 58,760, 208 RAM macros | `make synth` |
| Worst setup slack at 400 MHz, slow corner | 0 ps or more | +509 ps before placement, no wire parasitics, 0 failing of 12,676 endpoints | `make synth` |
| Gate-level run of F16_E4_D4_C1, synthesized netlist | every word right | 419 words, 0 failures | `make gate` |
| Reset from X, F16_E4_D4_C1 netlist in Icarus | every control output known | 1,190 checks passed in 82 cycles | `make gate` |
| Layout of F16_E4_D4_C1 | routed, no DRC, no negative slack at WC and BC | not finished, see known issues | `make pnr` |

The cells of each unit from the same synthesis run are given in the
following table.

| Unit | Cells | Sequential | RAM macros |
|---|---|---|---|
| etn_event_in | 1,116 | 134 | 3 |
| etn_binning | 5,133 | 1,020 | 64 |
| etn_bin_bank | 5,352 | 1,476 | 0 |
| engines (16) | 26,777 | 496 | 128 |
| etn_score_reduce | 2,904 | 461 | 0 |
| etn_decision | 1,600 | 408 | 0 |
| etn_latency_seq | 562 | 498 | 0 |
| etn_model_loader | 3,268 | 469 | 0 |
| etn_spy | 4,473 | 467 | 9 |
| etn_playback | 2,000 | 358 | 4 |
| etn_axi_port | 1,262 | 218 | 0 |
| etn_regs | 4,313 | 1,102 | 0 |
| total | 58,760 | 7,107 | 208 |

The flow's settings are given with their reasons in syn/config.mk. The ABC
speed script and the Kogge-Stone adders of the stock flow are kept, because
the ABC area script gave 78,156 cells and Brent-Kung adders saved 18 cells
for 87 ps of slack. The AND-OR cell wrapper of the bin select is inlined
before the coarse synthesis passes (syn/canonicalize.tcl), which took
`make synth` from about an hour to about 8 minutes.

Timing exceptions: `rst_n` has a maximum input delay of 10 % of the period
instead of 50 %, because it comes from the synchronizer flop beside the block
and gates the valids, readies and `irq` combinationally (they must be low in
every cycle in which `rst_n` is low). Port delays are taken against a virtual
clock with a source latency of 300 ps, which stands for the clock tree of the
logic on the far side of each port, and the same figure is the ideal latency
of the core clock before clock tree synthesis.

## Layout

`make pnr` lays out the reduced build F16_E4_D4_C1 (16 features, 4 engines,
depth 4, one class) with the OpenROAD flow in `$FLOW_HOME`, from the same
syn/config.mk and syn/constraint.sdc that `make synth` uses. The shipped
build synthesizes to about 59,000 standard cells, and a layout of that size
needs about 18 GB and many hours. The reduced build contains every unit of
the shipped build with fewer lanes, engines and levels, so every path type of
the design is laid out. No unit is laid out alone. The target passes a macro
halo of 5 um to the flow, because with the 2 um halo of the config the power
grid cannot reach the slivers of rows left between macros. After the flow,
syn/pnr_sta.tcl times the layout with extracted parasitics at each corner, and
syn/pnr_report.py fails unless every net is routed, the router reports no DRC
violation, no setup or hold slack is negative at WC and BC at 2,500 ps, and
every port except `clk` has both a minimum and a maximum delay.

`make gate` runs the flow's synthesis of the reduced build when no layout has
finished, then two checks on the netlist. The first is etna_sim, built by
Verilator on the netlist, on a model trained for the reduced build and 400
crossings of background events, checked against the reference model.
Verilator evaluates the library's sequential cell models in the wrong order
behind a clock gate, so this build uses the project's own flop and clock-gate
models (dv/gate/etn_gate_cells.sv) with the library's combinational models.
The second starts the netlist from X in Icarus with the library's own models,
holds `rst_n` low for 8 cycles with every data input at X, and checks that
the valids, readies, `trig_valid` and `irq` are low in every reset cycle and
that every valid, ready, `irq` and AXI4-Lite output is known after reset and
through one register read.

## Known issues

This version is not a release: `make pnr` has not passed. Each line gives an
open item and its reason.

- No routed layout exists. In the last of two attempts, the reduced build of
  an earlier revision of the RTL (before the plain-RTL rewrite of the spy,
  playback, registers and event input, and before the port changes) reached
  detailed routing with no setup or hold violation at either corner after
  global routing (WC setup +137 ps, hold +24 ps; BC setup +674 ps, hold
  +0.3 ps, estimated parasitics, timed by hand with syn/pnr_sta.tcl), and the
  router was stopped at 10 % of its first iteration, holding 13 GB. The
  current RTL has not been placed, and `make pnr` and its report script have
  not read a finished layout.
- The clock latency of the SDC (300 ps) is below the insertion delay measured
  after clock tree synthesis in that layout (304 to 752 ps, 449 ps skew).
  Clock tree synthesis then added 4,826 hold buffers, about 11 % of the cells,
  and BC hold slack was only +0.3 ps.
- Timing of the full design is checked before placement only, with no wire
  parasitics, and hold is not checked there. The clock-gate enables of the
  registers, loader and playback, and the path from `m_axi_wready` through the
  spy's output stage to its buffer RAM address, are not timed after clock tree
  synthesis.
- play_load_f16 fails and is flagged known: at F16_E4_D4_C1 a model load
  beside contiguous playback at 400 ns gives 37 playmiss crossings. The port
  does not limit the loader's share of the 16 reads while playback runs, and
  with a subordinate that returns data in AR order the loader's 16-beat reads
  delay a playback read past the buffer margin of the small build. The
  default build passes the same run with 0 playmiss.
- Strided playback at the 375 ns limit loses most crossings while a model
  load runs (3,519 of about 3,695 in play_load_strided), and a strided line
  split at 4 KB loses crossings too (625 of 1,366 at stride 0x537). Both are
  rules for software in the interface specification, section 11.4, as is the
  need for SPY_LINES of 2 or more in full capture.
- The spy-frame property is proved by bounded model checking only (the first
  frame to 56 cycles, a second one-line frame and one two-line frame to 64
  cycles). Truncated and skipped frames, back-pressure on a second frame and
  three-line frames are reached only by cover tasks or in simulation.
- The latency proof is cut at the input of the sequencer. That the path
  delivers each word inside its window is asserted in simulation only, and a
  proof of the whole top level did not finish in 20 minutes. The lane part of
  the tree-path proof runs at FEATURES 16 and 24 only.
- The spy writer reads a line's descriptor in the cycle it may be written and
  is correct only because words arrive about 80 cycles after their features
  (a checker asserts the order). A shorter word latency, such as a 20-cycle
  crossing mode, would break it.
- long_random at seed 11 once read ERR_LATE as 4 where the model gave 5, on
  an intermediate revision of the RTL during development. It did not recur on
  the shipped RTL, and its cause was not found.
- Two branch arms of the shipped RTL are never taken in `make coverage`: the
  `?:` at etn_model_loader.sv line 190, reached only by an ABORT in the
  commit cycle, and the unwritten else of `if (strb[b])` at etn_regs.sv line
  156, whose cause was not found.
- m10 and m11 are waived as equivalent by a written argument, because the eqy
  run did not complete.
- Only small rate windows have been simulated, not the 40,000,000-word
  default.
- A MODEL_LINE of 16 bytes gives one-beat bursts, and a load then runs about
  2.8 times slower than a contiguous one at 40 cycles of read latency.
