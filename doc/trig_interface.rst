Digital trigger engine interface
================================

The digital trigger engine, ``ctdc_trig_top``, watches the ADC sample stream
of up to four channels, 32 samples per core clock for each, and finds the
trigger: an edge, a pulse of a given width, a runt, or the end of a clocked
serial bit pattern. Every accepted trigger leaves on the trigger bus as one
record with a timestamp in the 48.24 format of Crescent-TDC, whose sub-sample
phase is interpolated linearly between the two samples around the threshold
crossing. The record leaves exactly L_TRIG = 14 cycles after the input
register of the word that holds its reference sample, and the bus never
stalls.

We describe the engine as software and a testbench see it. The units inside
are described in the trigger engine microarchitecture notes.

Builds
------

Both builds come from one parameter set.

======== ========= ======== =========
Build    ``NumCh`` SampleW  Lanes
======== ========= ======== =========
large    4         8        32
small    2         8        32
======== ========= ======== =========

Clock, reset and cycle numbering
--------------------------------

There is one clock, ``clk_i``, the core clock of Crescent-TDC (T_ref =
2,222,222 fs in the testbench), so one sample lasts T_ref / 32. Cycles are
numbered as in the Crescent-TDC interface: a signal "is in cycle n" between
rising edges n and n+1, and an input "is presented in cycle n" when it is
sampled at edge n+1.

``rst_ni`` is asynchronous and active low and is synchronized inside, so the
internal reset ends at the second rising edge at which ``rst_ni`` is high. The
cycle after that edge is cycle 0. Only words presented in cycle 0 or later are
taken. While the engine is in reset every output is low, ``pready_o``
included. A reset clears every word, trigger and command in
flight, the active settings go back to their reset values, and the engine is
disabled. A transfer whose setup phase is sampled during reset, or that is in
progress when ``rst_ni`` falls, waits in its access phase and is answered as
if its setup phase were in cycle 0. A block that takes ``trig_o`` is reset
together with the engine.

Ports
-----

================== ====== ============================== ===========================================
Port               Dir    Type                           Meaning
================== ====== ============================== ===========================================
``clk_i``          in     logic                          core clock
``rst_ni``         in     logic                          asynchronous reset, active low
``adc_valid_i``    in     logic                          the words of this cycle are samples
``adc_cycle_i``    in     ``cyc_t`` (48 bits)            core cycle of lane 0 on the TDC time base
``adc_word_i``     in     ``word_t [NumCh-1:0]``         32 unsigned 8-bit samples per channel, lane 0 first
``trig_o``         out    ``trig_rec_t``                 trigger record, valid for one cycle
``psel_i`` ...     in     APB4                           ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i`` (12 bits), ``pwdata_i``, ``pstrb_i``, ``pprot_i``
``prdata_o`` ...   out    APB4                           ``prdata_o``, ``pready_o``, ``pslverr_o``
``irq_o``          out    logic                          any enabled interrupt status bit is set
================== ====== ============================== ===========================================

The types are those of the trigger engine package. Every input is registered
on entry and every output is driven from a flop.

Input stream
~~~~~~~~~~~~

A word presented in cycle p is held in the input register in cycle p + 1. We
call that the word's input cycle. Words of consecutive cycles with
``adc_valid_i`` high are contiguous samples, and the front end guarantees that
``adc_cycle_i`` then steps by one. A cycle with ``adc_valid_i`` low is a gap.
Its words are ignored, and the next valid word is a restart (see below). A
gap is counted once, in GAP_COUNT, when an invalid word follows a valid one.
Words before the first valid word after reset are not counted as a gap.

Trigger record
~~~~~~~~~~~~~~

``trig_o`` is a packed record.

============ ======== ======================================================
Field        Bits     Meaning
============ ======== ======================================================
valid        1        a record is on the bus this cycle
ts           72       timestamp, 48-bit cycle and 24-bit fraction of T_ref
mode         2        trigger mode of the accepting settings
negative     1        falling edge or clock slope, or negative pulse or runt
forced       1        forced trigger (FORCE or the auto timeout)
width        24       measured width in samples (pulse and runt modes), else 0
seq          16       sequence number, 0 for the first record after reset
============ ======== ======================================================

Fields other than valid are 0 when valid is low. The sequence number counts
every record, forced or not, and wraps.

Detection
---------

Levels and crossings
~~~~~~~~~~~~~~~~~~~~

The primary source (SOURCE.PRIMARY) feeds levels A and B, and the clock
source (SOURCE.CLOCK) feeds level C. Each level has a threshold T and a
hysteresis H in codes. Its state after sample x is

* high if x >= T,
* low if x < T - H,
* unchanged otherwise.

A rising crossing is a sample whose state is high after a low state on the
sample before it, and a falling crossing the reverse. The first sample of a
restart word has no sample before it. Its state is high if x >= T and low
otherwise, and it never holds a crossing.

A restart is the first valid word after reset, after a gap, and the word
marked by APPLY (see Settings and APPLY). A restart also clears every
qualifier's history, as described below, so no event is judged on samples on
both sides of it.

Modes
~~~~~

MODE.MODE selects which events trigger. Each event has a reference sample i,
the sample of the crossing that completes it.

Edge (0)
  Crossings of level A with the slope in MODE.EDGE_SLOPE: rising (0),
  falling (1) or either (2). The reference sample is the crossing.

Pulse width (1)
  A pulse on level A runs from one crossing, its start, to the next crossing
  of level A, its end. A positive pulse starts rising and ends falling, a
  negative one the reverse. MODE.POLARITY selects positive (0), negative (1)
  or either (2). The width is the end sample index minus the start sample
  index, counted across words and saturated at 2^24 - 1. The pulse
  qualifies when the width meets MODE.COND with LO = WIDTH_LO and HI =
  WIDTH_HI:

  ======== ===================
  COND     qualifies when
  ======== ===================
  0        width < LO
  1        width > HI
  2        LO <= width <= HI
  3        width < LO or width > HI
  ======== ===================

  The reference sample is the end. A pulse qualifies only if its start
  lies after the last restart, so the first crossing after a restart never
  ends a pulse.

Runt (2)
  A positive runt is a rising crossing of level B followed by a falling
  crossing of level B with no rising crossing of level A in between. A
  negative runt is a falling crossing of level A followed by a rising
  crossing of level A with no falling crossing of level B in between. When
  the rising crossings of A and B fall on one sample (a fast edge), A counts
  as crossed after B, so that pulse is not a runt, and likewise a falling
  crossing of B on the sample of a falling crossing of A counts as after A.
  The start must lie after the last restart. MODE.POLARITY selects the
  polarity as for pulses. With MODE.RUNT_WIDTH set, a runt qualifies only
  when its width (start to end, as for pulses, on level B for a positive runt
  and level A for a negative one) also meets MODE.COND. The reference sample
  is the end: the falling crossing of B, or the rising crossing of A.

Serial pattern (3)
  The clock is level C's crossings of the slope in MODE.CLOCK_FALL (0
  rising, 1 falling). At each clock crossing the state of level A on the
  same sample is taken as one data bit. Bit 0 of the history is the newest
  bit and bit k the bit taken k clocks before it. A clock crossing matches
  when (history XOR PATTERN) AND MASK is zero with that crossing's bit as
  bit 0, and at least need bits have been taken since the last restart,
  where need is the index of the highest set bit of MASK plus one (0 for an
  empty MASK, so that every clock crossing matches). The reference sample is
  the matching clock crossing.

At most one trigger is taken per word, at the earliest eligible reference
sample in it.

Acceptance
~~~~~~~~~~

The engine takes triggers only while CTRL.ENABLE is set and it is armed. The
arming mode is MODE.ARMING.

Normal (0)
  The engine stays armed. After each trigger it waits out the holdoff.

Single (1)
  The first trigger disarms the engine and sets STATUS.SINGLE_DONE. ARM arms
  it again and clears SINGLE_DONE.

Auto (2)
  As normal, and when no trigger has been taken for AUTO_TIMEOUT words a
  forced trigger is made.

A CTRL write that sets ENABLE while it is clear arms the engine and clears
SINGLE_DONE. Writing 1 while it is set changes nothing. Clearing it disarms the
engine, ends any holdoff and clears SINGLE_DONE, a pending FORCE and the auto
timer. An APPLY whose arming mode is normal or auto arms the engine (when
enabled) and clears SINGLE_DONE at the marked word. An APPLY of single mode leaves
the arming as it was.

Holdoff. A trigger with reference sample i in the word of input cycle w
blocks every sample before sample i + max(HOLDOFF, 64), counted on from lane
0 of word w at 32 samples per cycle. Gaps count as time. The word after a
trigger is therefore always blocked, and in the word where the holdoff ends
the lanes from the end position on are eligible. APPLY ends a holdoff at the
marked word, even when that word follows the trigger. HOLDOFF below 64 is applied
as 64 and reads back as written. STATUS.HOLDOFF is set while a holdoff
blocks the word being judged or a later one.

A lane is eligible when its word is valid, the engine is enabled and armed,
and the lane is not blocked by a holdoff. A word is eligible when all its
lanes are.

Forced triggers. CMD.FORCE sets a pending force, which STATUS.FORCE_PENDING
shows. ARM and FORCE are ignored while the engine is disabled. In auto mode the auto timer counts the words judged while the engine
is enabled and armed with no lane blocked by a holdoff, valid or not. It
restarts from 0 after every trigger, at APPLY and when ENABLE is cleared, and
saturates at 2^32 - 1. A word sees the count of such words judged before it
since the last restart of the timer. A forced trigger is requested in a word
while a force is pending, or in auto mode when the word sees a count of at
least AUTO_TIMEOUT (so AUTO_TIMEOUT = 0 forces every eligible word without a
real trigger). It is taken at lane 0 of the first eligible word
with no eligible real reference sample, and its timestamp is exactly
``adc_cycle x 2^24`` with the forced flag. Its mode field is the active mode,
and negative and width are 0. A real trigger always wins: any trigger, real or
forced, consumes a pending force and restarts the timer. ENABLE cleared and
SINGLE_DONE set clear a pending force, and CMD.FORCE is also ignored while
SINGLE_DONE is set (after an ARM in the same write). A
forced trigger starts a holdoff from its lane 0, and in single mode it is the
single trigger.

Commands and the words they meet. A word is judged by the accept unit in its
input cycle + 5. A command written with its setup phase in cycle n (ARM,
FORCE, or a write that changes CTRL.ENABLE) applies to the word judged in cycle n + 2
and after. In that word the command acts first: an ARM arms the engine for
it, a FORCE is pending for it, so that a real trigger in the word consumes it
and a word with no real trigger takes it when eligible. ARM and FORCE in one
write both act. ARM while armed, and ARM in normal or auto mode, change
nothing.

Timestamps
----------

A real trigger's reference sample i of the word with ``adc_cycle`` c holds a
crossing of a level with threshold T and hysteresis H, on the interpolation
source: the clock source in pattern mode, the primary source otherwise. Let x
be the source's samples, with x[-1] lane 31 of the previous word. The
crossing's level is

* edge and pulse modes: level A, with the slope of the crossing,
* runt mode: level B falling for a positive runt, level A rising for a
  negative one,
* pattern mode: level C with the clock slope.

For a rising crossing, n = T - x[i-1] and d = x[i] - x[i-1], with 1 <= n <=
d. For a falling crossing, n = x[i-1] - (T - H) and d = x[i-1] - x[i], with 0
<= n < d. Then

* R[d] = ceil(2^27 / d), for d from 1 to 255, a constant table,
* phase = floor(n x R[d] / 2^8), from 0 to 2^19 (2^19 exactly when n = d),
* ts = (c x 2^24 + i x 2^19 - (2^19 - phase)) modulo 2^72.

The error of phase against n/d x 2^19 is below one LSB. The crossing of
lane 0 uses x[-1], so its timestamp can borrow from the cycle and, at c = 0,
wrap to the top of the 72-bit range. A crossing with n = d lies exactly on
sample i. The level, slope and threshold are those of the settings that
judged the word, so a later APPLY never changes a trigger in flight.

Settings and APPLY
------------------

Qualification settings (MODE, SOURCE, LEVEL_A to LEVEL_C, WIDTH_LO,
WIDTH_HI, HOLDOFF, AUTO_TIMEOUT, PATTERN and MASK) are staging registers.
Writing APPLY checks the staged set. A consistent set becomes the active set,
and the word presented in cycle n + 2 (input cycle n + 3) is marked. Every
unit switches to the new set when the marked word reaches it, and the marked
word is a restart. Words before it, and triggers in flight, finish under the
old set. The marked word is judged by the accept unit in cycle n + 8 with the
new set, and holdoff and the auto timer end there.

An inconsistent set is refused. The APPLY write ends with ``pslverr_o``, the
active set is kept, nothing is marked, and STATUS.CFG_ERR and IRQ_STATUS.CFG_ERR
are set. A set is inconsistent when

* H > T on any of the three levels,
* MODE.MODE is runt and T_A - H_A <= T_B,
* WIDTH_LO > WIDTH_HI,
* SOURCE.PRIMARY or SOURCE.CLOCK is NumCh or more,
* a reserved code is in MODE (EDGE_SLOPE 3, POLARITY 3 or ARMING 3).

Registers
---------

APB4 timing
~~~~~~~~~~~

The engine follows the APB conventions of Crescent-TDC. With the setup phase
in cycle n, the access is decoded in cycle n + 1 with ``pready_o`` low, and
``pready_o`` is high in cycle n + 2 with ``pslverr_o`` and ``prdata_o``. A
write takes effect at the edge that ends cycle n + 1, and a read returns the
value of cycle n + 1. APPLY is the exception: a refused APPLY is answered in
cycle n + 2, and an accepted one in cycle n + 9, after the marked word has
been judged.

``pslverr_o`` is set for an unmapped address, a write to a read-only register
and a refused APPLY. An erroring write changes nothing, and ``prdata_o`` is 0
whenever ``pslverr_o`` is set. ``pprot_i`` is ignored. Byte lanes with
``pstrb_i`` low are left unchanged on writable registers and count as zero on
W1C and command registers. Write-only registers read as 0, and bits outside
the fields read as 0 and are ignored on writes.

Map
~~~

====== ============== ====== ============= ==========================================================
Offset Name           Access Reset         Fields
====== ============== ====== ============= ==========================================================
0x000  ID             RO     0x54470100    [31:16] block code 0x5447, [15:8] major 1, [7:0] minor 0
0x004  CONFIG         RO     build         [7:0] NumCh, [15:8] sample bits 8, [23:16] L_TRIG 14
0x008  CTRL           RW     0             [0] ENABLE
0x00C  CMD            WO     0             [0] ARM, [1] FORCE
0x010  APPLY          WO     0             [0] APPLY; a write with bit 0 clear does nothing
0x014  STATUS         RO,W1C 0             [0] ENABLED, [1] ARMED, [2] HOLDOFF, [3] SINGLE_DONE, [4] FORCE_PENDING, [8] CFG_ERR (W1C)
0x018  IRQ_STATUS     W1C    0             [0] TRIG, [1] SINGLE_DONE, [2] GAP, [3] CFG_ERR
0x01C  IRQ_ENABLE     RW     0             same bits as IRQ_STATUS
0x020  MODE           RW     0             [1:0] MODE, [5:4] EDGE_SLOPE, [7:6] POLARITY, [9:8] COND, [10] RUNT_WIDTH, [13:12] ARMING, [14] CLOCK_FALL
0x024  SOURCE         RW     0             [7:0] PRIMARY, [15:8] CLOCK
0x028  LEVEL_A        RW     0x00000080    [7:0] T, [15:8] H
0x02C  LEVEL_B        RW     0x00000040    [7:0] T, [15:8] H
0x030  LEVEL_C        RW     0x00000080    [7:0] T, [15:8] H
0x034  WIDTH_LO       RW     0             [23:0] LO, samples
0x038  WIDTH_HI       RW     0x00FFFFFF    [23:0] HI, samples
0x03C  HOLDOFF        RW     64            [31:0] samples, applied as at least 64
0x040  AUTO_TIMEOUT   RW     0x00010000    [31:0] words
0x044  PATTERN_LO     RW     0             PATTERN[31:0]
0x048  PATTERN_HI     RW     0             PATTERN[63:32]
0x04C  MASK_LO        RW     0             MASK[31:0]
0x050  MASK_HI        RW     0             MASK[63:32]
0x060  TRIG_COUNT     RC     0             records, forced included, saturating
0x064  FORCED_COUNT   RC     0             forced records, saturating
0x068  GAP_COUNT      RC     0             gaps, saturating
0x070  LAST_TS0       RO     0             ts[31:0] of the last record; the read takes the snapshot
0x074  LAST_TS1       RO     0             snapshot ts[63:32]
0x078  LAST_TS2       RO     0             snapshot [7:0] ts[71:64]
0x07C  LAST_INFO      RO     0             snapshot [15:0] seq, [17:16] mode, [18] negative, [19] forced, [20] a record has left since reset
0x080  LAST_WIDTH     RO     0             snapshot [23:0] width
====== ============== ====== ============= ==========================================================

The reset values of the staging registers are also the active set after
reset. STATUS.ENABLED is CTRL.ENABLE. The other STATUS bits show the accept
unit's state in the cycle of the read.

Counters (RC) count up to 2^32 - 1 and stay there, and any write clears them
whatever its strobes. A write and an increment in the same cycle n + 1 leave
the counter holding that increment. TRIG_COUNT, FORCED_COUNT and
IRQ_STATUS.TRIG count a record in its cycle on ``trig_o``, GAP_COUNT and
IRQ_STATUS.GAP a gap in the input cycle of its invalid word, and a refused
APPLY sets CFG_ERR in its cycle n + 1.

Last timestamp. A record on ``trig_o`` in cycle e is in the last-record
registers from cycle e + 1. A read of LAST_TS0 returns ts[31:0] of cycle n + 1
and copies the rest of that record into the snapshot that LAST_TS1, LAST_TS2,
LAST_INFO and LAST_WIDTH return from cycle n + 2 on, so the three timestamp
words read in that order belong to one record.

Interrupts. IRQ_STATUS.TRIG is set by every record, SINGLE_DONE by every
single trigger, one taken in the word whose ARM cleared SINGLE_DONE included,
GAP when a gap is counted and CFG_ERR with a refused APPLY. A W1C write and a hardware set of the same bit in cycle n + 1 leave it
set. ``irq_o`` is registered and is high from the cycle after a bit of
IRQ_STATUS AND IRQ_ENABLE is set.

Latency and throughput
----------------------

Every cycle takes one word per channel, and nothing stalls. A trigger whose
reference sample lies in the word of input cycle w (forced ones included) is
on ``trig_o`` in cycle w + 14. Two records are at least two cycles apart
because the word after a trigger is blocked, unless APPLY marks that word. Between two APPLY
commands and away from time base steps of ``adc_cycle_i``, the timestamps of
successive records increase.
