Crescent-TDC microarchitecture
==============================

The block is built from seven units around one clock. ``ctdc_top``
instantiates and connects them, combines the initialization flags of the LUT
and the histograms into ``init_done``, and fails elaboration for a build other
than 2, 4 or 8 channels with one or two engines, or for a trigger path that
does not total 72 cycles. Shared widths, stage counts, record layouts and types
live in ``ctdc_pkg``. Each unit keeps its own states and pipeline records in a
package of its own. RAMs sit behind ``ctdc_ram_sp`` and ``ctdc_ram_2p`` and the
reset synchronizer behind ``ctdc_rst_sync``.

.. code-block:: text

   macro --> ingress --(S+57)--> lut --(S+60)--> drift --(S+64)--> merge --(S+72)--> tp_o
              |   ^               ^                ^                |   |
              |   +---- counter load (rebase) ----------------------+   +--> FIFO --> AXI4-Stream
              | cal hits          | tables and     | monitor counts and
              v                   | edges          | collection events
            hist x NumEng --> cdf x NumEng         |
              |                                    |
              +------------------------------------+

   APB4 --> seq (registers, arming, schedulers, interrupts)

Modules
-------

Every module sits in a file of its own name in ``rtl/``, listed in
``rtl/ctdc.f``.

================= ================== ======================= =====================================================
Module            Parent             Instances               Contents
================= ================== ======================= =====================================================
ctdc_top          none               1                       units, build checks, ``init_done``
ctdc_rst_sync     ctdc_top           1                       reset synchronizer, asynchronous assertion, release
                                                             on the second clock edge
ctdc_ingress      ctdc_top           1                       input registers, counters, trigger release,
                                                             calibration routing
ctdc_lut          ctdc_top           1                       nominal fill sequence, window sequence and read
                                                             data, routing of engine writes and results
ctdc_lut_channel  ctdc_lut           NumCh                   two banks, edge registers, swap, version, shadow
                                                             validity, lookup pipeline
ctdc_lut_check    ctdc_lut_channel   NumCh                   check of a loaded shadow table
ctdc_drift        ctdc_top           1                       window strobe, count capture, divider sequence,
                                                             V_ref per bank, gains and pending gains
ctdc_divider      ctdc_drift         1                       radix-2 restoring divider, one quotient bit a cycle
ctdc_drift_acc    ctdc_drift         NumEng                  hit-weighted V_ref of one engine's collection
ctdc_gain_mul     ctdc_drift         NumCh                   four-stage gain multiply and clamp of one lane
ctdc_merge        ctdc_top           1                       pad, offset subtraction, trigger-position bus,
                                                             rebase control and integer base
ctdc_sort         ctdc_merge         1                       odd-even merge sort of one lane group
ctdc_lane_stage   ctdc_sort,         7 (sort levels and pad) lane group register with reset valid bits
                  ctdc_merge
ctdc_stream_fifo  ctdc_merge         1                       stream FIFO, marker slots, AXI4-Stream output
ctdc_hist         ctdc_top           NumEng                  banked histogram of one engine
ctdc_cdf          ctdc_top           NumEng                  cumulative scan, table words, edges and step
ctdc_seq          ctdc_top           1                       register file, arming and schedulers
ctdc_regs         ctdc_seq           1                       APB4 slave, decode, plain registers, access checks,
                                                             commands, read multiplexer
ctdc_regs_irq     ctdc_regs          1                       RC counters, IRQ_STATUS, sticky CH_STATUS bits
ctdc_regs_win     ctdc_regs          1                       LUT window sequence, LUT_INDEX, V_ref write
ctdc_arm          ctdc_seq           NumCh                   arming state of one channel
ctdc_sched        ctdc_seq           NumEng                  round-robin calibration scheduler of one engine
ctdc_ram_sp       ctdc_lut_channel,  2 x NumCh + 2 x NumEng  one-port RAM with registered read
                  ctdc_hist
ctdc_ram_2p       ctdc_stream_fifo   NumCh + 1               one-write one-read RAM with registered read
================= ================== ======================= =====================================================

The seven lane stages are the sort levels plus the pad, 6 + 1 in the large
build and 1 + 6 in the small one.

Packages
--------

=============== ===================================================================
Package         Contents
=============== ===================================================================
ctdc_pkg        build limits, time base and latency budget with the sort and pad
                stage functions, nominal table constants, FIFO depth, register-file
                widths and ID, lane, record, edge, window and rebase types,
                calibration states, interrupt bits
ctdc_lut_pkg    check states, tag of a word in flight to the compare, empty edge
                registers of bank 1
ctdc_drift_pkg  divider sequence states, collection context states, lane tag of
                the gain multiply
ctdc_merge_pkg  number of marker slots, record and count types, rebase states
ctdc_hist_pkg   engine states, read and update records, scan record
ctdc_cdf_pkg    scan states, bin record
ctdc_seq_pkg    APB request, register enumeration, address map and decode function,
                register write, sticky status, window states
=============== ===================================================================

Units
-----

============ ==============================================================
Unit         Contents
============ ==============================================================
ctdc_ingress input registers, 48-bit cycle counter in two 24-bit halves,
             7-bit tag, age check, one pending register per channel, release
             at S + 57, calibration routing to the engines, error pulses
ctdc_lut     two 2,048 x 24 RAMs per channel, edge registers per bank,
             nominal fill, lookup with extrapolation, swap, version, shadow
             validity, LUT window, check of loaded tables
ctdc_drift   monitor window strobe, count capture, one shared sequential
             divider, V_ref per bank, hit-weighted references, gains and
             pending gains, per-lane gain multiply and clamp
ctdc_merge   sort network, pad, offset subtraction, trigger-position bus,
             rebase placement, stream FIFO and AXI4-Stream master
ctdc_hist    one per engine: two 2,048 x 23 RAM banks, read-modify-write
             with forwarding, exact 2^M count, saturation, watchdog, clear
             pass, scan readout
ctdc_cdf     one per engine: cumulative sum, bin centres, edge values,
             mean step by a 16-step division, span and total checks
ctdc_seq     APB4 slave and registers, arming state machines, calibration
             scheduler, status, counters and interrupts
============ ==============================================================

Fixed-latency path
------------------

Stage 1 holds an event in cycle S + 57 and stage 16 presents it in S + 72.
The pad depth is derived in ``ctdc_pkg`` from the sort depth, and ``ctdc_top``
fails elaboration if the stages do not add up to 72 cycles.

======= ============== ============== ========================================== ========
Stages  Cycles, large  Cycles, small  Work                                       Unit
======= ============== ============== ========================================== ========
1       S + 57         S + 57         pending or input register drives the RAM   ingress
                                      address, distance to the table edge
3       S + 58 to 60   S + 58 to 60   RAM data with the registered distance,     lut
                                      edge word, step, version and gain, then
                                      the 11 x 16 extrapolation product and
                                      base word, then X with its clamp
4       S + 61 to 64   S + 61 to 64   partial products (16 x 16 at most), two    drift
                                      partial sums, split at bit 22, then
                                      2^25 minus the product with its clamp
6 or 1  S + 65 to 70   S + 65         odd-even merge sort on {not valid, frac,   merge
                                      channel}, one comparator level per stage
1 or 6  S + 71         S + 66 to 71   pad                                        merge
1       S + 72         S + 72         25-bit offset subtraction and base select  merge
                                      ahead of the output register
======= ============== ============== ========================================== ========

The 72-bit subtraction never appears as one add. The merge keeps the integer
base C - 74 - O_int of the next cycle in a register of its own, with the base
minus one beside it. Both count with the cycle counter in two 24-bit halves,
the high half adding a carry flagged a cycle early. Each lane subtracts O_frac
from frac (25 bits) and the borrow picks the base or the base minus one. A
rebase loads both registers from a shadow pair that is formed after the
request in 24-bit halves over two cycles and then counts along until the
rebase cycle.

Unit contracts
--------------

These cycle relations hold between units. A pulse is one cycle long.

Ingress
~~~~~~~

* A macro result presented in cycle A sits in the input register in cycle
  A + 1. ``trig_seen_o[c]`` and ``trig_age_o[c]`` show a trigger-tagged result
  there (any age) in cycle A + 1, only after initialization.
* ``lookup_o[c]`` is valid in cycle S + 57 and comes straight from the pending
  register or, for age 56, the input register. The release tag runs 57 behind
  ``tag_o``, so the age-56 test is a compare of the stop tag with it.
* A trigger result that finds the pending register occupied is dropped and
  pulses ``err_pend_o[c]``, also in the release cycle of the waiting trigger. A
  result with an age outside 1 to 56 pulses ``err_age_o[c]``.
* ``cal_hit_o[e]`` carries, from a register, every non-overflow calibration
  result of channel ``eng_ch_i[e]`` in cycle A + 2, whether or not the engine
  is collecting. The histogram decides whether it counts. ``cal_stray_o[c]``
  pulses for the others and for overflow calibration results.
* ``cnt_load_i`` in cycle n makes ``cnt_o`` equal ``cnt_load_value_i`` in cycle
  n + 1. ``cnt_o`` is the counter flop.

Histogram and CDF
~~~~~~~~~~~~~~~~~

* ``clear_done_o`` rises when the clear pass after reset ends and stays high.
* ``start_i`` samples M, BIN_SHIFT and CAL_TIMEOUT. ``collect_o`` is high from
  the next cycle until the collection ends.
* A hit accepted in cycle t reads its bank (bank t mod 2) in t, takes its count
  in t + 1, is incremented in t + 2 and written in t + 3, on the other parity.
  The hit read two cycles earlier in the same bank writes in t + 1, so one
  compare at the count register forwards its write data. The hit being counted
  and the hit being written are always in the same bank.
* Each bank saturates on its own when its count of a bin reaches
  2^(M - BIN_SHIFT - 1), because neither bank sees the other's share. A bin
  therefore fails at a total between half of 2^(M - BIN_SHIFT) and
  2^(M - BIN_SHIFT). The limits are kept as masks of ones sampled at the start.
* ``hit_o`` pulses for every counted hit, ``excess_o`` for every hit that
  arrives while not collecting. ``done_o`` pulses once the 2^M-th hit has
  passed the saturation compare, or when a bin saturates, with ``sat_o`` held
  from then until the next start. ``abort_o`` pulses on a watchdog abort, after
  which the pipeline drains and both banks are cleared.
* After ``done_o`` the pipeline drains, and the scan then streams ``bin_o`` for
  bins 0 to 2,047 in order, one bin every two cycles, with ``last`` on bin
  2,047. The scan writes zero back to both banks. ``idle_o`` is high when the
  engine neither clears, collects nor scans.
* ``ctdc_cdf`` samples M, the channel, the saturation flag and the span limits
  with bin 0, because the engine may start its next collection while the
  division runs. It writes ``lut_wr_o`` for each bin and pulses ``result_o``
  within 64 cycles of the last bin. SPAN_MIN is raised to 257, the smallest
  span whose step fits 16 bits.

LUT
~~~

* ``eng_wr_i`` writes the shadow bank of its channel, which is asserted to be
  invalid at the time. A window write to an active bank is asserted never to
  happen, because the sequencer refuses it.
* ``cal_result_i`` loads the shadow edge registers of its channel and, on a
  pass, sets the shadow validity. ``cal_start_i[c]``, a swap, a window write
  and ``shadow_loaded_i[c]`` clear it.
* ``swap_req_i[c]`` in cycle T swaps in cycle T when the shadow is valid, and
  ``swap_o[c]`` pulses in cycle T. Lookups from T + 1 use the new bank. The
  bank, version, edge registers and gain are registered with the lookup
  address, so a lookup in flight keeps the old ones.
* The window request is held until ``win_ack_o``, which comes two cycles after
  the request is issued, with read data in the ack cycle. A table access waits
  while its bank is taken by the nominal fill, a lookup or an engine write.
  Edge register accesses never wait. A window write to the shadow bank clears
  its validity.
* ``shadow_loaded_i[c]`` in cycle T starts the check of the shadow bank of
  channel c and clears ``shadow_valid_o[c]`` from T + 1. ``check_busy_o[c]``
  is high from T + 1 to E - 1, where E = T + n + 4 for a span of n words and
  E = T + 2 when k_lo > k_hi. On a pass ``shadow_valid_o[c]`` rises in cycle
  E. On a failure ``check_fail_o[c]`` pulses in cycle E - 1, the last busy
  cycle, so a sticky flag registered from it is set in cycle E.
* Every channel has its own check in ``ctdc_lut_check``, with its state and
  tag types in ``ctdc_lut_pkg``. It reads the shadow RAM one word a cycle from
  k_lo to k_hi, registers the RAM data, and then compares each word with the
  one before it and the first and last words with L_lo - w and L_hi + w, which
  are formed once at the start. It needs the shadow port to itself. The
  sequencer guarantees that by refusing window accesses to that bank and by
  not selecting the channel for calibration from the command cycle until
  ``check_busy_o[c]`` falls. Engine writes, calibration starts, swaps and
  shadow window accesses in that time are asserted never to happen.
* The edge registers of bank 1 reset to k_lo = 2047, k_hi = 0, so a check of a
  bank that was never loaded fails.

Drift
~~~~~

* ``mon_strobe_o`` pulses every 4,096 cycles. The counts of ``mon_valid_i``
  are captured, and the channel sequence starts in the next cycle when
  initialization is done.
* For each channel the sequence checks the counts, divides 2^44 by the start
  and by the stop count, forms V in two 24-bit halves, divides V by the active
  V_ref for the gain and, while the shadow holds a valid table with a final
  reference, by the shadow V_ref for the pending gain. A reciprocal skips the
  leading zero quotient bits, so a count whose leading one is at bit p takes
  45 - p steps (28 for the testbench's counts). A gain division takes 24. The
  next channel's counts are checked while the start count divides, so a good
  channel starts in the cycle the previous one ends.
* The divider keeps a 24-bit partial remainder. Its start cycle checks that the
  quotient fits, which flags g >= 4 without running the division.
* ``gain_o[c]`` is a flop, and the LUT samples it with the lookup address.
  With DRIFT_EN clear it is 1.0, while the tracked gain goes on updating.
* ``swap_i[c]`` in cycle T loads the pending gain at the end of T. A division
  for channel c that is under way in T is discarded.
* One ``ctdc_drift_acc`` per engine sums V x h over the windows of a
  collection, where h counts the hits of each window, in a five-stage
  multiply-accumulate with 24-bit adds. ``eng_done_i`` without ``eng_sat_i``
  closes the sum once the window of the last hit has its V. The mean, a shift
  by M, becomes the V_ref of the shadow bank of channel ``eng_ch_i``. A
  saturated or aborted collection (``eng_abort_i``) ends the sum without a
  reference, and the shadow of that channel then reads as having none.

Merge
~~~~~

* ``rebase_req_i`` is held by the sequencer until ``rebase_applied_o``. We call
  T the rebase cycle, the first cycle with the new counter and base.
  ``rebase_applied_o`` pulses in cycle T - 1 together with ``cnt_load_o`` when
  the counter is loaded. It comes no earlier than three cycles after the
  request is first seen, and only after an empty group has entered the last
  pad stage in cycle T - 2, so ``tp_o`` presents nothing in cycle T.
* The rebase marker is offered to the FIFO in cycle T with the counter of that
  cycle. ``rebase_busy_o`` is high from T - 1 until the marker is written.
* ``drop_events_o`` gives the number of events dropped in the cycle.

Sequencer
~~~~~~~~~

``ctdc_seq`` holds the register file, one ``ctdc_arm`` per channel and one
``ctdc_sched`` per engine. The register file is split three ways:
``ctdc_regs`` decodes accesses and holds the plain registers, the access
checks, the commands and the read multiplexer, ``ctdc_regs_irq`` the RC
counters, IRQ_STATUS and the sticky CH_STATUS bits, and ``ctdc_regs_win`` the
LUT window and the V_ref write.

* The APB setup phase goes into a flop in cycle n and is decoded in cycle
  n + 1, so no APB input reaches further than a flop. The response flops
  answer in cycle n + 2. An access phase with no access in flight is taken
  as a setup phase, which answers a master whose setup phase fell in reset. A LUT_DATA or EDGE access other than EDGE_VREF
  answers once the LUT acknowledges it, and a partly strobed one runs as a
  read and a merged write.
* A command decoded in cycle d drives ``swap_req_o``, ``shadow_loaded_o``,
  ``vref_wr_o`` and the first cycle of ``rebase_req_o`` or ``win_req_o`` in
  cycle d + 1. A swap request always comes from the scheduler, which also
  issues the automatic swaps.
* The scheduler hold of a channel is raised in cycle d from the address alone
  for window and SHADOW_LOADED accesses, and then for as long as the window
  request of that channel is out, so a pick never lands on a channel whose
  access was just checked.
* ``check_busy_i[c]`` from the LUT counts as busy for the refusals of window
  accesses to the shadow bank and of SHADOW_LOADED. ``check_fail_i[c]`` sets
  the sticky LOAD_FAIL and its interrupt.
* A SHADOW_LOADED decoded in cycle d marks the channel as loading from d + 1.
  The scheduler skips a loading or checking channel. It moves it to Ready in
  the first cycle after d + 1 with ``check_busy_i[c]`` low and
  ``shadow_valid_i[c]`` high, and ``check_fail_i[c]`` returns it to Idle, so
  it is calibrated again. Cycle d + 1 is left out because the check shows busy
  only from d + 2.
* The arming state works out the remaining holdoff in A + 1 from the age of a
  trigger result presented in A and merges it in A + 2, so the subtract and
  the compare sit in different cycles. ``trig_arm_o`` is held low through both.

Stream FIFO
~~~~~~~~~~~

The FIFO has NumCh + 1 banks of 64 records. Each bank is a 64 x 128 register
file behind ``ctdc_ram_2p``, with one write port and one read port whose data
is registered. On ASAP7 the wrapper places two ``fakeregfile_64x64`` macros
side by side. The records of one cycle (pending markers first, then the group)
go to consecutive banks from the write bank pointer, so no bank takes two
writes in a cycle. Records are read back in the same rotating order, one a
cycle.

Because the read is registered, the read side issues its address one cycle
ahead of the data. The data of a read goes to the AXI4-Stream output register,
or to a one-record buffer ahead of it while the register is held. A read is
issued when the banks hold a record and at most one record will be left in the
read stage, the buffer and the output register after this cycle's beat. These
never hold more than two records together, and with ``axis_tready_i`` high one
record leaves every cycle.

The read side counts the records in the banks, and the write side counts room
as the depth less every record held, the read stage, buffer and output
register included. Both counts are flops. A beat in cycle n therefore adds to
the room from cycle n + 1 whatever the buffer holds. A record written in cycle
n can be read from cycle n + 1. A read takes an occupied entry and a write a
free one, so a read and a write of the same entry never happen in one cycle,
which is asserted in the FIFO and in the wrapper.

Up to three markers can be pending: a gap, the rebase and a gap opened behind
it. Two or more are pending only while the room is at most NumCh + 1, because
a pending gap is written as soon as it fits beside a full group. The records
of a cycle therefore never exceed the NumCh + 1 banks. The write side still
caps a cycle at NumCh + 1 records, and an assertion checks that the cap never
changes a decision made on the room alone.

RAMs
----

============== ============ ============ ============ ========================
RAM            Words x bits Large build  Small build  ASAP7 macros each
============== ============ ============ ============ ========================
LUT bank       2,048 x 24   16           4            one ``fakeram7_2048x39``
histogram bank 2,048 x 23   4            2            one ``fakeram7_2048x39``
stream bank    64 x 128     9            3            two ``fakeregfile_64x64``
============== ============ ============ ============ ========================

The large build thus places 20 SRAM macros and 18 register files, the small
build 6 of each. The wrappers map to the macros when ``CTDC_ASAP7`` is defined
and are behavioral RAMs otherwise. The RAMs are not reset, so the histogram
runs a clear pass and the LUT fills bank 0 after reset. All other tables are
flops.
