Design review
=============

Crescent-TDC microarchitecture was worked through with concrete cases before
any RTL was written, and each fault was recorded with the case that shows it.
A second review added six more cases. The table keeps every finding, the fix
now in the design, the modules that hold it, and the tests that cover it. Test
names are those of the run lists in ``dv/tests``. ``unit_hist`` runs the
histogram's own testbench, and "formal" names a SymbiYosys proof of ``make
formal``.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 12 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Module
     - Covered by
   * - R1
     - With the rings 2% slow, intervals just above T_ref give codes below the
       first calibrated bin (and 2% fast, above the last). A flat table there
       leaves errors of 44 to 89 ps and misses the drift target.
     - high
     - The lookup extends the table linearly past k_lo and k_hi with the mean
       step w, which the CDF computes after the scan and which is swapped with
       the bank.
     - ``ctdc_lut_channel``, ``ctdc_cdf``
     - ``extrapolate``, ``lut_clamp``, ``drift``
   * - R2
     - A channel that never enters holdoff, or one with HOLDOFF at its
       minimum, gives its collection no hit, so the engine never reaches its
       other channels.
     - high
     - A watchdog aborts a collection with no hit for CAL_TIMEOUT windows,
       clears the banks, marks the channel starved and moves on. The holdoff
       needed for calibration is stated in the interface.
     - ``ctdc_hist``, ``ctdc_sched``, ``ctdc_regs_irq``
     - ``cal_starve``
   * - R3
     - Read, register, increment and write taken one cycle each write back on
       the read parity of the bank, so at one hit per cycle every read meets a
       write and hits are lost.
     - high
     - Read in t, register in t+1, increment in t+2, write in t+3 on the
       other parity. The gap is odd, so the hit being registered and the hit
       being written are always in the same bank, and one forwarding compare
       at the count register covers every case.
     - ``ctdc_hist``
     - ``unit_hist``, formal ``ctdc_hist``
   * - R4
     - Clearing and setting TRIG_EN during a conversion lets the macro re-arm,
       and the second result meets a full pending register. A late result
       that is dropped never lowers the arm, so the channel stays disarmed.
     - high
     - One arming state machine per channel. Every trigger result lowers the
       arm, any other fall keeps it low for 64 cycles, and each arm rises only
       after the other has been low for 64 cycles.
     - ``ctdc_arm``
     - ``arming``, formal ``ctdc_arm``
   * - R5
     - An offset or counter change between two groups steps the stream back in
       time, and an offset applied at once can give one event the old integer
       part and the new fraction.
     - medium
     - A rebase is applied in a cycle with no event presented and is logged by
       a marker in that slot. Ordering holds between markers.
     - ``ctdc_merge``, ``ctdc_stream_fifo``
     - ``rebase``, ``rebase_defer``, ``stream_rebase``
   * - R6
     - A stuck arbiter puts every calibration hit in one bin. The total is
       2^M and the table is monotone, so it would be swapped in and move every
       timestamp by up to 2.2 ns.
     - medium
     - A bin fails the table when its count in either histogram bank
       reaches 2^(M - BIN_SHIFT - 1), so at a total of 2^(M - BIN_SHIFT) at
       most. A span outside SPAN_MIN to SPAN_MAX fails it too.
     - ``ctdc_hist``, ``ctdc_cdf``
     - ``cal_stuck``
   * - R7
     - An identity table after reset is up to 14 samples off until the first
       calibration.
     - medium
     - Bank 0 is filled with the nominal linear table for the 4 ps step after
       reset.
     - ``ctdc_lut``
     - ``extrapolate``, ``regs``
   * - R8
     - A manual swap long after its collection loaded g = 1.0 while the rings
       had drifted, so timestamps jump by up to 44 ps.
     - medium
     - The pending gain of a waiting table is computed every window, and the
       swap loads it. A swap needs GAIN_READY.
     - ``ctdc_drift``, ``ctdc_regs``
     - ``drift_manual``
   * - R9
     - Every channel without a reference raised the drift fault each window,
       hiding real faults.
     - medium
     - No reference is status (NO_REF) with g = 1.0, not a fault.
     - ``ctdc_drift``
     - ``drift_noref``
   * - R10
     - At the macro's own calibration rate an M = 22 collection of every
       channel takes hundreds of millions of cycles, which no simulation
       finishes.
     - medium
     - The testbench's calibration source reaches one hit per cycle, as the
       macro contract allows. The runs of ``make test`` calibrate one channel per
       engine, and the full runs are in ``make test-long``. The long-tier
       figures under Measured results were measured on the release's RTL.
     - testbench
     - ``cal_accuracy``, ``make test-long``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 12 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Module
     - Covered by
   * - S1
     - The table averages the whole collection, but the reference was the
       Vernier difference at its end. A 0.2% ramp during an M = 22 collection
       leaves 2 to 4 ps of error until the next calibration.
     - medium
     - The reference of a collection is the mean of V over its windows,
       weighted by the hits counted in each. Since the hits add up to 2^M, the
       mean is a shift. A waiting table gets its gain from the latest window.
     - ``ctdc_drift_acc``
     - ``drift_ramp``
   * - S2
     - A table restored through the window had no drift reference, so it ran
       with g = 1.0 on drifted rings, or picked up another table's reference.
     - medium
     - Each bank keeps its own V_ref, readable and writable as EDGE_VREF. A
       restored table gets its gain from that reference before it can be
       swapped.
     - ``ctdc_drift``, ``ctdc_regs``
     - ``restore_ref``, ``cal_swaps``
   * - S3
     - A manual swap could activate a failed, half-written or uninitialized
       bank.
     - high
     - Each channel has a shadow-valid flag, cleared at reset, at the start of
       a collection, by a swap, by any window write to the shadow bank and by
       SHADOW_LOADED. It is set by a passing calibration or by a passing check
       of a loaded table. SWAP is refused with PSLVERR without it.
     - ``ctdc_lut_channel``, ``ctdc_regs``
     - ``swap_guard``, ``regs``
   * - S4
     - A rebase applied while a group sat between the subtraction and the
       output left that group with the old offset behind the rebase marker.
     - medium
     - The subtraction sits in the output register stage, and a rebase is
       applied in a cycle in which that stage presents nothing.
     - ``ctdc_merge``
     - ``rebase``, ``rebase_defer``
   * - S5
     - A rebase while the FIFO is full had no place in the log, and later
       drops merged with earlier ones across it.
     - medium
     - Three pending marker slots (gap before, rebase, gap after) are written
       in order as room frees. A second rebase is refused until the first is
       logged.
     - ``ctdc_stream_fifo``, ``ctdc_regs``
     - ``stream_rebase``, ``rebase_full``
   * - S6
     - The 64-cycle wait after a trigger fall before ``cal_arm`` may rise,
       together with the 64-cycle margin at the end of holdoff, needed about
       130 cycles of holdoff beyond the result age, not the 66 stated.
     - medium
     - After a fall caused by a trigger result ``cal_arm`` may rise in the
       next cycle, because no conversion is then in flight. The 64-cycle wait
       stays for falls caused by TRIG_EN.
     - ``ctdc_arm``
     - ``cal_holdoff``, formal ``ctdc_arm``

Register-file FIFO and loaded-table check
-----------------------------------------

Two later changes were worked through with concrete cases against the changed
sections of Crescent-TDC interface (Stream log, Check of a loaded table)
before their RTL was written. The stream FIFO moved into register-file banks
with a registered read (F cases), and a table loaded through the LUT window
gained a check (C cases).

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 12 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Module
     - Covered by
   * - F1
     - With the read registered, the text counted room over the banks only and
       left the size of the output buffer open. A model could not tell when
       the first group drops under a stall, or when a beat frees room again.
     - medium
     - Room is the depth less every record held, read stage, buffer and
       output register included. A beat frees one entry from the next cycle.
     - ``ctdc_stream_fifo``
     - ``stream``, ``stream_rebase``, formal ``ctdc_stream_fifo``
   * - F2
     - With three markers pending in the small build, a one-event group kept
       beside them would write four records into three banks, if markers were
       written alone only in cycles with no group.
     - medium
     - A pending gap marker, with the rebase behind it, is written on its own
       once room for it and a full group exists, also in a cycle whose group
       is dropped, so the limit of NumCh + 1 records a cycle never binds. The
       limit is asserted, and the stream FIFO proof carries it as a property.
     - ``ctdc_stream_fifo``
     - ``stream_rebase``, ``rebase``, ``rebase_full``, formal ``ctdc_stream_fifo``
   * - C1
     - SHADOW_LOADED on a channel whose shadow was already valid left it valid,
       so a SWAP two cycles later was accepted while the check was using the
       shadow port, and the old table passed unchecked.
     - high
     - An accepted SHADOW_LOADED clears SHADOW_VALID and GAIN_READY and
       returns a Ready channel to Idle. The LUT asserts that no swap happens
       while a check runs.
     - ``ctdc_lut_channel``, ``ctdc_sched``
     - ``load_meet``
   * - C2
     - A SHADOW_LOADED and the scheduler could pick the same channel in the
       same cycle, since CHECK_BUSY rises one cycle later. A passing check
       could then mark a table valid during a collection.
     - medium
     - The command wins. The scheduler skips a channel from the cycle the
       command is decoded until its check ends. The LUT asserts that no
       calibration start or engine write reaches a bank under check.
     - ``ctdc_sched``, ``ctdc_regs``, ``ctdc_lut_channel``
     - ``load_meet`` (scheduler skip), LUT assertions in every run
   * - C3
     - SHADOW_LOADED before INIT_DONE, or on a bank never loaded, gave an
       outcome that depended on RAM and edge registers that are not reset.
     - medium
     - The command is refused before INIT_DONE. The edge registers of bank 1
       reset to k_lo = 2,047 and k_hi = 0, so a bank never loaded fails.
     - ``ctdc_regs``, ``ctdc_lut_channel``
     - ``load_meet``
   * - C4
     - CAL_STATE during and after a check was not defined, so it was unclear
       whether the scheduler would calibrate over a passed loaded table.
     - low
     - CAL_STATE reads Idle during the check. A passed table puts the channel
       in Ready, which the scheduler skips. A failed one leaves it Idle.
     - ``ctdc_sched``
     - ``load_good``, ``load_bad``
   * - C5
     - The cycle relation between CHECK_BUSY falling and SHADOW_VALID or
       LOAD_FAIL rising was not stated, nor the exact end of a check.
     - low
     - The end cycle is E = T + n + 4 for a span of n words (T + 2 when
       k_lo > k_hi), and CHECK_BUSY reads 0 in the cycle the result is set.
     - ``ctdc_lut_check``
     - ``load_good``, ``load_bad``, ``load_meet``, formal ``ctdc_lut_check``

Release audit
-------------

Before the release the documents were read against the RTL, and two faults of
the RTL were found (RA cases). Each has a top-level test written from the
specification.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 12 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Module
     - Covered by
   * - RA1
     - A collection aborted by the watchdog left the drift context of its
       channel open, so the shadow reference stayed unfinished. A table then
       loaded through the window without an EDGE_VREF write passed its check
       but never got GAIN_READY, and SWAP was refused until the engine started
       another collection.
     - medium
     - The abort of the histogram ends the drift context like a failed
       collection, so the shadow has no reference and GAIN_READY follows
       SHADOW_VALID.
     - ``ctdc_drift_acc``
     - ``load_after_abort``
   * - RA2
     - The register block started an access only from a setup phase. A master
       whose setup phase fell while the block was in reset waited in its
       access phase for ever.
     - high
     - An access phase with no access in flight starts the access, so such a
       transfer is answered as if its setup phase were in cycle 0.
     - ``ctdc_regs``
     - ``apb_reset_meet``

Digital trigger engine
----------------------

Digital trigger engine microarchitecture was worked through with concrete
cases before the engine's RTL was written, in ordinary operation, at limits,
in errors and across mode changes. The synthesized engine meets 450 MHz at
the slow corner (``make synth UNIT=ctdc_trig_top``). Each finding below has
a test of its own in ``dv/tests/trig_regress.list``, run in both builds.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 12 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Module
     - Covered by
   * - T1
     - Edge mode with T_A = 100. APPLY turns the level to 60 while an accepted
       trigger with x[i-1] = 90 and x[i] = 120 is still in the pipeline. The
       interpolation reads the new threshold, n = 60 - 90 wraps to 226, and
       the timestamp is 7 samples late. Ages and modes change under words
       judged with the old settings in the same way.
     - high
     - APPLY marks the next input word, and each unit loads its own copy of
       the settings when the marked word reaches it. The winner carries its
       level, slope and threshold to the interpolation, so triggers in flight
       finish under the old settings.
     - ``ctdc_trig_regs``, every unit
     - ``trig_review_t1``, ``trig_apply_stages``
   * - T2
     - Positive runt mode on a full-swing square wave. An APPLY or a one-word
       gap while the signal is high restarts the runt flag cleared, so the
       next fall is a false runt. In glitch mode (width < 20) on long pulses a
       gap while high restarts the age at 0, and the fall ten samples later is
       a false glitch.
     - high
     - Each qualifier has a start-seen state that reset, a gap and APPLY
       clear and a starting crossing sets. An ending crossing qualifies only
       after a start, and the runt flags restart at the value that cannot
       qualify.
     - ``ctdc_trig_width``, ``ctdc_trig_serial``
     - ``trig_review_t2``
   * - T3
     - Auto mode with HOLDOFF = 1,000,000 samples and AUTO_TIMEOUT = 20,000
       words on a 10 kHz input. The timeout expires inside every holdoff, so
       every trigger after the first is forced. A timeout and a real edge in
       one word drop the edge, and a FORCE written beside a real trigger in
       single mode fires at the next ARM.
     - high
     - The auto timer counts only while armed and out of holdoff. A forced
       trigger is taken only in an eligible word with no eligible real flag.
       Every trigger consumes a pending FORCE, and single done and ENABLE low
       clear it.
     - ``ctdc_trig_accept``
     - ``trig_review_t3``
   * - T4
     - A full pulse rising within one sample (x[i-1] = 10, x[i] = 240, T_B =
       64, T_A = 192) crosses B and A on the same lane. A runt flag in which
       the reset wins reports every such pulse as a runt, and a model written
       with the same rule agrees with it.
     - high
     - When B and A are crossed on one sample the set wins, because B was
       crossed first, and the mirror rule holds for negative runts.
     - ``ctdc_trig_width``
     - ``trig_review_t4``
   * - T5
     - FORCE right after a gap: with i = 0 and phase 0 the timestamp formula
       points at lane 31 of a word that does not exist, so every forced
       timestamp is one sample early. The microarchitecture had n = d at
       lane 31 carry into the next cycle, which cannot happen, and the real
       boundary is lane 0, which borrows from the cycle.
     - medium
     - A forced timestamp is exactly adc_cycle x 2^24. The fraction is formed
       as i x 2^19 - (2^19 - phase), with the borrow at lane 0.
     - ``ctdc_trig_interp``, ``ctdc_trig_accept``
     - ``trig_review_t5``

Acquisition-memory controller
-----------------------------

Acquisition-memory controller microarchitecture was worked through with
concrete cases before the controller's RTL was written, in ordinary
operation, at limits, in errors and across mode changes, with Crescent-TDC
microarchitecture and Digital trigger engine microarchitecture for the facts
of its inputs. Each finding below has a test of its own, run in both builds.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 12 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Module
     - Covered by
   * - A1
     - Engine source with SEG_LOG2 = 3 or 4. The engine's record comes at least
       14 cycles after its word and the window arithmetic adds a few more, so
       at the judgement d is larger than any segment can hold and every
       trigger is early or late. A TDC source lags by 74 cycles or more and
       fails the same way.
     - high
     - The words pass a delay line of DELAY words (0 to 127) in SRAM before
       the writer, and software sets DELAY so that each trigger is judged
       when its own word has just been written.
     - ``ctdc_acq_delay``
     - ``acq_review_a1``, ``unit_acq_delay``
   * - A2
     - SEG_LOG2 = 6 with a full segment and a word every cycle. A trigger with
       d = 63 judged against the registered W accepts a pre-window whose first
       word is overwritten by the word written in the same cycle, and a record
       whose last word is written in the judging cycle never closes.
     - high
     - The judgement uses the writer's state after the judging cycle's own
       write, and an accept or close governs the writes from the next cycle.
     - ``ctdc_acq_write``
     - ``acq_review_a2``, ``unit_acq_write``
   * - A3
     - The write bank follows a pointer that moves only on written words.
       After an odd gap or a change of segment the readout meets the written
       bank, and a record placed from a pointer restarted at 0 lies two words
       off.
     - high
     - A word's address is the segment base plus its own cycle modulo
       SEG_WORDS, and its bank is the cycle's parity. A read waits while the
       writer writes its bank.
     - ``ctdc_acq_write``, ``ctdc_acq_mem``, ``ctdc_acq_read``
     - ``acq_review_a3``, ``unit_acq_read``
   * - A4
     - ENABLE low with three records queued and a packet in flight, then REC,
       SEG_LOG2 and RD_MASK rewritten. The packet changes its length midway,
       queued segments are read at bases outside the memory, and the next
       fill overwrites queued records.
     - high
     - The layout settings, DELAY and TRIG_SRC can be written only while
       acquisition is disabled, no segment is complete and no packet is in
       flight. RD_MASK is taken at each header beat. A trigger whose window
       arithmetic began before ENABLE rose is full.
     - ``ctdc_acq_regs``, ``ctdc_acq_read``, ``ctdc_acq_trig``
     - ``acq_review_a4``, ``acq_regs``
   * - A5
     - A trigger's d is formed, then a gap or a counter jump arrives before its
       judgement. A d counted from written words is off by the gap or the
       jump, so the record is placed a word off under a header that claims
       alignment, or it waits for a word that never comes.
     - high
     - The writer numbers its runs and a trigger carries the run of its
       distance. A trigger whose run has changed by its judgement is broken,
       and a gap or jump before the close abandons an accepted record.
     - ``ctdc_acq_write``
     - ``acq_review_a5``, ``unit_acq_write``

Acquisition decimator
---------------------

Acquisition decimator microarchitecture was worked through with concrete
cases before its RTL was written, with the released specifications of its
inputs and of the acquisition-memory controller beside it, in ordinary
operation, at limits, in errors and across mode changes. Each finding below has
a test of its own, run in both builds. The tests of D1 to D4 were each seen to
fail on a behavioural stand-in of the decimator with its fault put back, and
to pass on the stand-ins of the other three faults.

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 26 12 16

   * - Case
     - Failing case
     - Severity
     - Fix
     - Module
     - Covered by
   * - D1
     - k = 3, words up to c = 99, a gap of 3 cycles, words from c = 103. An
       extended time that also advances in every cycle without a word counts
       the gap twice, so the interval of words 104 to 111 leaves as w = 13 and a
       trigger on word 104 lands 12 decimated samples late. At k = 0 every
       header after a gap is off by the gap. The update was also a 64-bit add
       in a one-cycle loop.
     - high
     - The low 48 bits of E are always the newest valid word's cycle, held
       through gaps. Only a 16-bit wrap count steps, when a step crosses the
       wrap, from a compare split in 24-bit halves. A trigger takes the epoch
       nearest that cycle.
     - ``ctdc_dec_in``, ``ctdc_dec_ts``
     - ``dec_gap_keeps_extended_time``, ``dec_gaps``, ``dec_wrap``
   * - D2
     - k = 3, words c = 0 to 11, then the time base steps back and words go on
       from 4. Words 8 to 11 and the second 4 to 7 are lost, the second 8 to 15
       leaves as w = 1, and the controller takes it as contiguous with w = 0
       although 8 cycles of samples are missing. Nothing is counted.
     - high
     - The packing unit keeps the last sent w. After an unsent interval, an
       interval whose w is that w + 1 is dropped and counted, so the
       controller always sees a jump.
     - ``ctdc_dec_pack``
     - ``dec_step_back_drops_follower``, ``dec_jumps``, ``dec_enable``
   * - D3
     - Peak detect, k = 5, PRE = 64, a trigger on an odd decimated sample. The
       record starts with the maximum of a pair without its minimum and ends
       with a lone minimum, so every stored pair reads (maximum, next minimum),
       in half of all records.
     - medium
     - In peak detect a trigger maps to its pair's first sample, with the phase
       taken within the pair. The controller refuses ENABLE in peak detect
       while PRE is odd.
     - ``ctdc_dec_ts``, ``ctdc_acq_regs``
     - ``dec_peak_trigger_on_pair_start``, ``acq_dec_regs``, ``sys_dec_peak``
   * - D4
     - Boxcar, k = 10, a 0 to 255 step at input sample 1024 x 100 + 512. The
       header names sample 100 with phase 0.5 while the stored samples 99 to
       101 read 0, 128 and 255, so the crossing is at 100.0. Every boxcar
       record is half a decimated sample early against its header.
     - medium
     - A boxcar sample stands for the middle of its D samples, so the
       conversion subtracts (D - 1)/2 input samples before the shift, in
       stages of at most 24 bits. The other modes pass the same stages, so
       the latency is one for every mode.
     - ``ctdc_dec_ts``
     - ``dec_boxcar_trigger_at_sample_middle``, ``sys_dec_boxcar``
   * - D5
     - Records taken at k = 3 are still queued when K is changed to 10, and
       both sets leave in one stream with nothing to say which D each uses.
       Their time units differ 128 times.
     - medium
     - The controller's DEC (mode and k) is a layout setting, set equal to the
       decimator's, and every header carries the DEC it was taken under. The
       specification states the absolute resolution of a converted
       timestamp, 2^(k - 24) T_ref.
     - ``ctdc_acq_regs``, ``ctdc_acq_read``
     - ``acq_dec_header``, ``acq_dec_regs``
