Crescent-TDC interface
======================

Crescent-TDC sits between an eight-channel Vernier TDC macro and the rest of a
trigger ASIC. It turns the macro's lap codes into timestamps that leave on a
fixed-latency trigger-position bus exactly 72 core cycles after the stop edge,
and it logs the same events on a 128-bit AXI4-Stream port. In the background it
calibrates every channel by code density, swaps the new table in without a gap,
and tracks ring drift between calibrations. Software reaches the block through
32-bit APB4 registers.

This note gives everything that can be seen at the ports. A testbench and a
reference model can be written from it alone.

Builds
------

Both builds come from the parameters of ``ctdc_top``.

=========== ============ ============ ==========================================
Build       ``NumCh``    ``NumEng``   Notes
=========== ============ ============ ==========================================
large       8            2            default
small       2            1
=========== ============ ============ ==========================================

Channel ``c`` belongs to calibration engine ``c mod NumEng``. The stream FIFO
holds 576 records in the large build and 192 in the small one (NumCh + 1 banks
of 64 records). CONFIG reports the depth in units of 8 records.

Clock, reset and cycle numbering
--------------------------------

There is one clock, ``clk_i``, near 450 MHz, so T_ref = 2,222,222 fs in the
testbench. Every input is sampled at a rising edge and every output changes
only just after one. We say that a signal "is in cycle n" when it holds that
value between rising edge n and rising edge n+1, and that an input "is
presented in cycle n" when it is sampled at edge n+1.

``rst_ni`` is asynchronous and active low. It is synchronized inside the block,
so the internal reset ends at the second rising edge at which ``rst_ni`` is
high. We call the cycle after that edge cycle 0. While the block is in reset
every output is low, ``pready_o`` included, and no port accepts a transfer. From
cycle 0 on the APB port and the stream port work. There is only one clock
domain, so a reset always resets the whole block, and it discards every event,
marker and calibration in flight. A block that takes ``tp_o`` is reset together
with Crescent-TDC, because its outputs clear when ``rst_ni`` falls and
``cycle_o`` starts again from 0.

A transfer whose setup phase is sampled while the block is in reset, or that
is in progress when ``rst_ni`` falls, waits in its access phase with
``pready_o`` low. It is answered as if its setup phase were in cycle 0, so a
plain register access ends with ``pready_o`` in cycle 2.

Initialization
~~~~~~~~~~~~~~

After reset the block fills bank 0 of every channel with the nominal table and
clears both histogram banks of every engine. This takes 2,048 cycles, and
``STATUS.INIT_DONE`` reads 1 from cycle 2,048 on. Macro results presented
before cycle 2,048 are ignored (not counted), both arms stay low until cycle
2,049, and LUT window accesses and SHADOW_LOADED commands decided before cycle
2,048 are refused. Plain registers work from cycle 0.

Ports
-----

All ports are registered inside the block: inputs go to a flop before they
reach any output, and every output is driven from a flop.

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - core clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``trig_arm_o``
     - out
     - NumCh
     - per channel, the macro may accept one trigger edge
   * - ``cal_arm_o``
     - out
     - NumCh
     - per channel, the macro may deliver calibration hits
   * - ``tag_o``
     - out
     - 7
     - free-running cycle tag, equal to n mod 128 in cycle n
   * - ``mon_strobe_o``
     - out
     - 1
     - one-cycle pulse closing each 4,096-cycle monitor window
   * - ``macro_res_i``
     - in
     - NumCh x 21
     - per channel result ``{valid, cal, ovf, code[10:0], tag[6:0]}`` (``ctdc_pkg::macro_res_t``)
   * - ``mon_valid_i``
     - in
     - 1
     - monitor counts valid, one cycle per window
   * - ``mon_count_i``
     - in
     - NumCh x 40
     - per channel ``{start[19:0], stop[19:0]}`` ring periods in the previous window
   * - ``tp_o``
     - out
     - NumCh x 85
     - trigger-position bus, lane ``{valid, ovf, ch[2:0], ver[7:0], ts[71:0]}`` (``ctdc_pkg::tp_lane_t``)
   * - ``cycle_o``
     - out
     - 48
     - cycle counter, the time base of the timestamps
   * - ``axis_tvalid_o``
     - out
     - 1
     - stream record valid
   * - ``axis_tready_i``
     - in
     - 1
     - stream sink ready
   * - ``axis_tdata_o``
     - out
     - 128
     - one record per beat
   * - ``axis_tlast_o``
     - out
     - 1
     - always 1 with ``axis_tvalid_o``
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``paddr_i``
     - in
     - 12
     - byte address, bits [1:0] ignored
   * - ``pwdata_i``, ``pstrb_i``, ``pprot_i``
     - in
     - 32, 4, 3
     - APB4 write data, byte strobes, protection (ignored)
   * - ``prdata_o``, ``pready_o``, ``pslverr_o``
     - out
     - 32, 1, 1
     - APB4 response
   * - ``irq_o``
     - out
     - 1
     - level interrupt, OR of enabled interrupt status bits one cycle earlier

Packed arrays of lanes and channels put lane or channel 0 in the least
significant position.

Time base and timestamp format
------------------------------

``cycle_o`` counts up by one every cycle and is 0 in cycle 0. It wraps from
2^48 - 1 to 0. Software can load it (see Rebase). The 7-bit ``tag_o`` is
a separate counter that is never loaded.

A timestamp ``ts[71:0]`` is a 48-bit cycle count ``ts[71:24]`` and a 24-bit
binary fraction of T_ref ``ts[23:0]``. Bits ``ts[23:19]`` give the sample
index in the 32-sample word and ``ts[18:0]`` the sub-sample phase.

The insertion offset O is one global 72-bit value in the same format.

Macro interface
---------------

The macro is modeled in the testbench. The block relies on this contract.

Trigger edges and stop cycle
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A trigger edge at time t, with t in cycle c, is stopped by the second rising
edge after it, which starts cycle S = c + 2. S is the capture cycle, and the
interval S x T_ref - t lies in (T_ref, 2 T_ref]. An edge exactly on a rising
edge belongs to the cycle that edge starts.

A channel accepts a trigger edge only while its ``trig_arm_o`` is high. The arm
is consumed: after accepting one edge the channel ignores trigger edges until it
has seen ``trig_arm_o`` low for at least one cycle.

Results
~~~~~~~

For every accepted trigger edge the macro presents one result with ``cal`` = 0
and ``tag`` = S mod 128 (the value of ``tag_o`` in cycle S). The result is
presented in some cycle A with 1 <= A - S <= 56. We call A - S the age. The
``code`` is the lap code of the interval, or the ``ovf`` flag is set when the
macro could not convert it.

While ``cal_arm_o`` is high the macro may present calibration results, with
``cal`` = 1, at most one per channel per cycle, from an asynchronous source
that is uniform over the interval range. Calibration results may still arrive
up to 56 cycles after ``cal_arm_o`` falls. A channel presents at most one result
per cycle. The block never drives both arms of a channel high.

Monitor counts
~~~~~~~~~~~~~~

``mon_strobe_o`` is high for one cycle in every 4,096. The first strobe is in
cycle 4,095 and the rest follow every 4,096 cycles. After each strobe, within 64
cycles, the macro presents ``mon_valid_i`` for one cycle with, for every
channel, the number of start-ring and stop-ring periods counted between the
previous strobe and this one. The start ring is the slower one, so a healthy
channel has ``start < stop``.

Lap codes
~~~~~~~~~

Code k covers the intervals [E_k, E_k+1), where the bin edges E_k come from
the macro's Vernier step. With the nominal 4 ps step E_k = k x 4 ps, so codes
for the (T_ref, 2 T_ref] interval run from about 555 to 1,111. Codes take any
value from 0 to 2,047.

Trigger path
------------

Every trigger-tagged result with an age from 1 to 56, arriving after
initialization while no other trigger of the channel is waiting, is accepted.
It leaves on ``tp_o`` in cycle S + 72 exactly, whatever its code and age. The
table lookup for it starts in cycle S + 57.

Computing the fraction
~~~~~~~~~~~~~~~~~~~~~~

The block computes, in integers, for a code k on a channel whose lookup uses a
bank with table words L[0..2047] and edge registers k_lo, k_hi, L_lo, L_hi and
w, and the gain g (unsigned 2.22, so 1.0 is 2^22):

1. X, an unsigned 2.24 interval in T_ref:

   * if k < k_lo: X = 2^24 + L_lo - (k_lo - k) w, and X = 0 if that is negative
   * if k > k_hi: X = 2^24 + L_hi + (k - k_hi) w, and X = 2^26 - 1 if that is larger
   * otherwise X = 2^24 + L[k]

2. Y = floor(g X / 2^22), the corrected interval in units of 2^-24 T_ref.
3. F = 2^25 - Y, clamped to 0 .. 2^24 - 1. This is ``frac``.
4. A result with ``ovf`` set gets ``frac`` = 0 and no lookup.

The timestamp of an event presented on ``tp_o`` in cycle E is

   ts = ( (C(E) - 74) x 2^24 + frac - O ) mod 2^72

where C(E) is the value of ``cycle_o`` in cycle E and O is the offset in
effect in cycle E. Without a rebase between S and E, C(E) - 74 is the
counter value of cycle S - 2, the cycle that holds the trigger edge.

The bank, its edge registers, the version and g are those in effect for the
channel in cycle S + 57.

Trigger-position bus
~~~~~~~~~~~~~~~~~~~~

All events presented in one cycle form a group. The group occupies lanes 0 to
n-1 of ``tp_o`` with ``valid`` set, sorted by ``frac`` (the fraction before the
offset) and then by channel, both ascending. Lanes n and above have ``valid``
low and undefined contents. Each lane carries ``ts``, the channel, the 8-bit
version of the table it used and ``ovf``. Because all events of a group share
C(E) and O, the group is in time order, and groups leave in order of S, so
``tp_o`` is nondecreasing in time between rebases.

Nominal table
~~~~~~~~~~~~~

After reset bank 0 of every channel is active with version 0, no drift
reference and these contents, which place bin k at (k + 1/2) x 4 ps:

* L[k] = clamp(30199 k - 16762117, 0, 2^24 - 1) for every k
* k_lo = 556, k_hi = 1110, L_lo = L[556] = 28527, L_hi = L[1110] = 16758773,
  w = 30199, V_ref = 0

Bank 1 holds no valid table after reset.

Calibration
-----------

Each engine calibrates its own channels one at a time, visiting them
round-robin in increasing channel order after the last one it visited. After
reset engine e shows channel e, and its first visit goes to the lowest-numbered
of its channels that is eligible, which is channel e when its CAL_EN bit is
set. An engine stays on its channel until the calibration ends with a swap, a
Ready table, a failed table or an aborted collection. It skips a channel whose
CAL_EN bit is clear, whose shadow bank holds a valid table that waits for a
swap (state Ready), or whose loaded table is waiting for or undergoing its
check. It also passes over a channel while an APB access to the LUT window
with LUT_SEL naming that channel, or a SHADOW_LOADED command naming it, is
decided or carried out. A calibration runs through these states, shown in
``CH_STATUS.CAL_STATE``:

=========== ================================================================
State       Meaning
=========== ================================================================
Idle        not being calibrated (0)
Drain       selected; ``cal_arm_o`` has not yet been low for 64 cycles (1)
Collect     hits are counted (2)
Scan        the histogram is turned into the shadow table (3)
Settle      the table passed and waits for its gain reference (4)
Ready       the table is valid and waits for a manual swap (5)
=========== ================================================================

Collection
~~~~~~~~~~

M (16 to 22), the bin limit and CAL_TIMEOUT are sampled when the collection
starts. The engine counts calibration results of its selected channel that have
``ovf`` low, one histogram bin per code, until exactly 2^M have been counted.
Calibration results of any other channel, and ones with ``ovf`` set, are dropped
and counted in CAL_STRAY. Results of the selected channel after the 2^M-th are
dropped and counted in CAL_EXCESS. After the 2^M-th hit, presented in cycle A,
``cal_arm_o`` is low from cycle A + 4. An engine keeps its last selected channel
while it is idle (channel e for engine e after reset), so results of that
channel outside a collection also count in CAL_EXCESS.

Hits alternate between two histogram banks by cycle parity, and a bin
saturates when its count in either bank reaches 2^(M - BIN_SHIFT - 1), so at a
total between half of 2^(M - BIN_SHIFT) and 2^(M - BIN_SHIFT). The collection
then ends within three cycles and the table fails (``FAIL_SAT``).

The collection is aborted at the CAL_TIMEOUT-th monitor strobe without a hit
counted since the collection started or since its last counted hit. A hit
counted in the cycle of a strobe resets the count instead. On an abort the
channel is marked starved, the starved interrupt is raised, its active table is
left as it was, and the engine moves on after clearing its banks (2,048
cycles).

Table
~~~~~

With h[k] the count of bin k and C[k] = h[0] + ... + h[k] (C[-1] = 0), the
engine writes into the channel's shadow bank

   L[k] = min( (C[k-1] + C[k]) x 2^(23 - M), 2^24 - 1 )

for every k, which is the bin centre (C[k-1] + h[k]/2) / 2^M. It sets k_lo and
k_hi to the first and last bins with h > 0, L_lo = L[k_lo], L_hi = L[k_hi],
span = k_hi - k_lo + 1 and w = floor(2^24 / span), saturated at 2^16 - 1
(only a span below 257 reaches that, and such a table fails). With no hits at
all the edges and w are 0. The table passes when the
collection did not saturate, C[2047] = 2^M, and max(SPAN_MIN, 257) <= span <=
SPAN_MAX. A failing table is never swapped in, sets each of ``FAIL_SAT``,
``FAIL_SPAN`` and ``FAIL_TOTAL`` in CH_STATUS whose condition fails and raises the calibration-fail
interrupt. A passing table sets ``SHADOW_VALID`` and raises the calibration-pass
interrupt.

Swap
~~~~

A swap makes the shadow bank active, increments the channel's version (mod 256),
loads the new gain and clears ``SHADOW_VALID``. A swap in cycle T applies to
lookups that start in cycle T + 1 or later. A lookup that started earlier
completes with the old bank, version and gain. A swap needs ``SHADOW_VALID``
and ``GAIN_READY``.

With AUTO_SWAP set, a passing table is swapped in as soon as its gain is ready.
With AUTO_SWAP clear it goes to Ready and waits for the SWAP register. A table
loaded through the LUT window becomes valid only by a SHADOW_LOADED command and
is then swapped only by the SWAP register, whatever AUTO_SWAP says.

A SWAP write accepted in a transfer whose setup phase is in cycle n swaps in
cycle n + 2, the cycle in which ``pready_o`` is high, so lookups from cycle
n + 3 on use the new bank. After a swap in cycle T, ``CH_STATUS.VERSION``,
``ACTIVE_BANK`` and ``CH_GAIN`` read the new values and ``IRQ_STATUS.SWAP`` is
set from cycle T + 1. The swap interrupt is raised on every swap.

Check of a loaded table
~~~~~~~~~~~~~~~~~~~~~~~

A SHADOW_LOADED command does not make the table valid at once. The block first
checks the shadow bank and its edge registers, while lookups go on using the
active bank. The check reads the words L[k_lo] to L[k_hi] one per cycle and
passes when all of these hold:

* k_lo <= k_hi
* L[k - 1] <= L[k] for every k_lo < k <= k_hi
* L_lo <= L[k_lo] + w, so the extension below the span joins the table
  without a step down
* L[k_hi] <= L_hi + w, so the extension above the span does the same

The sums are taken without wrap. Every channel has its own check, so a command
may name several channels.

Below, T is the cycle in which ``pready_o`` ends an accepted SHADOW_LOADED
write. From cycle T + 1 the channel reads ``SHADOW_VALID`` and
``GAIN_READY`` clear, ``CH_STATUS.CHECK_BUSY`` set and ``CAL_STATE`` Idle, so a
table that was already valid or Ready is checked again and cannot be swapped
while the check runs.

With n = k_hi - k_lo + 1 the check ends in cycle E = T + n + 4, or E = T + 2
when k_lo > k_hi, so E is at most T + 2,052. In cycle E ``CHECK_BUSY`` reads 0,
and a table that passes already has ``SHADOW_VALID`` set. A table that fails
leaves ``SHADOW_VALID`` clear and has the sticky ``CH_STATUS.LOAD_FAIL`` and
``IRQ_STATUS.LOAD_FAIL`` set in cycle E. A SWAP of the channel is then refused
as for any invalid shadow. After a pass ``CAL_STATE`` reads Ready from cycle E +
1, and the scheduler skips the channel until the table is swapped in.
``GAIN_READY`` follows the rules of drift tracking below, so with V_ref = 0 in
the shadow bank it is set from cycle E + 1 and a SWAP can be accepted when it is
decided in cycle E + 1 or later. After a failure ``CAL_STATE`` stays Idle, so
the channel can be calibrated again.

While its check runs a channel is not selected for calibration, and LUT_DATA or
EDGE accesses to its shadow bank and a further SHADOW_LOADED command for it are
refused. Its active bank stays readable through the window. A SHADOW_LOADED
command before ``STATUS.INIT_DONE`` is refused. After reset the edge registers
of bank 1 hold k_lo = 2047, k_hi = 0 and zero in the other fields, so a check of
a bank that was never loaded fails whatever its RAM holds. A reset discards a
check in progress.

Drift tracking
--------------

For every channel and every monitor window the block computes, with K = 44,

   r_start = floor(2^K / start), r_stop = floor(2^K / stop), V = r_start - r_stop

V is proportional to the Vernier step. Each bank of a channel has a 24-bit
reference V_ref. The gain is g = floor(V x 2^22 / V_ref) against the active
bank's V_ref. The block updates a channel's gain once per window, within 1,000
cycles of ``mon_valid_i``, and the change is atomic.

* V_ref = 0 means no reference. The channel then uses g = 1.0 and shows
  ``NO_REF`` in CH_STATUS. This is not a fault.
* A zero count, ``stop <= start``, V >= 2^24, or (with a reference) g >= 4
  keeps the previous gain, sets the sticky ``DRIFT_FAULT`` in CH_STATUS and
  raises the drift interrupt.
* With CTRL.DRIFT_EN clear every lookup uses g = 1.0, and CH_GAIN reads 1.0.
  The gains go on being tracked, so setting DRIFT_EN again takes effect at
  once. A CTRL write whose setup phase is in cycle n changes the gain used by
  lookups that start in cycle n + 3 or later, and CH_GAIN reads the new gain
  from cycle n + 3.

When a collection completes with 2^M hits, the shadow bank's V_ref becomes the
hit-weighted mean of V over the collection, floor(sum of V_w h_w / 2^M), where
h_w is the number of hits counted in window w and V_w that window's V. It is set
after the window in which the last hit was counted has closed and its counts
have arrived. While the shadow bank holds a valid table, the block also computes
each window the pending gain g_p = V / V_ref of the shadow bank. ``GAIN_READY``
is set once g_p has been computed from a window whose counts arrived after the
shadow's V_ref and validity were last set. With V_ref = 0 in the shadow bank,
``GAIN_READY`` follows ``SHADOW_VALID`` one cycle later and g_p = 1.0. The swap
loads g = g_p. A gain computation for a channel that is under way when the
channel swaps is discarded.

A calibration result presented in cycle A is counted in cycle A + 2 and
belongs to the window of the first strobe in cycle A + 3 or later. A window whose V faults adds its hits with the last good V of the
collection (or 0 if there is none yet). A pending gain of 4 or more raises the
drift fault and leaves ``GAIN_READY`` low.

Software can read the V_ref of either bank and write that of the shadow bank
through the LUT window (EDGE_VREF), so a stored calibration can be restored
with its reference.

Stream log
----------

Every event presented on ``tp_o`` is also offered to the stream FIFO in the
same cycle. Records leave on AXI4-Stream, one per beat, with ``axis_tlast_o``
high. ``axis_tvalid_o`` stays high with stable data until ``axis_tready_i``.
A record written in cycle E reaches ``axis_tdata_o`` in cycle E + 3 when the
FIFO held nothing else, and later otherwise. Records written in one cycle
leave markers first, then the events in lane order.

Records
~~~~~~~

========== ============================================================================
Kind       Fields (bit ranges of ``axis_tdata_o``)
========== ============================================================================
event      [127:126] = 0, [125] ovf, [122:120] channel, [119:112] version, [71:0] ts
gap        [127:126] = 1, [111:80] events lost (saturates at 2^32 - 1), [71:0] ts of the last lost event
rebase     [127:126] = 2, [125] counter loaded, [124] offset set, [119:72] ``cycle_o`` in the rebase cycle, [71:0] offset from then on
========== ============================================================================

Bits not listed are 0.

Drops
~~~~~

A group is written whole, after any pending markers, when the FIFO has room
for the markers and the group in the cycle the group is presented. Otherwise
the group is dropped whole, its events are added to DROP_EVENTS, the drop
interrupt is raised, and a gap marker becomes pending. While a gap marker is
pending, every further dropped group adds its size to the marker's count and
gives the marker its last timestamp.

A pending gap marker is written ahead of the next group that is kept. It is also
written on its own in any cycle that starts with room for the marker and a full
group of NumCh records, even when that cycle's group is dropped. A run of
dropped groups with no kept event or rebase marker between them is therefore
logged as one gap marker. A cycle without events has no group, so a pending gap
marker is written there only with room for itself and a full group. A gap marker
is written on its own in a cycle whose group is dropped only while a rebase
marker waits behind it, and that group starts a new gap marker. A pending rebase
marker is written as soon as the markers ahead of it have been written and it
fits. Records leave in the order of the events they describe, so the stream is
nondecreasing in time between rebase markers. The trigger-position bus never
waits for the FIFO. With ``axis_tready_i`` held high, no group is ever dropped.

Room is the FIFO depth less every record the FIFO holds, the one in the
AXI4-Stream output register included, counted at the start of the cycle. A
beat accepted in cycle n frees one record of room from cycle n + 1. At most
NumCh + 1 records are written in one cycle. Two or more markers are pending
only while the room is at most NumCh + 1, so the markers and a group that fit
the room never exceed that.

Rebase
------

Loading the cycle counter or applying a new offset is a rebase. Software
stages the new values (CNT_LOAD, OFFSET) and writes REBASE. A REBASE write
takes the staged values of its cycle n + 1, and later writes to CNT_LOAD and
OFFSET stage the next rebase. The block then picks the first cycle T with
T >= w + 6, where w is the setup cycle of the REBASE write, in which no event
is presented on ``tp_o``. In cycle T:

* a counter load makes ``cycle_o`` equal the loaded value in cycle T
* a new offset is in effect from cycle T on, and ACT_OFFSET reads it
* a rebase marker takes the place of that cycle's empty group in the stream
* ``IRQ_STATUS.REBASE`` is set

``STATUS.REBASE_BUSY`` reads 1 from cycle w + 2 up to and including the cycle
in which the marker is written to the FIFO, which is T unless the marker is
held pending.

Every event therefore uses exactly one counter base and one offset, and events
before the marker use the old ones. The marker can be held pending behind a
gap marker, and a gap that opens after the rebase gets its own marker after
it. A REBASE write while the previous marker has not been written to the FIFO
is refused with PSLVERR.

Arming
------

Each channel has one arming state machine driving both arms.

* ``trig_arm_o`` and ``cal_arm_o`` of a channel are never high together.
* Every trigger-tagged result presented in cycle A (accepted or dropped) makes
  ``trig_arm_o`` low in cycle A + 2 at the latest.
* After such a fall ``trig_arm_o`` rises in the first cycle from S + HOLDOFF on
  that the rules below allow while TRIG_EN is set, and at least one cycle
  after the fall. For a result whose age is out of range the
  holdoff counts from A.
* Any other fall of ``trig_arm_o`` (TRIG_EN cleared) keeps it low for at least
  64 cycles.
* ``trig_arm_o`` rises only after ``cal_arm_o`` has been low for 64 cycles.
* ``cal_arm_o`` is high only while the channel's engine is collecting it, and
  either TRIG_EN is clear or the channel is in holdoff with more than 64 cycles
  of it left. It rises only after ``trig_arm_o`` has been low for 64 cycles,
  except that after a fall caused by a trigger result it may rise in the next
  cycle, because no conversion is then in flight.
* Both arms stay low until initialization ends. ``trig_arm_o`` then rises when
  TRIG_EN is set, first in cycle 2,049.

After a trigger result of age a presented in cycle A, with TRIG_EN set and the
channel collecting, ``cal_arm_o`` is high from cycle A + 3 for HOLDOFF - a - 67
cycles. A channel that triggers continuously therefore gathers calibration hits
only when HOLDOFF exceeds its results' age by more than 67 cycles. Below that
its collections time out and the channel is marked starved. A channel with
TRIG_EN clear calibrates at the rate of the calibration source.

Registers
---------

APB4 timing
~~~~~~~~~~~

The block registers the setup phase and decodes the access from those flops in
the first access cycle, so every transfer has at least one wait state. With
the setup phase in cycle n (``psel_i`` high, ``penable_i`` low), a transfer to
any register other than LUT_DATA and EDGE_KLO to EDGE_STEP runs as follows.

========= ====================================================================
Cycle     What happens
========= ====================================================================
n         setup phase, sampled at the rising edge that ends it
n + 1     first access cycle, with ``pready_o`` low; the access is decoded and
          checked against the state of this cycle
n + 2     ``pready_o`` is high for this cycle only, with ``pslverr_o`` and
          ``prdata_o``; a write holds its new value and a command is accepted
========= ====================================================================

A write takes effect at the rising edge that ends cycle n + 1, so the
register reads its new value from cycle n + 2. A read returns the value the
register had in cycle n + 1. In particular:

* CNT_LO returns ``cycle_o`` of cycle n + 1, and the same read latches bits
  47:32 of that value into CNT_HI, which reads it from cycle n + 2.
* A write to an RC counter leaves it holding the increments of cycle n + 1
  only.
* A W1C write of a bit in IRQ_STATUS or CH_STATUS and a hardware set of that
  bit in cycle n + 1 leave the bit set.
* Refusals are decided on the state of cycle n + 1 (CAL_STATE, CHECK_BUSY,
  SHADOW_VALID, GAIN_READY, REBASE_BUSY, INIT_DONE, LUT_SEL).

LUT_DATA and EDGE_KLO to EDGE_STEP are checked in cycle n + 1 as well, and a
refused access is answered in cycle n + 2. An accepted access sends its window
request in cycle n + 2 and holds it until the LUT issues it. The LUT
acknowledges two cycles after the issue, and ``pready_o`` rises in the cycle
after the acknowledge. An edge register access is issued at once, so it ends
with ``pready_o`` in cycle n + 5. A LUT_DATA access to the active bank waits
for a cycle in which no lookup of the channel reads the bank, so it ends in
cycle n + 5 or later. A read returns the word as it stood in the issue
cycle. A write that leaves some byte of the field unstrobed (bytes 0 to 2 of
LUT_DATA, EDGE_LLO and EDGE_LHI, bytes 0 and 1 of EDGE_KLO, EDGE_KHI and
EDGE_STEP) is done as a read and a merged write, and ends in cycle n + 9 at
the earliest. EDGE_VREF is answered like a plain register.

``pslverr_o`` is set with ``pready_o`` for an unmapped address, a write to a
read-only register, and a refused access. A refused or erroring write changes
nothing, and ``prdata_o`` is 0 whenever ``pslverr_o`` is set. ``pprot_i`` is
ignored. Byte lanes with ``pstrb_i`` low are left unchanged on writable
registers and count as zero on W1C and command registers. Reads of write-only
registers return 0. Bits outside the fields in the map read as 0 and are
ignored on writes.

Map
~~~

Widths of per-channel fields are NumCh bits, bit c for channel c. LUT_SEL has
the same three channel bits in both builds.

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x43540100
     - [31:16] block code 0x4354 ("CT"), [15:8] major version 1, [7:0] minor version 0
   * - 0x004
     - CONFIG
     - RO
     - build
     - [7:0] NumCh, [15:8] NumEng, [23:16] latency 72, [31:24] FIFO depth / 8
   * - 0x008
     - CTRL
     - RW
     - 0x3
     - [0] DRIFT_EN, [1] AUTO_SWAP
   * - 0x00C
     - TRIG_EN
     - RW
     - 0
     - per channel trigger enable
   * - 0x010
     - CAL_EN
     - RW
     - 0
     - per channel calibration enable
   * - 0x014
     - HOLDOFF
     - RW
     - 64
     - [15:0] cycles from S; a field value below 64 is stored as 64
   * - 0x018
     - CAL_M
     - RW
     - 22
     - [4:0] M; a field value below 16 is stored as 16, above 22 as 22
   * - 0x01C
     - CAL_TIMEOUT
     - RW
     - 16
     - [15:0] monitor windows; a field value of 0 is stored as 1
   * - 0x020
     - BIN_SHIFT
     - RW
     - 6
     - [3:0] s, bin limit 2^(M - s)
   * - 0x024
     - SPAN_MIN
     - RW
     - 400
     - [11:0]
   * - 0x028
     - SPAN_MAX
     - RW
     - 720
     - [11:0]
   * - 0x02C
     - STATUS
     - RO
     - 0
     - [0] INIT_DONE, [1] REBASE_BUSY
   * - 0x030
     - IRQ_STATUS
     - W1C
     - 0
     - [0] AGE_ERR, [1] PEND_ERR, [2] CAL_PASS, [3] CAL_FAIL, [4] STARVED, [5] DRIFT, [6] DROP, [7] SWAP, [8] REBASE, [9] LOAD_FAIL
   * - 0x034
     - IRQ_ENABLE
     - RW
     - 0
     - [9:0] as IRQ_STATUS
   * - 0x038
     - ERR_AGE
     - RC
     - 0
     - [15:0] trigger results dropped for age, saturating
   * - 0x03C
     - ERR_PEND
     - RC
     - 0
     - [15:0] trigger results dropped on a full pending register
   * - 0x040
     - CAL_STRAY
     - RC
     - 0
     - [15:0] calibration results of unselected channels or with overflow
   * - 0x044
     - CAL_EXCESS
     - RC
     - 0
     - [15:0] calibration results after 2^M
   * - 0x048
     - DROP_EVENTS
     - RC
     - 0
     - [31:0] events dropped from the stream
   * - 0x050
     - OFFSET_FRAC
     - RW
     - 0
     - [23:0] staged offset fraction
   * - 0x054
     - OFFSET_LO
     - RW
     - 0
     - [31:0] staged offset cycles, low
   * - 0x058
     - OFFSET_HI
     - RW
     - 0
     - [15:0] staged offset cycles, high
   * - 0x05C
     - CNT_LOAD_LO
     - RW
     - 0
     - [31:0] staged counter value, low
   * - 0x060
     - CNT_LOAD_HI
     - RW
     - 0
     - [15:0] staged counter value, high
   * - 0x064
     - REBASE
     - WO
     - 
     - [0] apply the staged offset, [1] load the staged counter value
   * - 0x068
     - CNT_LO
     - RO
     - 
     - [31:0] ``cycle_o`` in the first access cycle; the read latches [47:32] into CNT_HI
   * - 0x06C
     - CNT_HI
     - RO
     - 0
     - [15:0] high half latched by the last CNT_LO read
   * - 0x070
     - ACT_OFFSET_FRAC
     - RO
     - 0
     - [23:0] offset in effect
   * - 0x074
     - ACT_OFFSET_LO
     - RO
     - 0
     - [31:0]
   * - 0x078
     - ACT_OFFSET_HI
     - RO
     - 0
     - [15:0]
   * - 0x080
     - SWAP
     - WO
     - 
     - per channel manual swap
   * - 0x084
     - SHADOW_LOADED
     - WO
     - 
     - per channel, mark the shadow bank loaded through the window as valid
   * - 0x0C0
     - LUT_SEL
     - RW
     - 0
     - [2:0] channel, [8] bank
   * - 0x0C4
     - LUT_INDEX
     - RW
     - 0
     - [10:0] table index, incremented (mod 2,048) after every LUT_DATA access that is not refused
   * - 0x0C8
     - LUT_DATA
     - RW
     - 
     - [23:0] table word at LUT_INDEX of the selected channel and bank
   * - 0x0D0
     - EDGE_KLO
     - RW
     - 
     - [10:0] k_lo of the selected bank
   * - 0x0D4
     - EDGE_KHI
     - RW
     - 
     - [10:0] k_hi
   * - 0x0D8
     - EDGE_LLO
     - RW
     - 
     - [23:0] L_lo
   * - 0x0DC
     - EDGE_LHI
     - RW
     - 
     - [23:0] L_hi
   * - 0x0E0
     - EDGE_STEP
     - RW
     - 
     - [15:0] w
   * - 0x0E4
     - EDGE_VREF
     - RW
     - 0
     - [23:0] V_ref
   * - 0x100 + 0x10 c
     - CH_STATUS
     - RO, W1C
     - 0x4000
     - [7:0] VERSION, [8] ACTIVE_BANK, [11:9] CAL_STATE, [12] SHADOW_VALID, [13] GAIN_READY, [14] NO_REF, [15] STARVED (W1C), [16] FAIL_SAT (W1C), [17] FAIL_SPAN (W1C), [18] FAIL_TOTAL (W1C), [19] DRIFT_FAULT (W1C), [20] CHECK_BUSY, [21] LOAD_FAIL (W1C)
   * - 0x104 + 0x10 c
     - CH_GAIN
     - RO
     - 0x400000
     - [23:0] gain g that lookups use, unsigned 2.22

RC counters clear on any write, whatever its strobes, and saturate at their
maximum. Every other address in 0x000 to 0xFFF is unmapped, including channel
blocks of channels that the build lacks. CH_STATUS reads 0x4000 after reset,
with only NO_REF set. The edge registers read the nominal values for bank 0 and
the values of an unloaded bank for bank 1 (see the loaded-table check).

Refused accesses
~~~~~~~~~~~~~~~~

These accesses end with PSLVERR and have no effect (EDGE stands for EDGE_KLO to
EDGE_VREF):

* a LUT_DATA or EDGE access before INIT_DONE, or with LUT_SEL naming a channel
  the build lacks
* a LUT_DATA or EDGE write to the active bank
* a LUT_DATA or EDGE access to the shadow bank while the channel is in Drain,
  Collect, Scan or Settle
* a SHADOW_LOADED command before ``STATUS.INIT_DONE``
* a SHADOW_LOADED command for a channel in Drain, Collect, Scan or Settle
* a LUT_DATA or EDGE access to the shadow bank of a channel whose loaded-table
  check runs, and a SHADOW_LOADED command naming such a channel (then no
  channel is marked)
* a SWAP command naming a channel without both SHADOW_VALID and GAIN_READY
  (then no channel swaps)
* a REBASE write while STATUS.REBASE_BUSY is set

A LUT_DATA or EDGE write to the shadow bank, other than EDGE_VREF, clears the
channel's SHADOW_VALID and GAIN_READY and returns a Ready channel to Idle. An
EDGE_VREF write to the shadow bank only clears GAIN_READY until the pending gain
has been computed against the new reference. A REBASE write with neither bit set
is accepted and does nothing. A SWAP command is refused while an automatic swap
of that channel is under way.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests in the same cycle
     - Outcome
   * - APB write and hardware increment of an RC counter
     - the counter restarts from the cycle's increment
   * - W1C of an IRQ_STATUS or CH_STATUS bit and a hardware set of it
     - the bit stays set
   * - APB write of CTRL, TRIG_EN, CAL_EN, HOLDOFF, M and the logic that uses them
     - the new value is used from the cycle in which ``pready_o`` rises, except DRIFT_EN, which reaches lookups and CH_GAIN a cycle later; M, BIN_SHIFT and CAL_TIMEOUT are sampled at the start of a collection, SPAN_MIN and SPAN_MAX at the start of its scan, and HOLDOFF in cycle A + 1 for a trigger result presented in cycle A
   * - CAL_EN cleared during a calibration
     - the calibration runs to its end; the channel is not visited again
   * - swap and a lookup on the channel
     - lookups starting in the swap cycle or earlier use the old bank, version and gain
   * - LUT window read of the active bank and a lookup
     - the lookup goes first; the read waits for a cycle with no lookup on that channel
   * - LUT window and calibration of the channel
     - refused as listed above
   * - loaded-table check and a LUT window access, SHADOW_LOADED or SWAP of the channel
     - shadow accesses and SHADOW_LOADED are refused, the SWAP is refused because ``SHADOW_VALID`` is clear, active-bank reads proceed
   * - loaded-table check and the calibration scheduler
     - the channel is skipped until the check ends
   * - SWAP command and an automatic swap of the same channel
     - at most one swap happens; if the automatic one came first, the command is refused
   * - rebase and events in flight
     - applied in a cycle with no event presented, so each event uses one base and one offset
   * - REBASE while a rebase marker is pending
     - refused
   * - counter load and CNT_LO read
     - the read returns the value of the first access cycle

Errors
------

============================================== ===================================================
Case                                           Action
============================================== ===================================================
trigger result with ``ovf``                    event with ``ovf`` and ``frac`` = 0 at S + 72
trigger result with age outside 1 to 56        dropped, ERR_AGE, AGE_ERR interrupt, still lowers ``trig_arm_o``
trigger result while one is waiting            dropped, ERR_PEND, PEND_ERR interrupt
calibration result not selected or with ovf    dropped, CAL_STRAY
calibration result after 2^M                   dropped, CAL_EXCESS
bin at its limit, span out of limits, total    table fails, no swap, CAL_FAIL interrupt
no hit for CAL_TIMEOUT windows                 collection aborted, STARVED, interrupt, next channel
drift fault                                    previous gain kept, DRIFT_FAULT, DRIFT interrupt
stream FIFO full                               group dropped, DROP_EVENTS, gap marker, DROP interrupt
loaded table not monotone or not joined        stays invalid, LOAD_FAIL, LOAD_FAIL interrupt
============================================== ===================================================

A result presented in cycle A is counted in ERR_AGE, ERR_PEND or CAL_STRAY,
and sets AGE_ERR or PEND_ERR, in cycle A + 1, and in CAL_EXCESS in cycle
A + 3. A group dropped in cycle E is counted in DROP_EVENTS, and sets DROP, in
cycle E.

The age of a result presented in cycle A with tag t is (A - t) mod 128, so a
result more than 127 cycles late aliases. An accepted trigger result presented
in cycle A with an age below 56 is "waiting" in cycles A + 1 to S + 56, so a
further trigger result of the channel presented in those cycles is dropped. A
result of age 56 goes to its lookup at once and never waits.
