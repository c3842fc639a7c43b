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
arms in normal and auto modes), ARM and FORCE. A forced trigger is taken only when the word is valid, enabled, armed and not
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
when that word has at least lane 0 blocked.

Storage:

===================== ====== ===================================================
Register              Bits   Contents
===================== ====== ===================================================
delay line            3x378  valid, mark, cycle, rise, fall, source, source_prev
settings copy         111    mode, slope, arming, clock slope, five thresholds,
                             holdoff less 64, auto timeout
holdoff               39     first-word flag, countdown flag, trigger lane,
                             remain
arming and timer      36     previous ENABLE, armed, single done, pending
                             force, auto timer
sequence              16     count of accepted triggers
winner                371    ``winner_o``
===================== ====== ===================================================

The copy resets to the reset values of the register map (levels 0x80, 0x40
and 0x80 with no hysteresis, HOLDOFF 64, AUTO_TIMEOUT 0x10000), because those
are the active set until the first APPLY.

An APPLY marked on the word right after a trigger ends the holdoff in that
word, so two triggers can then be one cycle apart. Every other pair of
triggers is at least two cycles apart.
