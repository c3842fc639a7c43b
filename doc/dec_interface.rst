Acquisition decimator interface
===============================

The acquisition decimator, ``ctdc_dec_top``, sits between the ADC stream and
the acquisition-memory controller. It reduces each channel's stream by D = 2^k
(k = 0 to 16) in one of three acquisition modes, sample, peak detect and
boxcar average, and converts the timestamps of Crescent-TDC's trigger-position
bus and of the trigger engine's records to the decimated time base. The
controller then aligns its records to the decimated samples without knowing D,
and the header of each record keeps the sub-sample phase. Crescent-TDC and the
trigger engine keep seeing the full-rate stream. Software reaches the
decimator through 32-bit APB4 registers.

We describe the decimator as software and a testbench see it. The units
inside are described in the acquisition decimator microarchitecture notes.

Builds
------

Both builds come from one parameter set.

======== ========= ==========
Build    ``NumCh`` ``NumTdc``
======== ========= ==========
large    4         8
small    2         2
======== ========= ==========

Clock, reset and cycle numbering
--------------------------------

There is one clock, ``clk_i``, the core clock of Crescent-TDC. Cycles are
numbered as in the Crescent-TDC interface: a signal "is in cycle n" between
rising edges n and n+1, and an input "is presented in cycle n" when it is
sampled at edge n+1.

``rst_ni`` is asynchronous and active low and is synchronized inside, so the
internal reset ends at the second rising edge at which ``rst_ni`` is high. The
cycle after that edge is cycle 0. While the decimator is in reset every output
is low, ``pready_o`` included. A reset discards every word, partial word and
trigger in flight, the extended time and the last sent word number, and every
register returns to its reset value. Only inputs presented in cycle 0 or later
are taken. An APB transfer whose setup phase is sampled during reset, or that
is in progress when ``rst_ni`` falls, waits in its access phase and is
answered as if its setup phase were in cycle 0. The decimator is reset
together with the blocks that drive its inputs and the controller that takes
its outputs.

Ports
-----

=================== ====== ============================ ==============================================
Port                Dir    Type                         Meaning
=================== ====== ============================ ==============================================
``clk_i``           in     logic                        core clock
``rst_ni``          in     logic                        asynchronous reset, active low
``adc_valid_i``     in     logic                        the words of this cycle are samples
``adc_cycle_i``     in     ``cyc_t`` (48 bits)          core cycle of lane 0 on the TDC time base
``adc_word_i``      in     ``word_t [NumCh-1:0]``       32 unsigned 8-bit samples per channel, lane 0 first
``tp_i``            in     ``tp_lane_t [NumTdc-1:0]``   trigger-position bus of Crescent-TDC
``trig_i``          in     ``trig_rec_t``               trigger record of the digital trigger engine
``adc_valid_o``     out    logic                        a decimated word leaves in this cycle
``adc_cycle_o``     out    ``cyc_t``                    decimated word number w
``adc_word_o``      out    ``word_t [NumCh-1:0]``       32 decimated samples per channel, lane 0 first
``tp_o``            out    ``tp_lane_t [NumTdc-1:0]``   ``tp_i`` with converted timestamps
``trig_o``          out    ``trig_rec_t``               ``trig_i`` with a converted timestamp
``psel_i`` ...      in     APB4                         ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i`` (12 bits), ``pwdata_i``, ``pstrb_i``, ``pprot_i``
``prdata_o`` ...    out    APB4                         ``prdata_o``, ``pready_o``, ``pslverr_o``
``irq_o``           out    logic                        any enabled interrupt status bit is set
=================== ====== ============================ ==============================================

The types are those of the Crescent-TDC, trigger engine and decimator
packages. Every input is registered on entry and every output is driven from a
flop. The outputs connect unchanged to the inputs of ``ctdc_acq_top`` of the
same names. There is no ready: every word and every trigger is taken in the
cycle it is presented.

Input stream
------------

ADC words arrive as at the trigger engine and the controller. An input sample
has the absolute index s = 32 c + lane, where c is its word's cycle. A word is
contiguous when it is valid and the word presented in the cycle before it was
valid with the cycle before its own (modulo 2^48). A cycle with
``adc_valid_i`` low is a gap, and a valid word that is not contiguous after a
valid one is a jump.

Extended time
-------------

The decimator keeps an extended time E of 64 bits, {wrap count, cycle}. Its
low 48 bits are always the cycle c_last of the newest valid word, held through
gaps, and its top 16 bits, the wrap count, count the crossings of the 48-bit
wrap. A valid word with cycle c after a valid word with cycle c_last steps the
count when its step crosses the wrap. Let delta = (c - c_last) mod 2^48. The
count steps

* up by one when delta < 2^47 and c < c_last (a forward step across the wrap),
* down by one when delta >= 2^47 and c > c_last (a backward step across it),

and otherwise stays (modulo 2^16). The first valid word after reset leaves the
count at 0. After reset E is 0. E follows every valid word, whether or not
ENABLE is set.

Triggers take an extended cycle from E. For a timestamp cycle x, the candidate
extended cycles are {count - 1, x}, {count, x} and {count + 1, x}, and the
trigger takes the one nearest E. With delta = (x - c_last) mod 2^48 that is

* {count + 1, x} when delta < 2^47 and x < c_last,
* {count - 1, x} when delta >= 2^47 and x > c_last,
* {count, x} otherwise.

Before the first valid word after reset every trigger takes {0, x}. The rule
is right while triggers lie within 2^47 cycles of the newest word. The count
and the epoch are taken modulo 2^16, and the extended cycle modulo 2^64.

Decimated time base
-------------------

The decimated sample of input sample s is s' = s >> k, and the decimated word
of input word c is w = E >> k, taken modulo 2^48, where E is the extended time
of that word. Lane j of word w holds decimated sample 32 w + j. An interval is
the D words with cycles cD to cD + D - 1 for some c, that is, the D words of
one decimated word number. Because 2^48 is a multiple of D, no interval
straddles the 48-bit wrap, and w continues across it because E does.

Modes
-----

The three modes fill lane j of word w (decimated sample s' = 32 w + j) as
follows. The input samples are those of the interval's words, with index s as
above on the extended time base.

========== ===== ======================================================================
Mode       MODE  Lane j of word w
========== ===== ======================================================================
sample     0     input sample s' D, the first of its D samples
peak       1     for j = 2i, the minimum, and for j = 2i + 1 the maximum, of the 2D input samples 2 P D to 2 P D + 2D - 1, where P = 16 w + i is the pair
boxcar     2     (sum + D/2) >> k, the mean of input samples s' D to s' D + D - 1 rounded half up (D/2 is 0 at k = 0)
========== ===== ======================================================================

Peak detect needs k >= 1, so that a pair of stored samples keeps the minimum
and the maximum of its span. A boxcar sample is an 8-bit value, since the
memory stores 8-bit samples, and it lies between the minimum and the maximum of
its D samples. With k = 0 the sample and boxcar modes pass every word
unchanged.

Intervals and output words
--------------------------

An output word is built only from the D words of one interval, presented in D
contiguous cycles while ENABLE is set. The decimator keeps one partial word per
channel, which starts with a word at the first position of an interval (cycle
mod D = 0), whether or not that word is contiguous. A partial word grows with
each contiguous word and is complete with the word at the last position (cycle
mod D = D - 1). At k = 0 every valid word is a complete interval.

A partial word is discarded and counted in DISCARD_COUNT when

* a gap comes before its last word,
* a jump comes before its last word, including a jump to the first word of
  another interval, which then starts its own partial word.

A word at any other position of an interval that does not continue a partial
word (after a gap or jump, after reset or ENABLE rising mid-interval) is not
taken. Such a word is orphaned: no partial word is discarded by it, nothing is
counted, and its interval is not sent. ENABLE falling mid-interval abandons the
partial word without counting it.

A complete interval is sent, unless it is dropped. The decimator keeps w_last,
the number of the last word sent since reset, and an unsent flag, which is set
by a discard, a drop, an orphaned word and every cycle with ENABLE clear, and
is cleared when a word is sent. With k >= 1, a complete interval with w =
w_last + 1 (modulo 2^48) while the unsent flag is set is dropped and counted in
DROP_COUNT, and w_last keeps its value. After a discard or an orphaned word
only a step back in time can bring such an interval, and the controller would
take it as contiguous with the last word although samples may be missing
between them. Because every cycle with ENABLE clear also sets the flag, the
interval after w_last is dropped too when ENABLE is cleared and set again
between the two, even if no word was presented meanwhile. After a drop the
controller always sees a jump. With k = 0 nothing is dropped, because the controller ends
a run at every cycle without a word. Before the first word sent after reset no
interval is dropped.

The word of an interval whose last word is presented in cycle q leaves in
cycle q + L_DW with ``adc_valid_o`` high, ``adc_cycle_o`` = w and the
decimated samples on ``adc_word_o``. Output words therefore come at most one
every D cycles, and consecutive ones have consecutive w except across an
unsent interval, where w jumps. In every other cycle ``adc_valid_o`` is low and
``adc_cycle_o`` and ``adc_word_o`` hold the last word sent (0 after reset).

Triggers
--------

Every lane of ``tp_i`` and ``trig_i`` presented in cycle p leaves on ``tp_o``
and ``trig_o`` in cycle p + L_DT, in the same lane. A lane or record with valid
set that is presented while ENABLE is set keeps its valid, ovf, channel and
version, or every field of the engine's record other than the timestamp, and
its timestamp ts (48.24) is converted to ts' as below. A lane or record with
valid clear, or one presented while ENABLE is clear, leaves with every field
0. An overflow-flagged lane is converted like any other. TRIG_COUNT counts the
valid lanes and records converted.

Let the timestamp be the 72-bit value ts = cycle x 2^24 + frac. The
conversion takes

1. a = (ts - B) mod 2^72, where B = (D - 1) x 2^18 in boxcar and 0 in the
   other modes, which moves a boxcar trigger to the middle of its D input
   samples;
2. the extended cycle X of a.cycle by the nearest rule above, using E after
   the valid words presented up to cycle p, and the 88-bit value T = X x 2^24
   + a.frac, a count of input samples with 19 bits of phase;
3. in sample and boxcar, ts' = (T >> k) mod 2^72;
4. in peak detect, with U = T >> (k + 1), ts' = ((U >> 19) x 2^20 + (U mod
   2^19)) mod 2^72: the trigger maps to the first sample of its pair, t' = 2
   (t >> (k + 1)), and its phase is its place within the pair's 2D input
   samples.

So the trigger sample t' = ts'.cycle x 32 + ts'.frac[23:19] is t >> k in
sample mode, the first sample of the pair in peak detect, and the decimated
sample whose middle lies at or before the trigger in boxcar, and ts'.frac[18:0]
is the phase within that decimated sample (within the pair in peak detect). At
k = 0 the conversion leaves every timestamp unchanged. A record taken by the
controller from t' - PRE with an even PRE therefore holds whole pairs in peak
detect, and a boxcar record's samples and header agree to the phase.

Resolution
~~~~~~~~~~

A converted timestamp keeps 19 bits of phase in a decimated sample of D input
samples, so its absolute resolution is 2^(k - 24) T_ref, 0.13 fs at k = 0 and
8.7 ps at k = 16. This is a limit of the specification: nothing finer about a
trigger's time is carried past the decimator.

Order
~~~~~

The conversion keeps order: for two triggers whose timestamps lie within 2^47
cycles of each other and of E, ts1 <= ts2 gives ts1' <= ts2' (as 72-bit values
on the extended time base).

Latencies
---------

============ ======= ===========================================================
Name         Cycles  From, to
============ ======= ===========================================================
L_DW         8       presentation of an interval's last word, to its word on ``adc_*_o``
L_DT         8       presentation of a trigger, to the converted lane or record
============ ======= ===========================================================

Both are the same in every mode and for every k. Because they are equal, the
controller's DELAY rule is the same with the decimator in front of it as
without it, for every k (see the controller's interface, Delay line).

Registers
---------

APB4 timing
~~~~~~~~~~~

The decimator follows the APB conventions of Crescent-TDC. With the setup
phase in cycle n, the access is decoded in cycle n + 1 with ``pready_o`` low,
and ``pready_o`` is high in cycle n + 2 with ``pslverr_o`` and ``prdata_o``. A
write takes effect at the edge that ends cycle n + 1, so the new value is seen
from cycle n + 2, and a read returns the value of cycle n + 1.

``pslverr_o`` is set for an unmapped address, a write to a read-only register,
a refused MODE or K write and a refused ENABLE. An erroring write changes
nothing, and ``prdata_o`` is 0 whenever ``pslverr_o`` is set. ``pprot_i`` and
``paddr_i[1:0]`` are ignored. Byte lanes with ``pstrb_i`` low are left
unchanged on writable registers and count as zero on W1C registers. Bits
outside the fields read as 0 and are ignored on writes.

Map
~~~

====== ============== ====== ============= ==========================================================
Offset Name           Access Reset         Fields
====== ============== ====== ============= ==========================================================
0x000  ID             RO     0x44430100    [31:16] block code 0x4443, [15:8] major 1, [7:0] minor 0
0x004  CONFIG         RO     build         [7:0] NumCh, [15:8] NumTdc
0x008  CTRL           RW     0             [0] ENABLE
0x010  STATUS         RO,W1C 0             [0] ENABLED, [1] BUILDING, [8] CFG_ERR (W1C)
0x014  IRQ_STATUS     W1C    0             [0] DISCARD, [1] ERROR
0x018  IRQ_ENABLE     RW     0             same bits as IRQ_STATUS
0x020  MODE           RW,S   0             [1:0] 0 sample, 1 peak detect, 2 boxcar, 3 reserved
0x024  K              RW,S   0             [4:0] k
0x040  WORD_COUNT     RC     0             output words sent
0x044  DISCARD_COUNT  RC     0             partial words discarded by a gap or jump
0x048  DROP_COUNT     RC     0             complete intervals dropped after an unsent one
0x04C  TRIG_COUNT     RC     0             valid TDC lanes and engine records converted
====== ============== ====== ============= ==========================================================

Settings
~~~~~~~~

MODE and K (marked S) are the settings. A write to either is refused with
``pslverr_o`` while ENABLE is set (in cycle n + 1). Software sets the
controller's DEC to the same mode and k.

The settings are checked when a write of CTRL sets ENABLE while it is clear.
They are consistent when MODE is not 3, K <= 16, and K >= 1 in peak detect.
An inconsistent pair refuses the CTRL write with ``pslverr_o``, ENABLE stays
clear, and STATUS.CFG_ERR and IRQ_STATUS.ERROR are set.

ENABLE
~~~~~~

A CTRL write with its setup phase in cycle n that changes ENABLE applies to
the words and triggers presented in cycle n + 1 and later. Words and triggers
presented while ENABLE is clear are not taken: no word leaves from them, no
partial word holds them, and their lanes and records leave as 0. A word or
trigger taken before ENABLE fell still leaves at its latency, under the MODE
and K of the cycle it was taken in.

Status, counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=============== ===================================================================
Field           Meaning
=============== ===================================================================
ENABLED         CTRL.ENABLE
BUILDING        a partial word is held, after the words presented up to cycle n - 3 (a test reads it with the input steady for at least eight cycles)
CFG_ERR         sticky, set by a refused ENABLE, cleared by writing 1
=============== ===================================================================

Each counted event has an event cycle e: the output cycle for a word sent
(q + L_DW), the cycle q + L_DW of the gap or jump word in cycle q that broke a
partial word for a discard, the cycle in which the word would have left for a
drop, and p + L_DT for a trigger. Counters (RC) count up to 2^32 - 1 and stay
there, and any write clears them whatever its strobes. A write and an
increment in the same cycle n + 1 leave the counter holding that increment. An
event in cycle e is seen by reads whose setup phase is in cycle e + 1 or later.

IRQ_STATUS.DISCARD is set by every discard and every drop, and IRQ_STATUS.ERROR
by a refused ENABLE (with e the setup cycle of the CTRL write). A bit set by an
event in cycle e is seen by reads with setup in cycle e + 1 or later, a W1C
write and a set in the same cycle n + 1 leave it set, and ``irq_o`` is high no
later than cycle e + 3 when the bit is enabled, and stays high while an enabled
bit is set.

Where requests meet
-------------------

* A write of MODE or K while ENABLE is set: refused, nothing changes.
* ENABLE raised mid-interval: the words of that interval are orphaned, and
  building starts at the next interval's first word.
* ENABLE lowered mid-interval: the partial word is abandoned without a count,
  and the unsent flag is set. Words already complete still leave.
* A gap on an interval's first word: its later words are orphaned and nothing
  is counted. A gap on its last word (or any word after the first): the
  partial word is discarded and counted.
* A jump to the first word of an interval while another is partial: the
  partial word is discarded and counted, and the new interval starts.
* A trigger in the same cycle as a word that crosses the wrap: the trigger
  uses E after that word, since E after the words presented up to its own
  cycle counts.
* A time base that steps back into the last interval sent: the intervals
  broken or orphaned by the step are unsent, and the interval with w = w_last
  + 1 that follows is dropped (k >= 1).
* Reset mid-interval: the partial word, the extended time and w_last are lost.
  The first valid word after reset starts E again with a count of 0.
