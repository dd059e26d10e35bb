.. ============================================================================
.. test_plan.rst : Etna-BDT verification plan
.. ============================================================================

========================
Etna-BDT test plan
========================

1. Approach
===========

The block is checked against one transaction-level C++ reference model
(dv/model), written from the interface specification. The Verilator harness
(``etna_sim``) drives the stream, the orbit marker, an AXI4 memory model and
the AXI4-Lite port through include/etn_regs.h, and compares every trigger word
and its release cycle with the model. Bound checker modules carry the
assertions, and every simulation runs with assertions on, from random initial
state, on fixed seeds. The binning lane and the tree engine have testbenches of
their own, with expected values from independent implementations.

The Python tools train a model, pack its image, and compare the hardware
scores with onnxruntime.

2. Unit testbenches
===================

The unit testbenches are listed in the following table. ``make test`` runs
them through dv/unit/run_units.sh.

=============== ============================== ==================================
Testbench       Builds                         Expected values from
=============== ============================== ==================================
bin_lane        FEATURES 16, 40, 64            count of cuts below the feature
engine          (16,4) (32,5) (64,6) (64,8)    plain tree walk over the tables
=============== ============================== ==================================

The lane testbench also checks, for every cut k, that bin(x) <= k holds
exactly when x <= c[k], which is the tree path against the float comparison.

3. Top-level tests
==================

The top-level runs are listed in dv/tests/tests.txt and run by
dv/tests/run_tests.sh. The groups are given in the following table.

=================== ==========================================================
Group               Cases
=================== ==========================================================
event files         20,000-crossing background run, signal, injected errors,
                    every framing op, features equal to cuts
full scale          all leaves +32767 and -32768 saturate without wrapping
timebase            lock, phase-0 marker at an unexpected BX, off-phase
                    marker, missing marker, short orbit
registers           reset values, strobes, unmapped offsets, W1C and counter
                    clears against events, AW and W order, prescale 0, 1, N
loads               400 ns latency with backpressure, LOAD while RUN is set,
                    SLVERR and DECERR in mid-image, CRC, header, length and
                    parameter errors, ABORT, LOAD twice, line and stride
                    across 4 KB, reset in mid-load
parameter builds    F16_E4_D4_C1, F32_E5_D5_C2, F64_E4_D4_C4 (fills the
                    sequencer), F64_E16_D8_C4
=================== ==========================================================

Every run checks that every word leaves exactly 90 cycles after phase 0 of its
crossing and that one word is released per crossing.

4. Score check
==============

``make test`` runs tools/ort_check.py on the scores of the background run. It
fails when the score error exceeds 80 LSB in any class or the decision
agreement falls below 99.5 %, and it prints every disagreement.

5. Spy and playback
===================

The spy and playback have transaction-level models of their own, written from
the specification (dv/model/etn_spy_model and dv/model/etn_play_model). The
playback model watches the AR and R pins, decides which lines are buffered at
every crossing start, and feeds the reference model the replayed features. The
spy model watches the W and B pins, decides every admission from the buffer
occupancy, and gives the crossings each frame must hold. Every W beat is tied
to its burst and line, each finished frame is compared line by line with the
features and words of its crossings, and each status record field by field.
The runs are listed in the following table.

=================== ==========================================================
Run                 Case
=================== ==========================================================
spy_full            SPY_FRAMES 8 and SPY_PARK 3 set as the mission software
                    does, full mode, several rings, responses at 400 ns
spy_orbit           full mode with an orbit of 47 crossings, so the ORBIT
                    field of the status records changes between frames
spy_scores          scores mode, SPY_LINES not a multiple of 16, stride
                    across 4 KB
spy_park_wrap       park mode held over more than two ring wraps
spy_before_lock     spy armed before the first orbit marker
spy_stall           writes stalled for 80 crossings: truncated frame with its
                    true line count, skipped frames, SPY_ERR, recovery
spy_bresp           responses 400 ns late with SLVERR and DECERR, on a line
                    burst, on the second burst of a split line and on a
                    status write
spy_mode_change     mode, park and enable changed inside a frame
spy_reset           reset with writes outstanding, access and re-arm in the
                    first cycle after reset
spy_full_rate       full mode at 9 of 10 beats per crossing, responses at
                    400 ns, no backpressure, 15 rings
play_contig         contiguous frames at 400 ns over several rings
play_strided        strided frames at 375 ns
play_slow           read latency above the cover: playmiss, ERR_PLAY,
                    PLAY_ERR, no hang
play_toggle         disable with reads in flight, enable with a new base
play_rerr           SLVERR on one playback read
play_park           park mode over a ring wrap
play_invalid        stored all-zero features replay as a valid event
play_load           model load sharing the 16 reads with playback
play_reset          reset with reads outstanding, access in the first cycle
play_spy            spy frames while playback is the source (scores mode),
                    and a full-mode frame played back as a round trip
all_at_once         playback at 400 ns, spy, a second load, backpressure on
                    every channel and register traffic, 20,000 crossings
long_random         random event errors, marker faults, loads, aborts, spy
                    and playback changes and resets on a fixed seed
=================== ==========================================================

Spy runs also run on F16_E4_D4_C1 and F64_E16_D8_C4, and playback runs on
F16_E4_D4_C1 and F32_E5_D5_C2. The model self-tests (dv/model/test_ref_model
and dv/model/test_spy_model) run with the unit testbenches.
