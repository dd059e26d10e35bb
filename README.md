# Etna-BDT

Etna-BDT is a fixed-latency boosted-decision-tree trigger classifier for a
trigger-processor ASIC in ASAP7. It runs at 400 MHz, ten cycles per 40 MHz bunch
crossing. Every crossing it bins 64 signed 16-bit features into 7-bit bins,
evaluates 160 trees of depth 6 on 16 time-multiplexed engines, sums the leaves
per class, decides, and releases a 128-bit trigger word exactly 9 crossings
(90 cycles) after the event arrived. Models are loaded over AXI4 into two
banks and swapped at an orbit boundary. The node tables of both banks carry
parity, checked on every read and by scrub crossings placed in an empty part
of the orbit. A spy and a playback unit connect the event path to host
memory, and software sees AXI4-Lite registers.

```
 orbit ─┐
 stream ┴► event_in ──► binning ──► bin_bank ──► engines x16 ──► score_reduce
 (128b)    timebase     8 lanes     3 banks      10 trees each     adder tree
           framer       7 steps     in flops     node/leaf RAMs    18-bit sat
           buffer                   scrub steps  node parity       PERR per class
           scrub pick                                                  │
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

The block is specified in the [Etna-BDT interface specification](doc/interface.rst).
The [Etna-BDT test plan](doc/test_plan.rst), the [Etna-BDT design review record](doc/design_review.rst)
and the [Etna-BDT measured results](doc/results.rst) are beside it in doc/.

## Build and test

| Command | What it does |
|---|---|
| `make lint` | Verilator -Wall and slang on the default build and three corner builds |
| `make elab` | Yosys (read_slang) elaboration: no latch, loop, undriven or multiply driven net |
| `make test SEED=11` | tool self-test, unit testbenches and top-level harness runs from coverage builds with assertions on, onnxruntime check |
| `make coverage` | line, branch and cover-point coverage over the test list and unit testbenches, read from the counts of the last `make test` when its seed and sources match, else from new instrumented runs |
| `make formal` | SymbiYosys proofs of latency, tree path, AXI4 port, playback buffer, spy frames, model bank ownership, node parity and the reads of scrub crossings |
| `make mutants` | planted-fault runs against their tests, and the proofs of those proved equivalent (m01, m42, m46) |
| `make sweep` | random top-level runs over many seeds at their own build and at F16_E4_D4_C1 |
| `make synth` | OpenROAD flow synthesis of the default build on ASAP7, cells per unit and setup timing |
| `make pnr` | OpenROAD flow layout of the default build unit by unit (`UNIT=name` for one), routing, DRC and timing at both corners |
| `make pnr-binning_hier` | layout of the whole `etn_binning` over eight instances of the lane laid out as a block |
| `make gate` | the synthesized netlist of F16_E4_D4_C1 in one top-level run, and from X through reset in Icarus |
| `make gate-units` | the routed netlist of every unit laid out by `make pnr`, from X through reset in Icarus |

`bash .ci/run` installs ccache and the other Debian packages it needs, and
NumPy, onnx and onnxruntime in a virtual environment under build/. It runs
lint, elab, `make test SEED=11`, formal and mutants side by side and coverage
after test, each into build/logs/ci_TARGET.log, and ends with a table of the
wall and CPU time (user plus system, child processes included) of each target
and of the whole run. Verilator, slang, Yosys, sby, Verible and the OpenROAD
flow in `$FLOW_HOME` must be on the machine. `make sweep`, `make synth`,
`make pnr`, `make gate` and `make gate-units` run outside CI.

## Features

The following features are built and run in the top-level tests.

- Timebase locked by the first orbit marker, BX and orbit counts, and checks
  on later markers (phase-0 reload at an unexpected BX, off-phase and missing
  markers).
- Event framing on the 128-bit stream with valid, short, long, late, missing,
  extra and stray cases, the known invalid event and a counter for each case.
- Event buffer, 8 binning lanes with a 7-step binary search over up to 127
  cuts per feature, and three clock-gated bin banks.
- 16 tree engines of depth 6, one level a cycle with a one-hot bin select, ten
  trees per engine per crossing, shallower trees padded.
- Exact adder tree, per-class 18-bit saturating sums from the base score by
  the slot class map, thresholds, masks (RUN, MODEL_OK held over the
  evaluation, event status) and prescale 0, 1 and N. Every word is released
  at cycle 90 in every build.
- Model loader reading lines and strides in AXI4 INCR bursts that never cross
  4 KB, up to 16 reads outstanding, CRC-32, header and length checks, commit,
  SLVERR, DECERR and ABORT with drain.
- Spy capture of features and word, or of scores, into up to 32 frame stores
  through a 256-beat buffer, with park mode, truncated and skipped frames,
  bursts split at 4 KB and up to 32 write responses outstanding.
- Playback of stored lines, two contiguous lines a read, through a 32-line
  buffer switched in at a crossing boundary once 24 lines are buffered, with
  playmiss and drain.
- AXI4 port with playback reads ahead of loader reads and at most 2 loader
  reads outstanding while playback is enabled.
- AXI4-Lite registers with error counters, rate counters and interrupts. A
  write is registered at the port and acts in the cycle after its handshake,
  and the orbit marker is registered at its pin.
- Two model banks (interface specification, section 12). A load writes the
  shadow bank while the active one triggers. Once committed, it is activated
  at the next crossing boundary when RUN is clear or no valid bank is active,
  and otherwise at the orbit boundary given by SWAP_ORBIT after a SWAP. Each
  trigger word and spy record carries the bank of its crossing.
- Parity scrubbing of the node tables (interface specification, section
  13). The loader writes an even-parity bit with every node word, and every
  node read is checked. A failure sets the PERR bit of each class whose
  slots read the failing word, masks only those trigger bits, and is counted,
  captured and raised as an interrupt, with a sticky error bit per bank. Scrub
  crossings in a BX window read every node row of the active bank and of a
  valid shadow bank along forced paths, one step a crossing, with a step and
  a pass count per bank. A test register writes one node row of the next
  load with its parity inverted.
- Builds from FEATURES 16 to 64, ENGINES 4 to 16, DEPTH 4 to 8 and CLASSES 1
  to 4.

## Measured results

The targets are those of the requirements, and each figure names the
command that measured it. The Etna-BDT measured results give the layouts,
cells, port budgets, gate-level runs, sweep and CI times in full. The
figures of `make test SEED=11`, `make coverage`, `make formal` and
`make mutants` are those of the CI run of this version, in which all 222 runs
of the test list passed. The sweeps were run on the RTL of release 1.2 and
not again.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Latency of every word, every test | exactly 90 cycles | 90 to 90 cycles in all 222 runs | `make test SEED=11` |
| Events accepted | one every crossing | one word per crossing in every run, spy and playback runs included | `make test SEED=11` |
| Full spy capture, responses at 400 ns | no truncated or skipped frame | none in 124 frames (15 rings of 8), 9.12 write beats per crossing, also with AWREADY waiting for WVALID or for WLAST and with WREADY waiting for the AW | `make test SEED=11` (spy_full_rate, spy_wfirst, spy_wlast, spy_afirst) |
| Playback, contiguous lines at 400 ns | no lost crossing | 0 playmiss | `make test SEED=11` (play_contig) |
| Playback, strided lines at 375 ns, no line across 4 KB | no lost crossing | 0 playmiss | `make test SEED=11` (play_strided) |
| Model load beside contiguous playback at 400 ns | no lost crossing | 0 playmiss at F64_E16_D6_C4 (load in 24,676 cycles, 8,508 without playback), F16_E4_D4_C1 (3,309 cycles), F32_E5_D5_C2 (6,853 cycles) and F64_E4_D4_C4 (9,976 cycles) | `make test SEED=11` (play_load, play_load_f16, play_load_f32, play_load_f64_e4) |
| Model load beside strided playback at the latency of the interface specification, section 9.3 | no lost crossing | 0 playmiss at 99 cycles (F64_E16_D6_C4, load in 18,438 cycles) and 105 cycles (F16_E4_D4_C1, 2,283 cycles) | `make test SEED=11` (play_load_bound, play_load_bound_f16) |
| Loader reads outstanding beside playback | at most 2 | at most 2 in every playback run | `make test SEED=11` |
| Playback with a full-mode spy and a second load, backpressure on every channel | every word right, no lost crossing | 20,098 words, 0 playmiss, load in 24,763 cycles | `make test SEED=11` (all_at_once) |
| Score error against onnxruntime | at most 80 LSB per class | 10.1 LSB worst class, 1.2 to 1.6 LSB mean | `make test SEED=11` (ort_check on 20,000 crossings) |
| Error counters and INPUT_ERR and ORBIT_ERR at their counting cycle | every read exact | 15,165 counter reads, ERR_PARITY among them, and 23,782 IRQ_STATUS reads compared exactly in the 222 runs | `make test SEED=11` |
| Decision agreement | at least 99.5 % | 100 %, no disagreement | `make test SEED=11` |
| Swap between two models that disagree, crossings in flight in every stage | every word scored by the model of its own bank, the first crossing of the new orbit on the new bank | every word right at F64_E16_D6_C4, F16_E4_D4_C1, F32_E5_D5_C2 and F64_E16_D8_C4, and with every crossing valid, at each of the 14 or 15 crossings around the boundary a word that the other bank would score differently in each of 6 swaps | `make test SEED=11` (swap, swap_f16, swap_f32, swap_d8, swap_stages, swap_stages_f16, swap_stages_f32, swap_stages_d8) |
| Load of the shadow bank at full trigger rate with a full-mode spy | no word wrong or masked, no crossing lost | none, load in 7,500 cycles against 3,571 with no crossing in flight (F64_E16_D6_C4) and in 634 cycles against 579 (F16_E4_D4_C1) | `make test SEED=11` (shadow_load, shadow_load_f16) |
| LOAD one cycle after a swap, read latency 1 | no write into a bank a crossing in flight is tagged with | none (bound checker), wait of 41 cycles (F64_E16_D6_C4) and 37 cycles (F16_E4_D4_C1), first read in cycle s + 1 | `make test SEED=11` (load_after_swap, load_after_swap_f16) |
| Refusals, cancellations and one-cycle meetings of the bank control | every one at its cycle | every case of the interface specification, sections 12.5 and 12.6, that can occur | `make test SEED=11` (refusals_f16, refusal_cycles_f16, meetings_f16, reset_boundary, reset_boundary_f16, first_load_f16, reload_run_clear_f16, shadow_slverr_f16, play_swap_f16) |
| Random loads, aborts, swaps, RUN changes and resets at overlapping cycles | every word and every register outcome right, every kind of action in every run | 100 of 100 runs on the RTL of release 1.2 (50 seeds of bank_random at F64_E16_D6_C4, 974,541 words, and of bank_random_f16 at F16_E4_D4_C1, 946,702 words), all 23 kinds of action in every run | `make sweep SEEDS=1-50 SWEEP_RUNS='^bank_random(_f16)?$' SWEEP_BUILDS=own` |
| Parity failure of a flipped node word at every level, in several engines and slots of both banks | PERR in exactly the classes of the slot, only those trigger bits masked, every other class exact | every word right, each flip read by event crossings, and words with and without PERR in each round, at F64_E16_D6_C4, F16_E4_D4_C1, F32_E5_D5_C2 and F64_E16_D8_C4 (1,682, 1,383, 1,461 and 2,482 crossings) | `make test SEED=11` (parity_flip, parity_flip_f16, parity_flip_f32, parity_flip_d8) |
| Scrubbing of node rows that no event reads | found within one pass of the bank | every flip found in the first pass at the four builds above and at F64_E4_D4_C4 (DEPTH 4), with its capture | `make test SEED=11` (parity_scrub, parity_scrub_f16, parity_scrub_f32, parity_scrub_d8, parity_scrub_f64_e4) |
| Shadow bank, playback in the window, swaps in a pass, reset, injection, invalid banks and windows | every word and register read as the model gives | every case of the test plan, section 9.2, at F16_E4_D4_C1, and every meeting point of the interface specification, section 13.6, hit | `make test SEED=11` (parity_shadow_f16, parity_play_f16, parity_swap_pass_f16, parity_reset_f16, parity_inject_f16, parity_invalid_f16, parity_window_f16) |
| PERR in runs without a flip or an injection | never | never, in every other run of the list | `make test SEED=11` |
| Flips of the active bank under traffic | every word and register read as the model gives, a crossing in flight at the flip with either outcome in the class of the node | every word right, 51 and 50 flips with their restores at F64_E16_D6_C4 and F16_E4_D4_C1 (1,305 and 1,276 words), and seeds 1 to 10 of both | `make test SEED=11` (parity_live, parity_live_f16) |
| A PERR class at prescale, a scrub crossing beside a refused LOAD, a slot of a class at or above CLASSES | as the interface specification, sections 5.4, 13.1, 13.2 and 13.4, gives | every word and register read right at F16_E4_D4_C1 and F32_E5_D5_C2, and each case reached | `make test SEED=11` (parity_edge_prescale_f16, parity_edge_busy_f16, parity_edge_class_f32, parity_edge_class_f16) |
| Parity registers in the first cycle after reset and on both sides of each one-cycle edge, and the spy line of a scrub crossing | as the interface specification, sections 13.2 to 13.6, gives | every placed read right at F16_E4_D4_C1 (7 resets, edges of SCRUB_PASS, SCRUB_STEP, PARITY_INJECT and STATUS.PERRb, spy lines in full and scores mode) | `make test SEED=11` (parity_cycle_reset_f16, parity_cycle_alternation_f16, parity_cycle_pass_f16, parity_cycle_commit_f16, parity_cycle_load_f16, parity_cycle_spy_full_f16, parity_cycle_spy_scores_f16) |
| ERR_PARITY and ERR_STRAY past 65,535 | held at 65,535 until cleared | both read 65,535 for more than 1,000 further errors, 1 after a clear in the cycle after an increment and 0 after one in the cycle after that | `make test SEED=11` (saturate_f16) |
| Random flips, injections, scrub windows, loads, swaps and resets | every word and register outcome right, every kind of action in every run | 150 of 150 runs (50 seeds of parity_random at F64_E16_D6_C4, 1,102,023 words, and of parity_random and parity_random_f16 at F16_E4_D4_C1, 987,251 words each), every kind of action in every run, up to 53,666 crossings | `make sweep SEEDS=1-50 SWEEP_RUNS='^parity_random(_f16)?$' SWEEP_BUILDS='own F16_E4_D4_C1'` |
| Cells of parity per engine | about 120 | 88 more per engine in the whole build (1,803 for one engine), 129 more for the engine synthesized alone (1,691 to 1,820) | `make synth`, and the flow's synthesis of `ETN_UNIT=engine` |
| Line and branch coverage of the shipped RTL | at least 90 % each | lines 1,372 of 1,372 (100 %), branches 716 of 717 (99.9 %), one branch arm excluded (the swap cause TARGET, see Known issues) beyond constant functions; missed is one arm of the constant function err_offset of etn_regs, which Verilator instruments but folds into its constant calls; checkers apart 679 of 679 lines, 307 of 308 branches | `make coverage` |
| Cover points of the test plan | every point hit | 86 of 86 hit, the 15 of parity scrubbing among them | `make coverage` |
| Formal proofs | every proof passes | 34 of 34 pass: 22 unbounded (k-induction or PDR), 4 bounded spy-frame proofs (50 to 64 cycles), 8 cover tasks, 613 s in the CI run below | `make formal` |
| Planted faults | every row caught or proved equivalent | 56 rows (two retired): 51 caught, 3 proved equivalent (m01, m42, m46), 2 waived by argument (m10, m11); m62 of the parity draw survived its first run and is caught since the window run has windows of one BX | `make mutants` |
| CI run on a clean clone with an empty HOME, 8 cores | at most 30 minutes, at most 200 CPU-minutes | 757 s and 5,459 CPU-s (91 CPU-minutes) on commit 66e6b14, with no layout beside it | `bash .ci/run` |
| Standard cells outside RAM macros, default build | at most 60,000 | 59,212 (58,954 in release 1.2, 56,290 before parity scrubbing), 303 RAM macros | `make synth` |
| Worst setup slack at 400 MHz, slow corner | 0 ps or more | +377 ps before placement, no wire parasitics, 0 failing of 15,173 endpoints | `make synth` |
| Gate-level runs of F16_E4_D4_C1, synthesized netlist | every word right | 419 words of background, and 1,519 words across a model bank swap (90 of bank 0, 1,429 of bank 1), 0 failures | `make gate` |
| Reset from X, F16_E4_D4_C1 netlist in Icarus | every control output known | 1,190 checks passed in 82 cycles | `make gate` |
| Layout of the default build unit by unit, and of the whole binning unit | every unit routed, no DRC, no negative slack at WC and BC | 12 of 12 units pass on the RTL of this version with the minimum port delays that add up to zero across each boundary (Etna-BDT measured results, section 3.2). Worst slack +17.0 ps setup (event input, WC) and +6.6 ps hold (score reduction, BC). The whole binning unit passes over its eight lane blocks on the RTL of this version, WC setup +333.8 ps and hold +25.7 ps, BC setup +529.5 ps and hold +15.4 ps, 0 DRC (section 3.4) | `make pnr`, `make pnr-binning_hier` |
| Reset from X, routed unit netlists in Icarus | every control output at its reset value and known after reset | 10 of 10 units with a control output pass in 108 cycles each on their layouts of this version, and the whole binning unit over its lane blocks (200 checks); the binning lane and the engine have no reset or control output | `make gate-units`, `dv/gate/run_gate_units.py --netlist` for binning |

## Releases

| Release | Content |
|---|---|
| 1.1 | The RTL of commit 4c17e29 with two model banks, every unit and the whole binning unit laid out at the shipped size. |
| 1.2 | The RTL of commit ab82976: parity scrubbing of the node tables added to release 1.1, with the units it changed and the whole binning unit laid out again. |
| 1.3 | The RTL of commit 66e6b14: release 1.2 mended (the SLOTS check of the loader, the spy ring after SPY_FRAMES grows, playback requests for lines already taken, two bound checkers and the checkers that reached across a reset), with unit port minimum delays that add up to zero across each boundary, and every unit and the whole binning unit laid out again. The 20-cycle mode of the interface specification, section 14, is not in it (known issues). |

## Known issues

Each row gives an open item of this version and its reason.

| Open item | Reason |
|---|---|
| One engine with the parity checks, synthesized alone, grew by 129 cells against the plan's budget of about 120. | The check is an XOR tree with a one-bit registered result and the scrub control is shared, as planned. In the whole build (`make synth`) the engines grew by 88 cells each. |
| The parity proof assumes even parity in every node row but the one it watches, and the scrub path proof checks one engine with no table writes, both at FEATURES 16 and DEPTH 4 and 5 only. | The proofs close by k-induction at that size. The drain rule that keeps writes away from a bank in use is proved by the bank proof. |
| The bound checker of the fail bit (`a_fail_from_words`) takes each node word from the RAM read data of the slot's bank, picked by the bank bit of the level stage, and XORs it itself, so it still shares the RAM read with the design, that is its address and enable. At levels 0 to 2, whose two banks sit in one macro, that read data is the compared word itself. | The checker cannot read a table by an address of its own at its bind point. The scrub path proof checks the addresses of scrub crossings, and the top-level runs and the engine unit testbench check the values end to end. |
| Under traffic (parity_live), a crossing in flight at a flip or restore of a node of its bank is accepted with or without the change in the class that the node decides, so which of the two the design gives is not checked. | The specification gives the cycles in which a crossing reads its bank, 11 to T_SCORE, and not the cycle in which each level reads its node. Every other class and word is compared exactly, and ERR_PARITY, the capture and the PERR bits of STATUS and IRQ_STATUS must follow the PERR that each word shows. |
| ERR_PARITY is driven past 65,535 in one run only, saturate_f16 at F16_E4_D4_C1. It is read on its way up, at 65,535 and held there for at least 1,000 more failing crossings, then cleared in the cycle after an increment while saturated and in the cycle after that, and read again as it restarts. | A run needs 65,536 failing crossings after its last clear, so it is not repeated at the other builds. |
| The m01 proof takes about 2,600 s on a loaded machine, above the 1,800 s that `make formal` gives it when it is named there. | `make mutants` gives it 5,400 s, and it passes there. |
| CI has not been run on 2 cores. At 91 CPU-minutes it needs at least 46 minutes there, against the limit of 120. | On 2 cores formal still runs four proofs at once beside test and mutants. The m01 proof alone took 745 s of one core in the CI run on 8 cores and about 2,600 s on a loaded machine, and the four bounded spy-frame proofs (1,253 s together in the CI run) may come near the per-proof, per-build and per-run limits of 2,700 s, which were set on 8 cores. |
| The loader bound beside playback is checked loosely for loader reads that carry cut rows, and exactly for the reads after them. | The check counts a playback read only in cycles in which a loader read may go, and the specification does not give the phase of the lanes' cut reads, so the room of the cut queue is taken at its slowest. |
| The branch of the TARGET cause of a swap cancelled at its boundary is excluded from coverage. | The cause cannot be reached through the registers (interface specification, section 12.4), and the bank proof rules it out. |
| Of the counters of the register file, only ERR_STRAY is driven past 65,535 in `make test`, in saturate_f16 at F16_E4_D4_C1, with the same reads and clears as ERR_PARITY. Run alone from the instrumented build of `make test`, it reaches the line and branch arm of etn_regs where an error count saturates at its commit. The other ERR_* counters and SPY_SKIPPED are not driven to saturation. | Each counter needs a run of 65,536 errors of its own kind after its last clear. |
| The latency sequencer releases the word held in the slot of the due crossing without comparing the word's crossing tag with that crossing. | The held words moved into a register file that is read in phase 9, and no compare of the tag read from it was added. Constant latency is still proved by the latency proof, and the testbench checks the crossing id of every word. |
| The 64:1 bin select is timed inside one engine only, from the port budget of its bin inputs. | The bin banks, engine and binning are not laid out together. |
| A balanced clock tree of the whole block with an insertion delay near the SDC's 200 ps has not been shown. The earlier layout of the whole reduced build measured 304 to 752 ps. | The units are laid out alone, each with its own clock tree. |
| Timing of the whole design is checked before placement only, with no wire parasitics and no hold check, and paths between units are timed only through the port budgets of syn/constraint.sdc. Hold at a boundary is checked once, split at 150 ps after the virtual edge, so it holds in the assembled block only while the clock reaches every unit's clock pin at the same time. | The block is laid out unit by unit, with no layout of the whole. |
| Strided playback above 99 cycles of read latency loses crossings while a model load runs (2,747 of about 2,924 at 375 ns in play_load_strided), and so does a strided line split at 4 KB (625 of 1,366 at stride 0x537). | Both are rules for software in the interface specification, section 11.4, as is SPY_LINES of 2 or more in full capture. |
| The loader checker `a_abort_ends` is never checked in simulation. | It is written with the sequence operator `or`, which Verilator accepts and does not check. |
| One-cycle resets are run only in reset_one_cycle, with both banks valid, in a first load and in a shadow load. None meets a load waiting for its bank, a drain, a commit cycle or an activation. | bank_random and parity_random draw resets of 2 to 9 cycles. |
| The checks of a playback request withdrawn or shortened when its line is taken (`a_withdraw`, `a_show_untaken`, `a_withdraw_hidden`) run in simulation only. | Their induction needs the 2-bit debt never to wrap, which only a simulation checker asserts, and a PDR run gave no result in 900 s. |
| The playback model accepts a frame's park store from any cycle between the first read of the frame before and the frame's own first read, and any whole number of lines in a read. | The cycle p of the interface specification, section 11.2, is not seen at the pins, and the model does not check that a read holds as many lines as fit. |
| No proof checks the spy ring position when SPY_FRAMES changes. | The spy-frame proof holds SPY_FRAMES constant. The ring is checked in simulation by spy_ring, spy_ring_f16 and spy_scores. |
| The spy checker's tracker of written lines has 2^17 entries, so its range check allows up to 131,071 lines. | SPY_LINES reaches 65,535. A missing status record is caught by `a_frame_lines` and `a_idle_clean`. |
| The loader bound beside playback relies on the port's count of its own reads. | That a waiting loader read is always shown is argued in the interface specification, section 9.3, and is not proved. |
| The spy-frame property is proved by bounded model checking only (the first frame to 56 cycles, a second one-line and one two-line frame to 64 cycles), so truncated and skipped frames, back-pressure on a second frame and three-line frames are reached only by cover tasks or in simulation. | No unbounded proof was found, and a cover task first reaches truncation and a skipped frame at cycles 863 and 873, far beyond the proof depths. |
| The delivery of each word inside its window is asserted in simulation only, and the lane part of the tree-path proof runs at FEATURES 16 and 24 only. | The latency proof is cut at the input of the sequencer, and a proof of the whole top level did not finish in 20 minutes. |
| The 20-cycle mode of the interface specification, section 14, is specified but not built. The top has no tmux2 and tmux_odd inputs yet, STATUS bits 24 and 25 read 0, and the block runs the 10-cycle mode only. | The RTL of every unit that the mode changes, the reference model, the harness, the tools and their tests are in progress and have not passed their checks, so none of it is in this version. |
| A shorter word latency, such as a 20-cycle crossing mode, would break the spy writer. | It reads a line's descriptor in the cycle the line may be written, which is correct only because words arrive about 80 cycles after their features (a checker asserts the order). |
| ERR_PLAY and the PLAY_ERR bit of a read error are compared within a window (2 and 10 cycles), and LOAD_DONE and LOAD_ERR after each load and in abort_commit_f16, not in every IRQ_STATUS read. | The testbench does not yet model the cycles that the interface specification gives them (sections 9.1, 9.2 and 11.2). |
| The eighteen test lines that run fixed event files and images were not swept over seeds. | There the seed moves only the lock phase, the AXI4-Lite timing and idle-lane noise. |
| play_toggle cannot run at F16_E4_D4_C1. | It waits for 4 playback reads in flight, which needs the whole 32-line buffer at 8 lines a read. |
| long_random was swept over 50 seeds at F64_E16_D6_C4 and F16_E4_D4_C1 before it was made to run on until every kind of action has occurred, and since then it has run at seeds 11, 12 and 43 at F64_E16_D6_C4 only. | Seeds 12 and 43 had failed the sweep because no event error or no orbit fault was drawn in a run of 20,000 crossings. Every word of the sweep was right (Etna-BDT measured results, section 5.2). |
| The reset-from-X check of the unit netlists runs without delays. | No SDF is annotated in its Icarus runs. |
| `etn_engine` and `etn_bin_lane` are not checked from X. | Neither has a control output. |
| m10 and m11 are waived as equivalent by a written argument, which was read again against this loader. | The eqy run did not complete. |
| The proof of m42 joins its loader miter and the miters of the units that read the target bank by a written argument (dv/formal/m42.rst), not by one proof of the whole design. | Each part is proved unbounded at F16_E4_D4_C1 (the engine also at DEPTH 5), and the join relies on there being no combinational path back into the loader from its readers, which was read from the RTL. |
| Only small rate windows have been simulated, not the 40,000,000-word default. | The default window is 400,000,000 cycles. |
| A load with a MODEL_LINE of 16 bytes runs about 2.8 times slower than a contiguous one at 40 cycles of read latency. | Each line is read as a one-beat burst. |
