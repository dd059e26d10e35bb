.. ============================================================================
.. design_review.rst : design review findings and their coverage
.. ============================================================================

==============================
Etna-BDT design review record
==============================

1. Findings
===========

The architecture was reviewed before design work by working concrete cases
through it. Every finding below was shown with a failing case, and the plan was
changed as stated. The last column names the test or run that covers each fix
in this repository, or says that none does yet.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - Id
     - Severity
     - Failing case
     - Fix, or reason for none
     - Covered by
   * - DR-1
     - high
     - Full-mode spy with lines entering the buffer whole: features pass at
       cycles 10 to 17 and the word at 90, so a 64-beat buffer fills with 7
       waiting lines and every frame truncates with an idle memory.
     - 256-beat spy buffer, a 9-beat line slot reserved when the features
       pass, the word beat filled in at release, bursts only for complete
       lines.
     - Top-level runs ``spy_full`` and ``spy_full_rate`` (full mode with
       responses at 400 ns, no truncation, no skipped frame), spy checker
       (occupancy, complete lines only).
   * - DR-2
     - high
     - Playback at 400 ns read latency with a 16-line buffer and one line per
       read loses about one crossing in ten.
     - 32-line playback buffer, two contiguous lines per 16-beat read, strided
       frames specified to 375 ns.
     - Top-level runs ``play_contig`` (400 ns, no playmiss) and
       ``play_strided`` (375 ns, no playmiss). ``play_slow`` shows playmiss
       above the cover.
   * - DR-3
     - high
     - Playback disabled with reads in flight and enabled again with a new
       base plays the old lines as the new frame's first lines, and enabling
       switched the source before any line had arrived.
     - Disable stops issuing and drains every read before a new enable. The
       source switches at a crossing boundary once 24 lines are buffered.
     - Top-level run ``play_toggle``, playback checker (drain before a new
       enable).
   * - DR-4
     - high
     - RUN set before the first orbit marker left the timebase unaligned, and
       aligning with RUN clear moved the phase under crossings in flight.
     - The first marker after reset locks phase and BX and restarts the path.
       No word before lock. After lock the phase never moves and BX is a label.
     - Top-level tests ``orbit_lock``, ``orbit_bx``, ``orbit_phase`` and
       ``orbit_missing``.
   * - DR-5
     - high
     - Spy write responses 400 ns late: frames reported done before their
       bursts were acknowledged, and an error was flagged on the wrong frame.
     - Each burst carries its frame number in an in-order queue beside the
       write response channel. Status is set when the last response returns.
     - Top-level run ``spy_bresp`` (SLVERR on a frame with later frames in
       flight, DECERR on the second burst of a split line).
   * - DR-6
     - high
     - 96 bin muxes of 64:1 x 7 bits as mux trees cost about 42,000 cells on
       ASAP7, so the build lands near 70,000 against 60,000.
     - One-hot decode plus AND-OR per bin select. Predecoded selects in the
       node RAMs remain as the next step.
     - ``make synth``: 55,861 standard cells, engines 27,316. The bin select
       is mapped onto three-term AND-OR cells behind a cell wrapper, because
       the generic mapping cost 486 cells per select.
   * - DR-7
     - medium
     - Four base scores, four thresholds and the slot class map are 164 bits
       and do not fit one 128-bit constants word.
     - Two constants words, counted in the length and the CRC.
     - tools/test_tools.py and every top-level load.
   * - DR-8
     - medium
     - A 4-class ensemble of 40 trees per class needs 12 slots at one class
       per slot, against 10.
     - Each class is grown with a tree quota of whole slots, and the image
       carries the slot class map.
     - Trainer and ``ort_check`` on the default model.
   * - DR-9
     - medium
     - With 4 engines and DEPTH 4 the word is ready near cycle 48 and waits 42
       cycles, so a four-word sequencer overflows.
     - The sequencer holds six words.
     - Top-level tests ``build_f64_e4_d4_c4`` and ``build_f16_e4_d4_c1``,
       sequencer checker.
   * - DR-10
     - medium
     - A glitch SOF at phase 8 after a complete event overwrote the first beats
       of the good event.
     - Once the window's event has taken the slot, or an SOF can no longer end
       by phase 9, the beats are dropped and counted as an extra event. An SOF
       inside an open event closes it short.
     - Top-level test ``ops`` (every framing op, ``extra`` and ``sofopen``
       among them) and ``ops_f16_e4_d4_c1``.
   * - DR-11
     - medium
     - Playback enabled in the middle of a full-mode spy frame left stale
       feature beats under a clean frame status.
     - Spy mode, enable and park changes and the playback switch take effect at
       the next spy frame start, and the frame status records the mode.
     - Top-level runs ``spy_mode_change`` and ``play_spy``.
   * - DR-12
     - medium
     - A crossing captured as invalid replays as valid all-zero features, so
       its replayed word can differ.
     - No fix. The playback budget of 8+1 beats per crossing leaves no room to
       read the word beat, so playback replays features only, as specified.
     - Top-level runs ``play_invalid`` and ``play_spy`` (round trip).

2. Second review
================

A second reading of the plan against the requirements found the cases below.
Nothing was run for them at the time of the reading.

.. list-table:: Second review findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - Id
     - Severity
     - Failing case
     - Fix, or reason for none
     - Covered by
   * - DR-13
     - high
     - Spy armed in full mode before the first orbit marker reserves lines for
       crossings that lock later drops. Their words never come, so the buffer
       fills with lines that never complete, or old features are stored with
       another crossing's word.
     - The spy opens frames and reserves lines only for crossings at or after
       the lock crossing (specification, spy section).
     - Top-level run ``spy_before_lock``.
   * - DR-14
     - high
     - A long write stall fills the spy buffer, and the next frame cannot admit
       its first line. A frame with no line has no burst and no queue entry,
       so it never completes, and later frames wait behind it.
     - A frame whose first line cannot be reserved is not opened. Its store is
       kept for the next frame, SPY_SKIPPED counts it and SPY_ERR is raised.
     - Top-level run ``spy_stall``.
   * - DR-15
     - medium
     - Two parts of the plan gave different rules for a phase-0 orbit marker at
       an unexpected BX, so crossing ids differed between the readings.
     - One rule, whatever RUN is: a phase-0 marker at an unexpected BX is
       counted, flagged and reloads BX. An off-phase marker changes no counter.
     - Top-level test ``orbit_bx``.

3. Review of the spy and playback RTL
=====================================

A reading of the spy, playback and AXI4 port RTL after they were run at the
top level found the cases below.

.. list-table:: RTL review findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - Id
     - Severity
     - Failing case
     - Fix, or reason for none
     - Covered by
   * - DR-16
     - high
     - The port presented the W beats of a spy burst only after its AW had
       been accepted. A subordinate that raises AWREADY only with WVALID, as
       AXI4 allows, never accepts the AW, so the spy and every frame stall.
     - W beats go to the pins in burst order whether or not their AW has been
       accepted, and AW and W keep the same burst order.
     - Top-level runs ``spy_wfirst`` (AWREADY waits for WVALID), ``spy_wlast``
       (AWREADY waits for the last W beat) and ``spy_afirst`` (WREADY waits
       for the AW), each at the full-capture load with no truncated or
       skipped frame. ``spy_wfirst`` stalls on the design before the fix.
       Spy and port checkers (W leading AW, WLAST on beat AWLEN + 1) and the
       ``axi_port`` proofs of ``make formal``.
   * - DR-17
     - high
     - Round-robin read arbitration gave a model load half of the reads, so
       playback at 400 ns lost 689 crossings during a load and 147 after its
       commit in ``all_at_once``.
     - Playback reads take precedence at the port. The loader takes the read
       slots that playback leaves, and one slot is kept for a waiting loader
       read so that a load always finishes.
     - Top-level runs ``play_load`` and ``all_at_once`` (contiguous lines at
       400 ns, no playmiss in the whole run, where ``play_load`` gave 830 on
       the design before the fix), ``play_load_enable`` and ``play_load_strided`` (the
       load commits beside strided playback at 375 ns). The playmiss of the
       strided case is rule 3 of the interface specification, section 11.4.

4. Review of the read share, commit timing and counters
=======================================================

A later review of the port's read share beside playback, the commit and
ABORT timing of the loader, and the error counters found the cases below.

.. list-table:: Later review findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - Id
     - Severity
     - Failing case
     - Fix, or reason for none
     - Covered by
   * - DR-18
     - high
     - A model load beside contiguous playback at 400 ns at F16_E4_D4_C1:
       the loader held up to 15 reads, and a subordinate that returns read
       data in AR order put about 240 cycles of loader data ahead of a
       playback read, more than the 84-cycle margin of that build, so 37
       crossings were lost (``play_load_f16``). F32_E5_D5_C2 lost 23.
     - While playback is enabled a loader read goes to the pins only while
       fewer than 2 loader reads are outstanding, so at most 32 cycles of
       loader data can precede a playback read. The interface
       specification, section 9.3, gives the margin of every build and the
       strided latency up to which a load keeps every crossing (99 cycles).
     - Top-level runs ``play_load``, ``play_load_f16``, ``play_load_f32``,
       ``play_load_f64_e4`` (contiguous at 400 ns) and ``play_load_bound``,
       ``play_load_bound_f16`` (strided at 99 and 105 cycles), all with no
       playmiss. The testbench counts loader reads beside playback in every
       playback run. Port checker ``a_loader_bound`` and its proof in the
       ``axi_port`` count task of ``make formal``.
   * - DR-19
     - medium
     - The commit and the last cycle in which ABORT acts were specified from
       the cycle the trailer beat reached the loader, one cycle after its
       handshake at the AXI4 pins, so a testbench timed at the pins expected
       MODEL_OK and ``irq`` one cycle early and an ABORT two cycles after
       the trailer beat to be ignored (``abort_commit_f16``).
     - The specification (sections 9.1, 9.2 and 10.4) gives every cycle from
       the handshake of the trailer beat at the pins. The design was not
       changed.
     - Top-level run ``abort_commit_f16`` (ABORT accepted from three cycles
       before to four cycles after the trailer beat, with good and failing
       trailer beats) and the loader checker assertions ``a_abort_ends``,
       ``a_abort_no_commit``, ``a_abort_cause`` and ``a_abort_ignored``.
   * - DR-20
     - medium
     - The testbench compared error-counter reads in the two cycles after a
       burst of register accesses as if the error of the previous cycle were
       already counted, and removed an error decided in the cycle before a
       clear. Either can show a counter one off from the model without a
       fault in the block, and is the likely cause of the ERR_LATE reading of
       4 where the model gave 5 in one ``long_random`` run.
     - The specification (section 10.2) gives the cycle in which each error
       is counted, and the testbench expects every counter and the INPUT_ERR
       and ORBIT_ERR bits of IRQ_STATUS at exactly that cycle in every test.
     - Every top-level run that reads a counter (13,547 counter reads and
       17,529 IRQ_STATUS reads compared exactly at seed 11), ``regs`` and
       ``regs_f16_e4_d4_c1`` with a read at every phase around a decision,
       and ``make sweep``.
   * - DR-21
     - low
     - The specification gave PLAY_START and PLAY_DONE as raised within two
       cycles of the crossing's cycle 0 and no cycle for the PLAY_ERR of a
       playmiss crossing, so a testbench could not tell whether a W1C
       accepted at cycle 0 of such a crossing meets the event (``play_irq``
       failed at 40 of 100 swept seeds with ``irq`` low for one cycle).
     - The specification (sections 10.4 and 11.2) sets the three bits at the
       end of cycle 1 of the crossing, and a W1C meets its event only when
       it is accepted in that cycle. The design was not changed.
     - ``play_irq`` at every swept seed, kept as runs of their own in the
       test list, and the playback interrupt mirror of the testbench in
       every playback run.

5. Review of the second model bank
==================================

The plan for the second model bank was reviewed before any design work by
working concrete cases through it. Every finding below was shown with a
failing case, and the plan was changed as stated.

.. list-table:: Second model bank findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - Id
     - Severity
     - Failing case
     - Fix, or reason for none
     - Covered by
   * - L-2
     - high
     - Model m1 is active and RUN is cleared. Software reloads m2 with
       MODEL_BASE, MODEL_LEN and LOAD, polls MODEL_OK and sets RUN. The
       commit only made the shadow valid and waited for a SWAP that the
       sequence never writes, so m1 kept deciding with no error.
     - A commit activates the loaded bank at the next crossing boundary
       when RUN is clear or the active bank is not valid. Only a commit
       while RUN is set and a valid bank is active waits for a SWAP
       (interface specification, sections 12.2 and 12.3).
     - Top-level runs ``first_load_f16`` (first commit activates with RUN
       clear and set, before and after the lock), ``reload_run_clear_f16``
       (the load sequence with RUN cleared, three times, every crossing after
       the RUN write on the new bank) and ``meetings_f16`` (RUN set and
       cleared in the commit cycle, an activation in an orbit boundary
       cycle). Unit testbench ``bank_control``, scenarios A and C. Cover
       points ``activation_locked``, ``meet_activation_orbit`` and
       ``meet_run_commit``.
   * - L-3
     - high
     - The first load commits and waits up to 10 cycles for its
       activation. A SWAP written in that gap saw a valid shadow and was
       taken, and the boundary then made the invalid bank active. One CTRL
       write of LOAD and SWAP let a swap fire into a bank being loaded.
     - SWAP is refused while a load runs, while a commit waits for its
       activation, before lock, with no valid shadow and with LOAD in the
       same write. An accepted LOAD clears the valid bit of its target at
       once, and a swap whose target is not valid at the boundary is
       cancelled (section 12.5).
     - Top-level runs ``refusals_f16`` (every refusal cause at its cycle,
       SWAP with LOAD on a first load and on a shadow load with VALID read
       from w + 1, SWAP in the commit cycle, from t + 3 and in the
       activation cycle) and ``shadow_slverr_f16`` (NO_SHADOW after a failed
       shadow load). ``load_after_swap`` and ``load_after_swap_f16`` refuse
       a SWAP in the wait (LOAD_BUSY). ``make formal``, ``bank`` task ``control``
       (``f_pending_shadow``, ``f_write_owner``, ``f_write_target``) and task
       ``reach`` (``r_swap_refused``). Unit testbench ``bank_control``,
       scenarios A and B. Cover points ``swap_with_load``,
       ``swap_unlocked``, ``swap_pending``, ``swap_load_busy``,
       ``swap_load_wait``, ``swap_activating``, ``swap_no_shadow``,
       ``meet_swap_commit`` and ``meet_swap_activation``.
   * - L-4
     - high
     - With a swap pending, a LOAD of m3 was refused and nothing cleared
       MODEL_OK, so the poll read the 1 left by m2 and m2 went live at the
       boundary. MODEL_OK also stayed 1 while a LOAD waited for the drain
       after a swap.
     - MODEL_OK is cleared in the cycle after the LOAD write is accepted,
       whether the load starts, waits or is refused, and a refused LOAD
       ends as a failed load with cause SWAP (sections 12.2 and 12.5).
     - Top-level runs ``refusals_f16`` (LOAD with a swap pending: MODEL_OK
       clear, BUSY and DRAIN at w + 1, CAUSE SWAP at w + 3, LOAD_ERR, no
       read) and ``meetings_f16`` (LOAD refused in the boundary cycle, and
       loads from t + 3 and in the activation cycle that wait with MODEL_OK
       clear), and ``load_after_swap`` and ``load_after_swap_f16`` (MODEL_OK
       clear and LOAD_WAIT set from w + 1 to s). Cover
       points ``load_swap``, ``load_wait``, ``meet_load_boundary`` and
       ``meet_load_activating``.
   * - L-5
     - high
     - A one-port RAM per bank for every table takes the default build to
       about 62,500 cells against the 60,000 target, through the selects
       after the RAMs, a second address mux per RAM and the second
       constants.
     - Both banks of each cut table share one RAM of twice the depth,
       written from a queue in the lanes' free read cycles. Node levels
       whose doubled table fits a register-file macro use one 1R1W macro
       with the bank as the top address bit, and a level whose table of
       one bank fits one uses a 1R1W macro per bank. Only the deeper node
       levels and the leaf table have a one-port RAM per bank and a select
       after the RAMs, written as an AND-OR with a registered one-hot
       select.
     - ``make synth`` (cells of the default build). ``make formal``,
       ``bank`` task ``cut`` (``f_cut_owner``, ``f_cut_target``) and task
       ``reach`` (``r_cut_write``, ``r_head_waits``). Top-level runs
       ``shadow_load`` and ``shadow_load_f16`` (a shadow load at full trigger
       rate with every word unmasked) and ``swap``, ``swap_f16``,
       ``swap_f32`` and ``swap_d8`` (every word scored on a separate model of
       its own bank's image, with reloads of the shadow at the reduced
       builds).
   * - L-6
     - medium
     - A SWAP_ORBIT more than 2^31 orbits behind the count compares as the
       future in 32-bit serial arithmetic, so the swap stays pending and
       every LOAD is refused.
     - The specification limits SWAP_ORBIT to less than 2^31 orbits ahead
       (section 12.4). STATUS.SWAP_PEND shows a pending swap and ABORT
       cancels it. A wider counter was not added, because the value is
       written just before SWAP and does not go stale.
     - Top-level run ``refusals_f16`` (SWAP_ORBIT more than 2^31 orbits
       behind stays pending over a boundary with SWAP_PEND read set, then
       ABORT, and 2^31 - 1 behind swaps at the next boundary). Unit
       testbench ``bank_control``, scenario B (2^31 never swaps, 2^31 - 1
       does). Cover point ``swap_abort``.

6. Review of the block edge
===========================

The paths that pass through a unit with no register, found earlier with
OpenSTA on the synthesized units, were read against the period. The finding
below was shown on those paths, and the design was changed as stated.

.. list-table:: Block edge findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - Id
     - Severity
     - Failing case
     - Fix, or reason for none
     - Covered by
   * - DR-22
     - high
     - A CTRL write with ABORT ran in one cycle from the AXI4-Lite AW and W
       pins through the register decode and the loader's ABORT gate to the
       commit input of the event input. After 1,250 ps at the pins, the
       three units had 450, 300 and 500 ps. LOAD, SWAP, SWAP with LOAD and
       the PRESCALE writes took the same kind of path, and the orbit marker
       ran from its pin through the event input's bank-reading flags into
       the loader. A command path that starts at an input pin and crosses three
       units cannot be closed without the timing of the logic around the
       block.
     - The AXI4-Lite subordinate registers the write, so a write acts in the
       cycle after its handshake and BVALID follows one cycle later, and the
       orbit marker is registered at its pin, so the timebase runs one cycle
       behind it (interface specification, sections 3.2 and 10.1). Every
       command strobe and field leaves the registers from a register, and
       the budgets of the pin paths were removed from syn/constraint.sdc.
     - Top-level runs ``meetings_f16``, ``refusal_cycles_f16``,
       ``reset_boundary``, ``reset_boundary_f16``, ``abort_commit_f16``,
       ``regs`` (reads in the write cycle and in the BVALID cycle),
       ``reset_mid`` (a write and markers that meet a reset) and the exact
       counter reads of every run, at the cycles of this change. Unit testbench ``bank_control`` (every write and
       marker driven on the pins in the cycle before it acts, BVALID in the
       cycle after the write cycle) with the register checker (no AW or W
       taken in the write cycle, BVALID two cycles after the handshake).
       ``make formal``, ``bank`` tasks
       ``control``, ``cut`` and ``reach``. OpenSTA on the synthesized
       registers, event input, model loader, decision and playback.

7. Review of parity scrubbing
=============================

The plan for parity scrubbing of the node tables was reviewed before any
design work by working concrete cases through it, and once more after the
first area measurement of one engine with the checks. Every finding below
was shown with a failing case, and the plan was changed as stated.

.. list-table:: Parity scrubbing findings
   :header-rows: 1
   :widths: 6 8 30 28 28

   * - Id
     - Severity
     - Failing case
     - Fix, or reason for none
     - Covered by
   * - P-1
     - high
     - Area: the build with two banks was at 59,854 cells, and parity was
       estimated at about 2,300 cells once the loader's parity generators,
       the wider bank selects, the capture and the new registers were
       counted, which lands near 62,200 against 60,000.
     - Cells were freed first, as a change of its own measured by
       ``make synth`` (56,290 cells): storage written rarely or read at
       fixed cycles moved into 32x46 register files. Engine and level are
       not captured.
     - ``make synth``: 58,954 cells with parity scrubbing, 303 RAM macros
       (Etna-BDT measured results, section 1.1).
   * - P-2
     - high
     - A scrub window at the abort gap and playback of a frame captured from
       BX 0, switched in at BX 1231, put filled crossings in the window, and
       120 of them an orbit were not evaluated.
     - A crossing fed by playback is never a scrub crossing, and no step
       advances for it (interface specification, section 13.3).
     - Top-level run ``parity_play_f16`` (two frames of 127 lines, both
       source switches inside the window), cover points
       ``meet_play_window`` and ``meet_stream_window``, event input checker
       (no playback crossing is a scrub crossing).
   * - P-3
     - medium
     - One upset in a root node of slot 4 (class 1) masked every class of
       every crossing, although classes 0, 2 and 3 summed no leaf of slot 4.
     - The failure of each slot is steered by the slot class map into a
       PERR bit per class, and only those classes are masked.
     - Top-level runs ``parity_flip``, ``parity_flip_f16``,
       ``parity_flip_f32`` and ``parity_flip_d8`` (every word walked through
       the tables in the testbench, PERR and trigger bits per class),
       engine checker (failure of each slot against the XOR of the node RAM
       read data of its bank), decision and score reduction checkers.
   * - P-4
     - medium
     - A bank loaded into the shadow with a swap an hour ahead took an upset
       that no crossing read until after the swap.
     - While the shadow is valid and no load runs, scrub crossings
       alternate between the active and the shadow bank (section 13.4).
     - Top-level run ``parity_shadow_f16`` (flips in a shadow with a swap
       pending 1,000 orbits ahead, found by scrub crossings of the shadow),
       cover points ``meet_load_scrub_cycle0`` and ``meet_load_scrub_flight``
       (a LOAD into the shadow meeting a scrub crossing that took it).
   * - P-5
     - medium
     - A swap in the middle of a pass read steps 0 to 19 of one bank and 20
       to 31 of the other, and a pass read as finished before its last
       check had reached the decision.
     - One step count and one pass count per bank, both restarted by a
       commit into the bank. A pass is counted in cycle T_SCORE + 1 of its
       last crossing.
     - Top-level run ``parity_swap_pass_f16`` (three swaps inside passes,
       SCRUB_STEP and SCRUB_PASS read around each boundary against the
       model), ``parity_random`` and ``parity_random_f16``, cover point
       ``parity_pass``.
   * - P-6
     - medium
     - A LOAD into the former active bank 20 cycles after a swap cleared its
       sticky error bit, and a failure of a crossing of the old contents
       then set it again on the new model.
     - The sticky bit of a bank is cleared at the commit of a load into it,
       not at the LOAD.
     - Top-level run ``parity_swap_pass_f16`` (a failing bank swapped out
       and reloaded 20 cycles after the boundary, the bit set until the
       commit and clear after it), registers checker.
   * - P-7
     - medium
     - ERR_PARITY held in a register file read its old count in the first
       cycle after a reset.
     - The counter row has a flop that reset sets, so a read returns 0 and
       the next increment writes 1.
     - Top-level run ``parity_reset_f16`` (every counter, ERR_PARITY and the
       parity registers read from the first cycle after a reset in a
       crossing of the window), ``reset_counters``.
   * - P-8
     - high
     - One engine with the checks and forced branches grew by 251 cells,
       because the node word was registered for the check and the scrub
       control was pipelined in every engine.
     - The check is an XOR tree on the selected word beside the compare,
       with its one-bit result registered, and the scrub flag and step bits
       come from one control pipeline in the bin banks. Budget about 120
       cells per engine.
     - ``make synth``: 1,803 cells for one engine in the whole build, 88
       more per engine than before parity over all 16. Synthesized alone
       the engine grew by 129 cells, from 1,691 to 1,820, which is above
       the budget (Etna-BDT measured results, section 1.1).
