Crescent-TDC formal proofs
==========================

We prove the properties that simulation checks least well (ordering, exclusive
ownership, nothing lost or duplicated) on six units with SymbiYosys. Each
harness in ``formal/`` instantiates one real RTL unit, drives its inputs
freely within the contract of that unit, keeps a little state of its own and
asserts the properties as immediate assertions. Yosys reads the RTL with
``read_slang``, which defines ``SYNTHESIS``, so the units' own concurrent
assertions are left out of the proofs.

``make formal`` runs ``scripts/formal.sh``, which runs every ``.sby`` file in
``formal/`` into ``build/formal``. It prints one line per proof and a summary
line, and it fails on anything but PASS, a timeout included.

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

Two techniques keep the state small:

* A probe value held for the whole trace stands for every value at once: one
  histogram bin, one lane payload of the sort.
* One FIFO record is picked in its write cycle and followed to the output.

The sizes are small. ``ctdc_hist``, ``ctdc_cdf`` and
``ctdc_arm`` have no size parameter and are proved at full size (2,048 bins,
M from 16 to 22, a 64-cycle arm gap). ``ctdc_ingress`` runs with NumCh = 2 and
NumEng = 1, so that two channels are seen to be independent, ``ctdc_sort`` with 2 and 4 lanes, and ``ctdc_stream_fifo`` with
NumCh = 1, which gives 64 records in two banks.

Results
-------

All seven proofs pass. The whole set runs in about 35 s on an unloaded machine.

================================================ ================ ======================= ====== ===== ================================================
Property                                         Unit             Harness (proof)         Engine Depth Simulation assertion
================================================ ================ ======================= ====== ===== ================================================
Hits counted equal 2^M at done without sat       ctdc_hist        ctdc_hist               smtbmc 4     ``TotalAtDone``, ``ScanTotalNormal``
Hits counted never exceed 2^M                    ctdc_hist        ctdc_hist               smtbmc 4     ``HitsBounded``
Scan readout of any bin equals its hits          ctdc_hist        ctdc_hist               smtbmc 4     ``BinCount_A``
Table words nondecreasing along the scan         ctdc_cdf         ctdc_cdf                smtbmc 6     ``TableMonotone``
Table words written in address order             ctdc_cdf         ctdc_cdf                smtbmc 6     ``TableAddrOrder_A``
Accepted trigger released once, in S + 57        ctdc_ingress     ctdc_ingress            smtbmc 4     ``ReleaseOnce_A``, ``ReleaseOnTime_A``, ``OneRelease_A``
Released request carries the trigger's code      ctdc_ingress     ctdc_ingress            smtbmc 4     ``ReleaseData_A``
No release without an accepted trigger           ctdc_ingress     ctdc_ingress            smtbmc 4     ``ReleaseOnce_A``, ``LookupAtRelease_A``
Age and pending errors exactly when refused      ctdc_ingress     ctdc_ingress            smtbmc 4     ``OneOutcome_A``, ``PendRefused_A``
Tag steps by one                                 ctdc_ingress     ctdc_ingress            smtbmc 4     ``TagStep_A``
Output lanes packed from lane 0                  ctdc_sort        ctdc_sort_2, _4         smtbmc 3, 5  ``Packed_A``
Output lanes ordered by {frac, ch}               ctdc_sort        ctdc_sort_2, _4         smtbmc 3, 5  ``Ordered_A``
Valid lane count kept                            ctdc_sort        ctdc_sort_2, _4         smtbmc 3, 5  ``SizeKept_A``
Every lane payload kept                          ctdc_sort        ctdc_sort_2, _4         smtbmc 3, 5  ``LaneKept_A``
Records leave in write order, each once          ctdc_stream_fifo ctdc_stream_fifo        smtbmc 6     ``RecordOrder_A``
No overflow, no beat from an empty FIFO          ctdc_stream_fifo ctdc_stream_fifo        smtbmc 6     ``NoOverflow_A``, ``NoUnderflow_A``
TVALID and TDATA held until TREADY               ctdc_stream_fifo ctdc_stream_fifo        smtbmc 6     ``AxisHold_A``
Arms never high together                         ctdc_arm         ctdc_arm                smtbmc 6     ``a_arms_exclusive``
Arms low until initialization ends               ctdc_arm         ctdc_arm                smtbmc 6     ``a_low_before_init``
Trigger result lowers the trigger arm two cycles ctdc_arm         ctdc_arm                smtbmc 6     ``a_result_lowers``
Trigger arm low until S + HOLDOFF                ctdc_arm         ctdc_arm                smtbmc 6     ``HoldoffFromStop_A``, ``a_holdoff_kept``
Trigger arm rises after 64 cycles of cal_arm low ctdc_arm         ctdc_arm                smtbmc 6     ``a_trig_after_cal_gap``
Trigger arm rise after a forced fall waits 64    ctdc_arm         ctdc_arm                smtbmc 6     ``a_forced_fall_gap``, ``TrigRiseGap_A``
Cal arm rise after 64 low or a result fall       ctdc_arm         ctdc_arm                smtbmc 6     ``CalRiseGap_A``, ``a_forced_fall_cal_gap``
Cal arm only while collecting, with margin       ctdc_arm         ctdc_arm                smtbmc 6     ``a_cal_only_collecting``, ``a_cal_margin``
================================================ ================ ======================= ====== ===== ================================================

The simulation assertions ending in ``_A`` that are not in the units
(``BinCount_A``, ``TableAddrOrder_A``, ``ReleaseOnce_A``, ``ReleaseData_A``,
``PendRefused_A``, ``LaneKept_A``, ``RecordOrder_A``, ``HoldoffFromStop_A``,
``TrigRiseGap_A`` and ``CalRiseGap_A``) are concurrent assertions in
``formal/ctdc_checks.sv``. That file binds one checker into each unit and is
compiled with the top-level testbench, so the assertions run in Verilator
with the regression. We ran six top-level tests (latency, arming, rebase,
stream, stream_rebase and cal_model) with the checkers bound, and all passed.
With the histogram forward removed, ``BinCount_A`` stopped cal_model at the
first scan. The stream FIFO checker reads the unit's write list and write
count, so it must follow a rename of those signals.

Assumptions
-----------

Every assumption restricts inputs only and can be met in every state by an
idle input, so none of them can cut a trace short.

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
ctdc_arm         ``holdoff_i`` at least 64                                       HOLDOFF register floor, asserted as ``a_holdoff_floor``
================ =============================================================== ==============================================================

The ingress harness needs no assumption beyond reset. Macro results, tags,
``init_done_i`` and counter loads are all free.

Coverage of the invariants
--------------------------

* Histogram total. The hits counted in a collection equal 2^M when ``done_o``
  rises without ``sat_o``, and the readout of every bin equals the hits
  accepted for it. Together they give a scan total of 2^M.
* LUT order. The words the scan writes never decrease from address 1 to
  2,047. The LUT banks, the edge registers and the swap are not proved.
* One timestamp per accepted trigger. Each trigger the ingress accepts is
  released to the lookup exactly once, in S + 57, with its own code, and
  nothing else is released. The fixed pipeline after the release is left to
  simulation.
* Stream order. The sort orders each group and keeps its lanes, and the FIFO
  keeps the order of the records written to it. The offset subtraction, the
  merge and the choice of gap and rebase markers are left to simulation,
  where ``StreamOrdered_A`` checks the time order of the stream.

Not covered by proofs: calibration routing, the cycle counter, the LUT and
drift units, the registers and the scheduler.

We checked that the proofs can fail. Thirteen one-line faults, applied to
copies of the RTL (among them a dropped forward in the histogram, a
write-row select off by one bank in the FIFO, a reversed sort compare and a
63-cycle arm gap), each turned their proof into a failure.
