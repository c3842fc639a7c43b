Crescent-TDC microarchitecture
==============================

The block is built from seven units around one clock. ``ctdc_top`` only
instantiates and connects them. Shared widths, stage counts and types live in
``ctdc_pkg``. RAMs sit behind ``ctdc_ram_sp`` and the reset synchronizer behind
``ctdc_rst_sync``.

.. code-block:: text

   macro --> ingress --(S+57)--> lut --(S+60)--> drift --(S+64)--> merge --(S+72)--> tp_o
               |  ^ cnt load                ^ gain  |                 |
               |  +-----------------------------------------------+  +--> FIFO --> AXI4-Stream
               | cal hits                    |      | monitor counts
               v                             |      v
             hist x NumEng --> cdf x NumEng --+    (divider, references)
                                ^
   APB4 --> seq (registers, arming, scheduler, interrupts)

Units
-----

============ ==============================================================
Unit         Contents
============ ==============================================================
ctdc_ingress input registers, 48-bit cycle counter, 7-bit tag, age check,
             one pending register per channel, release at S + 57,
             calibration routing to the engines, error pulses
ctdc_lut     two 2,048 x 24 RAMs per channel, edge registers per bank,
             nominal fill, lookup with extrapolation, swap, version, shadow
             validity, LUT window, check of loaded tables
ctdc_drift   monitor window strobe, count capture, one shared sequential
             divider, V_ref per bank, gains, per-lane gain multiply and clamp
ctdc_merge   sort network, pad, offset subtraction, trigger-position bus,
             rebase placement, stream FIFO and AXI4-Stream master
ctdc_hist    one per engine: two 2,048 x 23 RAM banks, read-modify-write
             with forwarding, exact 2^M count, saturation, watchdog, clear
             pass, scan readout
ctdc_cdf     one per engine: cumulative sum, bin centres, edge values,
             mean step by a short division, span and total checks
ctdc_seq     APB4 slave and registers, arming state machines, calibration
             scheduler, status, counters and interrupts
============ ==============================================================

Fixed-latency path
------------------

Stage 1 holds an event in cycle S + 57 and stage 16 presents it in S + 72.
The pad depth is derived in ``ctdc_pkg`` and ``ctdc_top`` fails elaboration if
the stages do not add up to 72 cycles.

======== ======================= ============================================= ========
Stages   Cycles (large build)    Work                                          Unit
======== ======================= ============================================= ========
1        S + 57                  pending or input register drives the RAM      ingress
                                 address
3        S + 58 to S + 60        RAM read and distance to the table edge,      lut
                                 extrapolation multiply (11 x 16), select of X
4        S + 61 to S + 64        24 x 26 gain multiply from 16 x 16 partial    drift
                                 products, 2^25 minus product and clamp
6 (1)    S + 65 to S + 70        odd-even merge sort on {not valid, frac,      merge
                                 channel}, one comparator level per stage
1 (6)    S + 71                  pad                                           merge
1        S + 72                  25-bit offset subtraction, base select,       merge
                                 output register
======== ======================= ============================================= ========

Figures in brackets are for the small build.

The 72-bit subtraction never appears as one add. The merge keeps the integer
base C - 74 - O_int in a register of its own that counts with the cycle
counter and is reloaded, a few cycles ahead of a rebase, from values computed
in 24-bit halves. Each lane subtracts O_frac from frac (25 bits) and the
borrow picks the base or the base minus one, which is kept beside it.

Unit contracts
--------------

These cycle relations hold between units. A pulse is one cycle long.

Ingress
~~~~~~~

* A macro result presented in cycle A sits in the input register in cycle
  A + 1. ``trig_seen_o[c]`` and ``trig_age_o[c]`` show a trigger-tagged result
  there (any age) in cycle A + 1, only after initialization.
* ``lookup_o[c]`` is valid in cycle S + 57 and comes straight from the pending
  register or, for age 56, the input register.
* ``cal_hit_o[e]`` carries, from a register, every non-overflow calibration
  result of channel ``eng_ch_i[e]`` in cycle A + 2, whether or not the engine
  is collecting. The histogram decides whether it counts. ``cal_stray_o[c]`` pulses
  for the others and for overflow calibration results.
* ``cnt_load_i`` in cycle n makes ``cnt_o`` equal ``cnt_load_value_i`` in cycle
  n + 1. ``cnt_o`` is the counter flop.

Histogram and CDF
~~~~~~~~~~~~~~~~~

* ``clear_done_o`` rises when the clear pass after reset ends and stays high.
* ``start_i`` samples M, BIN_SHIFT and CAL_TIMEOUT. ``collect_o`` is high from
  the next cycle until the collection ends.
* ``hit_o`` pulses for every counted hit, ``excess_o`` for every hit that
  arrives while not collecting. ``done_o`` pulses when the 2^M-th hit is
  counted or a bin saturates, with ``sat_o`` held from then until the next
  start. ``abort_o`` pulses on a watchdog abort, after which the banks are
  cleared.
* After ``done_o`` the scan streams ``bin_o`` for bins 0 to 2,047 in order, at
  most one bin every two cycles, with ``last`` on bin 2,047. ``idle_o`` is high
  when the engine neither clears, collects nor scans.
* ``ctdc_cdf`` writes ``lut_wr_o`` for each bin and pulses ``result_o`` within
  64 cycles of the last bin.

LUT
~~~

* ``eng_wr_i`` writes the shadow bank of its channel. A write to an active
  bank is asserted never to happen.
* ``cal_result_i`` loads the shadow edge registers of its channel and, on a
  pass, sets the shadow validity. ``cal_start_i[c]`` clears it.
* ``swap_req_i[c]`` in cycle T swaps in cycle T when the shadow is valid, and
  ``swap_o[c]`` pulses in cycle T. Lookups from T + 1 use the new bank.
* The window request is held until ``win_ack_o``, with read data in the ack
  cycle. A window write to the shadow bank clears its validity.
* ``shadow_loaded_i[c]`` in cycle T starts the check of the shadow bank of
  channel c and clears ``shadow_valid_o[c]`` from T + 1. ``check_busy_o[c]``
  is high from T + 1 to E - 1, where E = T + n + 4 for a span of n words and
  E = T + 2 when k_lo > k_hi. On a pass ``shadow_valid_o[c]`` rises in cycle
  E. On a failure ``check_fail_o[c]`` pulses in cycle E - 1, the last busy
  cycle, so a sticky flag registered from it is set in cycle E.
* Every channel has its own check in ``ctdc_lut_check``, with its state and
  tag types in ``ctdc_lut_pkg``. It reads the shadow
  RAM one word a cycle from k_lo to k_hi, registers the RAM data, and then
  compares each word with the one before it and the first and last words with
  L_lo - w and L_hi + w, which are formed once at the start. It needs the
  shadow port to itself. The sequencer guarantees that by refusing window
  accesses to that bank and by not selecting the channel for calibration from
  the command cycle until ``check_busy_o[c]`` falls. Engine writes, calibration
  starts, swaps and shadow window accesses in that time are asserted never to
  happen.
* The edge registers of bank 1 reset to k_lo = 2047, k_hi = 0, so a check of a
  bank that was never loaded fails.

Drift
~~~~~

* ``gain_o[c]`` is a flop; the lut samples it with the lookup address.
* ``swap_i[c]`` in cycle T loads the pending gain at the end of T.
* ``eng_done_i`` without ``eng_sat_i`` closes the hit-weighted V_ref of channel
  ``eng_ch_i`` for its shadow bank.

Merge
~~~~~

* ``rebase_req_i`` is held by the sequencer until ``rebase_applied_o``, which
  pulses in cycle T - 1 together with ``cnt_load_o`` when the counter is
  loaded. ``rebase_busy_o`` is high from then until the marker is written.
* ``drop_events_o`` gives the number of events dropped in the cycle.

Sequencer
~~~~~~~~~

``ctdc_seq`` holds the register file, one ``ctdc_arm`` per channel and one
``ctdc_sched`` per engine. The register file is split three ways:
``ctdc_regs`` decodes accesses and holds the plain registers and the read
multiplexer, ``ctdc_regs_irq`` the RC counters, IRQ_STATUS and the sticky
CH_STATUS bits, and ``ctdc_regs_win`` the LUT window and the V_ref write.

* The APB setup phase goes into a flop in cycle n and is decoded in cycle
  n + 1, so no APB input reaches further than a flop. The response flops
  answer in cycle n + 2.
* A command decoded in cycle d drives ``swap_req_o``, ``shadow_loaded_o``,
  ``vref_wr_o`` and the first cycle of ``rebase_req_o`` or ``win_req_o`` in
  cycle d + 1.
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

============== ============ ============ ============
RAM            Words x bits Large build  Small build
============== ============ ============ ============
LUT bank       2,048 x 24   16           4
histogram bank 2,048 x 23   4            2
stream bank    64 x 128     9            3
============== ============ ============ ============

The LUT and histogram RAMs map to ``fakeram7_2048x39`` on ASAP7 through
``ctdc_ram_sp``, and each stream bank to two ``fakeregfile_64x64`` through
``ctdc_ram_2p``. The RAMs are not reset, so the histogram runs a clear pass and
the LUT fills bank 0 after reset. All other tables are flops.
