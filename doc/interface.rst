.. ============================================================================
.. interface.rst : Etna-BDT interface specification
.. ============================================================================

=====================================
Etna-BDT interface specification
=====================================

1. Design
=========

Etna-BDT is a fixed-latency boosted-decision-tree classifier for a trigger
processor. It runs on one core clock at 400 MHz, ten cycles per 40 MHz bunch
crossing. Every crossing it takes one event of FEATURES signed 16-bit features
from a 128-bit stream, turns each feature into a 7-bit bin index, evaluates up
to ten trees per engine on ENGINES engines, sums the leaves per class, decides,
and releases a 128-bit trigger word exactly 9 crossings (90 cycles) after the
event window opened. It accepts one event every crossing and has no dead time.

A model image is read from host memory over an AXI4 manager port and checked
with a CRC-32 before it is committed. The block holds two model banks, so a
new model can be loaded while the active one keeps triggering and is swapped
in at an orbit boundary (section 12). The node tables carry parity, checked
on every read and by scrub crossings that software places in empty parts of
the orbit (section 13). A 20-cycle mode, selected by straps, serves boards
that are time-multiplexed by two (section 14). Software controls the block through
32-bit AXI4-Lite registers and one interrupt line.

1.1 Parameters
--------------

The build parameters are given in the following table. FEATURES must be a
multiple of 8.

=========== ======= ========= =====================================
Parameter   Default Range     Meaning
=========== ======= ========= =====================================
FEATURES    64      16 to 64  features per event
ENGINES     16      4 to 16   tree engines
DEPTH       6       4 to 8    tree depth, shallower trees padded
CLASSES     4       1 to 4    output classes
=========== ======= ========= =====================================

The derived sizes below are used throughout this document.

=========== ========================== ===============================
Name        Value                      Default
=========== ========================== ===============================
SLOTS       10                         trees per engine per crossing
BEATS       FEATURES / 8               8
GROUPS      ceil(ENGINES / 8)          2
STAGES      ceil(log2(ENGINES))        4
T_SCORE     DEPTH + STAGES + 41        51
=========== ========================== ===============================

2. Ports
========

Every port is synchronous to the rising edge of ``clk``. Inputs are sampled at
the rising edge and outputs change after it. The ports are listed in the
following table.

================== ===== ===== ===============================================
Port               Dir   Width Function
================== ===== ===== ===============================================
clk                in    1     core clock, 400 MHz
rst_n              in    1     synchronous reset, active low
orbit              in    1     orbit marker, one cycle before phase 0 of BX 0
tmux2              in    1     strap, 20-cycle mode (section 14.1)
tmux_odd           in    1     strap, periods on odd BX (section 14.1)
s_axis_tvalid      in    1     event stream beat valid
s_axis_tdata       in    128   event stream beat
s_axis_tuser       in    1     start of event (SOF)
s_axis_tlast       in    1     end of event
trig_valid         out   1     trigger word valid, one cycle at phase 0
trig_word          out   128   trigger word (section 7)
m_axi_aw*          out         AXI4 write address (spy)
m_axi_w*           out         AXI4 write data (spy)
m_axi_b*           in          AXI4 write response (spy)
m_axi_ar*          out         AXI4 read address (loader, playback)
m_axi_r*           in          AXI4 read data
s_axil_*                       AXI4-Lite subordinate, 32-bit data, 12-bit address
irq                out   1     interrupt, active high, level
================== ===== ===== ===============================================

The stream has no ``tready``; the source never waits. The AXI4 manager has 4-bit
IDs, 32-bit addresses and 128-bit data. It drives AxSIZE 4 (16 bytes), AxBURST
INCR, AxCACHE 0011 and AxPROT 000, and keeps RREADY and BREADY high outside
reset. The AXI4-Lite port ignores AWPROT and ARPROT.

Port timing for layout is given as a fraction of the 2.5 ns period: inputs
other than ``rst_n`` arrive at most 50 % into the cycle and outputs must be
valid 50 % before the next edge. ``rst_n`` must come from a flop beside the
block and arrive within 10 % of the cycle (250 ps), because it gates the
readies and valids of both AXI ports, ``trig_valid`` and ``irq``
combinationally (section 3.1).

3. Clock, reset and timebase
============================

3.1 Reset
---------

The block has one clock domain and one synchronous reset. While ``rst_n`` is
low, and in the cycle in which it is sampled low:

* no AXI4-Lite transfer is accepted (AWREADY, WREADY and ARREADY are low, and
  BVALID and RVALID are low),
* the AXI4 manager drives AWVALID, WVALID and ARVALID low,
* stream beats and the orbit marker are ignored,
* ``trig_valid`` and ``irq`` are low.

Reset returns every register to its reset value, clears MODEL_OK, every counter,
every pending interrupt and the timebase lock, and abandons a load. It makes
bank 0 active, clears the valid bit of both model banks and drops a pending
swap or activation (section 12). It also clears the parity state of section
13.6. RAM contents
are not reset and are not used until a load commits. The AXI4 counterparts must
be reset with the block, as AXI requires, so no response to an earlier request
can arrive after reset. In the first cycle with ``rst_n`` high every port may
accept a transfer.

An AXI4-Lite write whose write cycle (section 10.1) is a cycle in which
``rst_n`` is sampled low is lost, and so is an orbit marker whose pin cycle or
marker cycle (section 3.2) is such a cycle.

3.2 Timebase
------------

The timebase counts the phase (0 to 9) of the 400 MHz cycle within the
crossing, the bunch crossing number BX, and the orbit count. Cycle numbers in
this document are counted from phase 0 of crossing n, so crossing n occupies
cycles 0 to 9, and its event window is cycles 0 to 9.

The ``orbit`` input is registered at the pin. A marker on the pin in cycle m
therefore acts in cycle m + 1, its marker cycle, and the timebase runs one
cycle behind the pin. Every rule below that names a marker refers to its
marker cycle. The stream is not registered in this way, so its beats are
taken in the cycle they arrive.

After reset the timebase is unlocked and the event path is idle. The first
marker locks it: its marker cycle is phase 0 of the lock crossing, with BX 0
and orbit count 0, and the stream beat of that cycle belongs to the lock
crossing's window. Words are released for the lock crossing and every
crossing after it, the first one 90 cycles after the marker cycle, which is
91 cycles after the marker on the pin. No word is released before lock, and
no input error is counted before lock. The phase never moves again until the
next reset.

BX advances by one at every phase 0. At the crossing after the one with
BX + 1 >= ORBIT_LEN it wraps to 0 and the orbit count advances by one. Later
markers are checked against the counted timebase, at the phase of their
marker cycle, as given in the following table. The same rule holds whether
RUN is set or not.

====================================== ==============================================
Marker                                 Response
====================================== ==============================================
at phase 0 of a crossing that wraps    expected, no error
at phase 0 of any other crossing       BX reloaded to 0 and orbit count advanced for
                                       this crossing, ERR_ORBIT counted, word flag,
                                       ORBIT_ERR interrupt
at phase 1 to 9                        ERR_ORBIT counted, word flag of the crossing
                                       holding that cycle, ORBIT_ERR interrupt,
                                       counters unchanged
none at a crossing that wraps          BX wraps as usual, ERR_ORBIT counted, word
                                       flag, ORBIT_ERR interrupt
====================================== ==============================================

A crossing with more than one of these events counts and interrupts once.
Input and orbit errors reach their counters and IRQ_STATUS within two cycles
of the beat or marker cycle that decides them.
STATUS.LOCKED reads set from the cycle after the marker cycle of the lock,
so a SWAP written in that marker cycle is refused UNLOCKED. RUN and lock are
independent.

4. Event input
==============

4.1 Framing
-----------

An event is BEATS beats of 128 bits. Beat k carries features 8k to 8k+7, with
feature 8k+i in bits 16i+15 to 16i as a two's complement number. The first
beat has ``s_axis_tuser`` set and the last has ``s_axis_tlast`` set. Beats
need not be on consecutive cycles.

Each crossing has one event window, its cycles 0 to 9, and one event slot. A
framer checks the stream beat by beat after lock, with the states IDLE, OPEN
(an event is being received, k beats so far) and DROP (beats are discarded
until the next tlast). The rules are applied in the following order to each
cycle with ``s_axis_tvalid`` high.

1. A beat with SOF while OPEN first closes the open event as short.
2. A beat with SOF starts an event when the window's slot is still empty and
   the event could still end in time (phase + BEATS - 1 <= 9). The slot is
   taken and the beat is beat 0. Otherwise the SOF is an extra event: it is
   counted (ERR_EXTRA) and the framer goes to DROP. Nothing of an extra event
   is written. An extra SOF with tlast returns the framer to IDLE.
3. A beat without SOF while IDLE is a stray beat. It is counted (ERR_STRAY) and
   dropped.
4. A beat without SOF while DROP is dropped without a count.
5. While OPEN, a beat is stored as the next beat of the event.
6. A beat with tlast ends the event: with BEATS beats it is valid, with fewer
   it is short. The framer goes to IDLE. In DROP, a beat with tlast returns the
   framer to IDLE.
7. The BEATS-th beat without tlast ends the event as long, and the framer goes
   to DROP for the rest of it.

After the beat of phase 9 is processed, an event still OPEN is late and the
framer goes to DROP. The window's status is then final: the status of the event
that took the slot, or missing when no event took it. The statuses are listed
in the following table.

======== ===== ================================================= ============
Status   Code  Cause                                             Counter
======== ===== ================================================= ============
valid    0     BEATS beats, SOF on the first, tlast on the last  none
short    1     tlast before beat BEATS-1, or SOF while open      ERR_SHORT
long     2     no tlast on beat BEATS-1                          ERR_LONG
late     3     not ended by phase 9                              ERR_LATE
missing  4     no event took the slot                            ERR_MISSING
playmiss 5     playback line not available (section 11)          ERR_PLAY
scrub    6     scrub crossing, word only (section 13.3)          none
======== ===== ================================================= ============

Every crossing whose status is not valid is evaluated as the known invalid
event, with all features zero, and its word carries the status. Each event
status short, long, late and missing, each extra event and each stray beat
raises the INPUT_ERR interrupt. A scrub crossing raises it by the status of
its event, not by the SCRUB status of its word (section 13.3). A SOF beat
that also has tlast is a one-beat event and closes as short.

4.2 Event path
--------------

The event path is a fixed schedule with no stalls. The windowed event is
buffered, binned and evaluated in the crossings that follow, and three
crossings are in evaluation at any time. Its word is released at cycle 90,
phase 0 of crossing n+9, for every build, model and input. The release time
depends only on the timebase.

5. Arithmetic
=============

5.1 Binning
-----------

Each feature f has a sorted list of up to 127 distinct signed 16-bit cuts
c[0] < c[1] < ... The list is padded to 127 entries with 32767. The bin of a
feature value x is the number of cuts c with c < x, from 0 to 127.

5.2 Trees
---------

Every tree is a complete binary tree of DEPTH levels. A node holds a feature
index (6 bits) and a bin cut k (7 bits). The event goes left when
bin(x) <= k, which is the same as x <= c[k] (BRANCH_LEQ). A feature exactly
equal to a cut goes left. A feature index at or above FEATURES reads bin 0.

Nodes of level l are numbered 0 to 2^l - 1 from the left. The children of node
j are 2j (left) and 2j+1 (right), and leaf j of a tree is reached through the
node path whose left-right bits, level 0 first, spell j. A tree shallower than
DEPTH is padded with nodes of cut 127, which always go left, and every leaf
under such a node holds the same value.

5.3 Sums
--------

Engine e evaluates the ten trees of slots 0 to 9. Tree t = s * ENGINES + e is
tree e of slot s. Leaves are signed 16-bit. The slot sum is the exact sum of
the ENGINES leaves of one slot. Every slot belongs to one class through the
slot class map.

Class c starts each crossing at its base score B[c]. For s = 0 to 9, when slot
s belongs to class c, the score becomes sat(score + slot sum), where sat()
clamps to the 18-bit signed range -131072 to 131071. Scores never wrap. A class
owning no slot keeps its base score. Classes at or above CLASSES report 0.

The class bit c is set when score[c] >= T[c], with the signed 18-bit threshold
T[c]. Classes at or above CLASSES have the class bit clear.

5.4 Trigger bits and masks
--------------------------

A crossing is unmasked when all of these hold:

* RUN was set in cycle 0 of the crossing,
* its status is valid,
* the model bank that the crossing took (section 12.1) was valid in cycle 0
  of the crossing.

A scrub crossing (section 13.3) is masked, because its word carries STATUS
SCRUB.

A load writes only a bank that no crossing in flight reads, so a load never
masks a crossing of the active bank. A class c is a
candidate when the crossing is unmasked, its class bit is set and its PERR
bit (section 13.1) is clear. The trigger
bit c is then decided by the prescale PRESCALE[c] and a per-class counter that
starts at 0:

* PRESCALE 0: the trigger bit is never set,
* PRESCALE N >= 1: each candidate advances the counter, and the candidate that
  brings it to N sets the trigger bit and returns it to 0. N = 1 accepts every
  candidate.

Candidates are taken in crossing order at cycle T_SCORE of their crossing. A
write to PRESCALE[c] in write cycle w (section 10.1) clears the counter of
class c at the end of cycle w. A candidate decided in cycle w itself uses the
old value and count.

6. Latency and output
=====================

The word of crossing n is presented on ``trig_word`` with ``trig_valid`` high
for exactly one cycle, at cycle 90 of crossing n, which is phase 0 of crossing
n+9. Every crossing from the lock crossing on yields one word, whatever its
status or mask. ``trig_word`` is meaningful only while ``trig_valid`` is high.

7. Trigger word
===============

The trigger word has the fields given in the following table. Bits not listed
are zero.

========= ====== ==========================================================
Bits      Field  Meaning
========= ====== ==========================================================
17:0      SCORE0 score of class 0, signed
35:18     SCORE1 score of class 1, signed
53:36     SCORE2 score of class 2, signed
71:54     SCORE3 score of class 3, signed
75:72     CLASS  class bits
79:76     TRIG   trigger bits
91:80     BX     bunch crossing number
107:92    ORBIT  orbit count, low 16 bits
110:108   STATUS event status (section 4.1)
111       PLAY   event came from playback
112       RUN    RUN as sampled in cycle 0
113       MODEL  model bank of the crossing valid in cycle 0
114       OERR   orbit marker error in this crossing
115       BANK   model bank of the crossing
119:116   PERR   parity failure per class (section 13.1)
127:120   SEQ    crossing sequence number, low 8 bits, 0 at the lock crossing
========= ====== ==========================================================

Scores and class bits are reported for every crossing, masked or not. They
are defined only where MODEL is set, because the tables of an invalid bank may
be in the middle of a load otherwise. The same word is the word beat of a spy line.

8. Model image
==============

8.1 Layout
----------

The model image is a sequence of 128-bit words in host memory. Word i occupies
bytes 16i to 16i+15, little endian: byte j of the word holds bits 8j+7 to 8j.
The words follow in the order given in the following table.

============ ====================================== =========================
Words        Content                                Count
============ ====================================== =========================
0            header                                 1
1            base scores                            1
2            thresholds and slot class map          1
3 ...        cut rows                               BEATS x 127
...          node rows                              GROUPS x 10 x (2^DEPTH-1)
...          leaf rows                              GROUPS x 10 x 2^DEPTH
last         trailer                                1
============ ====================================== =========================

At the default build the image holds 3560 words (56960 bytes).

The header fields are given in the following table.

======== =========== =====================================================
Bits     Field       Value
======== =========== =====================================================
31:0     MAGIC       0x414E5445 (the bytes "ETNA")
39:32    VERSION     1
47:40    FEATURES    build value
55:48    ENGINES     build value
59:56    DEPTH       build value
63:60    CLASSES     build value
79:64    TREES       trees in the model, at most 10 x ENGINES
111:80   LENGTH      image length in bytes, trailer included
119:112  SLOTS       10 (0 is accepted), or 20 in the 20-cycle mode (section 14.5)
127:120  reserved    0
======== =========== =====================================================

Word 1 holds base score B[c] in bits 18c+17 to 18c. Word 2 holds threshold
T[c] in bits 18c+17 to 18c and the class of slot s in bits 72+2s+1 to 72+2s.
The base score and threshold fields of classes at or above CLASSES are zero.
A slot may be given a class at or above CLASSES, and its sum then reaches no
reported score (section 5.3). All other bits are zero.

Cut rows come in step order k = 0 to 6. Step k has BEATS x 2^k rows, and row
r = b x 2^k + p holds, for lane i in bits 16i+15 to 16i, the cut that step k of
the binary search compares for feature 8b+i after the decision prefix p:

    c[p x 2^(7-k) + 2^(6-k) - 1]

Node rows come in level order l = 0 to DEPTH-1, and within a level in group
order g = 0 to GROUPS-1. Each has 10 x 2^l rows, and row r = s x 2^l + j holds
node j of level l of slot s for engine 8g+i in bits 16i+12 to 16i: the feature
index in bits 12 to 7 and the bin cut in bits 6 to 0 of the field. Leaf rows
come in group order, 10 x 2^DEPTH rows each, and row r = s x 2^DEPTH + j holds
leaf j of slot s for engine 8g+i in bits 16i+15 to 16i. Fields of engines at or
above ENGINES are zero.

The trailer holds in bits 31:0 the CRC-32 of every preceding byte of the image,
as zlib's crc32 computes it (IEEE polynomial, reflected, initial and final
value 0xFFFFFFFF). Its other bits are zero.

8.2 Slot class map
------------------

A class owns whole slots, so a class has a tree quota that is a multiple of
ENGINES. At the default build with four classes the usual split is 3, 3, 2 and
2 slots (48, 48, 32 and 32 trees). Unused trees have all leaves zero.

9. Model loader and AXI4 port
=============================

9.1 Load sequence
-----------------

Software writes MODEL_BASE, MODEL_LEN and, for a non-contiguous image,
MODEL_LINE and MODEL_STRIDE, then writes CTRL with LOAD set. It polls
STATUS.MODEL_OK, or waits for the LOAD_DONE interrupt, and then sets RUN.

The loader latches the four registers in the write cycle of its LOAD (section
10.1), so later writes apply to the next load. MODEL_OK is clear from the
cycle after that write cycle until the commit. The load writes the shadow
model bank and may wait before its first read (section 12.2). It makes its
first read request (section 9.3) in its start cycle s, which is the write
cycle of the LOAD when the load does not wait, so the read can be shown from
cycle s + 1. After a load that ended with cut rows queued, the first request
can come later (section 12.2). The image is read as lines: line m starts at
MODEL_BASE + m x MODEL_STRIDE and holds MODEL_LINE bytes, the last line
holding what remains of MODEL_LEN. The reset values (4096 and 4096) make one
contiguous image.

The load parameters must be multiples of 16, with MODEL_LEN and MODEL_LINE
nonzero and MODEL_STRIDE >= MODEL_LINE. Otherwise the load ends at once with
cause PARAM and no read is issued. For a LOAD written in cycle w, STATUS then
reads BUSY and DRAIN set in cycles w + 1 and w + 2, and from cycle w + 3 BUSY
and DRAIN clear and CAUSE PARAM, and the LOAD_ERR bit of IRQ_STATUS reads set.

Each image word writes one row of the tables it addresses as it arrives. The
header is checked against the build when word 0 arrives. The load commits when
the trailer arrives, the CRC matches, and no error occurred. At the commit
MODEL_OK is set, the bank written becomes valid, STATUS.CAUSE becomes OK and the
LOAD_DONE interrupt is raised.
With the trailer beat accepted at the AXI4 pins in cycle t, the commit is made
at the end of cycle t + 2. From cycle t + 3 on, STATUS reads MODEL_OK set,
BUSY clear and CAUSE OK, and the LOAD_DONE bit of IRQ_STATUS reads set, so
with LOAD_DONE enabled ``irq`` rises in cycle t + 3.

9.2 Errors
----------

The load ends with an error for the causes in the following table. The first
cause is recorded. On word 0 the header is checked before the length.

======= ===== =====================================================
Cause   Code  Condition
======= ===== =====================================================
NONE    0     no load since reset
OK      1     committed
SLVERR  2     a read beat returned SLVERR
DECERR  3     a read beat returned DECERR
CRC     4     trailer CRC differs from the computed CRC
HEADER  5     MAGIC, VERSION, FEATURES, ENGINES, DEPTH or CLASSES
              differs from the build, TREES > 10 x ENGINES, or
              SLOTS does not fit the mode (section 14.5)
LENGTH  6     LENGTH differs from MODEL_LEN or from the length the
              build needs
ABORT   7     CTRL.ABORT written during the load
PARAM   8     load parameters invalid (section 9.1)
SWAP    9     LOAD written while a swap is pending (section 12.5)
======= ===== =====================================================

After an error the loader makes no new request and withdraws a request that
is not shown. It writes no further row, apart from the cut rows already queued
(section 12.2), accepts every beat of the reads already shown, and then goes
idle. MODEL_OK stays clear, STATUS.CAUSE holds the cause and the LOAD_ERR
interrupt is raised when the loader goes idle. STATUS.BUSY is set from the
LOAD write until idle, and STATUS.DRAIN while reads are drained after an
error. With the error decided in cycle d (the write cycle of the ABORT, or the
cycle after the failing beat is accepted at the pins) and the last beat of the
drained reads accepted at the pins in cycle c, STATUS reads BUSY and DRAIN
clear and the cause, and LOAD_ERR reads set, from cycle max(d + 3, c + 4).
With no read left to drain this is cycle d + 3.

LOAD written while a load runs is ignored, and a load that waits for its bank
(section 12.2) runs. A write with both LOAD and ABORT set acts as ABORT only.
ABORT acts when its write cycle is a cycle in which STATUS reads BUSY set and
DRAIN clear, and is ignored otherwise. While reads are drained the first
cause is already recorded, so ABORT changes nothing then.

The commit is the last point at which ABORT can act. A beat accepted at the
AXI4 pins in cycle c reaches the loader in cycle c + 1, where it is checked.
With the trailer beat accepted at the pins in cycle t, the outcome depends on
the write cycle of the ABORT as given in the following table.

=================== ==========================================================
ABORT written in    Outcome
=================== ==========================================================
cycle t or earlier  cause ABORT, unless a beat accepted at the pins before
                    the ABORT's write cycle failed
cycle t + 1         cause ABORT, unless the trailer beat itself fails (SLVERR,
                    DECERR or CRC), whose cause is then recorded
cycle t + 2         cause ABORT, or ignored when the trailer beat failed,
                    because DRAIN then reads set
cycle t + 3 or      ignored, because the load has committed and BUSY reads
later               clear
=================== ==========================================================

A load that ends with cause ABORT leaves MODEL_OK clear and raises LOAD_ERR,
never LOAD_DONE. Trigger bits and the MODEL bit of the word stay clear until
a later load commits. For an ABORT written in cycle t + 2, STATUS reads BUSY
clear and CAUSE ABORT and the LOAD_ERR bit reads set from cycle t + 3, and for
one written in cycle t + 1 from cycle t + 4. In both cases MODEL_CRC takes the
CRC of every word before the trailer, and the tables hold every row of the new
image, because rows are written as they arrive, but the rows are not used.

9.3 AXI4 read rules
-------------------

Reads are INCR bursts of 1 to 16 beats of 16 bytes that never cross a 4 KB
boundary or a line end. The loader uses ARID 0 and playback ARID 1. At most 16
reads are outstanding in total. At the port a read counts from its AR
handshake up to and including the cycle after its beat with RLAST, so a read
that ends in cycle t frees its place for an AR handshake in cycle t + 2.
Responses of one ID return in order. Beats with an ID of no source are
dropped. A read is issued in the cycle before its request is first shown,
that is first put on the pins. A source makes the request in that cycle or
earlier, because the port can hold a request back by the rules of this
section. A request shown on the pins is held unchanged until ARREADY, and a
source may withdraw a request that has not been shown.

Playback requests take precedence over loader requests. While playback is
enabled (section 11.2), a loader request is put on the pins only while fewer
than 2 loader reads are outstanding. While a loader request that may go waits
and playback already has 15 reads outstanding, the next read goes to the
loader. Loader reads issued before the enable, and a loader request already on
the pins in that cycle, are not recalled. When read data returns in the order
of the AR handshakes, they delay only the buffering of lines before the
switch. Without playback the loader keeps up to 16 reads outstanding.

Each source makes a request only when it has room for every beat, and RREADY
is always high, so every read completes and frees its place. Once no other
loader read is outstanding, a waiting loader read is therefore shown after at
most 15 further playback reads, and a load finishes at any read latency.

When read data returns in the order of the AR handshakes, the bound keeps the
loader data ahead of a playback read to 2 reads of 16 beats, 32 cycles. This
delay must fit in playback's margin, the time by which a read can return later
than the read latency and still have its first line buffered at the cycle 0
that takes it. With contiguous lines a read holds G
lines, as many as fit in 16 beats. It is issued in cycle 2 of the crossing
whose take leaves 32 - G lines reserved, is on the pins in cycle 3, and its
first line is taken 33 - G crossings later. The last beat of that line, beat
BEATS of the read, must reach the pins by cycle 10 x (33 - G) - 2, so at the
400 ns budget of section 11.2 (160 cycles) the margin is 166 - 10 x G - BEATS
cycles. The margin at each build is given in the following table.

======== ===== ============== ================
FEATURES BEATS Lines per read Margin at 400 ns
======== ===== ============== ================
16       2     8              84 cycles
24       3     5              113 cycles
32       4     4              122 cycles
40       5     3              131 cycles
48       6     2              140 cycles
56       7     2              139 cycles
64       8     2              138 cycles
======== ===== ============== ================

The smallest margin, 84 cycles at FEATURES 16, holds the 32 cycles of loader
data. The reads in flight at the switch have at least this margin, because 24
lines are then buffered.

With strided lines a read holds one line, and the places set the limit.
Beside a load playback keeps at least 14 of the 16 places. A read holds its
place for the read latency, BEATS beats and one cycle, and for up to 32
cycles more behind loader data. Fourteen places carry one line per crossing
while that time is at most 140 cycles, so a load beside strided playback
keeps every crossing, for lines that do not cross a 4 KB boundary, up to a
read latency of 140 - 32 - BEATS - 1 cycles. This is 99 cycles (247.5 ns) at
FEATURES 64, the smallest over all builds, and 105 cycles (262.5 ns) at
FEATURES 16. At a longer latency playback holds 15 reads, the load proceeds
one read at a time, and the beats of each loader read delay playback read
data, so crossings during the load can be playmiss (section 11.4, rule 3).

The loader uses the reads and read data cycles that playback leaves.
Playback moves BEATS read beats per crossing, and beside it a load moves at
most 32 beats per read latency. A load beside playback keeps every crossing
only while the memory moves a read beat in every cycle in which one is due,
and crossings can be playmiss otherwise.

The spy writes with AWID 2, INCR bursts of up to 16 beats with all byte strobes
set, never crossing a 4 KB boundary.

10. Registers
=============

10.1 Access
-----------

The AXI4-Lite port accepts one write and one read at a time. AW and W are
accepted independently, in either order or together, and the cycle in which
the later of the two is accepted is the handshake cycle h of the write. The
port registers the write, so it acts in cycle h + 1, its write cycle, and
BVALID follows in cycle h + 2. A new write is accepted after the B handshake.
A read is accepted when none is pending, and RVALID follows in the next cycle.
Reads and writes proceed independently.

A write takes effect at the end of its write cycle. Every cycle that this
document gives for a write is counted from its write cycle, and a write "in
cycle w" or "written in cycle w" is one whose write cycle is w. A read
returns the register value at the start of the cycle in which its AR is
accepted, so a read accepted in the write cycle or earlier returns the old
value, and one accepted in the cycle of BVALID or later returns the new
value.

Address bits 1 and 0 are ignored. Reads and writes of offsets outside the map
return SLVERR, with RDATA zero, and change nothing. Every other write returns
OKAY, whatever its strobes.

WSTRB bit b selects byte lane b, WDATA bits 8b+7 to 8b. A bit that takes its
meaning from WDATA is taken only from a lane whose strobe is high. An effect
that does not depend on WDATA takes place on every write to the register,
whatever its strobes. The rule for each kind of register bit is given in the
following table.

=================================== ========================= ========================
Register bits                       Lane with WSTRB high      Lane with WSTRB low
=================================== ========================= ========================
RW field bits                       take the lane's WDATA     keep their value
unused bits of an RW register       stay 0                    stay 0
CTRL.LOAD, ABORT, SWAP (lane 0)     act when written 1        no command
IRQ_STATUS bits (lanes 0 and 1)     cleared when written 1    not cleared
RC counter (ERR_*, SPY_SKIPPED)     cleared                   cleared
PRESCALEc prescale count            reset                     reset
RATE_WINDOW window                  restarted                 restarted
RO registers                        unchanged                 unchanged
=================================== ========================= ========================

A write with WSTRB 0 thus clears an RC counter, resets a prescale count or
restarts the rate window, and changes nothing else. A field that spans lanes
(ORBIT_LEN, PRESCALEc, RATE_WINDOW, SPY_LINES, PLAY_LINES and the 32-bit
address and length registers) is written lane by lane, so a write with some
of its lanes low leaves a value of old and new bytes that takes effect as
written. Software should write such a field with all of its lanes set.

10.2 Map
--------

The registers are listed in the following table. Offsets are in bytes.

====== ============== ====== ============ ======================================
Offset Name           Access Reset        Content
====== ============== ====== ============ ======================================
0x000  ID             RO     0x45544E41   "ETNA"
0x004  VERSION        RO     0x00010002   major 1, minor 2
0x008  BUILD          RO     build        7:0 FEATURES, 12:8 ENGINES,
                                          19:16 DEPTH, 26:24 CLASSES
0x010  CTRL           RW     0            see 10.3
0x014  STATUS         RO     0            see 10.3
0x020  MODEL_BASE     RW     0            image address, 16-byte aligned
0x024  MODEL_LEN      RW     0            image length in bytes
0x028  MODEL_LINE     RW     4096         bytes per line
0x02C  MODEL_STRIDE   RW     4096         bytes between line starts
0x030  MODEL_CRC      RO     0            CRC-32 computed by the last load
0x034  SWAP_ORBIT     RW     0            orbit number of the next swap
0x040  ORBIT_LEN      RW     3564         11:0 crossings per orbit
0x044  BX_STATUS      RO     0            11:0 current BX, 31:16 orbit low
0x048  ORBIT_COUNT    RO     0            orbit count
0x050  PRESCALE0      RW     1            15:0 prescale of class 0
0x054  PRESCALE1      RW     1            class 1
0x058  PRESCALE2      RW     1            class 2
0x05C  PRESCALE3      RW     1            class 3
0x060  RATE_WINDOW    RW     40000000     31:0 released words per rate window
0x064  RATE_SEQ       RO     0            completed rate windows
0x070  RATE_COUNT0    RO     0            trigger bit 0 in the last window
0x074  RATE_COUNT1    RO     0            trigger bit 1
0x078  RATE_COUNT2    RO     0            trigger bit 2
0x07C  RATE_COUNT3    RO     0            trigger bit 3
0x080  ERR_SHORT      RC     0            15:0 short events
0x084  ERR_LONG       RC     0            long events
0x088  ERR_LATE       RC     0            late events
0x08C  ERR_MISSING    RC     0            missing events
0x090  ERR_EXTRA      RC     0            extra events
0x094  ERR_STRAY      RC     0            stray beats
0x098  ERR_ORBIT      RC     0            orbit marker errors
0x09C  ERR_PLAY       RC     0            playback lines missed
0x0A0  IRQ_STATUS     W1C    0            pending interrupts
0x0A4  IRQ_ENABLE     RW     0            interrupt enables
0x100  SPY_BASE       RW     0            first frame store address
0x104  SPY_STRIDE     RW     0            bytes between line starts
0x108  SPY_LINES      RW     0            15:0 crossings per frame
0x10C  SPY_FRAMES     RW     0            5:0 frame stores, 1 to 32
0x110  SPY_PARK       RW     0            4:0 park store
0x114  SPY_FRAME      RO     0            number of the last finished frame
0x118  SPY_SKIPPED    RC     0            frames not opened
0x11C  SPY_STAT_BASE  RW     0            frame status records
0x140  PLAY_BASE      RW     0            first frame store address
0x144  PLAY_STRIDE    RW     0            bytes between line starts
0x148  PLAY_LINES     RW     0            15:0 crossings per frame
0x14C  PLAY_FRAMES    RW     0            5:0 frame stores, 1 to 32
0x150  PLAY_PARK      RW     0            4:0 park store
0x154  PLAY_FRAME     RO     0            number of the last finished frame
0x180  SCRUB          RW     0            11:0 FIRST, 27:16 LAST, 31 EN
0x184  SCRUB_STEP     RO     0            7:0 STEP0, 15:8 STEP1
0x188  SCRUB_PASS     RO     0            15:0 PASS0, 31:16 PASS1
0x18C  ERR_PARITY     RC     0            15:0 crossings with a parity failure
0x190  PERR_INFO      RO     0            11:0 BX, 15:12 PERR, 16 BANK,
                                          17 SCRUB, 31:24 STEP
0x194  PERR_ORBIT     RO     0            15:0 orbit count, low 16 bits
0x198  PARITY_INJECT  RW     0            15:0 WORD, 23:16 LANES, 31 ARM
====== ============== ====== ============ ======================================

MODEL_CRC changes only when a load ends, to the CRC-32 of the image words
before the trailer that the load accepted (0 when none). The registers of
classes 1 to 3 exist at every CLASSES, and RATE_COUNTc of a class at or above
CLASSES reads 0.

RC counters are 16 bits and saturate at 65535. A write of any value clears
one. An increment in the write cycle of the clear is counted after the clear,
so the counter then reads 1. Counters read the value before the increment of
the read cycle.

An input or orbit error is decided in the cycle of the beat or the marker
cycle of the marker that causes it, in phase 0 for a marker that is missing,
and in phase 9 of the window for late and missing events. An error decided in
cycle d increments its counter and sets its IRQ_STATUS bit at the end of
cycle d + 1. A read accepted in cycle d + 2 or later therefore includes it
and one accepted earlier does not. A clear written in cycle d + 1 or earlier
leaves it counted, and one written in cycle d + 2 or later removes it.

RATE_WINDOW 0 stops the rate counters. The rate window counts released
words. When RATE_WINDOW words have been released since the window started,
RATE_COUNTc takes the number of those words with trigger bit c set, RATE_SEQ
advances and a new window starts. RATE_COUNTc and RATE_SEQ read the new values
from the cycle after the word that ends the window. A write to RATE_WINDOW
starts a new window.

A read accepted in phase 0 returns the BX and orbit count of the crossing that
starts in that cycle, a marker reload included, and STATUS.PLAY_SRC returns
its source.

10.3 CTRL, STATUS and interrupts
--------------------------------

The CTRL bits are given in the following table.

===== ========= ====== ==================================================
Bit   Name      Access Function
===== ========= ====== ==================================================
0     RUN       RW     allow trigger bits
1     LOAD      W      start a load, reads 0
2     ABORT     W      end a running load or cancel a pending swap, reads 0
3     SWAP      W      swap the model banks at orbit SWAP_ORBIT, reads 0
4     SPY_EN    RW     spy capture enable
5     SPY_SCORE RW     spy scores-only mode
6     SPY_PARK  RW     spy park mode
8     PLAY_EN   RW     playback enable
9     PLAY_PARK RW     playback park mode
===== ========= ====== ==================================================

The STATUS bits are given in the following table.

===== ========== =======================================================
Bits  Name       Meaning
===== ========== =======================================================
0     MODEL_OK   the last load committed
1     BUSY       a load runs
2     DRAIN      a failed load drains its reads
3     LOAD_WAIT  a load waits for its bank (section 12.2)
7:4   CAUSE      result of the last load that ended (section 9.2)
8     LOCKED     timebase locked
9     SPY_BUSY   spy capture active
10    PLAY_SRC   event input takes playback lines
11    PLAY_BUSY  playback reads active
12    ACTIVE     active model bank
13    VALID0     model bank 0 holds a committed model
14    VALID1     model bank 1 holds a committed model
15    SWAP_PEND  a swap is pending
19:16 SWAP_CAUSE result of the last SWAP or pending swap (section 12.5)
20    PERR0      bank 0 reported a parity failure (section 13.5)
21    PERR1      bank 1 reported a parity failure
24    TMUX2      strap tmux2 held since the last reset (section 14.1)
25    TMUX_ODD   strap tmux_odd held since the last reset
===== ========== =======================================================

The interrupt bits of IRQ_STATUS and IRQ_ENABLE are given in the following
table. A bit is set by its event and cleared by writing 1. When the write
cycle of a W1C is the cycle in which a new event sets the bit, the bit stays
set. ``irq`` is high while any bit set in IRQ_STATUS is enabled in IRQ_ENABLE,
from the cycle after the event.

==== =========== ======================================================
Bit  Name        Event
==== =========== ======================================================
0    LOAD_DONE   load committed
1    LOAD_ERR    load ended with an error
2    INPUT_ERR   input status other than valid, extra event, stray beat
3    ORBIT_ERR   orbit marker error
4    SPY_START   spy frame opened
5    SPY_DONE    spy frame finished and its status written
6    SPY_ERR     spy frame truncated or skipped, or write error
7    PLAY_START  playback frame started
8    PLAY_DONE   playback frame finished
9    PLAY_ERR    playback line missed or read error
10   SWAP_DONE   model banks swapped
11   SWAP_ERR    SWAP refused, or pending swap cancelled
12   PERR        parity failure (section 13.5)
==== =========== ======================================================

10.4 Meeting points
-------------------

Where software and hardware meet on one register or resource, the outcome is
given in the following table.

=============================================== ===============================
Case                                            Outcome
=============================================== ===============================
W1C of an IRQ bit written in the cycle in which bit stays set
its event sets the bit
clear of an RC counter and its increment in the counter reads 1
write cycle of the clear
read of a counter and its increment             read returns the old value
PRESCALE write and a candidate in its write     candidate uses old value and
cycle                                           count, then counter cleared
MODEL_* write during a load                     applies to the next load
LOAD during a load                              ignored
ABORT with no load running and no swap pending  ignored
LOAD and ABORT in one write                     ABORT only
ABORT and the commit, trailer beat accepted at  cause ABORT when the ABORT is
the pins in cycle t                             written in cycle t + 2 or
                                                earlier, ignored from t + 3
write with WSTRB 0                              clears an RC counter, resets a
                                                prescale count or starts a rate
                                                window, changes nothing else
RUN write                                       applies to crossings whose
                                                cycle 0 follows its write cycle
ORBIT_LEN write                                 used from the first phase 0
                                                after its write cycle
RATE_WINDOW write and a released word in its    word not counted, and the
write cycle                                     window in progress is
                                                discarded
read of a register accepted in the write cycle  read returns the old value
of a write of that register, or earlier
SPY_* write during an active frame              applies at the next frame start
PLAY_* write while playback is enabled          applies at the next enable,
                                                PLAY_PARK and CTRL.PLAY_PARK
                                                at the cycle p of section 11.2
=============================================== ===============================

11. Spy and playback
====================

Both units use circular frame stores in host memory. A line is one crossing,
and a frame is a run of consecutive lines. Frame store s of a ring starts at
BASE + s x LINES x STRIDE, and line i of the store at that address plus
i x STRIDE. The ring has FRAMES stores, and the ring position advances by one
store per frame and wraps from FRAMES - 1 to 0. In park mode every frame uses
store PARK while the ring position still advances, so the ring wraps while
parked exactly as it does unparked. Frames are numbered from 0 after each
enable. BASE, STRIDE and the status base must be multiples of 16, and their
low four bits are stored and read back, and not used.

11.1 Spy
--------

The spy records crossings of the event path. In full mode a line is BEATS
feature beats followed by the trigger word beat, 16 x (BEATS + 1) bytes. In
scores mode it is the word beat alone. The feature beats are the features as
evaluated, so they are zero for a crossing whose status is not valid and hold
the replayed features for a crossing from playback. The word beat is the
trigger word as released on ``trig_word``.

Every decision of the spy about crossing n is made in its admission cycle,
cycle 12 of the crossing, the cycle in which its first feature beat passes to
the binning lanes. Register values are those in force in that cycle, so a
write in cycle 11 or earlier applies.

**Frame starts.** While the spy is idle, a frame starts at the first crossing
at or after the lock crossing whose admission cycle sees CTRL.SPY_EN set with
SPY_LINES of 1 or more and SPY_FRAMES of 1 to 32. The frame number and the
ring position then restart at 0. Later frame starts follow every SPY_LINES
crossings. At each frame start the spy takes CTRL.SPY_SCORE, CTRL.SPY_PARK and
the registers SPY_BASE, SPY_STRIDE, SPY_LINES, SPY_FRAMES, SPY_PARK and
SPY_STAT_BASE, and holds them for the frame. The ring position of a frame is
that of the frame before it plus one, or 0 when that is not below the
SPY_FRAMES taken at this frame start. SPY_PARK may name any store from 0 to
31, inside the ring or not. When SPY_EN is clear at a frame
start, or the registers are out of range, the spy becomes idle and the frame
in progress still finishes. A frame is in scores mode when SPY_SCORE is set or
when its first crossing came from playback.

**Buffer.** Lines wait in a 256-beat buffer until their word is released. A
line slot of BEATS + 1 beats in full mode, or 1 beat in scores mode, is
reserved in the admission cycle and freed beat by beat as its W beats are
accepted at the pins. In the admission cycle the occupancy is the sum of the
slots reserved so far less the line beats accepted on W in cycles up to two
before it. A line is admitted when the occupancy plus its slot is at most 256.
Status record beats do not use the buffer.

**Truncation and skipped frames.** A line of an open frame that is not
admitted truncates the frame. No later line of that frame is admitted, the
frame keeps the lines admitted before it, and SPY_ERR is raised. The truncated
frame is closed, and it is finished once its admitted lines are answered. The
next frame starts on its normal boundary. When the first line of a frame is
not admitted, the frame is not opened. It takes no frame number and no store,
SPY_SKIPPED counts it, SPY_ERR is raised, and the next frame start is
SPY_LINES crossings later. The event path never waits on the spy.

**Writes.** A line is written once its word beat is filled in, in line order,
with AWID 2 and INCR bursts of 16-byte beats with every byte strobe set. A
line that crosses a 4 KB boundary is split into two bursts there, and no
burst holds beats of two lines. AW requests and W bursts leave in the same
order. The W beats of a burst may be presented before, with or after its AW,
and WLAST is set on beat AWLEN + 1. WVALID never waits for AWREADY, so the
subordinate may wait for write data before it accepts AW. Up to 32 bursts may
wait for their write response, which covers 400 ns of response latency at
the full-capture rate. The spy's RAMs give read data only in the cycle after
a read, so the buffer beat of a W beat that waits for WREADY is read again in
every cycle it waits.

**Frame end.** A frame is finished when the write responses of all its lines
have returned. Its 16-byte status record is then written in a one-beat burst
to SPY_STAT_BASE + 16 x store, where store is the store the frame used. When
the response of the status write returns, SPY_FRAME takes the frame number
and SPY_DONE is raised, both within two cycles. Frames finish in the order they started. A write
error response (SLVERR or DECERR) to a line burst sets the write error flag of
the frame that the burst belongs to and raises SPY_ERR. An error response to
the status write raises SPY_ERR. The fields of the status record are given in
the following table. Bits not listed are zero.

======== ============ ===================================================
Bits     Field        Meaning
======== ============ ===================================================
31:0     FRAME        frame number
43:32    BX           BX of the first line
59:44    ORBIT        orbit count of the first line, low 16 bits
79:64    LINES        lines written, SPY_LINES unless truncated
80       TRUNC        frame truncated
81       WERR         a line burst returned an error response
82       SCORES       frame written in scores mode
83       PARKED       frame written in park mode
======== ============ ===================================================

**Status and interrupts.** SPY_START is raised when a frame opens, at most two
cycles after its admission cycle. A frame skipped or truncated in admission
cycle a raises SPY_ERR, and a skipped one counts in SPY_SKIPPED, at the end of
cycle a + 1. An error response whose B handshake is in cycle b raises SPY_ERR
at the end of cycle b + 2. STATUS.SPY_BUSY is set while a frame is open or a
frame has not finished its status write. SPY_SKIPPED is an RC counter as in
section 10.2.

**Budget.** A full-mode line takes BEATS + 1 of the ten write beats of a
crossing and a frame adds one status beat, so full capture with no skipped
frame needs SPY_LINES of 2 or more at the default build. The buffer then
covers 400 ns of write response latency.

11.2 Playback
-------------

Playback reads lines of BEATS feature beats from frame stores laid out as the
spy's, with PLAY_BASE, PLAY_STRIDE, PLAY_LINES, PLAY_FRAMES and PLAY_PARK, and
hands one line per crossing to the event input in place of the stream.

**Enable.** The enable is taken in the first cycle in which CTRL.PLAY_EN is
set, PLAY_LINES is 1 or more, PLAY_FRAMES is 1 to 32 and no read of an
earlier enable is outstanding. In that cycle PLAY_BASE, PLAY_STRIDE,
PLAY_LINES and PLAY_FRAMES are taken and held until the next enable, and the
frame number and ring position restart at 0. STATUS.PLAY_BUSY is set from
that cycle until every read of the enable has returned after a disable.

**Reads.** Lines are read in order, frame after frame around the ring, with
ARID 1 and INCR bursts of at most 16 beats that never cross a 4 KB boundary.
Contiguous lines (PLAY_STRIDE of 16 x BEATS) of one frame share a read, as
many whole lines as fit in 16 beats, two at the default build. With any other
stride a read holds one line. Near a 4 KB boundary a read takes the whole
lines that fit before it, and a line that crosses the boundary is read alone
in two bursts split there, the second burst being part of the read of the
first. A line that a crossing takes in or before the cycle in which its read
is issued (section 9.3) is not read, and reading goes on with the oldest line
not yet taken, so playback catches up as soon as memory allows. Counted from
the cycle 0 of a take, a request first shown on the pins in cycle 0 or
earlier may still be for the taken line, and one first shown later is not,
apart from the second burst of a split line whose first burst was shown. A
request of several lines that is not yet shown loses each of its leading
lines as that line is taken, and is shown for the lines that remain. The buffer holds 32 lines, and the space of a line is reserved when its
request is made, so every read beat is accepted. Read space is shared with
the loader as section 9.3 gives.

CTRL.PLAY_PARK and PLAY_PARK are taken for a frame in one cycle p, and a
write applies to the frame when its write cycle (section 10.1) is before p.
For the first frame after an enable, p is the 17th cycle after the cycle in
which the enable is taken, e + 18 for an enable written in cycle e and taken
at once. For each later frame, p is the cycle in which the request for the
last read of the frame before it is made, or in which its last line is
skipped as taken. In pin cycles, p is at least one cycle before that last
read is first shown, and at least 9 cycles before the first read of the
frame is first shown.

**Buffered lines.** A line whose last beat is accepted at the pins in cycle t
is buffered from cycle t + 2 on, and a read whose last beat is accepted in
cycle t no longer counts as an outstanding playback read from cycle t + 1. A
line with any beat returned with SLVERR or DECERR is buffered as an error
line. Buffered lines are counted at cycle 0 of every crossing.

**Source switch.** The event input switches to playback at cycle 0 of the
first crossing, at or after the lock crossing, in which the enable has been
taken and 24 or more lines are buffered. The first playback crossing takes
line 0 of frame 0, and every later crossing takes the next line. While
playback is the source, stream beats are ignored and counted nowhere, and
the framer restarts in IDLE when the stream is the source again. A crossing
from playback has the PLAY bit set in its word. Its status is valid when its
line is buffered and not an error line at its cycle 0, and playmiss
otherwise. A line missed while its read is outstanding is still taken, and
its beats are dropped when they arrive. Each playmiss crossing counts in ERR_PLAY and raises
PLAY_ERR, and every read error response also raises PLAY_ERR, that of a read
drained after a disable included. Playback replays
features only, so a captured invalid crossing replays as its all-zero features
and is evaluated as a valid event. STATUS.PLAY_SRC is set while the crossing
in its window comes from playback.

**Frames.** PLAY_START is raised when the first line of a frame is taken, and
PLAY_DONE when its last line is taken, at which point PLAY_FRAME takes the
frame number at most two cycles after the cycle 0 that takes the line.
PLAY_START, PLAY_DONE and the PLAY_ERR of a playmiss crossing are set in
IRQ_STATUS at the end of cycle 1 of the crossing, so they read as set and
drive ``irq`` from cycle 2. A W1C written in cycle 1 therefore leaves the bit
set, and one written in cycle 0 clears it for cycle 1 only. ERR_PLAY counts a
playmiss crossing at the end of its cycle 1, with its PLAY_ERR. A read beat
returned with SLVERR or DECERR at the pins in cycle r sets PLAY_ERR at the end
of cycle r + 2.

**Disable.** A write that clears PLAY_EN, written in cycle w, stops new
reads from cycle w + 1. A read request that is not shown in cycle w is
withdrawn in cycle w + 1 and never shown. A request that is shown in cycle w
and not accepted in that cycle stays on the pins until it is accepted, as
AXI4 requires, and its beats are drained like the others.
The crossing whose cycle 0 is the first after w and every later
crossing come from the stream. Buffered lines are dropped, and every
outstanding read is drained, with its beats accepted and dropped, before a
new enable is taken.

**Budget.** With contiguous lines at the default build, a read of two lines
is issued while 16 reads and 32 lines are in flight, which covers 400 ns of
read latency at one line per crossing. With strided lines, one line per read
covers 375 ns for lines that do not cross a 4 KB boundary. A line split at
4 KB takes two of the 16 reads, and at that latency it delays every later line
by one read, so those lines can miss their crossings. A longer latency gives
playmiss crossings but never a hang or a lost crossing. A full-mode spy frame can be played back with PLAY_STRIDE
equal to its line pitch, 16 x (BEATS + 1). The word beat is not read.

11.3 Meeting of the units
-------------------------

While playback is the source, a spy frame that starts writes scores mode, so
the AXI4 port moves BEATS read beats and one write beat per crossing. A frame
that started in full mode before the switch stays in full mode to its end. A
model load while playback runs uses the reads that playback leaves, as
section 9.3 gives. A reset abandons every frame, line and read of both units.

11.4 Rules for software
-----------------------

The budgets above hold only inside the rules below. Outside a rule the block
still accepts one event per crossing and releases every word at its time, and
the cost is counted (playmiss crossings with ERR_PLAY and PLAY_ERR, or skipped
spy frames with SPY_SKIPPED and SPY_ERR). The following table gives each rule
with the outcome measured outside it by ``make test``.

==== ============================================ ===============================================
Rule Condition for no lost crossing or frame      Outside the rule (run of ``make test``)
==== ============================================ ===============================================
1    Strided playback at up to 375 ns read        stride 0x537 at 375 ns: 625 of 1,366
     latency needs frame lines that do not        crossings playmiss (play_strided_split)
     cross a 4 KB boundary.
2    Full spy capture needs SPY_LINES of 2 or     SPY_LINES 1 at 400 ns: 179 frames skipped,
     more.                                        every finished frame complete (spy_lines1)
3    A model load beside strided playback keeps   strided lines at 375 ns: 2,747 of about
     every crossing only at up to 99 cycles       2,924 crossings during the load and 99 after
     (247.5 ns) read latency (section 9.3). Load  it playmiss, load time 29,236 cycles
     with playback disabled at a longer latency.  (play_load_strided)
==== ============================================ ===============================================

12. Model banks
===============

12.1 Banks and the bank of a crossing
-------------------------------------

The block holds two model banks, 0 and 1. Each holds a whole model: the cut
tables, the node and leaf tables, and the decision constants (base scores,
thresholds and slot class map). One bank is active and the other is the
shadow. STATUS.ACTIVE names the active bank, and STATUS.VALID0 and VALID1 are
set while the bank holds a committed model. After reset bank 0 is active and
neither bank is valid.

In its cycle 0 every crossing takes the active bank, after any activation or
swap made in that cycle, together with that bank's valid bit. A scrub
crossing may take the shadow bank instead (section 13.4), and what follows
then holds for the bank it took. Every table and
constant the crossing reads comes from that bank, whatever happens to the
active bank while the crossing is in flight. The crossing reads its bank from
its cycle 11 (the first cut read) to its cycle T_SCORE (the threshold
compare). Its word carries the bank in BANK and the valid bit in MODEL
(section 7), and the word beat of a spy line is that word.

A crossing is unmasked only when its bank was valid in its cycle 0 (section
5.4). The loader writes only the shadow bank, and never a bank that a crossing
in flight still reads, so a load never changes or masks the words of the
active bank.

12.2 Loading the shadow bank
----------------------------

A load writes its target bank. The target is the shadow bank, or the active
bank when a commit waits for its activation (section 12.3) in the write cycle
of the LOAD, because that bank becomes the shadow at the activation. A
LOAD written in cycle w that is neither ignored (section 9.2) nor refused
(section 12.5) has these effects:

* MODEL_OK and the valid bit of the target bank read clear from cycle w + 1,
* STATUS.BUSY reads set from cycle w + 1 until the load ends,
* the load starts in cycle s = max(w, d + 1), where d is cycle T_SCORE of the
  last crossing that took the target bank, and s = w when no crossing has
  taken it since reset. STATUS.LOAD_WAIT reads set in cycles w + 1 to s.

A load with invalid parameters (section 9.1) does not wait and ends with
cause PARAM at the cycles given there. It still clears MODEL_OK and the valid
bit of its target, and LOAD_WAIT stays clear.

A LOAD written one cycle after a swap at the default build waits 41 cycles
(T_SCORE - 10). An ABORT written while the load waits ends it with cause
ABORT. With the ABORT written in cycle a, STATUS reads BUSY and DRAIN set in
cycles a + 1 and a + 2, and from cycle a + 3 BUSY clear and CAUSE ABORT, and
LOAD_ERR reads set.

The cut tables of both banks share one RAM per lane and search step, which
the lanes read in BEATS of every ten cycles. Cut rows of the image therefore
wait in a queue of 32 rows and are written into the RAMs in the cycles in
which the lanes do not read them, two of every ten at FEATURES 64. The loader
makes a request for a read whose words include cut rows only when the queue
has room for every beat of it, so at most 32 cut rows are queued or in flight and every
read beat is still accepted. This slows a load at large FEATURES or at a long
read latency. At least 311 image words follow the last cut row at every
build, and the queue drains in at most 160 cycles, so it is empty when the
trailer arrives and the commit timing of section 9.1 holds. Cut rows still
queued when a load ends with an error or an ABORT are written into its
target bank, which stays invalid, and the first read of the next load waits
until the queue, which drains in at most 160 cycles, has room for its beats.

At the commit (the end of cycle t + 2, section 9.1) the target bank becomes
valid. When RUN is clear in cycle t + 2 or the active bank is not valid in
cycle t + 2, the commit activates the target bank (section 12.3). Otherwise
the target stays valid in the shadow until a swap. A load that ends with an
error or an ABORT leaves the target invalid and MODEL_OK clear, and the active
bank keeps triggering.

12.3 Activation
---------------

An activation makes the loaded bank active at the first crossing boundary
after its commit. This is the first cycle a at or after t + 3 that is cycle 0
of a crossing, or in which the timebase is not locked, because before the
lock every cycle counts as a boundary. The crossing whose cycle 0 is a takes
the new bank, and STATUS.ACTIVE reads it from cycle a + 1. From the commit to
the end of cycle a the commit waits for its activation. An activation raises
no interrupt beyond LOAD_DONE.

The sequence of section 9.1 (MODEL_BASE, MODEL_LEN, LOAD, poll MODEL_OK, set
RUN) therefore loads and starts a model after reset, and reloads a model with
RUN cleared. Every crossing whose cycle 0 follows the RUN write takes the new
bank, because MODEL_OK reads set only from cycle t + 3.

12.4 Swap
---------

While RUN is set and a valid bank is active, a committed load waits in the
shadow. Software then writes SWAP_ORBIT and a CTRL write with SWAP set. A SWAP
written in cycle w and not refused (section 12.5) makes the swap pending:
STATUS.SWAP_PEND reads set and STATUS.SWAP_CAUSE reads NONE from cycle w + 1.
The value of SWAP_ORBIT in cycle w is taken for the swap, so later writes of
SWAP_ORBIT apply to the next SWAP.

An orbit boundary is cycle 0 of a crossing in which the orbit count advances,
by a wrap of BX or by a marker reload in its marker cycle (section 3.2). Let
O be the orbit count of that crossing. In a boundary cycle b with a swap pending at the start of
the cycle and (O - SWAP_ORBIT) mod 2^32 < 2^31, the swap takes effect:

* when the shadow bank is valid, the crossing of cycle b and every later
  crossing take it. STATUS.ACTIVE reads the new bank, SWAP_PEND clear and
  SWAP_CAUSE DONE from cycle b + 1, and SWAP_DONE reads set from cycle b + 2.
  The former active bank becomes the shadow.
* when the shadow bank is not valid, the swap is cancelled. SWAP_PEND reads
  clear and SWAP_CAUSE TARGET from cycle b + 1, SWAP_ERR reads set from cycle
  b + 2, and the active bank is unchanged.

The second case cannot be reached through the registers, because a pending
swap needs a valid shadow and only an accepted LOAD clears it, which is
refused while a swap is pending. It is kept as a guard.

An orbit number at or behind the orbit count therefore means the next
boundary, and boards given one orbit number swap at the same orbit. SWAP_ORBIT
must lie less than 2^31 orbits (about 53 hours) ahead of the orbit count when
SWAP is written. A value written more than 2^31 orbits behind the count is
taken as ahead of it, so the swap stays pending. STATUS.SWAP_PEND shows it, and
ABORT cancels it.

12.5 Refusals and cancellation
------------------------------

A SWAP written in cycle w is refused when one of the conditions in the
following table holds at the start of cycle w. The first in the table gives
the cause. A refused SWAP changes nothing else. SWAP_CAUSE reads the cause
from cycle w + 1, and SWAP_ERR reads set from cycle w + 2.

============ ==== =============================================================
Cause        Code Condition
============ ==== =============================================================
WITH_LOAD    6    the same CTRL write sets LOAD
UNLOCKED     5    the timebase is not locked
PENDING      7    a swap is pending
LOAD_BUSY    3    a load runs (STATUS.BUSY reads set), waiting loads included
ACTIVATING   4    a commit waits for its activation (section 12.3)
NO_SHADOW    2    the shadow bank is not valid
============ ==== =============================================================

In the 20-cycle mode every SWAP that is not written with ABORT is refused with
cause TMUX2 (10), before any condition of the table (section 14.6).

The other values of SWAP_CAUSE are NONE (0, no swap since reset, or a swap
pending), DONE (1), TARGET (8, cancelled at the boundary) and ABORT (9,
cancelled by ABORT). When a SWAP is written in a boundary cycle, SWAP_CAUSE
takes the SWAP's cause rather than the outcome of the boundary.

A LOAD written in cycle w while a swap is pending is refused, whatever its
parameters. MODEL_OK reads
clear from cycle w + 1, and the pending swap and the valid bits are unchanged.
The load ends as one with invalid parameters does (section 9.1): BUSY and
DRAIN read set in cycles w + 1 and w + 2, and from cycle w + 3 BUSY clear and
CAUSE SWAP, and LOAD_ERR reads set. No read is issued. Software that sees
MODEL_OK clear after a refused LOAD therefore never starts a model that it did
not load.

An ABORT written in cycle w with a swap pending cancels the swap. SWAP_PEND
reads clear and SWAP_CAUSE ABORT from cycle w + 1, and SWAP_ERR reads set from
cycle w + 2. A write with both ABORT and SWAP set acts as ABORT only, and its
SWAP is neither taken nor refused.

12.6 Meeting points
-------------------

Where two of the events above meet, the outcome is given in the following
table. A boundary is an orbit boundary (section 12.4) with a swap due.

============================================= ==================================
Case                                          Outcome
============================================= ==================================
SWAP written in the boundary cycle            the swap takes effect; the SWAP is
                                              refused with its cause of section
                                              12.5 (PENDING when written
                                              alone), which SWAP_CAUSE reads,
                                              and SWAP_DONE and SWAP_ERR both
                                              read set
ABORT written in the boundary cycle           the swap takes effect, and the
                                              ABORT has no effect on it
LOAD written in the boundary cycle            the swap takes effect, and the
                                              LOAD is refused with cause SWAP
commit in the boundary cycle                  cannot occur, because no swap is
                                              pending while a load runs
activation in a boundary cycle                the activation is made; no swap is
                                              pending, because SWAP is refused
                                              while a commit waits
one CTRL write with LOAD and SWAP             SWAP refused (WITH_LOAD), LOAD
                                              acts as if written alone
one CTRL write with ABORT and SWAP            ABORT only
SWAP written in the commit cycle t + 2        refused (LOAD_BUSY)
SWAP written from t + 3 to the activation     refused (ACTIVATING)
cycle a
LOAD written from t + 3 to the activation     the load targets the bank active
cycle a                                       until a, and waits (section 12.2)
RUN written in the commit cycle t + 2         the commit uses RUN as it was
                                              before the write
reset in the boundary cycle                   no swap; bank 0 active, no bank
                                              valid, nothing pending
access accepted in the first cycle after a    as after any reset: a SWAP is
reset, whose write cycle is the second        refused (UNLOCKED), a LOAD starts
                                              in its write cycle, STATUS reads
                                              its reset value
============================================= ==================================

13. Parity scrubbing
====================

13.1 Node parity
----------------

Every node word of both model banks carries an even-parity bit. The node
word in the tables is 14 bits: the feature index and the bin cut of section
8.1 in bits 12 to 0 and the parity bit in bit 13, so the XOR of all 14 bits
is 0. The loader computes the bit when it writes a node row, so the image,
its CRC-32 and the tools are unchanged. Bits 15 to 13 of a node field in the
image are not written into the tables.

Every node read of every crossing is checked. A read of engine e at level l
in slot s whose word has odd parity is a failure of slot s. The failure goes
to the class that owns slot s by the slot class map of the crossing's bank,
and the crossing's PERR field (section 7) has bit c set when a failure of
any slot of class c occurred in any engine at any level. A failure of a slot
whose class is at or above CLASSES is not reported.

PERR is reported only for a crossing whose MODEL bit is set, because an
invalid bank may hold rows not yet written or never written since power-up.
A crossing whose MODEL bit is clear has PERR 0 and never counts a failure.
A crossing has a parity failure when its PERR field is not zero.

A class with its PERR bit set is masked: its trigger bit is clear and it is
not a candidate for its prescale counter (section 5.4). The other classes of
the crossing are decided as usual. Its score and class bit are still
reported, and they are the sums of the leaves actually read, so they follow
the path that the failing word gave.

The tables below are not covered by parity, and an upset in them is not
detected:

* the leaf tables,
* the cut tables,
* the decision constants (base scores, thresholds and slot class map).

Parity misses an even number of flipped bits in one node word.

13.2 Test injection
-------------------

PARITY_INJECT lets software test the error path. When its ARM bit is set,
the next load writes one chosen node row with the parity bit inverted. The
loader takes PARITY_INJECT with MODEL_BASE, MODEL_LEN, MODEL_LINE and
MODEL_STRIDE in the write cycle of a LOAD that is neither ignored nor
refused (sections 9.2 and 12.5), and ARM then reads 0 from the next cycle. A
LOAD that is ignored or refused leaves ARM set, and so does a write with LOAD
and ABORT, which acts as ABORT only. WORD gives the index of the
image word, counted from the header at 0. When that word is a node row, the
node of engine 8g + i in it is written with the parity bit inverted for every
bit i set in LANES, where g is the group of the row. A WORD that is not a
node row injects nothing, and a bit of LANES for an engine at or above
ENGINES has no effect.

Every crossing that reads such a node, by its tree path or by scrubbing,
then reports a failure while the bank holds that load. A PARITY_INJECT write
while a load runs applies to the next load.

13.3 Scrub crossings
--------------------

A scrubber reads every node row of the active bank, and of a valid shadow
bank, in crossings that software places where it knows the input to be empty
(the abort gap of the orbit, for example). The SCRUB register holds an
enable and a BX window from FIRST to LAST. A BX lies in the window when
FIRST <= BX <= LAST, or, when FIRST > LAST, when BX >= FIRST or BX <= LAST,
so the window wraps past the last BX of the orbit.

A crossing is a scrub crossing when, in its cycle 0, SCRUB.EN is set, its BX
(the BX of its word) lies in the window and its event comes from the stream.
A crossing fed by playback is never a scrub crossing, because a replayed
frame may place filled crossings anywhere in the orbit. A write to SCRUB in
write cycle w applies to the crossings whose cycle 0 follows w, as a RUN
write does.

A scrub crossing's event is framed and counted as usual (section 4.1), but
it is not evaluated. The word of a scrub crossing carries STATUS SCRUB (6)
in place of the event's status, so its trigger bits are clear and its
feature beats in a spy line are zero. Its BANK, MODEL, PERR, BX, ORBIT, RUN
and SEQ fields are those of any crossing, and PLAY is clear.

Each bank b has a step count STEP_b of DEPTH bits, read in SCRUB_STEP with
the bits above DEPTH at 0. A scrub crossing of bank
b takes STEP_b in its cycle 0, and STEP_b advances by one at the end of that
cycle, wrapping from 2^DEPTH - 1 to 0. In such a crossing every engine and
every slot ignores the compares: level l takes bit l of the step as its
branch (1 goes right). Level l therefore reads, in all ten slots of every
engine, node j of the level, where the step's bits 0 to l - 1 are the path
bits of section 5.2 (bit 0 is the level 0 branch and the most significant
bit of j). The leaf read in each slot is the leaf that the whole path
reaches, leaf j where j is the step with its DEPTH bits in reverse order. Each of these reads is checked as in section 13.1. The
scores of the crossing are the base scores plus the sums of those leaves,
with the saturation of section 5.3, so the rows read can be predicted.

Any 2^(DEPTH-1) scrub crossings of one bank whose steps run from a multiple
of 2^(DEPTH-1) read every node row of the bank, 32 crossings at DEPTH 6
and 128 at DEPTH 8. Level l reads each of its rows 2^(DEPTH-1-l) times in a
pass, and 2^DEPTH consecutive steps read every leaf. Such a run is a pass. The pass count PASS_b advances at
the end of cycle T_SCORE + 1 of each scrub crossing of bank b whose step has
its low DEPTH - 1 bits all set and whose MODEL bit is set, so a pass that
software sees as counted has had all of its checks decided. PASS_b wraps at
65536.

When a load into bank b commits (the end of cycle t + 2, section 9.1), STEP_b
and PASS_b restart at 0 and read 0 from cycle t + 3. No scrub crossing of
bank b is in flight at its commit, because the load waited for them before
its first write (section 12.2).

13.4 Bank of a scrub crossing
-----------------------------

Let A be the bank that a crossing takes in its cycle 0 by section 12.1 and S
the other bank. A scrub crossing takes A or S by an alternation bit that
reset clears:

* when S is valid and STATUS.BUSY is clear at the start of cycle 0, the
  crossing takes A if the bit is 0 and S if it is 1, and the bit toggles at
  the end of cycle 0 (BUSY is the bit that STATUS reads, so it is also set
  in the two cycles after a LOAD that is refused or has invalid
  parameters),
* otherwise the crossing takes A and the bit is unchanged.

A scrub crossing that takes S is one more crossing that took S in the sense
of section 12.2, so a LOAD into S written in its cycle 0 or later waits for
its cycle T_SCORE before its first write. Its word carries BANK S and MODEL
as the valid bit of S in cycle 0, and every table it reads, leaves and
constants included, comes from S.

13.5 Errors, counters and capture
---------------------------------

A parity failure is decided in cycle T_SCORE of its crossing. A failure
decided in cycle d increments ERR_PARITY, sets the PERR bit of IRQ_STATUS and
sets the sticky error bit of the crossing's bank (STATUS.PERR0 or PERR1) at
the end of cycle d + 1, so a read accepted in cycle d + 2 or later sees them.
ERR_PARITY is an RC counter as in section 10.2 and counts crossings, not
reads.

The sticky bit of bank b is cleared when a load into bank b commits, at the
end of cycle t + 2, and not when the LOAD is accepted, because crossings of
the old contents can still report failures while the load waits. Those
failures are still counted and captured.

The first failure after the PERR bit of IRQ_STATUS was clear is captured in
PERR_INFO and PERR_ORBIT with its crossing's BX, low 16 bits of the orbit
count, bank, PERR field, scrub flag and, for a scrub crossing, its step
(0 otherwise). The capture is made at the end of cycle d + 1 when the PERR
bit reads clear in cycle d + 1 or a W1C of the PERR bit is written in cycle
d + 1, and it is held while the bit is set. After the bit is cleared the
registers keep the capture until the next one, and until the first capture
after reset they read 0. A failure decided in the cycle before a W1C of the
bit is written therefore leaves the bit set and is captured. STEP holds
DEPTH bits with the bits above DEPTH at 0. Engine and level are not
captured.

A failure needs software to act. It reloads the bank into the shadow and
swaps, or reloads with RUN clear. The block never rewrites a row itself,
because the only good copy is the image in host memory.

13.6 Reset and meeting points
-----------------------------

Reset clears SCRUB, PARITY_INJECT, both step and pass counts, the alternation
bit, ERR_PARITY, both sticky bits and the capture. No crossing exists until
the timebase locks again, so a reset in the middle of a window ends the
window's scrub crossings, and a read in the first cycle after the reset
returns the reset values.

Where two events meet, the outcome is given in the following table.

=============================================== ===============================
Case                                            Outcome
=============================================== ===============================
SCRUB written in cycle 0 of a crossing          that crossing uses the old
                                                value, the next one the new
LOAD written in cycle 0 of a scrub crossing     the crossing takes S by the
that takes S                                    rule of 13.4, and the load into
                                                S waits for its cycle T_SCORE
LOAD accepted while a scrub crossing of S is    the load waits for the
in flight                                       crossing's cycle T_SCORE, and
                                                later scrub crossings take A
swap or activation in cycle 0 of a scrub        A and S are the banks after the
crossing                                        swap or activation
swap at the boundary of BX 0 inside a window    the BX 0 crossing is a scrub
that wraps                                      crossing of the new banks
playback becoming the source in cycle 0 of a    not a scrub crossing, and no
crossing in the window                          step advances
stream becoming the source again in the window  a scrub crossing from that
                                                crossing on
PARITY_INJECT written during a load             applies to the next load
failure decided in the cycle before a W1C of    PERR stays set, the capture
PERR is written                                 takes the new failure
commit into bank b and a failure of bank b      cannot occur, because no
                                                crossing of b is in flight at
                                                the commit
=============================================== ===============================

14. 20-cycle mode
=================

A board that is time-multiplexed by two receives one event every second
crossing, spread over both crossings. In the 20-cycle mode the block takes one
event per period of 20 cycles (two crossings), and every engine evaluates 20
trees per event, so the default build runs up to 320 trees. The event, its
beats, the framing rules and the trigger word are those of the 10-cycle mode,
and the word is released exactly 90 cycles after its period started. Every
build has both modes. Where this section is silent the rules of sections 3 to
13 hold, with "crossing" read as "period" for the event and its word.

14.1 Straps
-----------

Two inputs select the mode. They are sampled in every cycle in which
``rst_n`` is sampled low, and the value of the last such cycle is held until
the next reset. A change of a strap while ``rst_n`` is high has no effect.
STATUS shows the held values.

========= ===== ======================================================
Port      Value Meaning
========= ===== ======================================================
tmux2     0     10-cycle mode, one event per crossing (sections 3 to 13)
tmux2     1     20-cycle mode, one event per period of two crossings
tmux_odd  0     periods start at the crossings of even BX
tmux_odd  1     periods start at the crossings of odd BX
========= ===== ======================================================

``tmux_odd`` has no effect in the 10-cycle mode. The two boards of a pair use
the same ``tmux2`` and opposite ``tmux_odd``, so both are served.

14.2 Periods
------------

The timebase of section 3.2 runs unchanged: phase, BX, orbit count and the
marker check are per crossing, and the marker still marks phase 0 of BX 0. A
period is two consecutive crossings. Its period cycle p runs from 0 to 19,
p = phase in its first crossing and p = phase + 10 in its second. With
``tmux_odd`` clear the lock crossing is the first crossing of a period. With
``tmux_odd`` set it is the second crossing of the period that starts at BX
ORBIT_LEN-1, and that period has no event and no word, because its window
opened before the lock. Its beats are ignored and not counted. From the lock
on, periods follow each other every 20 cycles, and the cadence never moves
until the next reset. A marker that reloads BX (section 3.2) does not move it.

The marker is therefore expected at phase 0 of the first crossing of a period
with ``tmux_odd`` clear, and at phase 0 of the second crossing with
``tmux_odd`` set. Neither is an error. A marker off its expected place is
checked by the rules of section 3.2 and is counted, flagged and reported as
there. A marker at phase 0 of a crossing that does not wrap reloads BX, so the
periods that follow may start on BX of the other parity until the next
expected marker.

ORBIT_LEN must be even in this mode. With an odd ORBIT_LEN the cadence does
not move, so in every second orbit the periods start on BX of the parity that
``tmux_odd`` does not select. No error is flagged for that, and every word
carries the BX of its period's first crossing as usual.

14.3 Event window
-----------------

The event window of a period is its cycles 0 to 19, and the period has one
event slot. The framer of section 4.1 runs with these changes:

* a SOF starts an event only when the slot is empty and p + BEATS - 1 <= 19,
* an event still OPEN after the beat of cycle 19 is late,
* the status is final after cycle 19, missing when no event took the slot.

Beats may arrive anywhere in the window, in either crossing and with gaps.
Short, long, late and missing events, extra events and stray beats are counted
and interrupt once per event or beat as in section 4.1. An event is never
split across periods: beats after cycle 19 of an open event are dropped as in
DROP, and a SOF in the next period starts that period's event.

RUN, the valid bit of the model (section 14.6), the scrub decision (section
14.7) and the playback source (section 14.8) are taken in cycle 0 of the
period.

14.4 Event path and latency
---------------------------

The event of a period is buffered, binned and evaluated 10 cycles later than
a crossing's event of section 4.2, and every engine runs 20 slots. The word of
the period that starts in cycle 0 is released at cycle 90, which is phase 0 of
the period's tenth crossing (crossing n+9 for a period starting at crossing
n), for every build, model and input. ``trig_valid`` is high for one cycle per
period, always in the second crossing of a period. No word is released for a
crossing that is the second of its period.

The word fields of section 7 hold with these values:

========= =============================================================
Field     Value in the 20-cycle mode
========= =============================================================
BX        BX of the period's first crossing
ORBIT     orbit count of the period's first crossing, low 16 bits
SEQ       crossing sequence number of the period's first crossing
OERR      orbit marker error in either crossing of the period
BANK      0
MODEL     the model was valid in cycle 0 of the period
RUN       RUN in cycle 0 of the period
========= =============================================================

SEQ therefore advances by 2 from word to word. With ``tmux_odd`` set the
first word carries SEQ 1.

14.5 Trees, sums and the image
------------------------------

Engine e evaluates the 20 trees of slots 0 to 19, tree t = s x ENGINES + e
being tree e of slot s. The node and leaf tables of both model banks hold one
model: slot s below 10 is read from row slot s of bank 0 and slot s of 10 or
more from row slot s - 10 of bank 1, in every node and leaf table. The cut
tables, base scores and thresholds are those of bank 0.

The sums of section 5.3 run over s = 0 to 19 with a 20-entry slot class map.
The 18-bit saturation is unchanged, so 320 leaves at full scale saturate and
never wrap. Rounding each leaf to nearest bounds the score error of a class by
half an LSB per tree of that class, and no class may own more than 160 trees,
so the error of every class stays within 80 LSB.

The image of the 20-cycle mode is laid out as section 8.1 with 20 slots where
that section has 10:

* the SLOTS field of the header (bits 119 to 112) is 20,
* TREES is at most 20 x ENGINES,
* each level of the node rows has 20 x 2^l rows per group, row
  r = s x 2^l + j holding node j of slot s,
* each group of the leaf rows has 20 x 2^DEPTH rows, row r = s x 2^DEPTH + j,
* word 2 holds the class of slot s in bits 72+2s+1 to 72+2s for s = 0 to 19.

At the default build the image holds 6100 words (97600 bytes). The loader
checks SLOTS against the mode: the 10-cycle mode accepts 10 and 0 (images
written before the field), the 20-cycle mode accepts only 20, and any other
value ends the load with cause HEADER (section 9.2). The packer refuses a slot
class map that gives a class more than 160 trees.

14.6 One model
--------------

The block holds one model in this mode and reports it as bank 0 in every
register and word field: STATUS.ACTIVE, VALID1 and PERR1 read 0, the bank 1
fields of SCRUB_STEP and SCRUB_PASS read 0, BANK in the word and PERR_INFO is
0, and VALID0 reads set while the model is committed.

A SWAP is refused with cause TMUX2 (code 10), which takes precedence over the
causes of section 12.5. SWAP_CAUSE reads it from cycle w + 1 and SWAP_ERR
reads set from cycle w + 2. A CTRL write with ABORT and SWAP acts as ABORT
only, as in section 12.5.

A LOAD written in cycle w and not ignored clears MODEL_OK and the model's
valid bit from cycle w + 1, so every event whose period starts after cycle w
is masked and counts no parity failure. An event whose period starts in cycle
w takes the model as valid. The load then waits, as in section 12.2, for
cycle d = T_SCORE + 20 of the last event that took a valid model, and starts
in cycle s = max(w, d + 1), LOAD_WAIT reading set in cycles w + 1 to s. Only
events of a valid model count, because every period reads the storage of both
banks. The loader writes no row and no constant before cycle s + 1. From then
on every event in flight is masked, and a table read that meets a loader
write on the same RAM port reads undefined data, which only masked words use.

At the commit (end of cycle t + 2, section 9.1) the model becomes valid, and
every period that starts from cycle t + 3 takes it. A load that ends with an
error or an ABORT leaves MODEL_OK and the valid bit clear.

14.7 Parity scrubbing
---------------------

A period is a scrub event when, in its cycle 0, SCRUB is enabled, the BX of
its first crossing lies in the window of section 13.3 and its event comes
from the stream. A scrub event always reads the model, and there is one step
count (bank 0) with no alternation. Level l of a scrub event reads, in all 20
slots, the row of its step, so one scrub event reads that row in the storage
of both banks, and any 2^(DEPTH-1) consecutive scrub events read every node
row of the model. A parity failure in a row of slot s sets the PERR bit of the
class of slot s. The pass count of bank 0 advances at the decision of the last
scrub event of a pass, as in section 13.5.

14.8 Spy, playback and counters
-------------------------------

A spy line is one event. Its feature beats pass to the lanes at cycles 22 to
21 + BEATS of the period, and its word beat is the word released at cycle 90.
A frame of SPY_LINES lines holds SPY_LINES consecutive events, and its status
record carries the BX and orbit of its first event's first crossing. A full
line of 9 beats per 20 cycles takes less than half of the AXI4 port.

Playback hands one line per period to the event input, in cycle 0 of the
period, and the event input switches between the stream and playback only in
cycle 0 of a period. PLAY_LINES counts events.

Prescale counters, rate counters and the input error counters count events.
ERR_ORBIT counts per crossing as in section 3.2.

14.9 Meeting points
-------------------

Where an event of this mode meets a period boundary, the outcome is given in
the following table. Cycle 0 is cycle 0 of a period.

=============================================== ===============================
Case                                            Outcome
=============================================== ===============================
LOAD written in cycle 0                         the period's event takes the
                                                model as valid and is a reader;
                                                later periods are masked
LOAD written in cycle 19                        the next period is masked
ABORT written in cycle 0 of a waiting load      the load ends with cause ABORT;
                                                the model stays invalid
SCRUB written in cycle 0                        the period uses the old value,
                                                the next one the new
PLAY_EN set or cleared in cycle 0               the source changes at a later
                                                period boundary (section 11.2)
commit at the end of cycle t + 2 = cycle 0      the period of that cycle 0 is
                                                masked, the next one takes the
                                                model
commit at the end of cycle t + 2 = cycle 19     the next period takes the model
reset in cycle 0 or in mid-period               the straps are sampled again;
                                                no period exists until the next
                                                lock
access accepted in the first cycle after reset  as after any reset; STATUS
                                                shows the straps held by that
                                                reset
=============================================== ===============================
