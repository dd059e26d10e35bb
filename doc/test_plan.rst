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
                    clears against events, AW and W order, reads in the
                    write cycle and in the BVALID cycle of a write,
                    every register read back after resets of 1 to 9
                    cycles at every phase under error traffic
                    (reset_short_f16), prescale 0, 1,
                    N, rate windows with the class 0 threshold of the
                    model at -131072, so that every unmasked valid
                    crossing is a class 0 candidate, every counter read
                    from the first cycle after a reset
loads               400 ns latency with backpressure, LOAD while RUN is set,
                    SLVERR and DECERR in mid-image, CRC, header, length and
                    parameter errors, ABORT, LOAD twice, line and stride
                    across 4 KB, reset in mid-load, a write and two orbit
                    markers lost to a one-cycle reset
parameter builds    F16_E4_D4_C1, F32_E5_D5_C2, F64_E4_D4_C4 (fills the
                    sequencer), F64_E16_D8_C4
=================== ==========================================================

Every run checks that every word leaves exactly 90 cycles after phase 0 of its
crossing and that one word is released per crossing.

The AXI4-Lite port registers every write, and the event input registers the
orbit marker (interface specification, sections 10.1 and 3.2). The harness
therefore gives a write to its register mirror and to the reference model in
the write cycle, one cycle after the AW and W handshakes, and gives the model
the orbit pin one cycle late, in its marker cycle. The two delays are the
constants kWriteDelay and kMarkerDelay of dv/tb/bench.h, so the model and
every expected cycle count from the write cycle and the marker cycle as the
specification does. A write is lost when its write cycle falls in reset, and
so is a marker whose pin or marker cycle does (interface specification,
section 3.1). reset_mid checks both with a one-cycle reset in cycle h + 1
after an ORBIT_LEN write handshaken in cycle h, with the orbit pin high in h
and in h + 1. ORBIT_LEN must read its reset value after the reset, and
STATUS.LOCKED and BX_STATUS must read zero and no word may be released for
the next 200 cycles. A harness built to apply the write, or either marker,
in the first cycle after the reset instead fails the run. The AXI4-Lite
driver requires
BVALID exactly two cycles after the handshake cycle, and the stream driver
puts each marker on the pin one cycle before the phase at which the timebase
must take it.

The ERR counters and the INPUT_ERR and ORBIT_ERR bits of IRQ_STATUS are
mirrored from the cycle in which the model decides each error. In every run a
read accepted in cycle r is compared exactly with the errors decided up to
cycle r - 2 since the last clear, and a clear or W1C written in cycle c
removes the errors decided up to cycle c - 2, as section 10.2 gives. The regs
runs enable both bits on the irq pin and check the pin in every cycle of
their error traffic, read ERR_MISSING at every phase while every crossing is
missing, and clear it and INPUT_ERR at every phase. Each run prints the
number of counter reads compared in this way and how many of them fell within
two cycles of a decision. ERR_PLAY is left out of the compare in the two
cycles after a playmiss crossing, because the harness does not model the
counting cycle that section 11.2 gives it.

The register mirror of the harness applies WSTRB through the strobe rules of
the reference model (``etn::write_register``), which the model self-test
checks for every strobe value and every kind of register bit. The directed
runs of the register port and the loader are given in the following table.

=================== ==========================================================
Run                 Case
=================== ==========================================================
regs_strobe_f16     Every WSTRB value on every RW register (CTRL with SPY_EN
                    and PLAY_EN clear), on every read-only register and on
                    unmapped offsets. LOAD and ABORT with lane 0 low, which
                    must do nothing, and on lane 0 alone with ones in the
                    other lanes. IRQ_STATUS W1C lane by lane for LOAD_DONE,
                    LOAD_ERR, INPUT_ERR and ORBIT_ERR. Each ERR counter
                    cleared in two rounds, so that every strobe value clears
                    one, and SPY_SKIPPED cleared with WSTRB 0. PRESCALE0 and
                    RATE_WINDOW written with WSTRB 0, and PRESCALE1 and
                    RATE_WINDOW with some lanes low, under traffic. Every
                    register is read and compared with the mirror after
                    every strobed write.
abort_commit_f16    The trailer beat is held and presented in a chosen cycle
                    t, and ABORT is written in each cycle from t - 2 to
                    t + 4. For ABORT in t + 1 or later, STATUS or
                    IRQ_STATUS is read twice, two cycles apart, around the
                    cycle in which the outcome must first read. SLVERR and
                    CRC errors on the trailer beat are combined with ABORT
                    in cycles t, t + 1 and t + 2, and DECERR in t + 1 and
                    t + 2. The run checks the cause, MODEL_OK, LOAD_DONE and
                    LOAD_ERR, MODEL_CRC after an ABORT in t + 1 or t + 2,
                    the irq rise 3 cycles after the trailer of each commit
                    and no irq for an aborted load, and words with MODEL and
                    trigger bits clear until the next commit, whose tables
                    are then used.
reset_counters      Every counter is moved by traffic: each input error,
                    an off-phase and a missing marker with ORBIT_LEN 40,
                    rate windows of 20 words with every class threshold at
                    -131072 and PRESCALEc at c + 2, spy frames skipped while
                    the write channels stall, and a playback line lost to a
                    read error after two playback frames. Every counter is
                    read and must be non-zero in the model. One crossing of
                    each input error follows, the last an extra event with
                    a marker at phase 9, and reset is asserted in the next
                    cycle for 3 cycles with events on the pins. The 18
                    reads of ERR_SHORT to ERR_PLAY, SPY_SKIPPED, RATE_SEQ,
                    RATE_COUNT0 to 3, ORBIT_COUNT, SPY_FRAME, PLAY_FRAME and
                    BX_STATUS are issued back to back from the first cycle
                    after the reset, which must accept the first of them,
                    and each must read 0 exactly. The timebase locks again
                    12 crossings after the reset, the traffic is repeated
                    with PRESCALEc left at 1, and every counter is read and
                    compared with the model again. The run is listed at
                    F64_E16_D6_C4 and, as reset_counters_f16, at
                    F16_E4_D4_C1.
=================== ==========================================================

regs_strobe_f16 and abort_commit_f16 use the reduced build, because the
register map, the strobe rules and the loader commit do not depend on the
build parameters. The write cycle
of the ABORT is placed from the acceptance lag of a write on the idle port,
measured at the start of the run, and a case whose trailer beat or ABORT does
not land in the planned cycle fails as not exercised. The other load runs accept a
commit 1 to 4 cycles after the trailer beat, and only abort_commit_f16 holds
the block to the exact cycle.

The prescale counts cannot be read. reset_counters leaves PRESCALEc at its
reset value of 1 after the reset, so a count kept over the reset shows as a
missing trigger bit in the words compared with the model. The run was checked
for sensitivity by building it with the model and the register mirror keeping
their counts, frame numbers and timebase over the reset, which failed every
read after the reset that had a non-zero count before it, and with the model
keeping its prescale counts, which failed on the trigger bits.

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

===================== ==========================================================
Run                   Case
===================== ==========================================================
spy_full              SPY_FRAMES 8 and SPY_PARK 3 set as the mission software
                      does, full mode, several rings, responses at 400 ns
spy_orbit             full mode with an orbit of 47 crossings, so the ORBIT
                      field of the status records changes between frames
spy_scores            scores mode, SPY_LINES not a multiple of 16, stride
                      across 4 KB
spy_park_wrap         park mode held over more than two ring wraps
spy_before_lock       spy armed before the first orbit marker
spy_stall             writes stalled for 80 crossings: truncated frame with its
                      true line count, skipped frames, SPY_ERR, recovery
spy_bresp             responses 400 ns late with SLVERR and DECERR, on a line
                      burst, on the second burst of a split line and on a
                      status write
spy_mode_change       mode, park and enable changed inside a frame
spy_reset             reset with writes outstanding, access and re-arm in the
                      first cycle after reset
spy_full_rate         full mode at 9 of 10 beats per crossing, responses at
                      400 ns, no backpressure, 15 rings
spy_wfirst            spy_full_rate with AWREADY held until write data of the
                      burst is presented, so W leads AW
spy_afirst            spy_full_rate with WREADY held until the AW of the burst
                      is accepted
spy_wlast             spy_full_rate with AWREADY held until the last W beat of
                      the burst is accepted
spy_lines1            one-line frames in full mode, above the write budget:
                      skipped frames and SPY_SKIPPED as the model decides
spy_irq               each spy interrupt enabled alone and then all three, irq
                      compared in every cycle, bits cleared by the service,
                      SLVERR on a line and on a status write
spy_ring              two-line frames with SPY_FRAMES written in cycle 11 of a
                      frame's first crossing or earlier: grown from 1 to 4, 2
                      to 32 and 1 to 2 right after a wrap, shrunk below and
                      above the next position, each store also worked out from
                      the rule of section 11.1
spy_ring_f16          spy_ring at F16_E4_D4_C1
spy_backlog           scores mode with SPY_LINES 2 and write responses 400
                      cycles late, so 256 one-beat lines wait in the buffer:
                      truncated and skipped frames as the model decides, no
                      checker fires
spy_backlog_f16       spy_backlog at F16_E4_D4_C1
play_contig           contiguous frames at 400 ns over several rings
play_strided          strided frames at 375 ns
play_slow             read latency above the cover: playmiss, ERR_PLAY,
                      PLAY_ERR, no hang
play_toggle           disable with reads in flight, enable with a new base
play_rerr             SLVERR on one playback read
play_park             park mode over a ring wrap
play_invalid          stored all-zero features replay as a valid event
play_load             model load during contiguous playback at 400 ns: no
                      playmiss in the run, load time printed, at most 15
                      playback reads while a loader read waits
play_load_strided     model load during strided playback at 375 ns, outside the
                      rule of section 11.4: the load commits, load time and
                      playmiss count printed, then a load with playback
                      disabled while both wait for reads
play_load_bound       play_load_strided at 99 cycles of read latency, the limit
                      that section 9.3 derives at FEATURES 64: no playmiss in
                      the run, load time printed
play_load_enable      playback enabled while the loader holds all 16 reads
play_load_f16         play_load at F16_E4_D4_C1, where the margin of playback
                      is smallest (84 cycles)
play_load_f32         play_load at F32_E5_D5_C2, four lines per read
play_load_f64_e4      play_load at F64_E4_D4_C4
play_load_bound_f16   play_load_bound at F16_E4_D4_C1 at its own limit of 105
                      cycles
play_taken            strided playback far behind at 300 cycles of read
                      latency, then a load beside it with ARREADY low in half
                      of the cycles: no playback read for a line already taken
                      (see below), every word and the playmiss count as the
                      model gives
play_taken_f16        play_taken at F16_E4_D4_C1 at 250 cycles
play_taken_contig     contiguous playback far behind at 400 cycles of read
                      latency, then a load beside it with ARREADY low in 80 %
                      of the cycles up to the disable: a request whose first
                      line is taken while it waits is shown for the rest of
                      its lines only, and the run fails when it saw none (see
                      below), no playback read for a line already taken,
                      every word and the playmiss count as the model gives
play_taken_contig_f16 play_taken_contig at F16_E4_D4_C1 at 450 cycles, eight
                      lines per read, over 3,000 crossings
play_strided_split    strided frames at 375 ns with stride 0x537, some lines
                      split at 4 KB: playmiss and ERR_PLAY as the model gives
play_irq              each playback interrupt enabled alone and then all three,
                      irq compared in every cycle, read errors for PLAY_ERR,
                      crossing events set in cycle 1 exactly (section 11.2)
play_reset            reset with reads outstanding, access in the first cycle
play_spy              spy frames while playback is the source (scores mode),
                      and a full-mode frame played back as a round trip, with
                      three short events forced into the captured frame
all_at_once           playback at 400 ns, spy, a second load, backpressure on
                      every channel and register traffic, 20,000 crossings, no
                      playmiss, load time printed
long_random           random event errors, marker faults, loads, aborts, spy
                      and playback changes and resets, 20,000 crossings and on
                      to at most 60,000 until each of the seven kinds has
                      occurred, failing if one has not
===================== ==========================================================

The memory model of the testbench takes a ready policy for each write channel
(``--awready random|wvalid|wlast`` and ``--wready random|aw``). It pairs W
beats that lead their AW with the AWs in order, checks WLAST on beat
AWLEN + 1, and stops the run when a request waits 2,000 cycles for the other
channel. The irq runs compare the pin in every cycle with the enabled bits of
IRQ_STATUS, and skip a cycle only while an event or clear of an enabled bit
may still land. PLAY_START, PLAY_DONE and the PLAY_ERR of a playmiss crossing
are mirrored at their exact set cycle, so only read errors leave PLAY_ERR
unsettled, for up to 10 cycles or until the next clear when a clear falls
inside that window. The harness does not model the set cycle of a read error
that section 11.2 gives.

Every playback run also checks the reads of lines already taken (section
11.2). A playback read first shown on the pins after cycle 0 of the take of a
line that starts in it fails the run, and one first shown in cycle 0 or
earlier is accepted. The bound is kPlayTakenShown in
dv/model/etn_play_model.h. The second burst of a line split at 4 KB belongs
to a read issued with the first, so only lines that start in a burst are
checked. A read of contiguous lines whose first line is taken while the
request waits unshown is shown for the rest of its lines. The model counts a
read as such when it starts one line past a taken line that it leaves out,
and its length is that of a read starting at the taken line less one line
and differs from that of a read starting at its own first line. A read
shortened at the end of a frame is therefore not counted. play_taken_contig
fails when the count is zero. When a whole frame is taken before any of its
reads, the model lets the next read start in the frame after it, at its ring
position or a park store of the same window.

Every playback run also checks the loader bound of section 9.3. A loader AR
whose request was put on the pins after the enable, while PLAY_EN is set,
must find at most 2 loader reads outstanding, itself included, as counted by
the memory model, which retires a read at RLAST and so never counts more
than the port. The play_load runs print the largest such count beside the
load time.

The play_load runs and all_at_once also check the bound of 15 playback
reads. A playback AR is counted against the next loader read only in a cycle
in which that read may go: fewer than 2 loader reads hold their places at the
port (from the AR handshake to the cycle after RLAST), and, for a read with
cut rows, the cut queue of section 12.2 surely has room for all of them. The
room is worked out from the image words of the loader reads issued and the
drain rule taken at its slowest. A cut row whose beat is at the pins in cycle
c is written by cycle max(c + 1, W) + 10, where W is the write of the row
10 - BEATS places ahead of it, its room shows at the pins two cycles later,
and no row counts as written while the timebase is unlocked. The count is
made when the loader read is issued, and the run fails above 15. Counting at
the pins between two loader ARs no longer measures the bound, because the
reads that pass while the places or the cut queue hold the loader read are
not bounded. The runs print the largest count, the number of loader reads
that waited for a playback read, and the playback reads left out for places
and for the cut queue. The slow drain leaves out the reads of about one
crossing before each read with cut rows, so the count is exact only for the
reads after the cut rows. At seed 11 play_load_strided reaches 15.

Spy runs also run on F16_E4_D4_C1 and F64_E16_D8_C4, and playback runs on
F16_E4_D4_C1, F32_E5_D5_C2 and F64_E4_D4_C4. The model self-tests (dv/model/test_ref_model
and dv/model/test_spy_model) run with the unit testbenches.

6. Formal proofs
================

``make formal`` runs dv/formal/run_formal.sh, which runs every SymbiYosys
proof of the project with four solver runs at a time and gives each proof
2700 s, because CI runs it beside the simulation targets. The script prints
one line per proof with its depth, result and run time, and it fails when a
proof fails, is undecided, runs out of time or leaves a log that cannot be
read. The equivalence proof of planted fault m01 (dv/formal/m01.rst) is run by
``make mutants`` as the check of its row, and by run_formal.sh only when it is
named. The equivalence proofs of planted faults m42 (dv/formal/m42.rst, the
reset value of the loader's target bank) and m46 (dv/formal/run_m46.sh) are
run by ``make mutants`` only.

The proofs are listed in the following table. Depths are solver steps. The
latency and playback proofs run with ``multiclock on`` because of the clock
gates, so one core cycle is two steps there, and the other proofs take one
step a cycle. A cover task passes when every cover point is reached within
its depth.

======================== ======================== =============== ====================== ====== ========
Proof                    Size                     Engine          Depth                  Result Time (s)
======================== ======================== =============== ====================== ====== ========
latency seq_e4_d4        ENGINES 4, DEPTH 4       smtbmc yices    unbounded, induction 8 PASS   5
latency seq_e5_d5        ENGINES 5, DEPTH 5       smtbmc yices    unbounded, induction 8 PASS   6
latency seq_e8_d4        ENGINES 8, DEPTH 4       smtbmc yices    unbounded, induction 8 PASS   8
latency seq_e16_d6       ENGINES 16, DEPTH 6      smtbmc yices    unbounded, induction 8 PASS   6
latency seq_e16_d8       ENGINES 16, DEPTH 8      smtbmc yices    unbounded, induction 8 PASS   5
latency reach_e4_d4      ENGINES 4, DEPTH 4       smtbmc yices    cover, 120             PASS   157
tree_path lane_f16       FEATURES 16              smtbmc yices    unbounded, induction 9 PASS   66
tree_path lane_f24       FEATURES 24              smtbmc yices    unbounded, induction 9 PASS   129
tree_path level_f16      FEATURES 16              smtbmc yices    unbounded, induction 3 PASS   8
tree_path level_f64      FEATURES 64              smtbmc yices    unbounded, induction 3 PASS   56
tree_path lemma          127 cuts                 smtbmc bitwuzla unbounded, induction 2 PASS   9
axi_port held            port alone               abc pdr         unbounded, pdr         PASS   76
axi_port route           port alone               abc pdr         unbounded, pdr         PASS   22
axi_port count           port alone               smtbmc yices    unbounded, induction 6 PASS   23
axi_port burst           port alone               smtbmc yices    unbounded, induction 6 PASS   77
axi_port reach           port alone               smtbmc yices    cover, 40              PASS   61
play_buffer handover_f16 FEATURES 16              abc pdr         unbounded, pdr         PASS   27
play_buffer account_f16  FEATURES 16              smtbmc yices    unbounded, induction 8 PASS   12
play_buffer reach_f16    FEATURES 16              smtbmc yices    cover, 160             PASS   230
spy_frame frame_f16      FEATURES 16              abc bmc3        bounded, 56            PASS   263
spy_frame deep_l1_f16    FEATURES 16, SPY_LINES 1 abc bmc3        bounded, 64            PASS   619
spy_frame deep_l2_f16    FEATURES 16, SPY_LINES 2 abc bmc3        bounded, 64            PASS   635
spy_frame held_f16       FEATURES 16              abc bmc3        bounded, 50            PASS   165
spy_frame reach_f16      FEATURES 16              smtbmc yices    cover, 56              PASS   126
spy_frame wrap_f16       FEATURES 16              btor btormc     cover, 86              PASS   7
spy_frame full_f16       FEATURES 16              btor btormc     cover, 876             PASS   630
======================== ======================== =============== ====================== ====== ========

The run times were measured by dv/formal/run_formal.sh on a shared eight-core
machine under load, task by task, so they vary from run to run. The result of
the whole target on the shipped tree is given in the README with the command
that measured it.

6.1 Constant latency
--------------------

The latency proof is cut at the input of etn_latency_seq. The sequencer is
read with its bound checker etn_latency_seq_sva, and FORMAL defined gives the
checker its rules for the timebase and the words. The timebase follows
etn_event_in. It reads unlocked, phase 0 and crossing 0 from the cycle after a
reset cycle until lock, lock may come at any phase and crossing, and then the
phase counts 0 to 9 and the crossing number steps at phase 0. Words may
arrive in any pattern, each at phase t_word mod 10 with the tag xseq minus
t_word div 10. Reset is free after the first cycle.

Under these rules three properties are proved without bound. The word valid
is high exactly at phase 0 of the crossing that lies 9 crossings after the
tag of a word that arrived since the last reset (``f_release_schedule``), its
tag is xseq minus 9 (``f_release_tag``), and the rate counter strobe equals
the word valid (``f_rate_mirror``). A word of crossing n therefore leaves 90
cycles after phase 0 of crossing n, and no other word leaves. The model
tables do not enter the sequencer. The held words are read from
dv/formal/etn_ram_1r1w_words.sv in place of the register-file RAM, and the
induction closes with the stage invariants of
dv/formal/etn_latency_seq_proof.sv, which include the tag of the RAM word of
every valid stage. The five sizes give arrival
phases 8, 0, 9, 2 and 4, which take both forms of the release read, and the
reach task shows a release after 89 steps.

The input side of the cut is asserted in simulation only. ``a_input_slot``
and ``a_input_fresh`` in etn_latency_seq_sva check that the decision delivers
each word in that window with a fresh tag, and the testbench checks every
release cycle against the reference model. ``a_release_schedule`` is the
concurrent form of ``f_release_schedule``. A proof of the whole top level at
F16_E4_D4_C1 with abc pdr did not finish in 20 minutes and is not part of
``make formal``.

6.2 Tree path
-------------

The tree path proof has three parts. In the lane part, etn_ram_sp is replaced
by dv/formal/etn_ram_sp_table.sv, whose cut rows are taken from a free table
of 127 cuts for each beat by the cut row rule of the interface
specification. For any table, any feature, any beat and free reads of the
other beats, the bin b of a tracked beat has c[b-1] < x <= c[b], where the
left bound is dropped for bin 0 and the right bound for bin 127. No sorted
order is assumed for this part.

The lemma part reads no design unit. For a list whose neighbours never
decrease, a bin with that bracket satisfies bin <= k exactly when
x <= c[k], for every k from 0 to 126. Padding with 32767 and distinct cuts
are special cases of the list. The level part proves for etn_tree_level with
etn_bin_select, any node and any bins, that the branch goes left exactly when
the selected bin is at most the node cut or the feature index is at or above
FEATURES. A node cut of 127 always goes left.

Together the parts give, for any sorted table, the branch of
``feature <= cut``, with a feature equal to its cut going left. The table
write path, the RAM wrapper and its macro models, the bank between lane and
level, and the path address of levels below the root are not in the proof.
The lane and engine testbenches and the top-level runs cover them. The bound
checker of the lane carries the tie rule as ``a_tie_left`` at every step. The
bracket and the lemma need the whole cut table, which no bound checker sees,
so in simulation they rest on the lane testbench.

6.3 AXI4 port
-------------

The port proofs read etn_axi_port alone with its bound checker. The sources
are free but hold a request once the pins have shown it, the spy sends W only
after its own AW, keeps at most 3 bursts ahead and 32 outstanding, and the
subordinate answers only IDs with reads outstanding and sends B only after
both the AW and the WLAST of the burst. Under these rules it is proved without
bound that AR, AW and W hold valid and payload until ready, that the accepted
AR belongs to the source it was granted to, that every R beat reaches the
source of its ID in the next cycle and no other, and the same for B, that at
most 16 reads and 32 write bursts are outstanding, and that WLAST falls on
beat AWLEN + 1 with W leading or following its AW. The reach task shows W
ahead of its AW, 16 reads outstanding and 32 writes outstanding.

6.4 Playback buffer
-------------------

The playback proofs read etn_playback at FEATURES 16. The memory side only
bounds totals (never more beats than requested, 1 to 16 beats a read, the
last beat closes the last read). It is proved without bound that reserved
lines never exceed 32, that buffered plus owed lines never exceed reserved
lines, that reserved less buffered lines equals the lines in flight, that a
handed line carries BEATS beats in its beat window, and that playmiss is set
exactly when a take finds no usable line, so every line taken is handed over
or counted as playmiss once. Which line's data is handed over is not proved,
and ``a_debt_bound`` is checked in simulation only.

6.5 Spy frames
--------------

The spy-frame proofs read etn_spy at FEATURES 16 with SPY_LINES 1 to 3,
SPY_FRAMES 1 or 2, SPY_PARK 0 or 1, addresses inside one 4 KB page, words
released 4 to 9 crossings after admission and write responses only for
outstanding bursts. The frame property (a finished frame holds exactly the
crossings of its status record, with consecutive crossing numbers and a line
count equal to the lines written) is proved by bounded model checking only:
to 56 cycles with free settings and handshakes, which covers the first frame,
and to 64 cycles for a second one-line frame with ready held high and for one
two-line frame with free handshakes. No unbounded proof was found. Truncation
and a skipped frame are reached by the cover task full_f16 at cycles 863 and
873, far beyond the proof depths, so the property is not proved on a
truncated or skipped frame, on a second frame under back-pressure or on a
three-line frame. The top-level spy runs check every frame against the spy
model in simulation.

6.6 Node parity and scrub paths
-------------------------------

The parity proof (dv/formal/parity.sby) reads etn_model_loader writing one
etn_engine, with free register fields, bank state and read beats. The node
tables are replaced by dv/formal/etn_ram_1r1w_watch.sv and
dv/formal/etn_ram_sp_watch.sv, which store only a watched row of one level in
both banks, chosen freely at the start, and return a free word of even parity
for every other read. The leaf tables return free words. Slot starts are
free and the level stages follow them as in etn_bin_bank, with free bins and
free forced branches, so every path is taken. No table read meets a write of
its bank in the same cycle, as the drain rule gives.

Under these rules it is proved without bound that ``csr.inject_take`` is high
exactly in the write cycle of a LOAD that is neither ignored nor refused
(``f_take``), that every engine field of a node row on the write bus holds the
13 image bits, zeros above bit 13 and odd parity exactly in the PARITY_INJECT
lanes of the injected image word (``f_bus_parity``, ``f_bus_bits``), and that
the engine's ``fail`` of a slot is set exactly when the slot read the watched
row and the last write of that row was injected (``f_slot_fail``). A row
written without injection therefore never reads back as a failure, and an
injected lane always does. The harness counts the image word from the row
position on the bus, not from the loader's own count.

The scrub path proof (dv/formal/scrub_path.sby) reads etn_bin_bank driving
etn_engine, with tables that return free words and no table write. The
harness writes the beats of each crossing into the three bin banks in turn at
the phases binning uses, with free bins, tag, model bank, scrub flag and step,
and any crossing may be left out. For every crossing with the scrub flag set
it is proved without bound that in each slot s, level l reads the crossing's
model bank at slot s and node j, where step bits 0 to l - 1 spell j with bit 0
as its top bit (``f_scrub_node``), and that the leaf read is leaf j of all
DEPTH step bits (``f_scrub_leaf``). That leaf is the DEPTH-bit reverse of the
step as a number. The reach task shows the leaf read of slot 9 of a scrub
crossing whose step bits are all set, in step 66.

The proofs are listed in the following table. Both files run with
``multiclock on`` because of the clock gates, so one cycle is two steps, and
run_formal.sh gives each proof 600 s (FORMAL_PARITY_TIMEOUT). The parity
proof watches the last engine, which at ENGINES 9 is the first lane of the
second group. At DEPTH 5 level 4 sits in the one-port RAMs.

======================= =============================== ============ ======================= ====== ========
Proof                   Size                            Engine       Depth                   Result Time (s)
======================= =============================== ============ ======================= ====== ========
parity e4_d4            FEATURES 16, ENGINES 4, DEPTH 4 smtbmc yices unbounded, induction 16 PASS   67
parity e9_d5            FEATURES 16, ENGINES 9, DEPTH 5 smtbmc yices unbounded, induction 16 PASS   89
scrub_path path_f16_d4  FEATURES 16, DEPTH 4            smtbmc yices unbounded, induction 16 PASS   59
scrub_path path_f16_d5  FEATURES 16, DEPTH 5            smtbmc yices unbounded, induction 16 PASS   64
scrub_path reach_f16_d4 FEATURES 16, DEPTH 4            smtbmc yices cover, 80               PASS   35
======================= =============================== ============ ======================= ====== ========

The times were measured by run_formal.sh with the five proofs alone, four at
a time. The induction closes with helpers that name signals inside the
units: the watched word in its table against the word written, the loader's
injection count and row layout against the harness's own, and the bin bank
state against the recorded writes. A renamed signal therefore stops the proof
rather than passing it.

Each property was shown to fail once. With PARITY_BREAK defined for
read_slang, the watched tables flip bit 0 of every word outside the watched
row, and parity e4_d4 fails ``f_slot_fail`` in step 14 of its base case. With
SCRUB_BREAK defined, the harness spells the node with bit 0 last, and
path_f16_d4 run as a bounded check to 52 steps fails ``f_scrub_node`` at level
2 in step 44. Neither define is set in the proof files.

The concurrent forms run in simulation are ``a_inject_take``,
``a_node_field`` and ``a_node_parity`` in etn_model_loader_sva and
``a_fail_from_words`` in etn_engine_sva for the parity proof, and
``a_force_first`` and ``a_force_held`` in etn_bin_bank_sva with
``a_scrub_row`` and ``a_scrub_leaf`` in etn_engine_sva for the scrub path
proof. No bound checker asserts that a table returns the word written into
it, which the proof takes from its own tables.

``a_fail_from_words`` computes the expected fail bit of each slot as the OR
over the levels of the XOR of the node RAM read data of the slot's bank. The
bank is picked by the bank bit of the level stage from the bin banks, not by
the level's own bank select, and the level's parity tree and fail registers
are not used. The checker still shares the RAM read itself with the design,
that is its address and enable, and at the levels whose two banks sit in one
macro (levels 0 to 2) the read data is the compared word itself.

The proofs leave these cases open:

* A slot that reads two rows of odd parity, because every row but the watched
  one is even. ``a_fail_from_words`` checks the OR over the levels in
  simulation.
* A trace to a written watched row. Its first write follows the cut rows (257
  words at FEATURES 16), beyond any cover depth, so the clean and injected
  read-backs rest on the induction, and the PARITY_BREAK trace reaches the
  fail port through the other rows.
* Table writes during a scrub crossing, which the drain rule excludes
  (``f_write_owner`` of the bank proof), engines other than the one watched,
  and builds above FEATURES 16 and DEPTH 5.

7. Coverage
===========

7.1 Measurement
---------------

``make coverage`` builds every configuration of dv/tests/tests.txt and the
unit testbenches again with Verilator line and cover-property counting
(``--coverage-line --coverage-user``), in $(BUILD)/coverage, so the builds of
``make test`` stay uninstrumented. It runs the whole list and the unit
testbenches with the arguments and seed of ``make test``, merges the data
files with verilator_coverage and reports with dv/coverage/report.py. The
instrumented builds also carry the cover modules of dv/cover, listed in
dv/cover/etn_cover.f and bound into the units they observe.

The target fails when any of these holds:

* a run or a unit testbench fails, other than a run flagged known,
* a run or a unit testbench leaves no data file, or the merge fails,
* a line of the data, of the exclusion list or of a cover module cannot be
  parsed,
* the shipped RTL is below 90 % of its lines or of its branches,
* a cover point is missed, or has no data, and is not excluded,
* a cover point of the table of section 7.3 is in no cover module or in
  another module than the table gives, or a cover module holds a point that
  the table does not list,
* an exclusion matches no point.

7.2 Counting
------------

The shipped RTL is the file list rtl/etn_top.f. The bound checkers of
rtl/etn_sva.f are reported apart and are not part of the target, and the
cover modules and RAM macro models are not reported. The interfaces, the
package and the top level hold no procedural code and carry no points.

Verilator 5.052 gives every block a line point with the source lines it
spans. The arms of an if with an else, each elsif, and each case item are
line points of their own. An if without an else has two branch points, the
written arm and the missing else, and every ``?:`` has two branch points.
A continuous assignment carries no point unless it holds a ``?:``. The
report counts from these points as given in the following table. Points are
summed over instances, parameter sets and runs.

========== =================================================================
Figure     Counted
========== =================================================================
lines      every source line named by a line or branch point, hit when any
           of those points is hit
branches   every arm of every decision: the if and else arms of every if,
           the else included where it is not written, every elsif, every
           case item and default, and both arms of every ``?:``
========== =================================================================

``verilator_coverage --write-info`` writes BRDA records only for source lines
that hold two or more points, so its lcov data leaves out case items and
elsif arms on lines of their own, and it reports cover properties as lines.
It is not used for the figures.

Every exclusion is a row of dv/coverage/exclusions.txt with its reason. A row
leaves out the lines of a range, of a text match or of a function, or one
branch arm of the line that matches a text, so that a guard can be left out
without the arms beside it. Code
under ```ifdef SYNTHESIS`` (the clock gate and AND-OR cells) and generate
branches that no tested build elaborates (the RAM tiling for other macro
shapes) are not compiled into the simulation, carry no points and need no
row. The rows are listed in the following table.

================================= =============================================
Excluded                          Reason
================================= =============================================
pick_kind in etn_ram_sp and       constant functions run at elaboration only,
etn_ram_1r1w, update_masks in     folded into the parameters they set
etn_crc32, low_bits, block and
map_of_blocks in etn_regs
SC_TARGET arm of the swap cause   a due swap with the shadow not valid cannot
in etn_event_in                   be reached through the registers (interface
                                  specification, section 12.4), and the bank
                                  proof f_pending_shadow shows that no swap is
                                  pending without a valid shadow
================================= =============================================

7.3 Cover points
----------------

The cover points are cover properties in the modules of dv/cover. The report
reads their counts from the merged data file, because ``get_coverage()``
returns 0 in Verilator. They are listed in the following table.

======================== ===================== ============================================
Cover point              Module                Event
======================== ===================== ============================================
event_valid              etn_top_cover         word released with status valid
event_short              etn_top_cover         word released with status short
event_long               etn_top_cover         word released with status long
event_late               etn_top_cover         word released with status late
event_missing            etn_top_cover         word released with status missing
event_playmiss           etn_top_cover         word released with status playmiss
event_extra              etn_top_cover         extra event counted
event_stray              etn_top_cover         stray beat counted
tlast_early              etn_top_cover         event closed as short by tlast on beat
                                               BEATS-2, one beat early
feature_equals_cut_first etn_bin_lane_cover    feature equal to the cut compared at step 0,
                                               padding cut excluded
feature_equals_cut_last  etn_bin_lane_cover    the same at step 6
score_full_max           etn_top_cover         valid word with MODEL set and a score of
                                               +131071
score_full_min           etn_top_cover         the same with a score of -131072
load_ok                  etn_top_cover         load ended with cause OK
load_slverr              etn_top_cover         cause SLVERR
load_decerr              etn_top_cover         cause DECERR
load_crc                 etn_top_cover         cause CRC
load_header              etn_top_cover         cause HEADER
load_length              etn_top_cover         cause LENGTH
load_abort               etn_top_cover         cause ABORT
load_param               etn_top_cover         cause PARAM
load_slverr_mid          etn_top_cover         SLVERR on a loader beat after BEATS good
                                               beats of the image
loader_split_4k          etn_top_cover         loader burst of fewer than 16 beats ending
                                               on a 4 KB boundary, the next loader burst
                                               starting there
play_split_4k            etn_top_cover         playback line read as two bursts, split at
                                               4 KB
spy_split_4k             etn_top_cover         full spy line written as two bursts, split
                                               at 4 KB
reads_16                 etn_top_cover         16 reads outstanding, AR to RLAST
writes_32                etn_top_cover         32 bursts waiting for their response, WLAST
                                               to B
spy_truncated            etn_spy_capture_cover frame truncated
spy_skipped              etn_top_cover         frame not opened (SPY_SKIPPED)
spy_park_wrap            etn_spy_capture_cover parked frame opened in the last store of a
                                               ring of two or more, after a parked frame
playmiss_late            etn_playback_cover    line taken before it was buffered
playmiss_error           etn_playback_cover    buffered error line taken
play_withdraw_one        etn_playback_cover    request of one line withdrawn unshown when
                                               its line is taken
play_withdraw_trim       etn_playback_cover    request of several lines shortened unshown
                                               when its first line is taken
source_to_play           etn_top_cover         STATUS.PLAY_SRC rises
source_to_stream         etn_top_cover         STATUS.PLAY_SRC falls
reset_reads              etn_top_cover         reset after a cycle with reads outstanding
reset_writes             etn_top_cover         reset after a cycle with write responses
                                               outstanding
reset_stream             etn_top_cover         reset after a stream beat, locked
reset_load               etn_top_cover         reset during a load
reset_load_one           etn_top_cover         reset of exactly one cycle during a load
reset_spy                etn_top_cover         reset with SPY_BUSY set
reset_play               etn_top_cover         reset with PLAY_BUSY set
reset_first_write        etn_top_cover         register write half accepted in the first
                                               cycle after a reset that cut any of the
                                               above
reset_first_read         etn_top_cover         the same for a register read
reset_first_marker       etn_top_cover         the same for the orbit marker
swap_done                etn_bank_cover        swap made at an orbit boundary
swap_marker              etn_bank_cover        swap made at a boundary of a marker reload
swap_with_load           etn_bank_cover        SWAP refused with cause WITH_LOAD
swap_unlocked            etn_bank_cover        SWAP refused with cause UNLOCKED
swap_pending             etn_bank_cover        SWAP refused with cause PENDING
swap_load_busy           etn_bank_cover        SWAP refused with cause LOAD_BUSY
swap_load_wait           etn_bank_cover        the same while the load waits for its bank
swap_activating          etn_bank_cover        SWAP refused with cause ACTIVATING
swap_no_shadow           etn_bank_cover        SWAP refused with cause NO_SHADOW
swap_abort               etn_bank_cover        pending swap cancelled by ABORT
load_swap                etn_bank_cover        load ended with cause SWAP
load_wait                etn_bank_cover        STATUS.LOAD_WAIT rises
load_wait_abort          etn_bank_cover        ABORT written while a load waits
activation_locked        etn_bank_cover        activation at a crossing boundary after the
                                               lock
meet_swap_boundary       etn_bank_cover        SWAP written in the cycle of a boundary that
                                               makes a swap
meet_abort_boundary      etn_bank_cover        the same for ABORT
meet_load_boundary       etn_bank_cover        the same for LOAD
meet_activation_orbit    etn_bank_cover        activation in an orbit boundary cycle
meet_swap_commit         etn_bank_cover        SWAP written in the commit cycle t + 2
meet_swap_activation     etn_bank_cover        SWAP written in the activation cycle a
meet_load_activating     etn_bank_cover        LOAD written from t + 3 to a
meet_run_commit          etn_bank_cover        RUN changed by a CTRL write in the commit
                                               cycle t + 2
meet_reset_boundary      etn_bank_cover        reset in a boundary cycle with a swap due
meet_reset_access        etn_bank_cover        register write accepted in the first cycle
                                               after a reset in a boundary cycle with a swap
                                               due
meet_abort_swap          etn_bank_cover        CTRL write with ABORT and SWAP accepted while a
                                               swap is pending
parity_event_failure     etn_parity_cover      parity failure of an event crossing at the
                                               decision
parity_scrub_failure     etn_parity_cover      parity failure of a scrub crossing
parity_pass              etn_parity_cover      scrub pass counted
parity_inject_take       etn_parity_cover      LOAD takes PARITY_INJECT with ARM set
meet_scrub_write_cycle0  etn_parity_cover      SCRUB changed by a write in cycle 0 of a
                                               crossing
meet_load_scrub_cycle0   etn_parity_cover      LOAD started in cycle 0 of a scrub crossing
                                               whose label names the LOAD's target bank
meet_load_scrub_flight   etn_parity_cover      LOAD started after cycle 0 and up to cycle
                                               T_SCORE of a scrub crossing whose label
                                               names the LOAD's target bank
meet_swap_scrub          etn_parity_cover      swap in cycle 0 of a scrub crossing
meet_activation_scrub    etn_parity_cover      activation in cycle 0 of a scrub crossing
meet_swap_bx0_wrap       etn_parity_cover      swap at BX 0 with a scrub crossing there, in a
                                               window that wraps
meet_play_window         etn_parity_cover      playback becomes the source in a crossing of
                                               the window
meet_stream_window       etn_parity_cover      the stream becomes the source again in a
                                               crossing of the window
meet_inject_load         etn_parity_cover      PARITY_INJECT armed during a load
meet_perr_w1c            etn_parity_cover      W1C of PERR written in the cycle after a
                                               failure is decided
meet_reset_window        etn_parity_cover      reset in a crossing of the window
======================== ===================== ============================================

The reset points start in the last cycle before reset, so the power-on reset,
which the testbench holds from its first cycle, matches none of them.

The two points of a LOAD meeting a scrub crossing take the crossing's scrub
flag and bank from its label on the way to the decision, which arrives in
cycle 11 of the crossing, so the LOAD is delayed by 11 cycles before the
compare. A LOAD counts as started when the loader leaves idle for a wait or a
read, so a LOAD that is ignored, refused or drained at once is not counted,
and its target bank is the commit bank of the loader in the cycle after the
write.

7.4 Runs for holes
------------------

Runs written to reach a hole are in the last section of dv/tests/tests.txt
and in dv/tb/cover_tests.cpp. They are checked against the reference model
like every other run and are part of ``make test``. They are listed in the
following table.

=================== ==========================================================
Run                 Case
=================== ==========================================================
cover_reset_marker  reset with a load and the stream in flight, then the
                    orbit marker that locks the timebase again, a STATUS read
                    and a SPY_LINES write, all on the pins in the first cycle
                    with ``rst_n`` high, so that the marker and the write act
                    in the second
=================== ==========================================================

7.5 Counter saturation
----------------------

The run saturate_f16 drives two RC counters past 65,535 at F16_E4_D4_C1. It
is in dv/tb/saturate_tests.cpp and in the last section of dv/tests/tests.txt.
Before the lock, one bit of a level-0 node of the active bank is flipped
through the node backdoor, in a slot whose class is reported, so that every
crossing counts a parity failure in ERR_PARITY. The bit is a cut bit or the
parity bit, chosen by the seed. From the first crossing after the lock, every
crossing carries a stray beat in phase 0 ahead of a valid event, so that
every crossing counts in ERR_STRAY. Both counters are cleared four crossings
after the lock, and the run is 70,000 crossings long.

Every counter read is compared at its exact counting cycle with the errors
decided since the last clear, limited to 65,535, and every trigger word is
compared with the reference model. The run adds the checks given in the
following table, where d is the decision cycle of an increment.

=================== ==========================================================
Step                Check
=================== ==========================================================
approach            both counters read every 8,192 crossings up to 65,510,
                    then back to back with IRQ_STATUS until both have counted
                    24 increments past 65,535. No read is below the one
                    before it or above 65,535, one lies between 65,510 and
                    65,534, and at least two read 65,535
held                reads every 250 crossings until 640 crossings before the
                    end, by when each counter must have counted at least
                    1,000 increments past 65,535
clear at d + 1      each saturated counter cleared in cycle d + 1 of an
                    increment and read in the second cycle after the clear,
                    which must return 1
clear at d + 2      each counter cleared in cycle d + 2 of an increment and
                    read in the same way, which must return 0
restart             after each clear, a read 300 crossings later must lie
                    between 290 and 320
=================== ==========================================================

The other RC counters of the map and SPY_SKIPPED are not driven to
saturation, and the run is made at F16_E4_D4_C1 only.

8. Model banks
==============

8.1 Checks
----------

The bank runs are in dv/tb/bank_tests.cpp and in the model bank section of
dv/tests/tests.txt. Besides the word-by-word compare with the reference model,
each run other than bank_random (section 8.3) keeps its own account of the
banks from the rules of section 12 of the interface specification: the bank that each crossing takes in its cycle
0, whether that bank is valid, and the image it holds. Every released word
is compared with this account in BANK and MODEL, and the scores and class
bits of every word with MODEL set are compared with a separate reference
model that holds the image of the word's bank and nothing else. The run
counts the words whose event scores otherwise on the other bank, which shows
that a word taken from the wrong bank would be caught.

Register reads and CTRL writes are placed at planned cycles, a read by its
AR handshake and a write by its write cycle. The acceptance lag of a write
on the idle port is measured at the start of the run, and a read or write
that does not land in its planned cycle fails the run as not exercised. A trailer beat is held and presented in a chosen cycle t where
the commit cycle matters. STATUS is compared with the expected ACTIVE,
VALID0, VALID1, SWAP_PEND and SWAP_CAUSE in every placed read, and with
MODEL_OK, BUSY, DRAIN, LOAD_WAIT and CAUSE where the run gives them. Reads
that show a change are placed on both sides of its first cycle, in separate
passes because the port takes a read every other cycle. The first loader
AR of a load that waits is compared with its start cycle s: it must be
shown in cycle s + 1, and one shown earlier is reported as a read of a
bank that a crossing in flight may still read.

8.2 Runs
--------

The runs are given in the following table. Orbits are 30 crossings long in
every run.

==================== ==================== =================================================
Run                  Builds               Case
==================== ==================== =================================================
swap                 F64_E16_D6_C4,       two models swapped back and forth at orbit
                     F16_E4_D4_C1,        boundaries under traffic, with the shadow reloaded
                     F32_E5_D5_C2,        between swaps on the reduced builds. STATUS and
                     F64_E16_D8_C4        IRQ_STATUS read at b - 1 to b + 3 of each
                                          boundary b, the last crossing of the old orbit
                                          and the first of the new one named, and at
                                          least 20 words that score otherwise on the other
                                          bank
shadow_load          F64_E16_D6_C4,       a load of the shadow while every crossing is a
                     F16_E4_D4_C1         valid event that sets trigger bit 0, with a
                                          full-mode spy: every word of the load unmasked,
                                          no spy frame truncated or skipped, load time
                                          printed, then a swap
load_after_swap      F64_E16_D6_C4,       LOAD written one cycle after a swap at a read
                     F16_E4_D4_C1         latency of one cycle: STATUS every cycle from the
                                          LOAD to s + 3 over two rounds, LOAD_WAIT from
                                          w + 1 to s, first AR in s + 1, the words of the
                                          old orbit on their bank. A third round has a
                                          SWAP in the wait (LOAD_BUSY) and a fourth an
                                          ABORT in the wait, with no read issued
first_load           F16_E4_D4_C1         the first load after reset, with no SWAP:
                                          before the lock, and after it with RUN clear and
                                          set, STATUS read at t + 1 or t + 2, a - 1, a,
                                          a + 1 and a + 2, and the crossings on both sides
                                          of a
reload_run_clear     F16_E4_D4_C1         the load sequence with RUN cleared, three times:
                                          the loaded bank active from the boundary after
                                          t + 3, and every crossing after the RUN write
                                          on it
refusals             F16_E4_D4_C1         every SWAP refusal cause at its cycle, with
                                          SWAP_CAUSE and SWAP_ERR read on both sides of
                                          their change; SWAP in the commit cycle and after
                                          it; LOAD refused while a swap is pending (MODEL_OK
                                          clear, CAUSE SWAP, no read); ABORT with SWAP;
                                          SWAP_ORBIT far ahead and more than 2^31 orbits
                                          behind (pending over a boundary, then ABORT), at
                                          or behind the count and 2^31 - 1 orbits behind
                                          (next boundary); SWAP at t + 3, in a and after
                                          a; a swap at a marker reload
shadow_slverr        F16_E4_D4_C1         SLVERR in mid-image of a shadow load under
                                          traffic: MODEL_OK and the shadow's valid bit
                                          clear, the active bank's words right, SWAP
                                          refused (NO_SHADOW), then a good load and a swap
meetings             F16_E4_D4_C1         the rows of section 12.6 at their cycles: SWAP,
                                          ABORT and LOAD in the boundary cycle, ABORT one
                                          cycle before it, an activation in an orbit
                                          boundary cycle, RUN set and cleared in the commit
                                          cycle, LOAD at t + 3 and in a (waits for the last
                                          crossing of the bank), reset in the boundary
                                          cycle with SWAP and reads in the first cycle
                                          after it, LOAD in the first cycle after reset
play_swap            F16_E4_D4_C1         three swaps while playback is the source, the
                                          replayed words scored on the image of their bank
bank_random          F16_E4_D4_C1,        loads, aborts, SWAP_ORBIT writes, swaps, RUN
                     F64_E16_D6_C4        changes and resets at random cycles where they
                                          meet, with every outcome from the reference
                                          model (section 8.3), 20,000 crossings or more
swap_stages          F64_E16_D6_C4,       six swaps with every crossing a valid event, so
                     F16_E4_D4_C1,        that a crossing is in every stage at each
                     F32_E5_D5_C2,        boundary n: for every crossing from n - 9 to
                     F64_E16_D8_C4        n + 4 (n + 5 at the F64 builds, whose T_SCORE
                                          is above 50), at least one swap has a word
                                          there that scores otherwise on the other bank
refusal_cycles       F16_E4_D4_C1         SWAP at t + 3 and in the activation cycle a
                                          (ACTIVATING) and SWAP while a load waits for its
                                          bank (LOAD_BUSY), each in three passes so that
                                          SWAP_CAUSE and SWAP_ERR are read on both sides of
                                          their change; LOAD with MODEL_LEN 0 and with
                                          MODEL_STRIDE below MODEL_LINE while a swap is
                                          pending (cause SWAP, no read, the swap then made
                                          at its boundary); SWAP_ORBIT exactly 2^31 orbits
                                          behind the next boundary (pending over two
                                          boundaries, then ABORT) and two orbits past it
reset_boundary       F64_E16_D6_C4,       reset in the boundary cycle of a due swap with
                     F16_E4_D4_C1         bank 1 active, LOAD in the first cycle after it
                                          (PARAM), then MODEL_BASE, MODEL_LEN and LOAD at
                                          the pace of the port: the LOAD is written
                                          before cycle T_SCORE of the last crossing that
                                          took bank 1 and must not wait, STATUS at w + 1
                                          and w + 3, first AR in w + 1
load_slots           F64_E16_D6_C4,       images of the build's length and a right CRC
                     F16_E4_D4_C1         with SLOTS 9, 1, 11, 20 and 255, loaded with RUN
                                          clear and no bank valid, and SLOTS 9, 20 and
                                          255 into the valid shadow of a running model.
                                          Each must end with cause HEADER, LOAD_ERR
                                          alone, MODEL_OK and the target's valid bit
                                          clear, and words of that bank masked. A SWAP
                                          after each shadow load is refused (NO_SHADOW).
                                          SLOTS 10 and 0 commit, the first activated and
                                          the last swapped in
reset_one_cycle      F64_E16_D6_C4,       resets of exactly one cycle in mid-traffic at a
                     F16_E4_D4_C1         random phase: with both banks valid, with the
                                          first load after a reset reading and no bank
                                          valid, and with a shadow load reading beside a
                                          valid active bank. STATUS is read twice and
                                          ORBIT_LEN written from the first cycle with
                                          ``rst_n`` high. STATUS must read 0 and the write
                                          must act. Loads, a swap and traffic follow
==================== ==================== =================================================

The cycle-exact cases run at the reduced build, because the bank control does
not depend on the build parameters other than T_SCORE, which sets the wait of
a load after a swap. load_after_swap runs at the default build for that wait
as well, and so does reset_boundary, whose LOAD must be written before cycle
T_SCORE of the last crossing before the reset.
load_slots and reset_one_cycle run at both builds, because the image length,
and with it the reads in flight when word 0 fails or a reset cuts a load,
depends on the build.

8.3 Random run
--------------

bank_random places loads, aborts, SWAP_ORBIT writes, swaps, RUN changes and
resets at random cycles where they meet. A load's trailer beat is held and
presented in a chosen cycle t, so that an action can be placed from t to the
activation cycle a. A swap due at the next boundary b is met by an ABORT, a
SWAP, a SWAP_ORBIT write, a LOAD or a reset before or at b, and may be
followed by a LOAD while the crossings of the bank it left are in flight.
After a reset the stream locks before the first load in at least half of the
cases, so that crossings take invalid bank 0 before and during that load.

The run keeps no account of its own. The bench steps the reference model with
the register writes and read beats of the run and compares every STATUS and
IRQ_STATUS read, the ``irq`` pin in every cycle (LOAD_DONE, LOAD_ERR,
SWAP_DONE and SWAP_ERR enabled) and every word with it. The cause the
testbench expects of each load is compared with the model's. STATUS or
IRQ_STATUS is read at random cycles around each action and every 8 to 47
cycles while a load runs. The BANK and MODEL fields of every word are compared
with the model's, and the words with MODEL set are scored on a separate model
that holds the image last committed into their bank.

Every write of the run is placed by its write cycle, as in section 8.1, so
the cycles t, a and b named here are cycles in which a write acts. A kind of
action is counted from its outcome in the model rather than from the write
meant to cause it, except for resets and ABORTs at a commit, which are
counted from the reset and from the ABORT written in its planned cycle. The
kinds are given in the following table.

=================================== ===============================================
Kind                                Counted when
=================================== ===============================================
loads                               a load commits
loads refused                       a LOAD is refused (cause SWAP)
loads aborted in their reads        an ABORT written at a random beat of the reads
                                    ends the load
swaps taken                         the active bank changes at a boundary
SWAPs refused                       a SWAP is refused with NO_SHADOW, PENDING or
                                    UNLOCKED
far swaps                           a SWAP with SWAP_ORBIT 1000 orbits ahead or
                                    2^31 + 5 orbits behind is made pending
swap aborts                         an ABORT cancels a pending swap
RUN changes                         RUN changes
SWAPs in a load                     a SWAP is refused with LOAD_BUSY, in the reads
                                    or in the commit cycle t + 2
resets                              reset at a random cycle
LOADs waiting after a swap          a LOAD written within T_SCORE cycles of a swap
                                    waits for its bank
SWAPs before an activation          a SWAP from t + 3 to a is refused (ACTIVATING)
ABORTs in a load wait               an ABORT ends a load that waits for its bank
ABORTs at a commit                  an ABORT is written in cycle t, t + 1, t + 2 or
                                    t + 3 of a load
boundaries in a refused LOAD        a LOAD written in b - 2, b - 1 or b is refused
                                    and the swap is made at b
LOADs with SWAP                     a SWAP in the LOAD's write is refused
                                    (WITH_LOAD)
masked words before the first load  a word with MODEL clear from a crossing after
                                    the lock and before the first LOAD since reset
masked words during a load          a word with MODEL clear from a crossing that
                                    took an invalid active bank while a load ran
LOADs before an activation          a LOAD from t + 3 to a is taken, and targets
                                    the bank active until a
RUN writes at a commit              RUN is written in t + 1, t + 2 or t + 3 of a
                                    load that commits
commands in a boundary cycle        a SWAP or ABORT is written in the boundary
                                    cycle of a due swap
resets in a load or a pending swap  a reset while a load runs, a swap is pending
                                    or a commit waits for its activation
SWAP_ORBIT writes with a swap       SWAP_ORBIT is written while a swap is pending
pending
=================================== ===============================================

The run fails when a kind did not occur. The choices favour the actions that
give a kind not yet seen, eight times their usual weight, and the run goes on
past its 20,000 crossings until every kind has occurred, up to three times
that length. It prints the crossing at which each kind first occurred.

No LOAD or SWAP is written while a failed or aborted load drains its reads.
The harness does not model the cycle at which the drain ends (section 9.2),
so the run reads STATUS until BUSY is clear before its next action.

The run is swept over seeds at both builds with ``make sweep SEEDS=1-20
SWEEP_RUNS='^bank_random(_f16)?$' SWEEP_BUILDS='own F16_E4_D4_C1'``, which
runs bank_random_f16 at F16_E4_D4_C1 and bank_random at F64_E16_D6_C4 and
F16_E4_D4_C1 (the last the same runs as the first). Its results on the RTL
of this version, with registered writes and a registered orbit marker, are
given in the following table.

================= ======= ====== ================ =============== ================
Build             Runs    Passed Every kind       Last kind first Words compared
                                                  (crossing, max)
================= ======= ====== ================ =============== ================
F64_E16_D6_C4     50      50     50 of 50 seeds   13,425          974,522
F16_E4_D4_C1      2 x 50  100    100 of 100 runs  2,741           2 x 946,683
================= ======= ====== ================ =============== ================

An earlier sweep of seeds 1 to 20 failed seed 7 at F64_E16_D6_C4 and seeds
14, 15 and 17 at F16_E4_D4_C1 in the counter reads at the end of the run,
where ERR_SHORT read more than the model after a reset of two cycles.
reset_short_f16 (section 3) showed the same for every two-cycle reset. The
counter commit schedule of the registers has been fixed, and the table above
and reset_short_f16 pass on the fixed RTL.

No run had to go past its 20,000 crossings for a missing kind. A run ends at
the first action that starts after them, so the longest ran 21,435 crossings.
The mean wall time of a run was 11.5 s at F64_E16_D6_C4 and 2.6 to 3.7 s at
F16_E4_D4_C1, two runs at a time on a shared machine.

8.4 Cover points
----------------

The cover points of the banks are the swap_*, load_swap, load_wait*,
activation_locked and meet_* rows of section 7.3, one for each SWAP refusal
cause, each cancellation and each meeting of section 12.6 that can occur. They
are in etn_bank_cover, which is bound into the top level and reads the
register commands, the bank state and the timebase that the units pass each
other. The points meet_abort_swap and meet_reset_access follow the register
write at the AXI4-Lite pins instead, because a write with ABORT and SWAP is
taken as ABORT alone and leaves no SWAP request inside the block. The
reset_first_* points of etn_top_cover need traffic in the cycle before the
reset, which the bank runs do not have there, so meet_reset_access counts the
write in the first cycle after a reset in a boundary cycle. A swap cancelled
at its boundary because the shadow is not valid (cause TARGET) cannot be
reached through the registers, as section 12.4 gives, so no run reaches it, it
has no cover point and its arm is excluded (section 7.2). A commit in the
boundary cycle cannot occur and has no cover point either.

9. Parity scrubbing
===================

9.1 Checks
----------

The parity runs are in dv/tb/parity_tests.cpp and in the parity section of
dv/tests/tests.txt. A node word is flipped through a backdoor into the node
RAM and, in the same gap between two cycles, in the reference model. Except
in parity_live, a flip is made only while no crossing of its bank is between
its cycle 0 and its cycle T_SCORE, so that the cycle of the read cannot decide
the outcome, and a word that the model still marks as read during a flip
fails the run.

Besides the compare of every word and register read with the model, each
run keeps its own account of the tables of both banks: the image of each
commit, the nodes that its PARITY_INJECT wrote with the parity bit inverted,
and every flip since. The loader's parity bit is computed from bits 12 to 0
of the image field. Every released word with MODEL set is walked through
these tables in the testbench, following the node words as read, so a flip of
a feature or cut bit moves the path below it. The walk gives the PERR classes
(the class of each slot with a node read of odd parity), the scores and the
class bits, which must equal the word. At PRESCALE 1 with RUN set, the trigger
bits of a valid crossing must be its class bits less its PERR bits. A scrub
crossing is walked on the path of its step, level l taking bit l of the step.
The run also counts the scrub words of each bank since its last commit or
reset, which gives the step of each scrub word and the pass counts, compared
with SCRUB_STEP and SCRUB_PASS at quiet points where scrubbing is off and
every scrub crossing has been released.

The common word checker compares PERR in every word of every run. A run that
neither flips a node nor loads with ARM set must show PERR clear in every
word. In every run a word with PERR set must have MODEL set and its trigger
bits clear in its PERR classes.

parity_live flips node words of the active bank under traffic and restores
them later. A crossing reads its bank from its cycle 11 to its cycle T_SCORE
(interface specification, section 12.1), so it reads a flip made before its
cycle 11 and never one made after its cycle T_SCORE. A crossing is in flight
at a flip or restore when the last cycle before the change and the first
cycle after it both lie in its cycles 11 to T_SCORE. For those crossings
only, each class may show the outcome with the change or the outcome without
it, and the two differ only in the class of the slot whose path passes
through the node. Every other class of those words, and every other word, is
compared exactly, including the words that read a change made in their
cycles 0 to 10. For each change the tolerance therefore covers crossings
whose cycle 0 lies in a span of T_SCORE - 11 cycles, which is four crossings
at the default build and three or four at F16_E4_D4_C1. It is that wide
because the specification gives the cycles in which a crossing reads its
bank, not the cycle in which each level reads its node. Changes are made at
least T_SCORE cycles apart, so no crossing is in flight at two of them. The
common checker leaves the fields of the tree path open in every word that the
model marks as read during a change and prints their number, and the
parity_live scenario compares those words as above.

ERR_PARITY, PERR_INFO, PERR_ORBIT and the PERR bits of STATUS and IRQ_STATUS
are read at random times in parity_live, among W1C writes of PERR and clears
of ERR_PARITY. Each read is compared once every word it depends on has been
released, with an account of the failures that applies the counting, raise
and capture rules of section 13.5 of the interface specification. The
account takes each crossing with the PERR of the model, except that a
crossing in flight at a change is taken with the PERR that its word showed,
once the word has matched one of its two outcomes. With the PERR of the model
throughout, the account must also give the value that the model gives.

9.2 Runs
--------

The runs are given in the following table, with the crossings each ran at
seed 11. Orbits are 40 crossings long.

====================== =============== ========= ================================================
Run                    Builds          Crossings Case
====================== =============== ========= ================================================
parity_flip            F64_E16_D6_C4,  1,682,    flips at every level of both banks, two trees a
                       F16_E4_D4_C1,   1,383,    level (one above level 0 at a single class), at
                       F32_E5_D5_C2,   1,461,    nodes that from 1 in 25 to 2 in 5 event lines
                       F64_E16_D8_C4   2,482     read, made in each bank while it is the shadow
                                                 or before the lock; a double flip that parity
                                                 misses; images with bits 15 to 13 of every node
                                                 field set at random. Each flip must be read by
                                                 event crossings, and each round must have
                                                 classes of event words with and without PERR
parity_scrub           F64_E16_D6_C4,  128,      level 0 of two trees always goes left, and flips
                       F16_E4_D4_C1,   84,       in their right halves, the rightmost node of the
                       F32_E5_D5_C2,   92,       last level among them, are read by no event. Each
                       F64_E16_D8_C4,  324,      must be found by a scrub step of the first pass,
                       F64_E4_D4_C4    84        and PERR_INFO and PERR_ORBIT must capture the
                                                 first failing scrub word
parity_shadow_f16      F16_E4_D4_C1    345       flips in a valid shadow with a swap pending 1,000
                                                 orbits ahead, found by scrub crossings of the
                                                 shadow before the swap; then a LOAD of the shadow
                                                 in cycle 0 of a scrub crossing that takes it, and
                                                 one while such a crossing is in flight, each
                                                 starting in cycle T_SCORE + 1 of it, with no
                                                 scrub crossing of the shadow during the loads
parity_play_f16        F16_E4_D4_C1    513       two playback frames of 127 lines each with the
                                                 window enabled, and both source switches in it:
                                                 no playback crossing is a scrub crossing, scrub
                                                 crossings before and after, the steps unchanged
                                                 across the playback
parity_swap_pass_f16   F16_E4_D4_C1    567       three swaps inside passes, SCRUB_STEP read at
                                                 b - 1 and b + 1 and SCRUB_PASS at b + 3 of each
                                                 boundary b; a bank failing in every crossing is
                                                 swapped out and reloaded by a LOAD 20 cycles after
                                                 the boundary, with a W1C of PERR in the cycle
                                                 after its last decision: the sticky bit stays set
                                                 until the commit and clears at it
parity_reset_f16       F16_E4_D4_C1    618       the counters moved by the traffic of
                                                 reset_counters, event and scrub failures and
                                                 a pass, then a reset in a crossing of the window
                                                 and every counter, ERR_PARITY, SCRUB_STEP,
                                                 SCRUB_PASS, PERR_INFO, PERR_ORBIT, SCRUB and
                                                 PARITY_INJECT read from the first cycle after it
parity_inject_f16      F16_E4_D4_C1    552       ARM kept by an ignored LOAD and by a write of
                                                 LOAD and ABORT, taken by a PARAM load; an
                                                 injected row of the last level, with LANES set
                                                 above ENGINES as well, found by
                                                 scrubbing, with ERR_PARITY, the PERR bit, ``irq``,
                                                 PERR_INFO and PERR_ORBIT; on an injected level 0
                                                 row, which every crossing reads, the W1C of PERR
                                                 and the clear of ERR_PARITY at every phase; a
                                                 leaf row named, which injects nothing; reloads
                                                 that clear both sticky bits
parity_invalid_f16     F16_E4_D4_C1    390       flips in both banks before any load, scrubbing on
                                                 before the lock, the first load injected: no
                                                 failure counted before its commit; a shadow load
                                                 during which no crossing takes the shadow
parity_window_f16      F16_E4_D4_C1    726       a window that wraps, EN and then the window
                                                 written at every phase of a crossing whose next
                                                 one changes by it, windows of one BX at BX 0
                                                 and at BX 20, a swap at BX 0 inside a
                                                 wrapping window, a reset in a crossing of the
                                                 window with the scrub registers read in the first
                                                 cycle after it; every word's status against the
                                                 SCRUB value in force at its cycle 0
parity_live,           F64_E16_D6_C4,  1,305,    node words of the active bank flipped under
parity_live_f16        F16_E4_D4_C1    1,276     traffic at random cycles, up to three at a
                                                 time, at random levels, engines and slots, a
                                                 stored 0 and a stored 1 in turn, and each
                                                 restored later, with scrub crossings in a
                                                 window that wraps; ERR_PARITY, PERR_INFO,
                                                 PERR_ORBIT, STATUS and IRQ_STATUS read at
                                                 random times among W1C writes of PERR and
                                                 clears of ERR_PARITY. A run fails unless it
                                                 flips at three levels or more and both bit
                                                 values, and has a word in flight at a change
                                                 in the class that the node decides
parity_random_f16,     F16_E4_D4_C1,   19,579,   flips of the shadow, injected and clean loads,
parity_random          F64_E16_D6_C4   19,758    swaps, windows, scrub stops, W1C of PERR,
                                                 ERR_PARITY clears, RUN changes and resets at
                                                 random times, with ``irq`` checked in every cycle
====================== =============== ========= ================================================

The random runs go on past their length, up to three times it, until every
kind of action has occurred, and fail when a kind of action, event failures,
scrub failures or a pass did not occur. They are swept over seeds with
``make sweep SEEDS=1-50 SWEEP_RUNS='^parity_random(_f16)?$'
SWEEP_BUILDS='own F16_E4_D4_C1'``.

At every commit of these runs, every node word of the loaded
bank is read through the backdoor and compared with the image, its parity
bit and the rows that PARITY_INJECT named. The parity runs use builds that
the list already makes, so they add run time only.

9.3 Cover points
----------------

The cover points of parity are the parity_* rows of section 7.3 and the meet_*
rows of etn_parity_cover, one for each meeting of section 13.6 of the
interface specification that can occur. They are bound into the top level
and read the scrub registers, the step counts, the bank control and the
failure and pass pulses of the decision. A scrub crossing is seen as its
step count moving in cycle 1. The two LOAD points count a LOAD that is then
made to wait, which does not by itself show that the crossing took the
shadow, and the runs of section 9.2 check that outcome. The W1C of PERR is
followed at the AXI4-Lite pins, as in etn_bank_cover. A commit into a bank
with a failure of that bank in flight cannot occur and has no cover point.

9.4 Edge cases
--------------

Three rules of parity have runs of their own, in dv/tb/parity_edge_tests.cpp
and in the parity edge section of dv/tests/tests.txt. Every word and register
read is compared with the model as in the other runs, and each run also
checks its outcome against the values that the interface specification
gives, worked out in the testbench. A run fails when its case did not occur.
The runs are given in the following table, with the crossings each ran at
seed 11.

========================= ============== ========= =============================================
Run                       Build          Crossings Case
========================= ============== ========= =============================================
parity_edge_prescale_f16  F16_E4_D4_C1   628       PRESCALE0 3 and the class 0 threshold at
                                                   -131072, so every unmasked crossing sets the
                                                   class bit. The root of tree 0 in slot 0 is
                                                   set to a cut that about half the event lines
                                                   take to the left, and every node between the
                                                   root and the last level goes left. The
                                                   last-level node of that path is injected. A
                                                   crossing must show PERR0 exactly when its
                                                   event goes left at the root, TRIG0 must be set
                                                   on every third crossing with PERR0 clear, and
                                                   a crossing with PERR0 set must neither trigger
                                                   nor move the count. PERR0 crossings must
                                                   occur with the count at 1 and at 2
parity_edge_busy_f16      F16_E4_D4_C1   234       a valid shadow, a swap pending 1,000 orbits
                                                   ahead, PARITY_INJECT armed and the window on.
                                                   A LOAD is written 1, 2 and 3 cycles before
                                                   cycle 0 of a scrub crossing met with the
                                                   alternation bit at 1, and is refused. At 1 and
                                                   2 cycles BUSY reads set in cycle 0, so that
                                                   crossing takes the active bank and the next
                                                   one the shadow. At 3 cycles BUSY reads clear
                                                   again and the crossing takes the shadow. STATUS
                                                   must read BUSY and DRAIN at w + 1 (w + 2 for
                                                   the second LOAD) and CAUSE SWAP two cycles
                                                   later, with SWAP_PEND and both valid bits set,
                                                   PARITY_INJECT unchanged with ARM set, and
                                                   LOAD_ERR set
parity_edge_class_f32,    F32_E5_D5_C2,  430,      slot 9 mapped to class 3 and its level 0 row
parity_edge_class_f16     F16_E4_D4_C1   429       injected on every lane, which every crossing
                                                   reads, with scrubbing on for half the orbit.
                                                   Every word must carry PERR 0, and ERR_PARITY,
                                                   PERR_INFO, PERR_ORBIT, STATUS.PERR0 and PERR1
                                                   and the PERR bit of IRQ_STATUS must read clear
                                                   throughout, with ``irq`` low while only PERR is
                                                   enabled. The node RAM must hold the injected
                                                   words with odd parity
========================= ============== ========= =============================================

The slot map of section 8.1 of the interface specification has 2-bit fields,
so a slot can name a class at or above CLASSES, and the loader does not check
it. Sections 5.3 and 13.1 give the outcome of such a slot, which the last run
checks.

9.5 Reset reads and one-cycle edges
-----------------------------------

The runs in dv/tb/parity_cycle_tests.cpp place register reads in the cycles
in which sections 13.2 to 13.6 of the interface specification change a value,
so that each read must return exactly the old or the new value. The
testbench's AXI4-Lite master has at most one read in flight, and its next
read is accepted two cycles after the last, so the two reads of an edge
cannot fall in consecutive cycles of one event. Each edge is therefore read in its last
old cycle at one event and in its first new cycle at another event of the
same kind. Every placed read is compared with the reference model, as every
read is, and is also checked against the rule of the specification, from
values that the run wrote or read before. A read or write that is not
accepted in its planned cycle fails the run.

The runs are given in the following table, with the words each compared at
seed 11. All run at F16_E4_D4_C1 with orbits of 40 crossings.

============================= ===== ====================================================
Run                           Words Case
============================= ===== ====================================================
parity_cycle_reset_f16        469   seven resets of 2 to 8 cycles, each while a scrub
                                    crossing is between its cycle 0 and its cycle
                                    T_SCORE. Before each, a load with an injected
                                    level 0 row fails every crossing, a pass is
                                    counted, the capture is made in orbit 1 and
                                    PARITY_INJECT is armed, and the register to be
                                    read must read nonzero (ARM set for
                                    PARITY_INJECT, PERRb set for STATUS). SCRUB_STEP,
                                    SCRUB_PASS, ERR_PARITY, PERR_INFO, PERR_ORBIT,
                                    PARITY_INJECT or STATUS is then read in the first
                                    cycle with ``rst_n`` high and must read 0
parity_cycle_alternation_f16  333   a reset in a scrub crossing that left the
                                    alternation bit at 1, then scrubbing from the
                                    lock, a first load that is activated and a
                                    second held in the shadow. Every scrub word takes
                                    the active bank up to cycle t + 2 of the second
                                    commit, and A, S, A, S from cycle t + 3 on
parity_cycle_pass_f16         337   both banks valid, and two pass-ending scrub
                                    crossings of each bank read at T_SCORE + 1, where
                                    PASSb must equal its value in cycle 3 of the
                                    crossing, and two at T_SCORE + 2, where it must
                                    be one more
parity_cycle_commit_f16       617   four reloads of the shadow after a pass of it,
                                    with the trailer beat placed at cycle t. The
                                    field of the loaded bank in SCRUB_STEP or
                                    SCRUB_PASS must read its value before the commit
                                    at t + 2 and 0 at t + 3. A swap after the second
                                    reload makes both banks the target
parity_cycle_load_f16         491   six injected loads with RUN clear, so the banks
                                    alternate and each commit is activated.
                                    PARITY_INJECT is read in the write cycle w of the
                                    LOAD (ARM set) or in w + 1 (ARM clear, WORD and
                                    LANES kept). STATUS is read at d + 1 (PERRb clear)
                                    or d + 2 (PERRb set), where d is cycle T_SCORE of
                                    the crossing of the activation cycle, the first
                                    failure of the bank after its commit. PERRb was
                                    set before the LOAD in the last four loads
parity_cycle_spy_full_f16,    248,  a valid event in every crossing, a window of BX
parity_cycle_spy_scores_f16   248   10 to 17, and spy frames of 20 lines on a ring of
                                    4 in full and in scores mode. Each line of the
                                    last ring is read back from memory. Its word beat
                                    must equal the released word, and for a word with
                                    STATUS SCRUB the trigger bits must be clear and
                                    the feature beats zero. ERR_SHORT, ERR_LONG,
                                    ERR_LATE and ERR_MISSING must read 0
============================= ===== ====================================================

Each run takes about a second. The seven runs passed at seed 11 and at seeds
1 to 5.

9.6 Limits
----------

In parity_live, a crossing in flight at a flip or restore may show either
outcome in the class that the node decides. For those classes the run checks
that the word matches one of the two outcomes and that the registers follow
it, but not which of the two the design gave. Flips under traffic are made in
the active bank only, with no load, swap or reset among them, and the shadow
bank is flipped only while no crossing of it is in flight.

