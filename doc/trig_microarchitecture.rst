Digital trigger engine microarchitecture
========================================

The trigger engine is a fixed pipeline with no stall. Every cycle one word per
channel enters the input register, the source selects pick the primary and
clock source words, and three levels turn them into states and crossings.
The width and serial qualifiers run beside each other on every word, whatever
the arming, and the accept unit judges one word per cycle against the mode,
the arming and the holdoff. A winner carries its own samples and threshold to
the interpolation, which forms the timestamp and puts the record on the bus.
The ports, registers and timing are given in the trigger engine interface
specification.

Stages
------

We number the cycles of a word from its input register (cycle 0). Each unit's
output register holds the word in the cycle below, defined once in
``ctdc_trig_pkg``.

============ ======= =====================================================
Register     Cycle   Contents
============ ======= =====================================================
input        0       words, valid, cycle and APPLY mark (front)
front        2       states and crossings of levels A, B and C, interpolation source word
qualifiers   5       width and serial flags (the edge flags are delayed to match in accept)
accept       6       winner with its samples, threshold and record fields
record       14      trigger record on ``trig_o`` (L_TRIG)
============ ======= =====================================================

Unit contracts
--------------

Settings. ``ctdc_trig_regs`` drives the active set on ``cfg_o``. It changes
only at an accepted APPLY, and APPLY is not answered until the marked word
has been judged, so the active set is stable while a mark is in the pipeline.
Each unit keeps its own copy of the fields it reads. In the cycle in which
the marked word is at a unit's input, the unit works with the active set and
loads it into its copy, and from then on it works with the copy. Triggers in
flight are therefore judged by the settings of their own word.

Restart. ``front_o.restart`` is set on the first valid word after reset or a
gap and on the marked word, valid or not. A unit clears its history
(start-seen bits, carried ages, runt flags, pattern history and bit count) at
a restart word, and no crossing lies on lane 0 of a restart word.

Commands. ``apply_o``, ``arm_o`` and ``force_o`` are one-cycle pulses in cycle
n + 2 of a transfer with its setup phase in cycle n. ``apply_o`` in cycle m
marks the word that the input register captures at the edge that ends cycle
m. ``arm_o`` and ``force_o`` act on the word that the accept unit judges in the
cycle of the pulse, and ``enable_o`` is CTRL.ENABLE.

============= ============================================ ==================
Unit          Inputs                                       Output, cycle
============= ============================================ ==================
front         ADC ports, ``cfg_i``, ``apply_i``            ``front_o`` (2), ``gap_o`` (0)
width         ``front_i``, ``cfg_i``                       ``width_o`` (5)
serial        ``front_i``, ``cfg_i``                       ``serial_o`` (5)
accept        ``front_i``, ``width_i``, ``serial_i``,      ``winner_o`` (6), ``status_o``
              ``cfg_i``, commands
interp        ``winner_i``                                 ``trig_o`` (14)
regs          APB, ``status_i``, ``gap_i``, ``trig_i``     ``cfg_o``, commands, ``irq_o``
============= ============================================ ==================

``gap_o`` is high in the input cycle of an invalid word that follows a valid
one.

ctdc_trig_prefix
----------------

The prefix is the scan that the level comparators, the runt flags and the
previous-crossing search share. Each lane brings a decide bit and a value of
``ValW`` bits, and the output of a lane is the value of the latest deciding lane
at or below it, or the carry when no lane up to it decides. A set/clear
comparator uses ``ValW`` = 1 with decide = set or clear and value = set, so a
lane that both sets and clears resolves to set. The width unit also runs it with
the value {1, lane index} and a zero carry, which gives the position of the
last crossing and a found bit.

The scan is a Kogge-Stone network of log2(``NumLanes``) levels (5 for 32 lanes),
and each level is one 2:1 mux per lane and bit. The carry enters after the last
level, through one mux per lane, so a caller that feeds back the value of the
top lane has a loop of a single mux. The module is combinational. The clock and
reset ports only time ``PrefixSequential_A``, which compares every output with a
lane-by-lane loop.

ctdc_trig_front
---------------

The front captures the ADC words, selects the sources and turns levels A, B and
C into states and crossings in three register stages.

===== ================ ==========================================================
Cycle Register         Contents
===== ================ ==========================================================
0     input            all ``NumCh`` words, valid, cycle, mark, restart and gap
1     decision         set and clear bits per lane and level, interpolation source word
2     front            ``front_o``: states, rises and falls, source word and ``source_prev``
===== ================ ==========================================================

Restart and gap are formed at capture from ``adc_valid_i``, ``apply_i`` and
the valid bit of the input register, so ``gap_o`` comes straight from a flop.
A word is a restart when it is marked or when it is valid and the word before
it was not. The valid bit resets low, so the first valid word after reset is a
restart and no gap is reported before it.

In cycle 0 the source muxes pick the primary and clock words, and the
interpolation source is the clock word in pattern mode. Each level compares
its word with T and with T - H, giving set (x >= T) and clear (x < T - H) per
lane. On a restart word lane 0 is forced to decide, with clear = not set, so
its state comes from the sample alone.

In cycle 1 each level runs the prefix over its decisions. The carry is lane 31
of the level's state in the front register, which holds the previous word at
that point, and this is the only loop of the front. A rise is a high state
after a low one, where the state before lane 0 is the carry. Crossings are then
cleared on lane 0 of a restart word and on the whole of an invalid word. The
states of an invalid word are computed as usual but have no meaning, because the
next valid word is a restart. ``source_prev`` is lane 31 of the source word in
the front register, so it belongs to the previous cycle's word whether or not
that word was valid.

The front keeps its own copy of the sources, the three levels and the mode. The
copy resets to the reset values of the register map and is loaded from ``cfg_i``
when the marked word is in the input register, and that word already uses
``cfg_i``.

Storage, all with asynchronous reset:

============ ======================================
Register     Bits
============ ======================================
input        256 x ``NumCh`` + 52
settings     66
decision     499
front        603
============ ======================================

ctdc_trig_width
---------------

The width unit takes ``front_i`` in cycle 2 and returns ``width_o`` in cycle
5. Mode and polarity are applied in the first stage, so the later stages carry
only the candidate lanes and the width of each.

===== ================ ==========================================================
Cycle Register         Contents
===== ================ ==========================================================
3     scan             ending crossings of the selected polarity, polarity bits,
                       previous crossing per lane on the measured level, ages of
                       A and B at lane 0, limits
4     measure          width per lane (24 bits), ending crossings, polarity, limits
5     output           ``width_o``: flags, polarity and widths
===== ================ ==========================================================

Cycle 2 runs four prefixes on the crossings of the word. Two find the last
crossing of A and of B at or below each lane, and shifting them up one lane
gives the crossing before each lane. The other two are the runt flags. The
positive flag is set by a rise of A and cleared by a rise of B, and the negative
flag is set by a fall of B and cleared by a fall of A. In both a lane with both
crossings sets the flag. A lane ends a pulse on level A when a crossing of A lies
before it since the restart (the seen bit or a found previous crossing). It ends
a runt when the flag after the lane is clear. A positive runt is measured on
level B, every other event on level A, and the scan register keeps only the
previous crossing of the level that will be measured.

Cycle 3 forms each width. A found previous crossing gives the lane difference,
otherwise the age of the measured level plus the lane index, with a 25-bit sum
saturated at 2^24 - 1. Cycle 4 compares the widths with LO and HI and applies
the condition. In runt mode without RUNT_WIDTH the condition is skipped.
Widths and polarity bits of lanes with no flag are left as computed.

Four loops run from word to word, each one step a cycle:

* the age of A and of B: 32 minus the last crossing lane after a word with a
  crossing, otherwise the age plus 32, saturated (one 25-bit add and a mux),
* the seen bit of A,
* the positive and negative runt flags, lane 31 of their prefixes.

A restart word clears the ages and the seen bit and starts both runt flags set,
the value that cannot end a runt. A seen bit of B is not needed, because a
positive runt can only end after a rise of B has cleared its flag.

The unit keeps its own copy of the mode, polarity, condition, RUNT_WIDTH, LO and
HI. The copy is loaded when the marked word is at the unit's input, and the
limits travel with each word to the compare in cycle 4.

Storage, all with asynchronous reset, as counted after synthesis (the valid bit
that travels with each word only serves the assertions and is removed):

============ ======================================
Register     Bits
============ ======================================
settings     55
history      51
scan         387
measure      883
output       832
============ ======================================

ctdc_trig_serial
----------------

The serial unit turns the clock crossings of a word into up to 16 data bits,
compares each new bit position with the pattern and flags the lanes whose
clock crossing completes a match. It takes ``front_i`` in cycle 2 and holds
``serial_o`` in its register in cycle 5.

===== =========================================================================
Cycle Register contents
===== =========================================================================
3     slot bits and lanes, slot count k, restart and valid of the word
4     16 slot matches with their lanes, history H and bit count K after the word
5     ``serial_o``, the matches mapped back to their lanes
===== =========================================================================

Cycle 2 to 3. The clock flags are level C's rising or falling crossings,
forced to 0 in an invalid word. A five-level Kogge-Stone sum gives every lane
the number of clock lanes below it, and slot j takes the data bit (level A
state) and lane index of the clock lane whose count is j. The scatter is an
AND-OR over lanes j to 31 for each slot. One slope crosses at most every
second sample, so a word has at most 16 clock crossings (``ClockSlots_A``).
A seventeenth would be dropped and the slot count held at 16.

Cycle 3 to 4. Each slot j forms its window from the history and the slots up
to j, checks it against PATTERN under MASK and checks K + j + 1 against need.
A restart word replaces H and K by 0 before they are used. The same windows
feed the history update.

Cycle 4 to 5. Each matching slot sets the lane it came from.

The loop is the history: H and K after a word are the window of the last
filled slot (a 17-way mux on 64 bits, the seventeenth input being the old H
for a word without crossings) and K + k saturated at 64.

Storage, all in flops with reset:

===================== ====== ===================================================
Register              Bits   Contents
===================== ====== ===================================================
settings copy         136    CLOCK_FALL, PATTERN, MASK and need
history               71     H and K
cycle 3               103    slot bits, slot lanes, k, restart, valid
cycle 4               97     matches, their lanes, valid
cycle 5               33     ``serial_o``, valid
===================== ====== ===================================================

need is computed when the copy is loaded, so the compare stage sees a
register. The marked word selects its clock slope from ``cfg_i`` in cycle 2,
and its compares one cycle later already read the loaded copy. The copy
resets to zero, which is the reset value of MODE.CLOCK_FALL, PATTERN and MASK.

ctdc_trig_accept
----------------

The accept unit delays the fields of the front word that it needs by three
cycles, judges the word in cycle 5 against the mode, the arming and the
holdoff together with the width and serial flags of the same word, and
registers the winner in cycle 6.

===== =========================================================================
Cycle Contents
===== =========================================================================
3-5   delay line: valid, mark, cycle, level A rise and fall, source word and
      previous sample (valid and mark with reset, the rest without)
5     judgement, commands and the marked word's settings act here
6     ``winner_o``, and the arming, holdoff and timer state after the word
===== =========================================================================

Judgement. The settings of the judged word are ``cfg_i`` when it carries the
mark and the unit's copy otherwise. The flag word is picked by the mode
(edge flags from the delayed rise and fall by EDGE_SLOPE, the width unit's
flags in pulse and runt modes, the serial flags in pattern mode) and ANDed
with the eligibility mask. A Kogge-Stone OR over the lanes below each lane
gives the one-hot first lane, and its index and per-lane fields (polarity,
width) are read out by AND-OR, so no lane index drives a mux in the critical
path. The level is then a choice between the copy's thresholds. The copy holds
T - H for the levels it uses and the holdoff less 64, so neither subtract is
in the judgement of an unmarked word.

Commands act on the word in this order before it is judged: ENABLE low
(disarms, ends the holdoff and clears single done, a pending force and the
timer), ENABLE rising, the marked word (ends the holdoff and the timer, and
arms in normal and auto modes), ARM and FORCE. A FORCE is dropped while single
done is still set after that, because it would otherwise fire at the next ARM.
A forced trigger is taken only when the word is valid, enabled, armed and not
blocked at any lane and has no eligible real flag.

Holdoff. The word after a trigger is always blocked, and in that cycle the
unit forms remain = lane + max(HOLDOFF, 64) - 64 with one 32-bit add. From
the next word on, lanes below remain are blocked. If remain is 32 or more the
whole word is blocked and remain drops by 32 for the next word, otherwise the
holdoff ends with this word. A trigger in the word where the holdoff ends
starts the next one at once.

The loops are the holdoff state (a mux between the new trigger lane, the add
and the decrement), the auto timer (a saturating 32-bit increment, cleared by
a trigger) and the arming bits. The timer compare reads the timer register and
the settings, not the incremented value.

Status. ``status_o`` shows the registered state, which is the state the next
judged word starts from before its own commands act. STATUS.HOLDOFF is set
when that word has at least lane 0 blocked. ``status_o.single_taken`` is a
registered pulse for each trigger taken in single mode, and it sets
IRQ_STATUS.SINGLE_DONE. A rise of single done would miss the trigger taken in
the word whose ARM cleared it, because the registered bit never falls there.

Storage:

===================== ====== ===================================================
Register              Bits   Contents
===================== ====== ===================================================
delay line            3x378  valid, mark, cycle, rise, fall, source, source_prev
settings copy         111    mode, slope, arming, clock slope, five thresholds,
                             holdoff less 64, auto timeout
holdoff               39     first-word flag, countdown flag, trigger lane,
                             remain
arming and timer      37     previous ENABLE, armed, single done, single
                             trigger taken, pending force, auto timer
sequence              16     count of accepted triggers
winner                371    ``winner_o``
===================== ====== ===================================================

The copy resets to the reset values of the register map (levels 0x80, 0x40
and 0x80 with no hysteresis, HOLDOFF 64, AUTO_TIMEOUT 0x10000), because those
are the active set until the first APPLY.

An APPLY marked on the word right after a trigger ends the holdoff in that
word, so two triggers can then be one cycle apart. Every other pair of
triggers is at least two cycles apart.

ctdc_trig_interp
----------------

The interpolation takes the winner from the accept register (cycle 6) and puts
the record in its output register in cycle 14, eight stages later, for every
winner. Forced winners run through the same stages and have their fraction
and borrow zeroed in stage 5. There is no loop, so a winner can enter every
cycle.

===== ===== =============================================================
Stage Cycle Work
===== ===== =============================================================
1     7     samples x[i] and x[i-1] picked from the winner's word, n and d
2     8     R[d] from the reciprocal table
3     9     n x R[13:0] and n x R[27:14], two 8 x 14 partial products
4     10    the partial products added, phase = product[27:8]
5     11    fraction and borrow from the lane and the phase
6     12    low 24 bits of the cycle minus the borrow
7     13    high 24 bits of the cycle minus the borrow out of the low half
8     14    record register, cleared when its valid is low
===== ===== =============================================================

The fraction is (i - 1) x 2^19 + phase. Because phase is at most 2^19, its
low 19 bits pass through and only the lane needs a 6-bit decrement, by one
unless phase is exactly 2^19. A negative result is the borrow, which only
lane 0 can give, and at cycle 0 it wraps the cycle to all ones.

The reciprocal table is a 255-entry case statement in
``ctdc_trig_recip_pkg``, generated by ``scripts/ctdc_trig_recip.py`` from
RecipK and SampleW of the package. ``--check`` regenerates it in memory and
fails when the committed file differs.

Only the stage valid bits and the record register are reset. The payload of
stages 1 to 7 is not, and a record with a low valid is all zeros.

The unit testbench (``unit_trig_interp``) sends a random winner, forced or
real, on most cycles and compares every record with the timestamp formula
worked out in plain integer arithmetic. A quarter of the winners sit on lane
0, and cycles 0 and 2^48 - 1 and cycles with a zero low half are drawn often,
so borrows and the wrap at cycle 0 occur in every run.

ctdc_trig_regs
--------------

The register file follows the APB conventions of the TDC register file. The
setup phase is registered, the access is decoded from those flops in cycle
n + 1 and the response is registered, so ``pready_o`` is high in cycle n + 2.
An access phase that finds nothing in flight also starts an access, which is
how a transfer whose setup phase fell in reset is answered as if its setup
phase were in cycle 0. Counters, the last record, the snapshot and the
interrupt status sit in ``ctdc_trig_regs_stat``.

=================== =========================================================
Register            Contents
=================== =========================================================
``req_q``           setup phase of the transfer (valid, write, address, data, strobes)
``held_q``          access decoded, ``pready_o`` not yet given
``wait_q``          cycles left before an accepted APPLY is answered
``stage_q``         staging registers MODE to MASK_HI as written
``cfg_q``           active set on ``cfg_o``
``apply_q``         APPLY mark, cycle n + 2 only
``arm_q``           ARM pulse, cycle n + 2 only
``force_q``         FORCE pulse, cycle n + 2 only
``last_q``          fields of the last record, updated the cycle after it leaves
``snap_q``          copy of ``last_q`` taken by a LAST_TS0 read
``irq_status_q``    interrupt status, a hardware set wins over a W1C
=================== =========================================================

APPLY is checked in cycle n + 1 against ``stage_q``. A consistent set loads
``cfg_q`` at the edge that ends that cycle, through the same function that
raises HOLDOFF to 64, and ``wait_q`` is loaded with ApplyReadyCycle - 2, so
``pready_o`` follows in cycle n + 9. ``held_q`` keeps a new transfer from
starting while ``wait_q`` counts down, so a second APPLY cannot reach the
pipeline before the first mark has been judged. A refused set is answered in
cycle n + 2 with ``pslverr_o`` and sets CFG_ERR in STATUS and IRQ_STATUS.

The reserved MODE bits (3:2, 11 and 15 up) are dropped on the write, and the
staging registers keep the reserved codes of EDGE_SLOPE, POLARITY and ARMING
so that APPLY can refuse them. Only a consistent set is cast to the enums of
``cfg_t``.

A counter write and an increment in the same cycle clear the counter and then
add the increment. The counters stop at 2^32 - 1. LAST_TS0 returns
``last_q`` of the access cycle and copies the rest of it into ``snap_q`` at
the same edge that a new record would load ``last_q``, so the snapshot always
belongs to the record whose ts[31:0] was returned.

The unit testbench (``unit_trig_regs``) runs random transfers, consistent
settings with APPLY, and random records, gaps and accept status against a
cycle model of the map. It checks every response, its cycle, ``cfg_o``, the
command pulses and ``irq_o`` on every cycle.
