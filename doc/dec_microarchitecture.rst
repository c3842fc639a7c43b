Acquisition decimator microarchitecture
=======================================

The decimator has five units under ``ctdc_dec_top``. Words pass the input
unit, the reduction and the packing unit on a fixed pipeline, and triggers
pass the conversion unit beside them on one of their own. The two paths meet
only at the extended time E, which the input unit hands to the conversion
unit. Shared types, widths and latencies live in ``ctdc_dec_pkg``.

Every stage holds at most one add or compare of 32 bits or fewer. Wider
arithmetic (the 48-bit cycle steps, the 72-bit boxcar subtraction, the
epoch compare) is split in halves or thirds over consecutive stages.

Units
-----

=================== ===================================================================
Unit                Contents
=================== ===================================================================
ctdc_dec_in         ADC input register, contiguity, extended time E, the interval position c mod D, partial-word state and discards
ctdc_dec_reduce     per channel: the in-word tree (pick, minimum, maximum and sum over groups of lanes), the across-cycle accumulation, rounding
ctdc_dec_pack       placement of each cycle's samples into the output word, w_last and drops, output register, w and ``adc_valid_o``
ctdc_dec_ts         conversion of the TDC lanes and the engine record: boxcar offset, extended cycle, shift by k, fixed latency
ctdc_dec_regs       APB4 registers, settings rules, status, counters, interrupts
=================== ===================================================================

Interfaces between units
------------------------

The registers unit drives ``enable`` and ``dec`` (MODE and K) to the input and
conversion units. MODE and K change only while ENABLE is clear, and every
word and trigger carries the setting of the cycle it was taken in down its own
pipeline, so a write after ENABLE falls never reaches one in flight.

The input unit drives ``ext`` (``ext_t``) to the conversion unit. In cycle t it
holds E after the valid words presented up to cycle t - 4 (``ExtLag``), with
``seen`` clear until the first valid word after reset.

Events for the counters and interrupts reach the registers unit as one
``dec_event_t`` a cycle, aligned to the event cycles of the interface: a sent
word in its output cycle, a discard in cycle q + L_DW of the word or gap that
caused it, a drop in the cycle its word would have left, and the number of
valid lanes and records converted in their output cycle.

Word path
---------

Words pass eight registers between their presentation and the output, which
is L_DW. Counted from the cycle q in which a word is presented:

======= =================== ==================== =====================================================
Cycle   Unit                Register             Contents
======= =================== ==================== =====================================================
q + 1   ``ctdc_dec_in``     input                valid, cycle and words, the previous cycle plus one in halves
q + 2   ``ctdc_dec_in``     interval state       complete, discard and unsent bits, partial-word bit
q + 2   ``ctdc_dec_in``     step, low half       borrow of the low half of c - c_last
q + 2   ``ctdc_dec_reduce`` tree A               tree levels 1 to 3 of every channel
q + 3   ``ctdc_dec_in``     step, high half      up and down steps of the wrap count
q + 3   ``ctdc_dec_reduce`` tree B               tree levels 4 and 5
q + 4   ``ctdc_dec_in``     ``ext_o``, slot      E after the word, the interval state delayed to meet it
q + 4   ``ctdc_dec_reduce`` samples              samples, accumulator
q + 5   ``ctdc_dec_pack``   number, pad 1        w = E >> k, the samples with their lane mask
q + 6   ``ctdc_dec_pack``   compare, pad 2       halves of w compared with w_last + 1, low half of w + 1
q + 7   ``ctdc_dec_pack``   decision, build      send or drop, w_last + 1, samples placed into their lanes
q + 8   ``ctdc_dec_pack``   output               ``adc_valid_o``, ``adc_cycle_o``, ``adc_word_o``, events
======= =================== ==================== =====================================================

Six of the registers work on the samples (input, two tree stages,
accumulation, build and output). The pack unit adds ``WordLatency - 6`` pad
stages in front of the placement, so that the word leaves in q + L_DW. The
drop decision needs three stages after ``ext_o``, which the two pad stages
give. A longer L_DW delays the word number as well, and a shorter one fails at
elaboration.

Every word carries its MODE and K from the input register to the output. The
reduction keeps them with its own control, and the input unit keeps them in
the interval state beside the cycle position. Data registers that are only
read under a valid (the input words, tree stages, accumulator, samples, pad
stages and the build register) have no reset. The output register is reset
because its outputs read 0 after reset.

The word registers cannot be fewer. At k = 0 every word is a complete interval
that leaves unchanged, so in any cycle the words of the last eight cycles are
all held somewhere, and the path needs eight registers of NumCh x 256 bits
(the input register included) however the stages are arranged. Most of the
rest of the area is in the tree and in the placement multiplexers.

Input and extended time
-----------------------

The contiguity check compares the input register with the previous cycle's
cycle plus one, formed in 24-bit halves a cycle ahead. The carry out of the
low half selects the incremented or the plain high half, so no 48-bit add is
on the compare path.

The wrap count steps from delta = c - c_last. The low half of the subtract
gives only its borrow, registered with the high halves in q + 2. The high half
in the next stage gives the borrow out of the full subtract (c < c_last) and
bit 47 of delta, from which the up and down steps follow. In q + 3 the count
adds +1, 0 or -1 (16 bits), and the low 48 bits of E take the word's cycle.
The count does not step on the first valid word after reset. E is one
register, so ``ext_o`` holds E after the words presented up to cycle t - 4,
which is ``ExtLag``. c_last is kept at the input register for the subtract,
separately from E, because the next word needs it a cycle after its own.

Interval state
--------------

The position c mod D is the low k bits of the cycle, and a word is first when
they are 0 and last when they are all ones. One bit says that a partial word
is held. In the input register stage every cycle is judged with ENABLE of that
cycle:

=================================== ============================================ ==============
Case                                Result                                       Partial word
=================================== ============================================ ==============
ENABLE clear                        unsent                                       abandoned
gap, partial held                   discard, unsent                              discarded
contiguous, partial held, not last  grows                                        held
contiguous, partial held, last      complete                                     none
jump, partial held                  discard, unsent, then as with none held      as below
first position, none held           starts (complete at k = 0)                   held
other position, none held           orphaned, unsent                             none
=================================== ============================================ ==============

A complete interval and an unsent bit never occur in the same cycle. The three
bits travel with the word's setting and position to q + 4, where they meet E.
STATUS.BUILDING is the partial-word bit two cycles later, and the registers
read it in cycle n + 1, so it shows the words presented up to cycle n - 3.

Reduction
---------

Each channel runs a five-level tree over its word. Level l takes every group
of 2^l lanes and forms, from the results of its two halves,

* the sum, with its exact width of 8 + l bits,
* the minimum and the maximum. Level 1 orders each pair of lanes, and higher
  levels take the smaller of the two minimums and the larger of the two
  maximums.

Both results are formed in every mode. Each compare is made on two 4-bit
halves (below in the high half, or equal there and below in the low half),
which maps to fewer cells than one 8-bit compare. Levels 1 to 3 are in tree
stage A and levels 4 and 5 in tree stage B, so a stage holds at most three
compares or adds of up to 13 bits in series.

The stage registers hold one 8-bit entry per lane. Value v of a word (a
sample, or the minimum and maximum of pair v / 2 in peak detect) sits in entry
v << k while the group fits in a word, and the entries between the values
are never read. Odd entries only ever hold their own lane, and the others
have a multiplexer in front that picks the level of the setting:

======== ===================================================================
Mode     Entry v << k after the tree
======== ===================================================================
sample   lane v << k itself
peak     minimum (v even) or maximum (v odd) of level k + 1
boxcar   the rounded level-k sum, (sum + D/2) >> k
======== ===================================================================

While the group fits in a word, every level-1 add takes a carry of 1, brought
in through a low bit of ones on both operands so that it stays one add. A
level-l sum then exceeds the sum of its lanes by 2^(l-1), which is D/2 at
l = k, and the rounded mean is the bit select (sum >> k)[7:0]. No entry needs
a rounding adder. The four entries at multiples of 8 keep three more bits in
tree stage A for the 8-lane sums that levels 4 and 5 add, and entry 0 keeps
the whole 13-bit word sum in tree stage B for the accumulator.

Accumulation across words
-------------------------

Beyond one word (k >= 5, or k >= 4 in peak detect) one sample or pair takes a
group of 2^(k-5) words (2^(k-4) in peak detect), and the group's position
comes from the low bits of c mod D. The word's result is entry 0 (sum,
minimum or picked lane) and, in peak detect, entry 16 (maximum). A 24-bit
accumulator and an 8-bit maximum per channel combine it with the group so far:

======== =================================== ==================================
Mode     First word of a group               Later words
======== =================================== ==================================
sample   lane 0                              held
peak     word minimum and maximum            one 8-bit compare each
boxcar   D/2 + word sum                      accumulator + word sum (24 bits)
======== =================================== ==================================

The result goes to entries 0 and 16, and the samples are valid only at the
group's last word. Starting the boxcar sum at D/2 leaves only a bit
select, (sum >> k)[7:0], for the rounding, so the stage holds one add.

Across words the level-1 carry is 0, so the word sums are exact and only the
accumulator adds D/2, once per group. The accumulator has no reset. It is read
only after the first word of a group has loaded it, and a group that began
before a reset belongs to an interval that is never sent. At k = 0 the lanes
pass unchanged.

The unit testbench ``tb_ctdc_dec_reduce`` checks these samples in their
entries against a sequential model of every lane group, in every mode at k = 0
to 6 and at random settings up to k = 16.

Placement
---------

A cycle's samples go to 2^g lanes of the build register from lane
((c mod D) << 5) >> k, with g = 5 - k while the group fits in a word, g = 0
beyond it and g = 1 for peak detect beyond it (the pair's two lanes). The lane
mask is formed at q + 4 and travels with the pad stages. Lane j takes entry
(j << s) mod 32 of the samples, with s = min(k, 5), or min(k, 4) in peak
detect, so one network of three 2:1 multiplexer steps (1, 2 and 4 bits)
serves every k. A complete interval writes every lane before its word is copied to
the output register, so the lanes written by orphaned or broken words never
leave.

Word number and drops
---------------------

w = E >> k is taken from ``ext_o`` in q + 4 by a 64-bit right shift. The pack
unit keeps w_last + 1 rather than w_last, so the drop check is an equality.
It compares the two 24-bit halves in q + 5, and the decision in q + 6 takes

* drop, when the interval is complete, k >= 1, a word has been sent since
  reset, the unsent flag is set and both halves are equal,
* send, when it is complete and not dropped.

A send clears the unsent flag and loads w_last + 1 from w + 1, whose low half
and carry were formed in q + 5 and whose high half is added in q + 6. A drop,
a discard, an orphaned word or a cycle with ENABLE clear sets the flag. Two
complete intervals are at least D cycles apart, so with k >= 1 the compare
always sees the update of the interval before. At k = 0 it may not, which
does not matter because nothing is dropped.

The output register loads w and the build register on a send, and otherwise
holds them. The word, discard and drop events leave with it in q + 8, which is
each event's cycle in the interface.

Assertions
----------

The units check:

* ``ext_o`` shows the cycle of the newest valid word ExtLag cycles after its
  presentation, and is held through gaps.
* A contiguous word follows its predecessor's cycle, a discard needs a partial
  word, and k = 0 never holds one.
* Every boxcar sample lies between the smallest and largest of its D input
  samples, from bounds formed beside the tree in simulation.
* Output words come at most one in D cycles, consecutive words after an
  unsent interval never have consecutive w (k >= 1), and in peak detect lane
  2i is never above lane 2i + 1.
* No output, event or ``ext_o`` is unknown after reset, and the settings are
  consistent and stable while ENABLE is set.

Covers hit each mode at k = 0 (sample and boxcar), in-word k (1 to 3), the
hand-over at 4, 5 and 6, across words (7 to 15) and 16, each discard cause
(gap, jump, jump to a first word), an orphaned word, abandoning at ENABLE, a
drop and a wrap step up and down.

Trigger conversion
------------------

``ctdc_dec_ts`` converts every lane of the trigger-position bus and the
engine's record in the same cycle, so the large build has nine copies of one
conversion pipeline. The lanes of a stage all come from one presentation
cycle, so they share one copy of the setting (the shift amount, the peak flag
and B) and of E. A lane is taken when its valid bit is set in the input
register and ``enable`` is set in that cycle (cycle p + 1), and it carries a
taken bit and the setting of that cycle down the pipeline. The conversion
itself runs on every lane whether or not it was taken, and the output register
clears the lanes that were not.

The stages, by cycle after the presentation cycle p:

======= ================================= ==========================================================
Cycle   Registers                         Logic in the cycle
======= ================================= ==========================================================
p + 1   input register                    take, shift amount and B from MODE and K, a.frac = frac - B[23:0]
p + 2   a.frac, borrow                    low half of a.cycle = low half of the cycle - B[33:24] - borrow
p + 3   low half of a.cycle, borrow       high half of a.cycle = high half of the cycle - borrow
p + 4   a                                 low halves of a.cycle and of E's cycle compared
p + 5   a, low borrow, rest of E          high halves subtracted, epoch step, count - 1 and count + 1
p + 6   a, step, epoch candidates         epoch selected, T formed, shifted and formatted
p + 7   converted timestamp               lanes not taken cleared, lanes counted
p + 8   output register                   none
======= ================================= ==========================================================

No path holds more than one subtraction or compare, of 24 bits at most. The
shift stage holds a 3:1 epoch select and an 88-bit shifter with a 5-bit
amount, that is, eight levels of 2:1 multiplexers. The number of stages
between the converted timestamp and the output register is ``TrigLatency`` -
8, which is zero today. Elaboration stops if ``TrigLatency`` falls below 8 or
``ExtLag`` is not 4, because E is read in a fixed stage.

The fields other than the timestamp (ovf, channel and version of a lane, and
mode, slope, forced, width and sequence of a record) travel in a delay line
beside the arithmetic. The input register, the pipeline payload and the delay
line have no reset. The valid and taken bits and the output register are reset,
so nothing leaves during reset or in the first cycles after it.

Boxcar offset
~~~~~~~~~~~~~

B = (D - 1) x 2^18 occupies bits 18 to 33 of the timestamp. We form it as a
thermometer mask of K (bit i set when i < K in boxcar mode) shifted to bit 18,
so no adder or shifter sits in front of the first subtraction. The subtraction
a = ts - B is taken in three steps of 24 bits:

* the fraction minus B[23:0], in cycle p + 1,
* the low half of the cycle minus B[33:24] and the borrow, in cycle p + 2,
* the high half of the cycle minus the borrow, in cycle p + 3.

A timestamp below B wraps modulo 2^72 through the last borrow, as the
interface requires. In sample and peak detect B is 0 and the three steps pass
the timestamp unchanged.

Choosing the epoch
~~~~~~~~~~~~~~~~~~

The nearest rule needs x < c_last and delta = (x - c_last) mod 2^48 >= 2^47.
Both come out of one 48-bit subtraction x - c_last, split in halves over
cycles p + 4 and p + 5: its final borrow is x < c_last, and bit 47 of the
difference is the second condition.

======== ========= ===============
Borrow   delta[47] Extended cycle
======== ========= ===============
1        0         {count + 1, x}
0        1         {count - 1, x}
other              {count, x}
======== ========= ===============

No separate test of x > c_last is needed, because delta[47] set means delta is
not 0. While ``ext.seen`` is clear both steps are suppressed and the epoch is
forced to 0, whatever the rest of ``ext`` holds. The two neighbours of the
count are formed once per stage in cycle p + 5, so the shift stage only
selects one of three registered values.

Shift by k
~~~~~~~~~~

T = {epoch, a} is 88 bits. Sample and boxcar shift it right by k, and peak
detect by k + 1. The amount is formed in cycle p + 1 and carried, and it is at
most 17 for every setting the registers let through. Peak detect then moves
bits 19 and up of the shifted value one place up and puts a zero at bit 19, so
the sample index doubles and the 19 phase bits stay. The low 72 bits are kept.

Assertions
~~~~~~~~~~

* the output valid bits equal the taken bits of cycle p + 1, seven cycles
  later, and a valid output had a valid input eight cycles before,
* the fields other than the timestamp equal those of the input, and a lane or
  record that is not valid is all zeros,
* the extended cycle lies within 2^47 cycles of the E it was compared with,
  and is in epoch 0 before the first word,
* two taken lanes of one cycle keep their order on the extended time base,
* the lane count matches the valid outputs, and every output is known.

The unit testbench compares every lane with a model written from the
interface formulas in wide integer arithmetic, with random timestamps and E
values at the 48-bit wrap and at exactly 2^47 from c_last, every mode and k,
ENABLE toggling and three resets per run.

Registers
---------

``ctdc_dec_regs`` follows the controller's register file: an APB access
register, decode, the access checks, the writes, the counters and interrupts,
the read multiplexer and a registered response. The decimator has only four
counters and two interrupt bits, so they sit in the same module.

A setup phase in cycle n is registered at the edge that ends it and decoded in
cycle n + 1, and the response is registered for cycle n + 2. An access phase
with nothing in flight also starts an access, so a transfer whose setup fell
in reset is answered as if its setup were in cycle 0, and ``pready_o`` is low
while the block is in reset.

Settings
~~~~~~~~

MODE and K are written only while ENABLE is clear in cycle n + 1, and a write
while it is set is refused. A CTRL write that sets ENABLE while it is clear
checks the MODE and K held in cycle n + 1 with ``dec_valid``. A refusal
answers with ``pslverr_o``, leaves ENABLE clear and sets CFG_ERR and
IRQ_STATUS.ERROR at the edge that ends cycle n + 1. Because the settings
cannot change while ENABLE is set, ``dec_o`` is always consistent while
``enable_o`` is set, and an assertion checks it.

Events
~~~~~~

The events arrive as one ``dec_event_t`` a cycle from the word and trigger
pipelines and are registered once on entry.

========= ======================================================================
Cycle     Event of cycle e
========= ======================================================================
e         ``event_i``
e + 1     event register, counter and IRQ_STATUS inputs
e + 2     counters and IRQ_STATUS hold the event (read by a setup in e + 1)
e + 3     ``irq_o``
========= ======================================================================

The counters saturate at 2^32 - 1, and TRIG_COUNT steps by up to
``MaxTdc`` + 1 in one cycle. A write to a counter clears it in cycle n + 1 and
the step of that cycle is still added, so the counter holds the events of
cycles n and later. A W1C write and a set in the same cycle leave the bit set.

STATUS.BUILDING is read from ``building`` in cycle n + 1 without a register.
