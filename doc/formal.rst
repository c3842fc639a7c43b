Crescent-TDC formal proofs
==========================

We prove the properties that simulation checks least well (ordering, exclusive
ownership, nothing lost or duplicated) with SymbiYosys, on six units and on the
trigger path from the macro pins to ``tp_o``. Each harness in ``formal/``
instantiates real RTL, drives its inputs freely within the contract of the
units, keeps a little state of its own and asserts the properties as immediate
assertions. Yosys reads the RTL with
``read_slang``, which defines ``SYNTHESIS``, so the units' own concurrent
assertions are left out of the proofs.

``make formal`` runs ``scripts/formal.sh``, which runs every ``.sby`` file in
``formal/`` and then the mutant equivalence checks in ``formal/eqy/`` into
``build/formal``. It prints one line per proof and a summary line, and it
fails on anything but PASS, a timeout included (300 s per proof).

Method
------

Every proof is unbounded, by k-induction in the smtbmc engine with yices. The
depth in the table is the induction length k, which is also the depth of the
base case from reset. The harnesses state their properties on the unit's
ports, except that the FIFO harness takes the records written from the unit's
write list and write count. Each harness adds induction support: assertions that tie its own state to the
unit's registers (for example the hit count of the probe bin to the two RAM
words and the three pipeline stages). These are proved like the properties,
and a unit change that breaks one fails the proof.

These techniques keep the state small:

* A probe value held for the whole trace stands for every value at once: one
  histogram bin, one lane payload of the sort.
* One FIFO record is picked in its write cycle and followed to the output.
* The table RAMs (``ctdc_ram_sp``, and ``ctdc_ram_2p`` of the stream FIFO) are
  black boxes in the trigger path and lookup order proofs, so their read data
  is free in every cycle. Gains and all calibration and window inputs are
  free as well.
* The lookup order proof runs two copies of one LUT channel with the same
  inputs, except that one looks up code k and the other k + 1 in the same
  cycle. Order between neighbouring codes gives order over all codes.
* In the lookup order proof the registered extrapolation product is cut and
  tied to its operands by two facts of an unsigned product that fits its 27
  bits: a distance of 0 gives 0, and one more distance adds exactly one step.
  ``ctdc_lut_product_zero`` and ``ctdc_lut_product_step`` prove these facts on
  the same expression modulo 2^27. That the 11 x 16 bit product never wraps 27
  bits is taken from the widths and not proved. Yices proves each fact in a
  second but does not finish the two in one query, nor the order proof with
  the multiply left in.

The sizes are small. ``ctdc_hist``, ``ctdc_cdf``, ``ctdc_arm`` and the LUT
channel have no size parameter and are proved at full size (2,048 bins, M from
16 to 22, a 64-cycle arm gap). ``ctdc_ingress`` and the trigger path run the
small build (NumCh = 2, NumEng = 1), so that two channels are seen to be
independent, ``ctdc_sort`` runs with 2 and 4 lanes, and ``ctdc_stream_fifo``
with NumCh = 1. The nominal fill proof runs ``ctdc_lut`` with one channel.

Results
-------

All fourteen proofs and both equivalence checks pass. One run of
``scripts/formal.sh`` took 124 s on the shared machine, with eqy on 2 cores.
The longest proofs were ``ctdc_lut_order`` (21 s), ``ctdc_stream_fifo``
(21 s), ``ctdc_hist`` (8 s) and ``ctdc_sort_4`` (7 s), every other proof took
at most 4 s, and the equivalence checks are timed below. Under a heavy load,
and before the black boxes of the equivalence checks, the set took 424 s. The
``ctdc_path`` proof also carries every assertion of the ingress harness, which
it instantiates.

============================================================ ================ ===================== ============ ============ ====== ========================================================
Property                                                     Unit             Harness (proof)       Engine       Depth        Result Simulation assertion
============================================================ ================ ===================== ============ ============ ====== ========================================================
Hits counted equal 2^M at done without sat                   ctdc_hist        ctdc_hist             smtbmc yices k = 4        PASS   ``TotalAtDone``, ``ScanTotalNormal``
Hits counted never exceed 2^M                                ctdc_hist        ctdc_hist             smtbmc yices k = 4        PASS   ``HitsBounded``
Scan readout of any bin equals its hits                      ctdc_hist        ctdc_hist             smtbmc yices k = 4        PASS   ``BinCount_A``
Table words nondecreasing along the scan                     ctdc_cdf         ctdc_cdf              smtbmc yices k = 6        PASS   ``TableMonotone``
Table words written in address order                         ctdc_cdf         ctdc_cdf              smtbmc yices k = 6        PASS   ``TableAddrOrder_A``
Nominal fill: addresses in order from 0, words nondecreasing ctdc_lut         ctdc_lut_fill         smtbmc yices k = 3        PASS   ``TableMonotone`` covers engine tables only
Nominal fill: L_lo = L[k_lo], L_hi = L[k_hi], k_lo <= k_hi   ctdc_lut         ctdc_lut_fill         smtbmc yices k = 3        PASS   none
Interval X of code k at most that of k + 1                   ctdc_lut_channel ctdc_lut_order        smtbmc yices k = 4        PASS   ``IntervalOrder_A``
Loaded-table check passes only if k_lo <= k_hi               ctdc_lut_check   ctdc_lut_check        smtbmc yices k = 3        PASS   ``CheckPassMeansValid_A``
... and words of the span nondecreasing                      ctdc_lut_check   ctdc_lut_check        smtbmc yices k = 3        PASS   ``CheckPassMeansValid_A``
... and L_lo <= L[k_lo] + w, L[k_hi] <= L_hi + w             ctdc_lut_check   ctdc_lut_check        smtbmc yices k = 3        PASS   ``CheckPassMeansValid_A``
Product of distance 0 is 0                                   expression       ctdc_lut_product_zero smtbmc yices comb.        PASS   none
Product of distance d + 1 is one step more                   expression       ctdc_lut_product_step smtbmc yices comb.        PASS   none
Accepted trigger released once, in S + 57                    ctdc_ingress     ctdc_ingress          smtbmc yices k = 4        PASS   ``ReleaseOnce_A``, ``ReleaseOnTime_A``, ``OneRelease_A``
Released request carries the trigger's code                  ctdc_ingress     ctdc_ingress          smtbmc yices k = 4        PASS   ``ReleaseData_A``
No release without an accepted trigger                       ctdc_ingress     ctdc_ingress          smtbmc yices k = 4        PASS   ``ReleaseOnce_A``, ``LookupAtRelease_A``
Age and pending errors exactly when refused                  ctdc_ingress     ctdc_ingress          smtbmc yices k = 4        PASS   ``OneOutcome_A``, ``PendRefused_A``
Tag steps by one                                             ctdc_ingress     ctdc_ingress          smtbmc yices k = 4        PASS   ``TagStep_A``
Accepted trigger on tp_o once, in S + 72, nothing else       ingress to merge ctdc_path             smtbmc yices k = 4        PASS   ``ReleaseOnce_A``, ``OutputOnce_A``, ``OutputChannel_A``
tp_o lane carries the trigger's flag and table version       ingress to merge ctdc_path             smtbmc yices k = 4        PASS   ``OutputPayload_A``
Output lanes packed from lane 0                              ctdc_sort        ctdc_sort_2, _4       smtbmc yices k = 3, 5     PASS   ``Packed_A``
Output lanes ordered by {frac, ch}                           ctdc_sort        ctdc_sort_2, _4       smtbmc yices k = 3, 5     PASS   ``Ordered_A``
Valid lane count kept                                        ctdc_sort        ctdc_sort_2, _4       smtbmc yices k = 3, 5     PASS   ``SizeKept_A``
Every lane payload kept                                      ctdc_sort        ctdc_sort_2, _4       smtbmc yices k = 3, 5     PASS   ``LaneKept_A``
Records leave in write order, each once                      ctdc_stream_fifo ctdc_stream_fifo      smtbmc yices k = 6        PASS   ``RecordOrder_A``
No overflow, no beat from an empty FIFO                      ctdc_stream_fifo ctdc_stream_fifo      smtbmc yices k = 6        PASS   ``NoOverflow_A``, ``NoUnderflow_A``
TVALID and TDATA held until TREADY                           ctdc_stream_fifo ctdc_stream_fifo      smtbmc yices k = 6        PASS   ``AxisHold_A``
Events dropped = logged in written gaps + pending            ctdc_merge       ctdc_merge_stream     smtbmc yices k = 3        PASS   ``DropsLogged_A``, ``DropsNotOverLogged_A``
Every gap marker counts at least one event                   ctdc_merge       ctdc_merge_stream     smtbmc yices k = 3        PASS   ``GapNotEmpty_A``, ``PendingNotEmpty_A``
tp_o group one base step on, in time order                   ctdc_merge       ctdc_merge_stream     smtbmc yices k = 3        PASS   ``GroupInBase_A``
Arms never high together                                     ctdc_arm         ctdc_arm              smtbmc yices k = 6        PASS   ``a_arms_exclusive``
Arms low until initialization ends                           ctdc_arm         ctdc_arm              smtbmc yices k = 6        PASS   ``a_low_before_init``
Trigger result lowers the trigger arm two cycles             ctdc_arm         ctdc_arm              smtbmc yices k = 6        PASS   ``a_result_lowers``
Trigger arm low until S + HOLDOFF                            ctdc_arm         ctdc_arm              smtbmc yices k = 6        PASS   ``HoldoffFromStop_A``, ``a_holdoff_kept``
Trigger arm rises after 64 cycles of cal_arm low             ctdc_arm         ctdc_arm              smtbmc yices k = 6        PASS   ``a_trig_after_cal_gap``
Trigger arm rise after a forced fall waits 64                ctdc_arm         ctdc_arm              smtbmc yices k = 6        PASS   ``a_forced_fall_gap``, ``TrigRiseGap_A``
Cal arm rise after 64 low or a result fall                   ctdc_arm         ctdc_arm              smtbmc yices k = 6        PASS   ``CalRiseGap_A``, ``a_forced_fall_cal_gap``
Cal arm only while collecting, with margin                   ctdc_arm         ctdc_arm              smtbmc yices k = 6        PASS   ``a_cal_only_collecting``, ``a_cal_margin``
============================================================ ================ ===================== ============ ============ ====== ========================================================

Every depth is the length k of a k-induction, which is also the depth of its
base case from reset, so each proof is unbounded. "comb." marks a
combinational check.

The simulation assertions ending in ``_A`` that are not in the units are
concurrent assertions in ``formal/ctdc_checks.sv``. That file binds one
checker into each unit, and one into ``ctdc_top`` for the trigger path, and is
compiled with the top-level testbench, so the assertions run in Verilator with
the regression. The holdoff reference model (``ctdc_holdoff_model``) is
defined there once and used both by the arm checker and by the arm proof, so
that the proof reads ``ctdc_checks.sv`` as well. The bindings are left out
when ``SYNTHESIS`` is defined. The stream FIFO checker reads the unit's write
list and write count, and the fill checker the fill address and word of
``ctdc_lut``, so they must follow a rename of those signals.

``OutputOnce_A`` counts the lanes of each channel on ``tp_o`` against the
releases 15 cycles earlier, and ``OutputPayload_A`` compares flag and version.
``IntervalOrder_A`` compares each lookup of a channel with the one before it of
the same table version. ``FillOrder_A`` and ``FillEdges_A`` check the nominal
fill, and ``CheckPassMeansValid_A`` recomputes the conditions from the words a
check of a loaded table reads.

With every checker bound we ran latency, extrapolate, load_good, load_bad,
swap_guard and reset on the small build, and all passed. With the trigger path
and lookup order checkers only, all_channels (both builds), latency (large),
arming and stream (small) passed as well. We did not plant faults to see these
new checkers fire in simulation.

Assumptions
-----------

Every assumption but two restricts inputs only and can be met in every state
by an idle input, so it cannot cut a trace short. The two exceptions are in the
merge stream proof, which bounds the cycles since the last base load and the
count of a pending gap marker. Both bounds are far beyond any real trace, but
they are stated on internal state and end longer traces.

================ =============================================================== ==============================================================
Unit             Assumption                                                      Reason
================ =============================================================== ==============================================================
all              Reset is low in the first cycle and high after it               Reset under traffic is covered by simulation
ctdc_hist        ``start_i`` only while ``idle_o``                               Scheduler contract, asserted as ``StartWhenIdle``
ctdc_hist        ``m_i`` from 16 to 22 at start                                  Register range, asserted as ``StartMInRange``
ctdc_cdf         Bins in order from 0, ``last`` on bin 2,047                     Histogram scan order, asserted as ``BinsInOrder``, ``LastIsTop``
ctdc_cdf         No bin in the cycle after a bin                                 Histogram scan pace, asserted as ``ScanGap``
ctdc_cdf         Bin counts of one scan add up to at most 2^22                   A histogram holds at most 2^MMax hits, asserted as ``CumNoWrap``
ctdc_cdf         ``m_i`` from 16 to 22 with bin 0                                Register range, asserted as ``MInRange``
ctdc_sort        Valid input lanes carry different channels                      Lane x carries channel x
ctdc_stream_fifo Group packed from lane 0, ``group_size_i`` its size             Sort output, asserted as ``GroupSize_A``
ctdc_stream_fifo ``mark_i`` only after the previous marker is written            A REBASE write is refused until then, asserted as ``OneRebasePending_A``
ctdc_stream_fifo ``mark_i`` with a rebase record and an empty group              The rebase cycle presents no event, asserted as ``MarkRecKind_A``
ctdc_merge       Valid input lanes never share a channel                         Lane x carries channel x
ctdc_merge       Fewer than 2^48 - 1 cycles since the last base load             On state, so it ends longer traces, to keep epoch time unwrapped
ctdc_merge       A pending gap marker counts fewer than 2^31 events              On state, so it ends longer traces, to keep counts unsaturated
ctdc_arm         ``holdoff_i`` at least 64                                       HOLDOFF register floor, asserted as ``a_holdoff_floor``
lut_order        No code k + 1 past 2,047                                        The pair needs two codes
lut_order        The two words read stand for one valid table (below)            The hypothesis of the lemma
lut_order        No SHADOW_LOADED                                                The check would read each copy's own free RAM
lut_order        Product cut and tied to its operands                            Proved in ``ctdc_lut_product_*``, see Method
lut_fill         No lookup, window, engine or swap input                         Held off by the block until initialization ends
lut_check        A start only while no check runs                                Sequencer contract, asserted as ``StartWhenIdle``
lut_check        Edges held while the check runs                                 Window refuses edge writes, asserted as ``EdgesHeld``
lut_check        The words read are the table                                    Window and engine keep off the shadow bank while the check runs
================ =============================================================== ==============================================================

The ingress harness needs no assumption beyond reset. Macro results, tags,
``init_done_i`` and counter loads are all free. The trigger path harness adds
none either. It ties ``init_done_i`` of the ingress to the fill of
``ctdc_lut`` and the counter load to ``ctdc_merge`` as the top level does,
and leaves the rebase requests, the stream ready and every calibration,
window, gain and monitor input free.

A valid table, as the lookup order proof assumes it, is one whose active edges
and words meet the conditions of the check of a loaded table in the
specification: k_lo <= k_hi, words nondecreasing from k_lo to k_hi,
L_lo <= L[k_lo] + w and L[k_hi] <= L_hi + w, with the sums taken without wrap.
In the cycle its words are read, the harness assumes them for the pair: both
words in order when both codes lie in the span, L_lo <= L[k + 1] + w when k + 1
is k_lo, and L[k] <= L_hi + w when k is k_hi.

Coverage of the invariants
--------------------------

* Histogram total. The hits counted in a collection equal 2^M when ``done_o``
  rises without ``sat_o``, and the readout of every bin equals the hits
  accepted for it. Together they give a scan total of 2^M.
* LUT order. For any table that meets the conditions above, the interval X of
  the lookup, with the extrapolation below and above the span and the clamps
  at 0 and 2^26 - 1, never decreases from one code to the next. The edges and
  the bank are taken with the address, so this holds for lookups on either
  side of a swap. The nominal table meets the conditions (``ctdc_lut_fill``),
  and so does every loaded table that passes the check, which reads exactly
  the words of the span (``ctdc_lut_check``, one probe code held for the
  trace, a cover run reaches a pass with the probe in the span). Engine tables
  have nondecreasing words (``ctdc_cdf``). Overflow lookups give X = 0 by
  design and are left out.
* One timestamp per accepted trigger. Each trigger the ingress accepts leaves
  on ``tp_o`` exactly once, in S + 72, in a lane of its own channel with its
  overflow flag and the table version of its release cycle, and no other lane
  is valid. This holds for any table contents, gains, swaps and rebases.
* Stream order. The sort orders each group and keeps its lanes, and the FIFO
  keeps the order of the records written to it. Through the whole merge, the
  offset subtraction gives every group one base, counted from the last base
  load, and every dropped event is counted in exactly one gap marker. The
  time order of the records written between rebase markers is left to
  simulation, where ``StreamOrdered_A`` checks it on the stream.

Not covered by proofs:

* Time order of the records written into the stream FIFO between rebase
  markers, through the whole merge. ``ctdc_merge_stream_check`` states it as
  ``StreamWriteOrder_A`` with its support assertions (``CheckOrder`` set), but
  its k-induction at k = 2 and 3 did not finish within 2 to 10 minutes with
  yices, bitwuzla or boolector, nor did abc pdr, so those assertions are
  unproved. The checker is not yet bound in the testbench. The proof
  covers the parts it rests on: every group on ``tp_o`` is in time order and
  exactly one base step after the one before it, counted from the last base
  load. ``StreamOrdered_A`` checks the output order in simulation.
* Gap accounting and group order are proved on the records written into the
  FIFO, not on AXI4-Stream beats. ``ctdc_stream_fifo`` proves that the
  records leave in write order, each once, and the two proofs are not joined.
* The merge proof assumes an epoch shorter than 2^48 - 1 cycles and gap
  markers of fewer than 2^31 events, so that neither the relative time nor a
  lost count wraps or saturates.
* The edge registers of an engine table (k_lo <= k_hi, L_lo = L[k_lo] and
  L_hi = L[k_hi] on a passing result), and that the RAM holds the words the
  scan wrote until the swap. Simulation compares engine tables and edges with
  the reference model.
* That the shadow RAM and edges keep a checked table unchanged until it is
  swapped in. The sequencer's refusals and the clearing of SHADOW_VALID on a
  window write are covered by the load and register tests.
* That the 27-bit extrapolation product never wraps, which follows from its
  11-bit and 16-bit operands.
* Calibration routing, the cycle counter, the drift gain arithmetic, the
  registers and the scheduler.

Equivalent mutants
------------------

Two rows of the mutant table survive their tests and are proved equivalent to
the RTL with eqy instead. ``scripts/formal.sh`` takes the row from
``dv/mutants/mutants.tsv``, applies the new text to a copy of the file, runs
the ``formal/eqy/<id>.eqy`` configuration on the small build and fails unless
eqy ends in PASS. If the row's line number is stale, the script uses the one
line that holds the old text and says so. Submodules that the mutant does not
touch (the divider and the gain multiply for M07, the interrupt and window
blocks of the register file for M25) are black boxes in both designs, so eqy
only checks that they see the same inputs. A deliberately different M07 (the
stored flag inverted) makes the same configuration fail.

=== =================== ========================================= ================ ====== =====
Row File                Mutant                                    Strategy         Result Time
=== =================== ========================================= ================ ====== =====
M07 rtl/ctdc_drift.sv   reset value of ``v_event_ok_q`` 1         sat, then sby    PASS   23 s
M25 rtl/ctdc_regs.sv    default of ``sel_active`` 1               sat              PASS   32 s
=== =================== ========================================= ================ ====== =====

* M25. ``sel_active`` and ``sel_ok`` are left unmatched, so the partition of
  ``lut_refused`` holds both, and the SAT check shows that the default of
  ``sel_active`` only matters when ``sel_ok`` already refuses the access.
* M07. The nets from ``v_event_q`` and ``v_event_ok_q`` to the accumulator's
  multiply input are left unmatched, so one partition holds both registers.
  Both designs start in their reset state (the two registers get their reset
  values as initial values), and the sby strategy (smtbmc yices, k-induction,
  depth 5) proves that ``v_ok_i`` is only used while ``v_valid_i`` is high,
  which never happens in the cycle after a reset.

We checked that the proofs can fail. Thirteen one-line faults, applied to
copies of the RTL (among them a dropped forward in the histogram, a
write-row select off by one bank in the FIFO, a reversed sort compare and a
63-cycle arm gap), each turned their proof into a failure. For the newer
proofs ten more did the same: a gain stage skipped and a lane tagged with
the wrong channel (``ctdc_path``), a below-span compare that includes k_lo,
the extrapolation sign swapped and the k_lo <= k_hi condition dropped
(``ctdc_lut_order``), a fill word forced to 0 at the top and an L_lo taken
one code late (``ctdc_lut_fill``), and in the check a reversed order compare,
a reversed upper-join compare and an address step of two (``ctdc_lut_check``). In the merge stream proof, the borrow of the
offset subtraction taking the wrong base fails ``GroupInBase_A`` (a 10-cycle
trace from reset), and a gap after a rebase grown from the count of the gap
before it fails ``DropsLogged_A`` in the induction step.
