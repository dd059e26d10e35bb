.. ============================================================================
.. results.rst : Etna-BDT measured results
.. ============================================================================

==========================
Etna-BDT measured results
==========================

1. Synthesis
============

The default build (F64_E16_D6_C4) is synthesized on ASAP7 at 400 MHz by
``make synth`` with the OpenROAD flow in ``$FLOW_HOME``. The flow's settings
are given with their reasons in syn/config.mk, and ``make pnr`` uses the same
syn/config.mk and syn/constraint.sdc. The AND-OR cell wrapper of the bin
select is inlined before the coarse synthesis passes (syn/canonicalize.tcl),
which took ``make synth`` from about an hour to about 8 minutes.

1.1 Cells per unit
------------------

The cells of each unit from ``make synth`` are given in the following table.
Cells are standard cells outside the RAM macros.

================  ======  ==========  ==========  ===============
Unit               Cells  Sequential  RAM macros  Before parity
================  ======  ==========  ==========  ===============
etn_event_in       1,777         222           3            1,402
etn_binning        4,764       1,092          68            4,714
etn_bin_bank       5,424       1,501           0            5,341
engines (16)      28,856         736         208           27,448
etn_score_reduce   1,701         208           3            1,744
etn_decision       1,252         203           3            1,158
etn_latency_seq       28           5           3               29
etn_model_loader   4,355         520           0            3,929
etn_spy            4,548         468           9            4,528
etn_playback       1,981         360           4            1,828
etn_axi_port       1,017         218           0            1,017
etn_regs           3,509         919           2            3,152
total             59,212       6,452         303           56,290
================  ======  ==========  ==========  ===============

Storage that is written rarely or read at fixed cycles is held in 32x46
register files: the words of the latency sequencer, the crossing labels and
the thresholds of both model banks in the decision, the base scores and the
slot class map of both banks in score reduction, and the error and rate
counters of the registers, whose increments are committed one row a cycle.
The flow inserts no buffer on wires that only pass a net between module
ports (``SYNTH_INSBUF`` of syn/config.mk), which took about 1,000 cells out
of the count. Units whose RTL did not change moved by up to about 150 cells
between synthesis runs.

The last column gives the cells of the same run on the RTL of commit
4c17e29, before parity scrubbing. Parity scrubbing added 2,664 cells in all.
Against the build of release 1.2 (58,954 cells), the withdrawal of playback
requests whose line is taken added 176 cells to playback and the SLOTS check
17 to the loader.
In the whole build one engine holds 1,803 cells, 88 more than the average
engine before parity. Synthesized alone by the flow's synthesis step
(``ETN_UNIT=engine``), the engine grew from 1,691 to 1,820 cells, 129 cells
against the budget of about 120, and its worst setup slack before placement
went from +618 to +642 ps. The XOR tree of the parity check sits in the bin
select, where it takes the cut bits in the inverted form that the compare
already uses. The engine first built with the tree beside the bank select
had grown by 265 cells, because synthesis merged the tree into the select.

An earlier trial of the checks, which registered the whole node word for
the check and kept the scrub control in every engine, grew the engine by 251
cells.

1.2 Timing before placement
---------------------------

The setup timing of the same ``make synth`` run, at the slow corner and before
placement, is given in the following table. Hold is checked only in the unit
layouts of section 3.

==============================  ===========
Figure                          Value
==============================  ===========
Worst setup slack, WC, 400 MHz  +377 ps
Failing setup endpoints         0 of 15,173
Wire parasitics                 none
Hold                            not checked
==============================  ===========

1.3 Timing exceptions
---------------------

``rst_n`` has a maximum input delay of 10 % of the period instead of 50 %,
because it comes from the synchronizer flop beside the block and gates the
valids, readies and ``irq`` combinationally. They must be low in every cycle
in which ``rst_n`` is low.

Port delays are taken against a virtual clock with a source latency of
200 ps, which stands for the clock tree of the logic on the far side of each
port. The same figure is the ideal latency of the core clock before clock
tree synthesis. The insertion delay measured in each unit after clock tree
synthesis is given in section 3.2.

Every input has a minimum delay of -50 ps and every output one of +50 ps, so
across each boundary between units the two add up to zero. A driving unit is
checked to hold its output until 150 ps after the virtual edge, and the
receiving unit assumes no change before that point, so the hold margin of a
boundary is checked once, split between its two sides.

2. Port budgets
===============

Every port of a unit is timed against the virtual clock of
syn/constraint.sdc. A path between two units is split at the boundary, and
the output delay of the driving unit and the input delay of the receiving
unit leave the rest of the period to each side, so the two sides add up to
one period.

Every unit output is a register or is decoded from registers of its own
unit, except on the paths of the following table, which pass from an input
to an output with no register. They were found with OpenSTA on the
synthesized units, and each chain of units on them is given budgets that add
up to one period. Every other port keeps half the period at each end.

=================  =======================================  ===================================
Unit               Path                                     Chain and budget (ps)
=================  =======================================  ===================================
AXI4 port          loader and playback AR request to the    source 800, port 450, pins 1,250
                   AR pins
AXI4 port          AR request or ARREADY to the grant back  source 800 or pins 1,250, port 700
                   to the source                            or 250, source 1,000
AXI4 port          spy W beat to the W pins                 spy 1,000, port 250, pins 1,250
AXI4 port          WREADY to the spy                        pins 1,250, port 200, spy 1,050
spy                AWREADY of the port's address queue to   port 500, spy 500, port 1,500
                   the spy's AWVALID
event input        ORBIT_LEN to the BX and orbit counts     registers 500, event input 1,250,
                   read by the registers                    registers 750
event input        playback source select to the line take  playback 700, event input 850,
                                                            playback 950
event input        ORBIT_LEN, or the loader's bank valid    registers 500 or loader 1,250,
                   flags and busy flag, to the banks being  event input 1,165 or 415, loader
                   read, which the loader uses in the same  835
                   cycle
event input        SCRUB window to the scrub decision and   registers 500, event input 1,165,
                   the banks being read, which the loader   loader 835
                   uses in the same cycle
model loader       ABORT from the register flops to the     registers 1,250, loader 750,
                   load-done, load-error and commit pulses  registers or event input 500
model loader       LOAD from the register flops, or the     registers or event input 1,250,
                   pending swap, to the injection take      loader 750, registers 500
                   that clears PARITY_INJECT.ARM
playback           frame start to the source flag           event input 1,550, playback 250,
                                                            registers 700
playback           enable and frame settings to the busy    registers 500, playback 800,
                   and source flags                         registers 1,200
=================  =======================================  ===================================

The two rows of parity scrubbing were added after the first layouts of
the event input and the loader on its RTL failed on these paths with the
default split (-124.3 ps and -116.5 ps at WC), and the synthesized units of
release 1.2 (event input, binning over its lane blocks, bin banks, engine,
score reduction, decision, latency sequencer, loader and registers) were
then searched again for paths from an input to an output by
syn/through_paths.tcl, run through the flow's ``run`` target on each
``1_synth.odb``. It found no others apart from those of ``rst_n``. On the
RTL of this version the loader, spy and playback, whose RTL changed after
release 1.2, were searched in the same way. They hold the paths of the table
and three more in playback, which the table does not list. Their chains add
up to one period because the budgets at each boundary do, as the following
table gives.

=================================================  ===================================
Playback path                                      Chain and budget (ps)
=================================================  ===================================
enable to the AR request of the AXI4 port          registers 500, playback 300, port
                                                   450, pins 1,250
enable to the source select of the event input     registers 500, playback 200, event
                                                   input 850, playback 950
read valid and last of the AXI4 port to the busy   port 500, playback 800, registers
flag                                               1,200
=================================================  ===================================

The AXI4-Lite subordinate registers every write and the event input
registers the orbit marker at its pin, so no path starts at the AXI4-Lite
or orbit pins and passes through a unit. The playback frame start keeps its
earlier split of 250 ps in playback, although it now leaves the event input
from a register, so that the playback layout of section 3 still holds.

3. Layout
=========

3.1 Flow
--------

``make pnr`` lays out the default build unit by unit at its shipped size with
the OpenROAD flow. ``make pnr UNIT=name`` lays out one unit and
``make -j N pnr`` runs N units side by side, each with the flow's own make
run serially. The units are the event input, one binning lane (bin_lane),
the bin banks, one tree engine (the 16 are identical), score reduction,
decision, latency sequencer, model loader, spy, playback, AXI4 port, and the
registers with the AXI4-Lite subordinate (regs). The whole binning unit is
laid out by ``make pnr-binning_hier`` with its eight lanes as hard blocks
(section 3.4). ``etn_top`` holds no logic of its own, only the wiring between
the units.

A unit's interface ports become flat ports in synthesis (``csr.run`` becomes
``csr_run``). Units with RAM macros get a fixed core (engine 220 um, event
input 90 um, playback 110 um, lane 200 um, binning 277 by 383 um, and 70 um
for score reduction, the decision and the latency sequencer, which hold three
32x46 register files each), the bin
banks a core sized by their 2,688 bin outputs, and the rest a core at 30 %
utilization. The target passes a macro halo of 5 um to the flow, because
with the 2 um halo of the config the power grid cannot reach the slivers of
rows left between macros.

The flow repairs hold after clock tree synthesis and stops when the buffers
it has added reach 20 % of the instances. The decision, latency sequencer,
score reduction, event input, spy, playback and AXI4 port repair instead from
syn/cts_repair.tcl, which runs the same repair again while it stops at that
allowance. Their inputs load register-file and RAM write pins, which hold
for up to 50 ps and sit late on the clock tree. The first layout of the
decision with the minimum port delays of section 1.3 stopped in the flow's
own repair with 589 hold buffers and -57.0 ps of hold left, and the layout of
section 3.2 inserted 899.

After the flow, syn/pnr_sta.tcl times the layout with extracted parasitics at
each corner. syn/pnr_report.py fails the unit unless every net is routed, the
router reports no DRC violation, no setup or hold slack is negative at WC and
BC at 2,500 ps, and every port except ``clk`` has both a minimum and a
maximum delay.

3.2 Units
---------

Every unit was laid out by ``make pnr`` on the RTL of this version with the
minimum port delays of section 1.3, on one 8-core machine of 24 GB. Up to
six layouts shared it with test runs, so their minutes below are longer than
on an idle machine. The spy was stopped twice in detailed routing when the
machine ran out of memory and was resumed from its global routing
(``PNR_RESUME=1``), and the minutes below do not count a routing that was
stopped. The engine (5 cores), the bin banks and the lane (3 cores each)
were laid out later, side by side with no test list beside them. The engine's
detailed routing peaked at 13.0 GB, and two earlier attempts of it beside
other layouts had been stopped by the lack of memory.

The size of each layout of this version is given in the following table.
Core area is the cell area over the utilization that the flow reports.
Minutes is the total of the flow's own stage times.

================  =====  ======  ========  ============  =======  ========
Unit              Cells  Macros  Core um2  Hold buffers  Minutes  make pnr
================  =====  ======  ========  ============  =======  ========
etn_event_in      3,836       3     6,242         1,201       29  PASS
etn_bin_lane      1,590       8    36,059           731        8  PASS
etn_bin_bank      8,243       0    11,099           298       34  PASS
etn_engine        6,863      13    44,046         1,307       28  PASS
etn_score_reduce  2,700       3     3,579           274       23  PASS
etn_decision      2,772       3     3,511           899       21  PASS
etn_latency_seq     491       3     3,720             7       18  PASS
etn_model_loader  5,077       0     2,074           437       47  PASS
etn_axi_port      2,707       0       493           511       13  PASS
etn_spy           6,607       9     8,464           985       49  PASS
etn_playback      4,168       4     9,888         1,127       45  PASS
etn_regs          5,207       2     2,610           573      164  PASS
================  =====  ======  ========  ============  =======  ========

The timing of each layout is given in the following table. Slack is in ps
after clock tree synthesis with extracted parasitics. The insertion delay and
skew, in ps, are those of the core clock at its rising edge, against the
SDC's figure of 200 ps.

================  ========  =======  ========  =======  =============  =============  ====
Unit              WC setup  WC hold  BC setup  BC hold  Insertion min  Insertion max  Skew
================  ========  =======  ========  =======  =============  =============  ====
etn_event_in         +17.0    +33.0    +231.0    +11.0             96            216   120
etn_bin_lane        +594.2    +64.7    +877.0     +9.2             96            225   129
etn_bin_bank        +515.9    +39.1    +897.4    +35.0            126            270   144
etn_engine          +113.5    +75.3    +642.1    +21.6            130            253   123
etn_score_reduce    +143.1    +47.1    +640.6     +6.6             64            137    73
etn_decision        +640.9    +20.7    +876.2     +9.5             99            250   151
etn_latency_seq     +813.5    +48.3    +913.1    +23.0             39             94    55
etn_model_loader     +21.5    +22.9    +448.5     +7.5             87            209   122
etn_axi_port         +49.5    +40.4    +171.4     +8.7             55            118    63
etn_spy             +198.5    +69.0    +364.3    +13.5             84            189   106
etn_playback         +37.8    +33.9    +124.0    +15.9            119            258   139
etn_regs            +310.1    +20.5    +336.6    +11.4            103            255   152
================  ========  =======  ========  =======  =============  =============  ====

The worst hold path that the repair met after clock tree synthesis, as its
log gives it with the 20 ps margin, ended at a register, register-file or
RAM pin loaded from an input in the engine (-313.2 ps), the lane, the bin
banks, playback, the decision, the registers and the loader. In score
reduction, the latency sequencer and the AXI4 port, whose clock trees are the
shortest, it ended at an output (-29.2 ps at most, in the AXI4 port at read
data that passes from the pins to a source). With the minimum delays of
section 1.3 an input may change 150 ps after the virtual edge, while the
capturing pins of the deeper units see the clock up to about 450 ps after
it. The tightest setup of the table is the event input's +17.0 ps at WC, and
the tightest hold the +6.6 ps of score reduction at BC. The engine's WC setup
slack, +113.5 ps, is 273.4 ps below that of its layout in release 1.2. Its
worst path runs from the ``load_we`` input to the address of a leaf RAM
through 23 hold buffers.

The counter register files of etn_regs are written and read every cycle
(the write enable, write mask and one read enable are tied high). Their
worst figures in the routed layout of release 1.1, from OpenSTA with
extracted parasitics, are given in the following table in ps. They were not
measured again on the layout of this version. The flat 50 ps hold time of the
platform's register-file model sets the hold figures, so a real register
file would move them.

=================================  ========  =======  ========  =======
Pins                               WC setup  WC hold  BC setup  BC hold
=================================  ========  =======  ========  =======
counter file write address         +2,209.6   +114.9  +2,340.5    +28.3
counter file write data              +412.8   +169.7    +766.0    +51.7
counter file read address          +2,223.5   +110.6  +2,342.9    +25.9
read copy write data                 +402.7   +179.9    +755.5    +62.1
read copy read address               +659.5   +248.4    +862.7    +82.0
paths from the read copy's data      +339.3   +440.6    +796.7   +303.5
=================================  ========  =======  ========  =======

3.3 Binning
-----------

The binning unit holds 68 macros: the 64 cut RAMs of its eight lanes, of
which the step-6 RAM of each lane is the 166.6 um tall 2048x39 macro, and the
four 32x46 register files of the cut queue. The 512x8 and 64x20 RAMs are
narrower than the 5.4 um strap pitch, so a RAM placed freely by the macro
placer can sit between two straps and get no supply (PDN-0233).
syn/binning_macros.tcl therefore places every RAM on a strap slot, with its
origin on the pin track grid.

Flat, on a 277 by 383 um die, ``make pnr UNIT=binning`` was run through the
power grid step only. Every macro is on a strap slot, inside the core, with
no overlap, and joined to VDD and VSS. Placement and routing of the flat
floorplan have not been run, because its detailed routing needs more memory
than the machine has, and the whole unit is laid out with its lanes as hard
blocks (section 3.4).

3.4 Binning with its lanes as hard blocks
-----------------------------------------

``make pnr-binning_hier`` lays out the lane once as a block of 80 by 190 um
with its power grid and wiring on M5 and below (syn/pdn_lane_block.tcl),
writes its abstract views (LEF, and Liberty at WC and BC), and then lays out
``etn_binning`` with eight instances of that block on a 390 by 456 um die.
syn/canonicalize.tcl turns the lanes into one black box in the synthesis of
``etn_binning``. Every lane pin is on the bottom edge of the block, with the
clock pin at its middle (syn/pins_lane_block.tcl). syn/binning_macros.tcl
places the blocks in two rows of four and turns the lower row over, so that
the pins of both rows face the channel between them, where the cut queue
RAMs sit. The clock pin of ``etn_binning`` is at the left end of that channel
(syn/pins_binning_hier.tcl).

The lanes are clocked from a trunk that syn/cts_binning_hier.tcl builds
before clock tree synthesis, with one buffer about every 100 um along the
channel and one buffer beside each lane clock pin. Its nets are routed on M6
and M7 (syn/grt_binning_hier.tcl) and are estimated as M6 wire. The tree
builder balances only the flops and queue RAMs of ``etn_binning``. Left to
itself it drove four lanes, 290 um apart, from one buffer, and the lane pins
saw the clock about 420 ps after the clock pin. The two earlier attempts,
with the flow's own tree and with the lane insertion delay ignored, stopped
in the hold repair after clock tree synthesis with 3,637 and 3,641 hold
buffers and -285.3 and -331.7 ps of hold left.

The figures of both layouts are given in the following table, measured on
the RTL of this version, with the minimum port delays of section 1.3, the
lane block and etn_binning over it.

===========================  ===============  ===================
Figure                       Lane block       etn_binning
===========================  ===============  ===================
Standard cells                         1,339                1,815
Macros                                     8  8 lane blocks, 4 RAMs
Design area, utilization     4,904 um2, 39 %  122,693 um2, 72 %
Router DRC violations                      0                    0
WC setup, hold (ps)          +616.7, +64.0    +333.8, +25.7
BC setup, hold (ps)          +872.9, +11.2    +529.5, +15.4
Hold buffers                             486                  544
Clock insertion, skew (ps)   80 to 206, 126   109 to 214, 105
Flow minutes, peak memory    27.5, 3.2 GB     81.5, 5.4 GB
===========================  ===============  ===================

With extracted parasitics the lane clock pins see the clock 95 to 240 ps
after the clock pin at WC and 51 to 135 ps at BC, the far lanes latest, and
the lane's own tree adds 117 to 206 ps at WC behind the pin, figures taken
on a layout of release 1.2 and not measured again.

The routed netlist of etn_binning, joined with that of the lane block, leaves
reset with every control output known (``dv/gate/run_gate_units.py
--netlist``, 200 checks in 108 cycles), and ``bin_wr_values`` holds X after
reset, which the check allows for data.

4. Gate-level runs
==================

4.1 Synthesized netlist
-----------------------

``make gate`` runs the flow's synthesis of the reduced build F16_E4_D4_C1 in
its own folder, then three checks on the netlist. The first is etna_sim,
built by Verilator on the netlist, on a model trained for the reduced build
and 400 crossings of background events, checked against the reference model.
The second is the swap run of the test list (two generated models, one in
each bank, swapped at an orbit boundary) on the same build. Verilator
evaluates the library's sequential cell models in the wrong order behind a
clock gate, so these builds use the project's own flop and clock-gate models
(dv/gate/etn_gate_cells.sv) with the library's combinational models.

The third starts the netlist from X in Icarus with the library's own models,
holds ``rst_n`` low for 8 cycles with every data input at X, and checks that
the valids, readies, ``trig_valid`` and ``irq`` are low in every reset cycle
and that every valid, ready, ``irq`` and AXI4-Lite output is known after
reset and through one register read.

The results of ``make gate`` on the RTL of this version are given in the
following table.

=========================  =========================  ===================================
Run                        Netlist                    Result
=========================  =========================  ===================================
background, 400 crossings  F16_E4_D4_C1, synthesized  419 words, 0 failures
model bank swap            F16_E4_D4_C1, synthesized  1,519 words (90 of bank 0, 1,429 of
                                                      bank 1), 0 failures
reset from X               F16_E4_D4_C1, synthesized  1,190 checks passed in 82 cycles
=========================  =========================  ===================================

4.2 Routed unit netlists
------------------------

``make gate-units`` starts the routed netlist of every unit laid out by
``make pnr`` from X in Icarus with the library's models and the RAM models of
dv/macros. It holds ``rst_n`` low for 8 cycles with every other input at X,
then runs 100 cycles with idle inputs. dv/gate/unit_controls.txt lists the
control outputs of each unit (valids, readies, requests, write enables,
pulses, interrupts and the flags other units act on) with the value the
specification gives them in and after reset. Every one must hold that value,
or be known where no value is given. A unit with no routed netlist fails the
target, and ``GATE_STAGE=synth`` takes the synthesized netlists instead. The
runs have no SDF annotation.

The results of ``make gate-units`` on the routed netlists of the layouts of
this version (section 3.2) are given in the following table, with the whole
binning unit over its lane blocks run by ``dv/gate/run_gate_units.py
--netlist`` on the routed netlists of binning and the lane joined. The
target was run twice, once on the nine units laid out first and once
(``UNIT="bin_lane bin_bank engine"``) on the three laid out later, because
the two sets of layouts were made in separate work folders.

=====================================  ==================================
Figure                                 Value
=====================================  ==================================
Routed units passing                   10 of 10 with a control output
Bin banks, routed netlist              PASS, 300 checks
Binning over its lane blocks           PASS, 200 checks
Cycles per unit                        108
Units with no reset or control output  etn_bin_lane, etn_engine
=====================================  ==================================

5. Simulation
=============

5.1 Counter reads
-----------------

``make test SEED=11`` compares the reads of the error counters, INPUT_ERR,
ORBIT_ERR and IRQ_STATUS with the reference model at their counting cycle.
The reads compared in its 222 runs, summed from the runs' own counts, are
given in the following table.

===================  ======
Reads compared        Count
===================  ======
error counter reads  15,165
IRQ_STATUS reads     23,782
===================  ======

ERR_PLAY and the PLAY_ERR bit of a read error are compared within a window
of 2 and 10 cycles, because the testbench does not model the cycles that
the specification gives them. LOAD_DONE and LOAD_ERR are compared after each load and in
abort_commit_f16, not in every IRQ_STATUS read.

5.2 Seed sweep
--------------

``make sweep`` runs lines of the test list over a range of seeds, at their
own build and at F16_E4_D4_C1, outside CI. The random bank run starts
loads, aborts, SWAP_ORBIT writes, swaps, RUN changes and resets at cycles
where they meet, checks every word and every STATUS and IRQ_STATUS read
against the reference model, and fails unless each of its 23 kinds of action
occurred. Its sweeps are given in the following table. On the RTL of
commit 4c17e29 it was run by
``make sweep SEEDS=1-50 SWEEP_RUNS='^bank_random(_f16)?$' SWEEP_BUILDS='own F16_E4_D4_C1'``,
which runs bank_random_f16 twice at F16_E4_D4_C1, once as its own build and
once as the named one. On the RTL of release 1.2 it was run at the own
build of each line only, by
``make sweep SEEDS=1-50 SWEEP_RUNS='^bank_random(_f16)?$' SWEEP_BUILDS=own``.

=============  ================  ===============  =======  =============  ============  ==================
RTL            Line              Build            Seeds    Words checked  Runs passing  Last kind first at
=============  ================  ===============  =======  =============  ============  ==================
4c17e29        bank_random       F64_E16_D6_C4    1 to 50        974,522  50 of 50      crossing 13,425
4c17e29        bank_random       F16_E4_D4_C1     1 to 50        946,683  50 of 50      crossing 2,741
4c17e29        bank_random_f16   F16_E4_D4_C1     1 to 50        946,683  50 of 50      crossing 2,741
ab82976        bank_random       F64_E16_D6_C4    1 to 50        974,541  50 of 50      crossing 13,425
ab82976        bank_random_f16   F16_E4_D4_C1     1 to 50        946,702  50 of 50      crossing 2,741
=============  ================  ===============  =======  =============  ============  ==================

Each run lasts 20,000 crossings and goes on to at most 60,000 until every
kind has occurred. Each line checked 19 more words on this RTL than on that
of commit 4c17e29. The logs of the earlier sweep were not kept, so the runs
that differ were not found.

The random parity run flips node words of the shadow, loads with and without
PARITY_INJECT, and changes scrub windows, swaps, clears, RUN and resets at
random times, and fails unless each kind of action, event failures, scrub
failures and a pass occurred. Its sweep on the RTL of release 1.2 was run
by ``make sweep SEEDS=1-50 SWEEP_RUNS='^parity_random(_f16)?$'
SWEEP_BUILDS='own F16_E4_D4_C1'`` and is given in the following table, with
the crossings of the longest run of each line. Each
run lasts 20,000 crossings and goes on to at most 60,000 until every kind of
action has occurred.

=================  ===============  =======  =============  ============  ============
Line               Build            Seeds    Words checked  Runs passing  Crossings
=================  ===============  =======  =============  ============  ============
parity_random      F64_E16_D6_C4    1 to 50      1,102,023  50 of 50      53,666
parity_random      F16_E4_D4_C1     1 to 50        987,251  50 of 50      22,358
parity_random_f16  F16_E4_D4_C1     1 to 50        987,251  50 of 50      22,358
=================  ===============  =======  =============  ============  ============

A first sweep, with runs of exactly 20,000 crossings, failed 11 of 150 runs
(10 at F64_E16_D6_C4) because no reset had occurred, since a load takes about
a thousand crossings there. Every word of those runs was right.

The other random lines were swept on the RTL of release 1.2 by
``make sweep SEEDS=1-50 SWEEP_RUNS='^long_random$' SWEEP_BUILDS='own F16_E4_D4_C1'``
and ``make sweep SEEDS=1-50 SWEEP_RUNS='^(all_at_once|ties_gen|errors_gen)$'``,
with the results given in the following table.

=============  ===============  =======  =============  ============  ================
Line           Build            Seeds    Words checked  Runs passing  Longest run
=============  ===============  =======  =============  ============  ================
long_random    F64_E16_D6_C4    1 to 50      1,027,086  48 of 50      22,138 crossings
long_random    F16_E4_D4_C1     1 to 50      1,006,035  50 of 50      20,403 crossings
all_at_once    F64_E16_D6_C4    1 to 50      1,004,907  50 of 50      209,742 cycles
ties_gen       F64_E16_D6_C4    1 to 50        150,950  50 of 50      33,967 cycles
errors_gen     F64_E16_D6_C4    1 to 50        150,950  50 of 50      33,967 cycles
=============  ===============  =======  =============  ============  ================

Every word of every run was right. The two failing runs of long_random, seeds
12 and 43 at F64_E16_D6_C4, drew no event error and no orbit fault among
their 23 to 51 actions, because a load takes thousands of cycles at that
build, and failed their check that each of the seven kinds occurred. The run
now goes on past its 20,000 crossings, to at most 60,000, until every kind
has occurred. With that change seeds 11, 12 and 43 pass at F64_E16_D6_C4
(20,059, 29,150 and 24,471 words, seed 11 unchanged), and the sweep of 50
seeds has not been repeated. ties_gen and errors_gen check the same number
of words because both release one word per crossing over 3,000 crossings,
and their score files differ. Seeds that failed in
earlier sweeps are pinned as lines of their own in the test list and run in
``make test SEED=11`` with the rest.

6. CI run
=========

``bash .ci/run`` passed on a clean clone of commit 66e6b14, which holds the
RTL, testbench and scripts of this version, with an empty HOME on 8 cores and
no layout beside it. The wall and CPU times of its targets are given in the
following table.

============================  ======  ======
Target                        Wall s  CPU s
============================  ======  ======
lint                             148      67
elab                              23      11
test                             670   1,817
coverage                           3       3
formal                           613   1,316
mutants                          746   2,235
whole run, installs included     757   5,459
============================  ======  ======

Test runs the list once on coverage builds, and coverage reads those counts.
Every planted fault runs against a unit testbench or a run at F16_E4_D4_C1 or
F32_E5_D5_C2 with its compiles cached, and the default build is compiled
once. The equivalence proof of m01 (745 s in this run) sets the wall time of mutants.
