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

The spy and playback units are not built. The cases below are planned for
them and have no test yet.

=========================================== ==================================
Case                                        Expected
=========================================== ==================================
spy armed before the first orbit marker     first frame opens at the lock
                                            crossing, every frame holds the
                                            crossings its status claims
write stall of 80 crossings, full mode,     truncated frame with its true line
SPY_LINES 4, SPY_FRAMES 8                   count, next frames skipped and
                                            counted in SPY_SKIPPED, no hang
ring wrapping while parked                  store SPY_PARK rewritten, ring
                                            position advances, status right
write responses 400 ns late, SLVERR         error flagged on the frame that
                                            owns the burst
playback enable, disable with reads in      old lines drained, never played
flight, enable with a new base              as the new frame
playback at 400 ns latency, contiguous      no crossing lost
mode change in the middle of a frame        takes effect at the next frame
captured invalid crossing played back       evaluated as valid zero features
=========================================== ==================================
