Crescent-TDC formal proofs
==========================

We prove the properties that simulation checks least well (ordering, exclusive
ownership, nothing lost or duplicated) with SymbiYosys, on six units and on the
trigger path from the macro pins to ``tp_o``. Each harness in ``formal/``
instantiates real RTL, drives its inputs freely within the contract of the
units, keeps a little state of its own and states the properties as immediate
assertions. Yosys reads the RTL with ``read_slang``, which defines
``SYNTHESIS``, so the units' own concurrent assertions are left out of the
proofs. Nearly every property also has a concurrent assertion that runs in
Verilator with the regression, either in the unit or in a checker that
``formal/ctdc_checks.sv`` binds into it, and the table below names it. The ingress, trigger path and merge
stream and merge order proofs instantiate those same checkers, whose
``CTDC_CHECK`` macro gives an immediate assertion when ``SYNTHESIS`` is defined
and a concurrent one otherwise, so the proof and the simulation check one text.

``make formal`` runs ``scripts/formal.sh``, which runs every ``.sby`` file in
``formal/`` and then the mutant equivalence checks in ``formal/eqy/``, with
output in ``build/formal``. It prints one line per proof with its status and
time and a summary line, and it fails on anything but PASS. A file with tasks
gives one proof per task, named after the file and the task. A proof that runs
past 1,200 s (``FORMAL_TIMEOUT``) is reported as TIMEOUT and fails.

Method
------

Every proof uses ``mode prove`` with the smtbmc engine and yices, so it is a
k-induction and unbounded. The depth of a proof is the induction length k,
which is also the depth of the base case from reset. The two product proofs
have no state and are combinational checks at depth 1.

Most harnesses state their properties on the unit's ports. Three read internal
signals as well. The FIFO harness picks records from the unit's write list and
write count, the fill harness reads the fill address, the fill word and the
bank 0 edges of ``ctdc_lut``, and the merge stream checker reads the records
written into the stream FIFO, the pending gap markers and the rebase state of
``ctdc_merge``. Most harnesses add induction support, assertions that tie their
own state to the unit's registers (for example the hit count of the probe bin
to the two RAM words and the three pipeline stages). These are proved like the
properties, and a unit change that breaks one fails the proof.

These techniques keep the state small:

* A probe value held for the whole trace stands for every value at once (one
  histogram bin, one lane payload of the sort, one code of a checked table).
* One FIFO record is picked in its write cycle and followed to the output.
* ``ctdc_ram_sp`` is a black box in the trigger path, lookup order and fill
  proofs, and ``ctdc_ram_2p`` in the trigger path and merge stream proofs, so
  their read data is free in every cycle. The histogram and stream FIFO proofs
  keep the RAM models and read their contents.
* The lookup order proof runs two copies of one LUT channel with the same
  inputs, except that one looks up code k and the other k + 1 in the same
  cycle. Order between neighbouring codes gives order over all codes.
* In the lookup order proof the registered extrapolation product of both
  copies is cut and tied to its operands by two facts of an unsigned product
  that fits its 27 bits. A distance of 0 gives 0, and one more distance adds
  exactly one step. ``ctdc_lut_product_zero`` and ``ctdc_lut_product_step``
  prove these facts on the same expression modulo 2^27. That the 11 x 16 bit
  product never wraps 27 bits follows from the widths and is not proved. Yices
  does not finish the two facts in one query, nor the order proof with the
  multiply left in.

The stream order through the merge is proved in two parts. The merge stream
proof shows on the whole merge what the order rests on ahead of the FIFO. Every
group on ``tp_o`` lies in the cycle before the time base and is in time order,
the group size counts its valid lanes, the group is empty while the rebase
marker is offered, and the epoch start stays put between rebases. The merge
order proof (``ctdc_merge_order``) cuts ``tp_q``, ``group_size_q``, ``base_q``
and ``offset_q`` and assumes these facts of the free values, so the sort, the
pad and the time base arithmetic drop out of it. What is left is slow as one
induction query with yices. In one-off runs outside the make targets, on the
loaded machine, it took about 6 minutes at depth 1 and did not finish in 4
minutes at depth 3, so the proof is split by property into five tasks:

* With ``CTDC_CHECK_HELD`` defined, ``CTDC_CHECK`` also assumes each check as
  it held one cycle earlier (``Held_M``), and each task removes the assertions
  of the checks it does not prove.
* The ``order`` task also assumes the other checks in the same cycle. No other
  task assumes the order check in the same cycle.
* Take the first cycle in which a check fails, and among the failing checks
  one outside ``order`` if there is one. Every assumption of its task held up
  to that cycle, so its proof excludes the failure.
* The script fails unless it finds the 14 checks and 14 held assumptions and
  each task proves as many checks as it names.
* The held assumption is a register in the macro. ``chformal -delay`` only
  delays the enable of a check and leaves its condition in the same cycle, so
  it would make the tasks assume each other in a circle.

``ctdc_hist``, ``ctdc_cdf``, ``ctdc_arm``, ``ctdc_lut_check`` and the LUT
channel have no size parameter and are proved at full size (2,048 bins, M from
16 to 22, a 64-cycle arm gap). ``ctdc_ingress``, the trigger path and the
merge stream and merge order proofs run the small build (NumCh = 2, NumEng =
1), so that two channels are seen to be independent. The merge proofs keep the
full 72-bit times and 48-bit counts, because the widths are constants of the
package and not parameters. ``ctdc_sort`` runs with 2 and 4 lanes,
``ctdc_stream_fifo`` with NumCh = 1 (two banks of 64 records), and the fill
proof runs ``ctdc_lut`` with one channel.

Proofs
------

========================== ================================================== ===== ==================================================
Proof                      Properties                                         Depth Simulation assertions
========================== ================================================== ===== ==================================================
``ctdc_hist``              hits counted equal 2^M at done without sat         4     ``TotalAtDone_A``, ``ScanTotalNormal_A``
\                          hits counted since start never exceed 2^M          4     ``HitsBounded_A``
\                          scan readout of any bin equals its accepted hits   4     ``BinCount_A``
``ctdc_cdf``               table words nondecreasing along the scan           6     ``TableMonotone_A``
\                          table words written in address order               6     ``TableAddrOrder_A``
``ctdc_lut_fill``          fill addresses in order from 0 to 2,047, words     3     ``FillOrder_A``
                           nondecreasing
\                          L_lo = L[k_lo], L_hi = L[k_hi], k_lo <= k_hi       3     ``FillEdges_A`` (edge words only)
``ctdc_lut_order``         X of code k at most X of code k + 1, both copies   4     ``IntervalOrder_A``
                           valid together
``ctdc_lut_check``         a pass only with k_lo <= k_hi and the edge words   3     ``CheckPassMeansValid_A``
                           and probe word read
\                          ... and the probe word at least the word before it 3     ``CheckPassMeansValid_A``
\                          ... and L_lo <= L[k_lo] + w, L[k_hi] <= L_hi + w   3     ``CheckPassMeansValid_A``
``ctdc_lut_product_zero``  product of distance 0 is 0                         1     none
``ctdc_lut_product_step``  product of distance d + 1 is one step more         1     none
``ctdc_ingress``           accepted trigger released once, in S + 57, and no  4     ``ReleaseOnce_A``, ``ReleaseOnTime_A``,
                           release without one                                      ``OneRelease_A``, ``LookupAtRelease_A``
\                          released request carries the trigger's code and    4     ``ReleaseData_A``
                           flag
\                          age error exactly for a trigger result out of the  4     ``AgeRefused_A``, ``OneOutcome_A``
                           age window
\                          pending error exactly for a result that meets a    4     ``PendRefused_A``
                           waiting one
\                          ``trig_seen_o`` exactly on a trigger result        4     ``SeenIsTrigger_A``
\                          tag steps by one                                   4     ``TagStep_A``
``ctdc_path``              accepted trigger on ``tp_o`` once, in S + 72, no   4     ``OutputOnce_A``, ``OutputChannel_A``
                           other lane valid
\                          ``tp_o`` lane carries the trigger's flag and the   4     ``OutputPayload_A``
                           table version of its release
``ctdc_sort_2``, ``_4``    output lanes packed from lane 0                    3, 5  ``Packed_A``
\                          output lanes ordered by {frac, ch}                 3, 5  ``Ordered_A``
\                          valid lane count kept                              3, 5  ``SizeKept_A``
\                          every lane payload kept                            3, 5  ``LaneKept_A``
``ctdc_stream_fifo``       records leave in write order, each once            6     ``RecordOrder_A``
\                          no overflow, room count equals records held        6     ``NoOverflow_A``, ``HeldAgree_A``
\                          no beat from an empty FIFO                         6     ``NoEmptyBeat_A``
\                          TVALID and TDATA held until TREADY, TLAST with     6     ``AxisHold_A``
                           every beat
\                          no bubble while the banks hold records             6     ``Streaming_A``
\                          room compare equals free-count compare             6     ``RoomCapIdle_A``
``ctdc_merge_stream``      events dropped = logged in written gaps + pending  3     ``DropsLogged_A``, ``DropsNotOverLogged_A``
\                          every gap marker counts at least one event         3     ``GapNotEmpty_A``, ``PendingNotEmpty_A``
\                          ``tp_o`` group one base step on, in time order     3     ``GroupInBase_A``
\                          epoch start held between rebases                   3     ``EpochStartHeld_A``
``ctdc_merge_order``       records written between rebase markers in time     1     ``StreamWriteOrder_A``
                           order (task ``order``)
\                          last record written at least two cycles before     1     ``LastBeforeBase_A``
                           the time base (task ``last``)
\                          pending gap before the rebase at least two cycles  1     ``PreBeforeBase_A``, ``PreAfterLast_A``
                           back and not before the last record (task ``pre``)
\                          pending gap after the rebase at least two cycles   1     ``PostBeforeBase_A``
                           back (task ``post``)
\                          gap accounting and marker slots as in the merge    1     as ``ctdc_merge_stream``
                           stream proof (task ``markers``)
``ctdc_arm``               arms never high together                           6     ``ArmsExclusive_A``
\                          arms low until initialization ends                 6     ``LowBeforeInit_A``
\                          trigger result lowers the trigger arm for two      6     ``ResultLowers_A``
                           cycles
\                          trigger arm low until S + HOLDOFF                  6     ``HoldoffFromStop_A``, ``HoldoffKept_A``
\                          trigger arm rises only after 64 cycles of          6     ``TrigAfterCalGap_A``
                           ``cal_arm_o`` low
\                          trigger arm rise after a forced fall waits 64      6     ``ForcedFallGap_A``, ``TrigRiseGap_A``
\                          cal arm rise after 64 low or a result fall         6     ``CalRiseGap_A``, ``ForcedFallCalGap_A``
\                          cal arm only while collecting, with margin         6     ``CalOnlyCollecting_A``, ``CalMargin_A``
========================== ================================================== ===== ==================================================


The ``ctdc_path`` proof instantiates the ingress harness, so it also carries
every assertion of the ingress proof. The merge stream proof also proves the
support assertions of its checker (``EpochWithMarker_A``,
``RebasePendingWait_A``, ``MarkSlotEmpty_A``, ``PostWithRebase_A``) and the
group size count (``GroupSizeCount_A``). The merge order proof takes
``GroupInBase_A``, ``MarkSlotEmpty_A``, ``EpochStartHeld_A`` and
``GroupSizeCount_A`` as given, as ``GroupInBase_M``, ``MarkSlotEmpty_M``,
``EpochStartHeld_M`` and ``GroupSizeCount_M``.

Simulation checkers
-------------------

The simulation assertions ending in ``_A`` that are not in the units come from
the checkers below. ``formal/ctdc_checks.sv`` defines them and binds each one
into its unit (the trigger path checker into ``ctdc_top``). The file is in the
top-level testbench's file list, so the checkers run in every top-level run of
``make test``. The bindings are left out when ``SYNTHESIS`` is defined, and the
unit testbenches do not include the file. A checker marked shared is the one
its proof instantiates. The others have a twin in their harness that states
the same property as an immediate assertion.

=========================== ==================== ============================================== ========================
Checker                     Bound into           Assertions                                     Proof
=========================== ==================== ============================================== ========================
``ctdc_path_checks``        ``ctdc_top``         ``OutputOnce_A``, ``OutputChannel_A``,         ``ctdc_path`` (shared)
                                                 ``OutputPayload_A``
``ctdc_ingress_checks``     ``ctdc_ingress``     ``ReleaseOnce_A``, ``ReleaseData_A``,          ``ctdc_ingress``,
                                                 ``AgeRefused_A``, ``PendRefused_A``,           ``ctdc_path`` (shared)
                                                 ``SeenIsTrigger_A``
``ctdc_merge_stream_check`` ``ctdc_merge``       ``DropsLogged_A``, ``DropsNotOverLogged_A``,   ``ctdc_merge_stream``,
                                                 ``GapNotEmpty_A``, ``PendingNotEmpty_A``,      ``ctdc_merge_order``
                                                 ``GroupInBase_A``, ``EpochStartHeld_A`` and    (shared)
                                                 support, ``StreamWriteOrder_A`` and its
                                                 support
``ctdc_lut_order_checks``   ``ctdc_lut_channel`` ``IntervalOrder_A``                            ``ctdc_lut_order``
``ctdc_lut_fill_checks``    ``ctdc_lut``         ``FillOrder_A``, ``FillEdges_A``               ``ctdc_lut_fill``
``ctdc_lut_check_checks``   ``ctdc_lut_check``   ``CheckPassMeansValid_A``                      ``ctdc_lut_check``
``ctdc_arm_checks``         ``ctdc_arm``         ``HoldoffFromStop_A``, ``CalRiseGap_A``,       ``ctdc_arm``
                                                 ``TrigRiseGap_A``
``ctdc_sort_checks``        ``ctdc_sort``        ``LaneKept_A``                                 ``ctdc_sort_2``, ``_4``
``ctdc_stream_fifo_checks`` ``ctdc_stream_fifo`` ``RecordOrder_A``                              ``ctdc_stream_fifo``
``ctdc_hist_checks``        ``ctdc_hist``        ``BinCount_A``                                 ``ctdc_hist``
``ctdc_cdf_checks``         ``ctdc_cdf``         ``TableAddrOrder_A``                           ``ctdc_cdf``
=========================== ==================== ============================================== ========================

Two models in ``ctdc_checks.sv`` serve both sides. The holdoff reference
(``ctdc_holdoff_model``) is used by the arm checker and by the arm proof, and
the lane expectation (``ctdc_lane_expect``) by the trigger path checker and by
the induction support of the trigger path proof, which applies it to every sort
level and pad stage. The arm, ingress, trigger path and merge stream proofs
read ``ctdc_checks.sv`` for these models and the shared checkers.

Some checkers read internal signals, so they must follow a rename of them. The
stream FIFO checker reads the unit's write list and write count, the fill
checker the fill address and word of ``ctdc_lut``, and the merge stream checker
the rebase state, time base and offset of ``ctdc_merge`` and the write list,
write count and pending markers of its stream FIFO.

``OutputOnce_A`` counts the lanes of each channel on ``tp_o`` against the
releases 15 cycles earlier, and ``OutputPayload_A`` compares flag and version.
``IntervalOrder_A`` compares each lookup of a channel with the one before it of
the same table version. ``CheckPassMeansValid_A`` recomputes the conditions
from the words a check of a loaded table reads. In simulation the merge stream
checker is bound with ``CheckOrder`` set, so ``StreamWriteOrder_A`` and its
support assertions run in every top-level run. The merge stream proof clears
``CheckOrder``. The merge order proof sets it together with ``GroupGiven``,
which turns the group, marker slot and epoch start checks into assumptions.

Assumptions
-----------

Every assumption but those of the merge proofs named here restricts inputs
only and can be met in every state by an idle input, so it cannot cut a trace
short. The merge stream and merge order proofs bound the cycles since the last
base load and the count of a pending gap marker. Both bounds are far beyond any real
trace, but they are stated on internal state and end longer traces. The given
facts of the merge order proof restrict the cut signals, and an empty group
with a suitable time base meets them in every state. A held assumption can
only end a trace in the cycle after a check failed.

================ =============================================================== ==============================================================
Proof            Assumption                                                      Reason
================ =============================================================== ==============================================================
all but product  Reset is low in the first cycle and high after it               Reset under traffic is tested by ``reset`` and ``reset_ports``
ctdc_hist        ``start_i`` only while ``idle_o``                               Scheduler contract, asserted as ``StartWhenIdle_A``
ctdc_hist        ``m_i`` from 16 to 22 at start                                  Register range, asserted as ``StartMInRange_A``
ctdc_cdf         Bins in order from 0, ``last`` on bin 2,047                     Histogram scan order, asserted as ``BinsInOrder_A``, ``LastIsTop_A``
ctdc_cdf         No bin in the cycle after a bin                                 Histogram scan pace, asserted as ``ScanGap_A``
ctdc_cdf         Bin counts of one scan add up to at most 2^22                   A histogram holds at most 2^MMax hits, asserted as ``CumNoWrap_A``
ctdc_cdf         ``m_i`` from 16 to 22 with bin 0                                Register range, asserted as ``MInRange_A``
ctdc_sort        Valid input lanes carry different channels                      Lane x carries channel x
ctdc_stream_fifo Group packed from lane 0, ``group_size_i`` its size             Sort output, asserted as ``GroupSize_A``
ctdc_stream_fifo ``mark_i`` only after the previous marker is written            A REBASE write is refused until then, asserted as ``OneRebasePending_A``
ctdc_stream_fifo ``mark_i`` with a rebase record and an empty group              The rebase cycle presents no event, asserted as ``MarkRecKind_A``
ctdc_merge       Valid input lanes never share a channel                         Lane x carries channel x
ctdc_merge       Fewer than 2^48 - 1 cycles since the last base load             On state, to keep epoch time unwrapped
ctdc_merge       A pending gap marker counts fewer than 2^31 events              On state, to keep counts unsaturated
merge_order      The same contract as ``ctdc_merge``                             As for ``ctdc_merge``
merge_order      ``GroupInBase_M``, ``MarkSlotEmpty_M``, ``EpochStartHeld_M``,   Proved in ``ctdc_merge_stream``, on the cut ``tp_q``,
                 ``GroupSizeCount_M``                                            ``group_size_q``, ``base_q`` and ``offset_q``
merge_order      Every check held one cycle earlier (``Held_M``), and in the     Split by property, see Method
                 ``order`` task the other checks in the same cycle
ctdc_arm         ``holdoff_i`` at least 64                                       HOLDOFF register floor, asserted as ``HoldoffFloor_A``
lut_order        No code k + 1 past 2,047                                        The pair needs two codes
lut_order        The two words read stand for one valid table (below)            The hypothesis of the lemma
lut_order        No SHADOW_LOADED                                                The check would read each copy's own free RAM
lut_order        Product cut and tied to its operands                            Proved in ``ctdc_lut_product_*``, see Method
lut_fill         No lookup, window, engine or swap input                         Held off by the block until initialization ends
lut_check        A start only while no check runs                                Sequencer contract, asserted as ``StartWhenIdle_A``
lut_check        Edges held while the check runs                                 Window refuses edge writes, asserted as ``EdgesHeld_A``
lut_check        The words read are the table                                    Window and engine keep off the shadow bank while the check runs
================ =============================================================== ==============================================================

The ingress harness needs no assumption beyond reset. Macro results, tags,
``init_done_i`` and counter loads are all free. The trigger path harness adds
none either. It ties ``init_done_i`` of the ingress to the fill of
``ctdc_lut`` and the counter load to ``ctdc_merge`` as the top level does,
and leaves the rebase requests, the stream ready and every calibration,
window, gain and monitor input free.

A valid table, as the lookup order proof assumes it, is one whose active edges
and words meet the conditions of Crescent-TDC interface, Check of a loaded
table: k_lo <= k_hi, words nondecreasing from k_lo to k_hi, L_lo <= L[k_lo] + w
and L[k_hi] <= L_hi + w, with the sums taken without wrap. In the cycle its
words are read, the harness assumes them for the pair. Both words are in order
when both codes lie in the span, L_lo <= L[k + 1] + w when k + 1 is k_lo, and
L[k] <= L_hi + w when k is k_hi.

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
  trace). Engine tables have nondecreasing words (``ctdc_cdf``). Overflow
  lookups give X = 0 by design and are left out.
* One timestamp per accepted trigger. Each trigger the ingress accepts leaves
  on ``tp_o`` exactly once, in S + 72, in a lane of its own channel with its
  overflow flag and the table version of its release cycle, and no other lane
  is valid. This holds for any table contents, gains, swaps and rebases.
* Stream order. The sort orders each group and keeps its lanes, and the FIFO
  keeps the order of the records written to it. Through the whole merge, the
  offset subtraction gives every group one base, counted from the last base
  load, and every dropped event is counted in exactly one gap marker. The
  event and gap records written into the FIFO between rebase markers are in
  time order, measured from the start of their epoch (``ctdc_merge_order``).

Not covered by proofs:

* Stream order at more than two channels. The merge stream and merge order
  proofs run at NumCh = 2. In simulation ``StreamWriteOrder_A`` runs with the
  bound checker at both sizes, and ``StreamOrdered_A`` checks the order of the
  stream output.
* Gap accounting and time order are proved on the records written into the
  FIFO, not on AXI4-Stream beats. ``ctdc_stream_fifo`` proves that the
  records leave in write order, each once, and the two proofs are not joined.
* The merge proofs assume an epoch shorter than 2^48 - 1 cycles and gap
  markers of fewer than 2^31 events, so that neither the relative time nor a
  lost count wraps or saturates.
* The edge registers of an engine table (k_lo <= k_hi, L_lo = L[k_lo] and
  L_hi = L[k_hi] on a passing result), and that the RAM holds the words the
  scan wrote until the swap. Simulation compares engine tables and edges with
  the reference model.
* That the shadow RAM and edges keep a checked table unchanged until it is
  swapped in. In simulation ``load_meet`` checks that window accesses to the
  shadow bank of a checking channel, SHADOW_LOADED and SWAP are refused and
  that the bank reads back as loaded after the check, and ``swap_guard`` and
  ``regs`` check that a write through the window clears SHADOW_VALID.
* That the 27-bit extrapolation product never wraps, which follows from its
  11-bit and 16-bit operands.
* Calibration routing, the cycle counter, the drift gain arithmetic, the
  registers and the scheduler.
* That each proof can fail. ``make formal`` plants no faults in the proofs, and
  no planted-fault run of the proofs or of the bound checkers is part of the
  flow. When the merge order proof was set up, four faults planted by hand in
  copies of ``ctdc_stream_fifo`` and ``ctdc_merge`` each failed at least one
  of its tasks (lanes written in reverse, a gap marker kept after it was
  written, the gap after a rebase moved up with the old time, the marker
  offered a cycle early).

Equivalent mutants
------------------

Two rows of the mutant table survive their tests and are proved equivalent to
the RTL with eqy instead. ``scripts/formal.sh`` takes the row from
``dv/mutants/mutants.tsv``, applies the new text to a copy of the file, runs
the ``formal/eqy/<id>.eqy`` configuration on the small build with two jobs and
fails unless eqy ends in PASS. If the row's line number is stale, the script
uses the one line that holds the old text and says so, and it fails when no
line or several lines hold it. Submodules that the mutant does not touch (the
divider and the gain multiply for M07, the interrupt and window blocks of the
register file for M25) are black boxes in both designs, so eqy only checks
that they see the same inputs. The ``sat`` strategy is a temporal induction in
Yosys up to 5 steps, and the ``sby`` strategy a k-induction with smtbmc and
yices at depth 5.

=== =================== ========================================= ================
Row File                Mutant                                    Strategies
=== =================== ========================================= ================
M07 rtl/ctdc_drift.sv   reset value of ``v_event_ok_q`` 1         sat, then sby
M25 rtl/ctdc_regs.sv    default of ``sel_active`` 1               sat
=== =================== ========================================= ================

* M25. ``sel_active`` and ``sel_ok`` are left unmatched, so the partition of
  ``lut_refused`` holds both, and the SAT check shows that the default of
  ``sel_active`` only matters when ``sel_ok`` already refuses the access.
* M07. The nets from ``v_event_q`` and ``v_event_ok_q`` to the accumulator's
  multiply input are left unmatched, so one partition holds both registers.
  Both designs start in their reset state (the two registers get their reset
  values as initial values), and the sby strategy proves that ``v_ok_i`` is
  only used while ``v_valid_i`` is high, which never happens in the cycle
  after a reset.

The trigger engine's M41 (reset value of the negative runt flag in
``ctdc_trig_width``) is proved equivalent by a SymbiYosys miter rather than by
eqy, because eqy could not split the duplicated 32-lane width datapath.
``formal/ctdc_trig_m41.sby`` builds the mutant copy of the file at run time
from the row of the mutant table, renames its module and runs both copies on
the same inputs. The proof assumes two facts of the front, that the first
valid word after reset is a restart and that invalid words carry no crossing,
and ``ctdc_trig_m41_front`` proves both on ``ctdc_trig_front``. Its induction
support is that every register pair is equal, and the flag pair from the
first restart on. Without the restart assumption a bounded run finds a
difference in step 4, and a cover run reaches a runt flag in step 4 with the
assumptions in place.

The acquisition controller's M64 (reset value of the DONE edge register in
``ctdc_acq_regs_stat``) and M60 (reset value of the read bank register in
``ctdc_acq_mem``) are also proved by SymbiYosys miters, on the small build.
We tried eqy first. With the trigger, delay, writer, memory and readout units
as black boxes, it split the rest of the controller into about 1,400
partitions, and two problems stopped it:

* The ``sat`` strategy passed the partition of the mutated ``done_q``,
  although the two designs drive different values on it while reset is
  asserted. Run by hand, the same Yosys ``sat`` call finds the difference as
  soon as ``-set-init-undef`` or ``-set-def-formal`` is left out, so we use no
  ``sat`` result for these rows.
* With the ``sby`` strategy alone, the ring's done flag is a cut point at the
  black boxes' inputs, so the partition of the edge register sees it as a free
  input and fails. In these trials, which were run outside the make targets,
  every partition also took 2 to 4 s.

Both miters build the mutant copy from the mutant table at run time, as the
M41 proof does, start in reset and let reset come again at any later step.

=== ========================== ========================================= ===== ========
Row File                       Mutant                                    Depth Engine
=== ========================== ========================================= ===== ========
M64 ``ctdc_acq_m64.sby``       reset value of ``done_q`` 1               2     yices
M60 ``ctdc_acq_m60.sby``       reset value of ``rd_bank_q`` 1            2     bitwuzla
=== ========================== ========================================= ===== ========

* M64. ``ctdc_acq_seg`` is instantiated once, and the status block and its
  copy take the ring's done and full flags as in ``ctdc_acq_top``, with every
  other input free and shared. Every output of the two blocks must agree (the
  interrupt status, ``irq_o``, CFG_ERR and the ten counters). The induction
  support is that the registered free event and the FULL edge registers
  agree, and that the DONE edge registers agree or the ring's done flag is 0.
  With ``done_i`` taken from a free input instead, the base case fails at
  depth 4.
* M60. The memory unit and the readout are instantiated twice, with the
  mutant copy of the memory in the second pair. After ``flatten`` the RAM
  wrappers are deleted, and both copies read the same arbitrary data from
  every bank and from the header RAM in every cycle, which covers any RAM
  contents. The two readouts' beat registers without reset (``prev_q`` and
  ``fifo_q``) are assumed equal in the first step only. Every output of the
  readout and the grant and header read of the memory must agree. The
  induction support is that every readout register agrees, that ``rd_ch_q``
  agrees and stays below NumCh (a bank outside the build reads X), and that
  ``rd_bank_q`` agrees whenever the RAM stage holds a granted read. In a trial
  outside the make targets, yices had not finished the induction step after 5
  minutes, so this proof uses bitwuzla. An added assertion that the memory
  units' own read data agree fails in the base case.

Both miters back the controller's two waivers, M60 and M64. The mutant runner
refuses a waiver of the controller that names no proof file in ``formal/``.

Results
-------

We ran ``make formal`` once after the merge order proof was added, on the
shared and loaded machine. All 19 proofs and both equivalence checks passed in
188 s, as printed below.

============================== ====== =====
Proof or check                 Status Time
============================== ====== =====
``ctdc_arm``                   PASS   1 s
``ctdc_cdf``                   PASS   2 s
``ctdc_hist``                  PASS   9 s
``ctdc_ingress``               PASS   2 s
``ctdc_lut_check``             PASS   2 s
``ctdc_lut_fill``              PASS   1 s
``ctdc_lut_order``             PASS   18 s
``ctdc_lut_product_step``      PASS   1 s
``ctdc_lut_product_zero``      PASS   1 s
``ctdc_merge_order_order``     PASS   8 s
``ctdc_merge_order_last``      PASS   5 s
``ctdc_merge_order_pre``       PASS   9 s
``ctdc_merge_order_post``      PASS   2 s
``ctdc_merge_order_markers``   PASS   3 s
``ctdc_merge_stream``          PASS   19 s
``ctdc_path``                  PASS   5 s
``ctdc_sort_2``                PASS   1 s
``ctdc_sort_4``                PASS   7 s
``ctdc_stream_fifo``           PASS   20 s
eqy M07                        PASS   30 s
eqy M25                        PASS   37 s
============================== ====== =====

Trigger engine
--------------

We prove the main properties of the digital trigger engine on its units, each
with a harness in ``formal/`` that instantiates the real RTL, keeps a small
model of its own and states the properties as immediate assertions. Every proof is a
k-induction with smtbmc, yices for the first five and bitwuzla for the serial
and M41 proofs, run by ``scripts/formal.sh`` like the proofs
above. The harnesses read ``rtl/ctdc_trig_pkg.sv`` for widths, stage numbers
and the reset values of the register map, and nothing else of the design.

============================== ============================================================ ===== ======================
Proof                          Properties                                                   Depth Size
============================== ============================================================ ===== ======================
``ctdc_trig_prefix``           every output lane equals the lane-by-lane loop, for every    1     32 lanes, 1-bit value
                               decision, value and carry
``ctdc_trig_front``            states, rises and falls of levels A, B and C equal the       2     32 lanes, NumCh = 2
                               sequential hysteresis comparator, for every word, level
                               setting and carried state, with the restart rule
\                              the source word is the one the active set selects            2     32 lanes, NumCh = 2
``ctdc_trig_accept``           two triggers at least max(HOLDOFF, 64) samples apart,        3     full widths
                               counted as 32 x words + lane difference, unless a marked
                               word or ENABLE low came between
\                              a real winner sits on the earliest unblocked flag of the     3     full widths
                               mode in its word
\                              a forced winner sits on lane 0 of a valid word that no       3     full widths
                               lane of which is blocked and that has no flag
\                              no second single-mode trigger without ARM, ENABLE rising or  3     full widths
                               an APPLY that arms
``ctdc_trig_latency``          a winner only for a valid word, carrying the cycle of that   3     NumCh = 2, free
                               word's input cycle, 6 cycles later                                 qualifier flags
\                              exactly one record per winner, 8 cycles after it, and no     3     NumCh = 2
                               record without one
\                              the record holds the word of input cycle w in cycle w + 14,  3     NumCh = 2
                               with the winner's seq, mode and forced flag, a forced ts of
                               cycle x 2^24 and a real ts whose cycle part is the word's
                               cycle or one less
``ctdc_trig_serial_count``     the unit's clock flags follow the front and the settings,    1     32 lanes, 64-bit
                               and its prefix counts equal a count that adds one lane at a        pattern
                               time, with at most 16 crossings a word
``ctdc_trig_serial_compact``   the slot register holds the clock crossings in lane order    1     32 lanes
                               (bits, lanes and count), with the prefix count cut and
                               assumed
``ctdc_trig_serial_history``   with free slots (at most 16), the history, bit count, slot   1     64-bit pattern
                               matches and lane flags equal a sequential 64-bit shift
``ctdc_trig_m41_front``        the first valid word after reset is a restart, and invalid   1     NumCh = 2
                               words carry no crossing
``ctdc_trig_m41_miter``        ``ctdc_trig_width`` and its M41 copy give the same outputs   1     full widths
                               under the two front facts
``ctdc_trig_ts``               a winner's sample interval lies above the one before it,     3     full widths
                               unless a marked word was judged between them
\                              a real record's ts lies in [c x 2^24 + (i - 1) x 2^19,       3     full widths
                               c x 2^24 + i x 2^19] of its winner, a forced one is
                               c x 2^24
\                              a record's ts is greater than the previous record's,         3     full widths
                               unless a marked word was judged between their winners
============================== ============================================================ ===== ======================

Each serial proof was also run outside the make targets against planted
faults in copies of the unit (a wrong start lane in the scatter, a prefix
count off by one at lane 29, a history window off by one, a wrong lane in the
lane map, the clock slopes swapped, and mutants M43 and M44), and each fault
failed the proof that covers it.

The serial proof is split in three at the unit's own registers. In one-off
runs outside the make targets, the compaction proved in one piece had not
finished after 4.5 minutes with bitwuzla, and the history part was much
faster with bitwuzla than with yices. The checks of all three parts also run
in simulation from ``formal/ctdc_trig_serial_checks.sv``, which is bound into
``ctdc_trig_serial`` in the serial unit testbench and the engine testbench.

The front proof works on the input register. It keeps its own copy of the
input register, the restart rule and the settings copy, and checks that the
unit selects the same words and levels. Its decisions apply the level rule (set
at or above T, clear below T - H) to the unit's selected words and levels, so
the two compare the same signals. The decisions are registered and the
sequential loop runs over them one cycle later, carrying its own lane 31 from
word to word, and its result is compared with ``front_o`` in cycle 2. With
decisions formed from its own selection, the same proof took 270 s in a
one-off run outside the make targets, almost all of it in the comparators.
The prefix proof covers the scan by itself at the full 32 lanes.

The accept proof watches the winner output. It delays the front's flags, marks
and valid bits by its own three stages, keeps its own copy of the mode, slope,
arming and HOLDOFF, and keeps the position of the last winner (words since its
word, its lane and its holdoff). From these it forms the blocked lanes and the
flags of the mode for every judged word and compares them with the next winner.
Its support ties the holdoff countdown of the unit to that position
(``remain`` = lane + holdoff - 32 x words while the countdown runs), the single
flag to the disarmed state and both settings copies to each other. HOLDOFF and
AUTO_TIMEOUT are free at their full 32 bits.

The latency proof runs ``ctdc_trig_front``, ``ctdc_trig_accept`` and
``ctdc_trig_interp`` together, with the width and serial flags as free inputs,
so it holds whatever flags the qualifiers raise. Their own timing is asserted
in simulation (``Latency_A`` of both). The support follows the valid bit and
cycle of every word through the front, the accept delay line and the eight
interpolation stages.

The timestamp proof runs ``ctdc_trig_accept`` and ``ctdc_trig_interp`` with a
free front output. The cycle steps by one every cycle, stays at 16 or above
and never reaches 2^48 - 1, so neither the cycle nor a lane 0 borrow wraps and
timestamps are compared as plain 72-bit unsigned numbers. The harness follows
every winner through the eight stages with its sample interval and its n and d,
and asserts the reciprocal, the bound of the phase product on the two partial
products, and the partial timestamp of stages 5 to 7 as induction support. The
phase bound is proved there, not assumed. Records are compared with the one
before them in leaving order. A marked word judged between two winners starts
a new sequence, because the holdoff ends there and the word after a trigger
can then take the next one, whose interval can touch the previous one.

Assumptions
~~~~~~~~~~~

========================== ================================================================ ==================================================
Proof                      Assumption                                                       Reason
========================== ================================================================ ==================================================
all but prefix             Reset is low in the first cycle and high after it                Reset under traffic is tested by
                                                                                            ``trig_reset_traffic``
front                      A marked set has H <= T on every level and both sources below    APPLY refuses other sets
                           NumCh
accept, latency            Marks are restarts, at least 9 words apart                       APPLY is answered only after its mark is judged,
                                                                                            asserted as ``ApplySpacing_A``, ``MarkRestart_A``
latency                    The active set changes only with the APPLY pulse, HOLDOFF at     ``CfgAtApply_A``, ``HoldoffFloor_A``
                           least 64
ts                         The cycle of the front output steps by one every cycle, from 16  Time base without steps or wrap in the window
                           to below 2^48 - 1
ts                         A real winner's samples lie on either side of its level (x[i-1]  The crossing the front reports, asserted at the
                           < T <= x[i] rising, x[i] < T - H <= x[i-1] falling)              interpolation as ``RiseRange_A``, ``FallRange_A``
ts                         Marks are restarts, at least 9 words apart                       As for accept
serial_compact             The prefix counts equal the lane-by-lane count                   Proved by serial_count (``ClockCount_A``)
serial_history             At most 16 slots a word, in any order of bits (``SlotCount_M``)  Proved by serial_compact (``SlotCount_A``)
m41_miter                  First valid word after reset a restart, no crossing on an        Proved by m41_front on ``ctdc_trig_front``
                           invalid word
========================== ================================================================ ==================================================

ARM, FORCE, ENABLE, the active set, the ADC words and cycles, the width and
serial flags and the front output of the accept proof are otherwise free in
every cycle.

Simulation assertions
~~~~~~~~~~~~~~~~~~~~~

========================= ===================================== =====================================================
Proof                     Property                              Concurrent assertion in the unit
========================= ===================================== =====================================================
``ctdc_trig_prefix``      ``PrefixSequential_A``                ``PrefixSequential_A`` (``ctdc_trig_prefix``)
``ctdc_trig_front``       ``StateA_A`` to ``FallC_A``           none for the whole comparator. ``PrefixSequential_A``
                                                                in each level's prefix covers the scan, and
                                                                ``RiseHigh_A``, ``FallLow_A``, ``CrossOnValid_A``
                                                                and ``NoRestartCross_A`` parts of it
\                         ``Source_A``, ``LevelSelect_A``,      none
                          ``WordSelect_A``
``ctdc_trig_accept``      ``HoldoffSpacing_A``                  ``HoldoffSpacing_A``
\                         ``WinnerFirst_A``, ``WinnerFlag_A``,  ``WinnerFirst_A``, ``OneTrigger_A``,
                          ``WinnerOpenWord_A``                  ``RealEligible_A``
\                         ``ForcedAlone_A``,                    ``ForcedAlone_A``, ``ForcedWholeWord_A``
                          ``ForcedWholeWord_A``,
                          ``ForcedLaneZero_A``
\                         ``SingleOnce_A``                      ``SingleOnce_A``
``ctdc_trig_latency``     ``WinnerOfWord_A``, ``WinnerCycle_A`` ``Latency_A`` (front), ``ValidProgress_A``,
                                                                ``WinnerOnTake_A`` (valid only, not the cycle)
\                         ``RecordPerWinner_A``                 ``FixedLatency_A``
\                         ``RecordFields_A``, ``ForcedTs_A``    ``ForcedFlag_A``, ``ForcedTs_A``
\                         ``RealTsCycle_A``                     none
``ctdc_trig_ts``          ``WinnerSpacing_A``                   ``NextWordBlocked_A`` (the word after a trigger)
\                         ``TsInSample_A``                      ``PhaseRange_A`` (phase bound only)
\                         ``TsIncrease_A``                      none
========================= ===================================== =====================================================

The regression runs unit testbenches of the prefix, serial, interpolation and
register units only, so the assertions of ``ctdc_trig_front`` and
``ctdc_trig_accept`` run in no simulation yet. The twins that are missing
would be a checker that runs the sequential comparator on the front's input
register, one that follows the cycle of each word to its winner and record,
and one that compares each record's timestamp with the one before it.

Reading the reciprocal table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Yosys turns the 255-way case statement of the reciprocal table into a ROM.
In the induction step a ROM's contents are free state, so a proof that reads
the table finds counterexamples with any value for R[d]. A harness that needs
the table must run ``memory_map`` after ``prep``, which turns the ROM into
constant logic, as the timestamp proof does. The latency proof does not depend
on R[d] and leaves it as a ROM.

Not proved
~~~~~~~~~~

* The front and the latency at NumCh = 4. Only the source selects depend on
  NumCh.

Results
~~~~~~~

We ran ``scripts/formal.sh`` once with the trigger engine proofs in place,
outside the make targets, on the shared machine under a load average of
about 8. Every proof and both equivalence checks passed, and the trigger
engine lines were:

========================= ====== =====
Proof                     Status Time
========================= ====== =====
``ctdc_trig_accept``      PASS   6 s
``ctdc_trig_front``       PASS   19 s
``ctdc_trig_latency``     PASS   6 s
``ctdc_trig_prefix``      PASS   2 s
``ctdc_trig_ts``          PASS   168 s
========================= ====== =====

The timestamp proof is the slow one. In one run of ``make formal`` inside
``bash .ci/run`` pinned to two cores, where the simulation runs share the
cores with the proofs, it did not finish in 600 s, although it took 113 s in
a run on six cores and 75 s in the latest two-core run. The time limit of
``scripts/formal.sh`` is therefore 1,200 s.

Each proof was also run once against a planted fault in a copy of its unit,
outside the flow, and none of them passed. Lanes below ``remain`` blocked one
lane short and single mode left armed after its trigger failed the accept
proof, the restart rule of lane 0 removed failed the front proof, the prefix
carry tied to 0 failed the prefix proof, and the winner cycle taken one
stage early or the record valid taken one stage early failed the latency
proof. The timestamp proof was not run against a planted fault.

Acquisition controller: segments and records
--------------------------------------------

Two proofs cover the segment ring of ``ctdc_acq_top``. The ownership proof
shows that the writer and the readout only touch the segments the ring gives
them, and the record proof shows that every accepted trigger ends in exactly
one way and that records are read in the order they were accepted. Both are
k-inductions with smtbmc, run by ``scripts/formal.sh`` like the proofs above.
The properties are written once, in ``formal/ctdc_acq_own_checks.sv``, whose
``CTDC_CHECK`` macro gives immediate assertions in the proofs and concurrent
ones in simulation.

Since the controller gained its DEC setting, the ownership, record and delay
harnesses tie DEC to 0, so these proofs cover the controller as release 1.2
specifies it and not paused input, which its simulation tests cover
(``acq_dec_*`` and the writer's and delay line's unit testbenches). The
readout stream proof takes any DEC, with one added invariant. The delay line's
checker models pauses, and the checker of record ages counts only cycles with
a word, so both also hold in the simulation runs with paused input.

Harnesses
~~~~~~~~~

The ownership harness (``ctdc_acq_own_formal``) wires ``ctdc_acq_write``,
``ctdc_acq_seg`` and ``ctdc_acq_read`` as in the top. The record harness
(``ctdc_acq_record_formal``) keeps the writer and the ring and leaves the
readout's start and free pulses free within the ring's contract, so the queue
order holds for any packet timing. Neither harness has the trigger path, the
delay line, the memories or the registers. Their outputs are free inputs
within the contract below, and the header RAM data, the memory grant, the read
data, RD_ENABLE, RD_MASK and TREADY are free in every cycle.

We follow one segment of the ring in the record proof. The probe index is
free and held for the whole trace, so the order holds for every segment. In
simulation the checker is bound once per segment, 64 copies in all.

The write side is stated on ``mem_write_o``, which carries the word of the
cycle before. The checker therefore compares its address with the ring state
of that cycle, so a write needs the segment to have been filling when its word
was at the writer's input.

=================== =============================================================== ===== =================================== ========
Proof               Properties                                                      Depth Size                                Engine
=================== =============================================================== ===== =================================== ========
``ctdc_acq_own``    a memory write lands in the segment that was filling, which is  2     SEG_LOG2 3 to 9 (1 to 64            yices
                    the one after the complete and reading segments                       segments), 48-bit cycles, NumCh = 2
\                   no memory write in the segment being read                       2     as above                            yices
\                   a word request lies in the segment being read, while it is      2     as above                            yices
                    reading, and that segment is not filling
\                   the header read is of the queued segment at the read index      2     as above                            yices
``ctdc_acq_record`` accepted less closed, abandoned and aborted records is 0 or 1   3     SEG_LOG2 3 to 9, 48-bit cycles,     bitwuzla
                    and equals the record flag                                            NumCh = 1
\                   a set record is resolved within 2 x SEG_WORDS - 1 cycles        3     as above                            bitwuzla
\                   the header sequence number of a close counts the closes since   3     as above                            bitwuzla
                    reset or CLEAR
\                   a close queues the filling segment and writes its header there  3     as above                            bitwuzla
\                   a close never lands in a complete or reading segment            3     as above                            bitwuzla
\                   a packet starts on the segment queued first, the one whose      3     as above                            bitwuzla
                    close number equals the packets started since reset or CLEAR
\                   a free ends the packet of the segment being read                3     as above                            bitwuzla
=================== =============================================================== ===== =================================== ========

Nothing is reduced beyond the channel count. NumCh only sets the width of
the words and the channels the readout walks, and two channels give the
readout a block change. The record proof also passes with yices, which was
slower in a one-off run outside the make targets. The times of the
controller's proofs in ``make formal`` are listed at the end of this note.

Assumptions
~~~~~~~~~~~

============== ====================================================================== ==================================================
Proof          Assumption                                                             Reason
============== ====================================================================== ==================================================
both           Reset is low in the first cycle and high after it                      Reset under traffic is tested by ``acq_reset``
                                                                                      and ``acq_corner_reset``
both           Layout settings change only while ENABLE is clear and no segment is    Layout rule of the registers, asserted as
               complete or reading, and not in the cycle after a start or CLEAR       ``LayoutOnlyWhenOpen_A``
both           ENABLE rises exactly in the cycle after a start pulse, and a start     ENABLE check, asserted as ``StartEnables_A``,
               only comes with ENABLE clear and a consistent set                      ``StartConsistent_A``
both           CLEAR only with ENABLE clear, no packet in flight or starting, and     CLEAR rule, asserted as ``ClearOnlyWhenIdle_A``
               RD_ENABLE clear or no segment queued
both           Starts, CLEARs, ENABLE changes and layout changes at least three       An APB access takes three cycles
               cycles apart
both           An armed window had ENABLE set two cycles earlier and N = REC/32 +     Window stages of ``ctdc_acq_trig``, asserted as
               (off != 0) with the REC of the cycle before                            ``WindowWordsRange_A``
both           The contiguous bit of the stream info only with its valid bit          Delay line output
record         A packet starts only with RD_ENABLE set on a queued segment, and its   Readout contract, asserted as
               segment is freed in any later cycle                                    ``StartWhenQueued_A``, ``FreeWhileReading_A``
============== ====================================================================== ==================================================

Every other field of the window (R0, off, the timestamp, the overflow flag)
and the cycle numbers and valid bits of the stream are free, so the
judgement can take any outcome and a record can close at once or after any
number of words.

Induction support
~~~~~~~~~~~~~~~~~

Both harnesses read internal registers for their support assertions, so a
rename in the three units must be followed there. The support ties

* the ring's count, full flag and availability to each other, the fill index
  to the read index plus the count, and the raw indices to each other when
  the ring is empty,
* the writer's record flag to a free segment, and its segment size copy and
  slot mask to the setting while ENABLE is set,
* in the ownership proof, the readout's packet flag to the ring's reading
  flag, its segment base and slot mask to the read index and the setting, its
  request slots to the slot mask, its FIFO pointers to the credits, and the
  last beat of a packet to an empty path behind it,
* in the record proof, N - 5, N - 1 - d and d of an armed trigger in the
  three distance stages to SEG_WORDS, and the record countdown plus the
  record's age to 2 x SEG_WORDS - 1.

The settings are also asserted to pass the ENABLE check whenever ENABLE is set
or a segment is in use. The queue checker's own support (``QueueCount_A``,
``ProbeHeld_A``, ``ProbeReading_A``, ``ProbeStamp_A``) places the probe in the
ring and runs in simulation with the other checks.

Simulation checkers
~~~~~~~~~~~~~~~~~~~

The checkers are bound into the units by ``formal/ctdc_acq_own_checks.sv``,
which is in the file lists of the controller's testbench and of the writer and
readout unit testbenches. A binding whose unit is not in a build is ignored.

============================= ================== =========================================================
Checker                       Bound into         Assertions
============================= ================== =========================================================
``ctdc_acq_write_own_checks`` ``ctdc_acq_write`` ``OwnWrite_A``, ``WriteNotRead_A``,
                                                 ``CloseQueuesFilling_A``, ``RecordBalance_A``,
                                                 ``RecordResolves_A``, ``SeqPerClose_A``
``ctdc_acq_read_own_checks``  ``ctdc_acq_read``  ``OwnRead_A``, ``OwnHeaderRead_A``
``ctdc_acq_seg_checks``       ``ctdc_acq_seg``   ``CloseIntoFree_A``, ``StartInOrder_A``, ``FreeAfterRead_A``,
                                                 ``QueueCount_A``, ``ProbeHeld_A``, ``ProbeReading_A``,
                                                 ``ProbeStamp_A`` (one copy per segment)
============================= ================== =========================================================

The ownership proof removes the record checks of the writer's checker and the
record proof removes its two ownership checks, and both files check the count
of named assertions before they do.

A cover run of both harnesses from reset, outside the flow, reached a memory
write in step 3, the last free segment closing in step 7, a granted word
request during a memory write in step 9, a freed packet in step 10 and a
second packet in step 11. In the record harness it reached an abandoned and
an aborted record in step 9, the second record read in order in step 10 and a
close three cycles after its accept in step 11. The assumptions therefore
leave the traces the properties are about.

Not proved
~~~~~~~~~~

* That the header RAM returns the header written at the close. The readout's
  ``HeaderOfReadSegment_A`` checks the segment field in simulation.
* That a record closes at the word R1 and that the words of a packet are the
  record's samples. The scoreboard of the controller's testbench compares
  both with the reference model.
* Reset in the middle of traffic, and the delay line and trigger path ahead
  of the writer, which appear only through their output contracts.

Planted faults
~~~~~~~~~~~~~~

Each proof was run against faults planted by hand in copies of the units,
outside the flow, and failed on every one. Each fault was also run as a
bounded check from reset, which found a real trace.

============================================== =================== =================================================
Fault                                          Proof               Result
============================================== =================== =================================================
writer segment base taken from the read index  ``ctdc_acq_own``    ``OwnWrite_A``, and from reset ``OwnWrite_A`` and
                                                                   ``WriteNotRead_A`` in step 9
writer slot not masked to the segment          ``ctdc_acq_own``    ``OwnWrite_A``, from reset in step 3
readout segment base taken from the fill index ``ctdc_acq_own``    ``OwnRead_A``, from reset in step 9
abandoned record left set                      ``ctdc_acq_record`` ``RecordBalance_A``, from reset in step 9
read index stepped by two at a free            ``ctdc_acq_record`` ``ProbeStamp_A``, from reset ``StartInOrder_A``
                                                                   alone in step 10
sequence number not counting a close at once   ``ctdc_acq_record`` sequence support, from reset ``SeqPerClose_A``
                                                                   alone in step 8
countdown loaded one word long                 ``ctdc_acq_record`` countdown support, from reset
                                                                   ``RecordResolves_A`` alone in step 23
============================================== =================== =================================================

"Alone" means a bounded check with every other assertion removed, because a
support assertion failed first in the full set. The readout fault also
stopped the readout unit testbench with ``OwnRead_A``.

Acquisition controller: stream, bank slot and delay line
--------------------------------------------------------

We prove three invariants of the acquisition-memory controller on its units,
each with a harness in ``formal/`` that instantiates the unit and a checker
from ``formal/ctdc_acq_stream_checks.sv``. The checker states the property
with ``CTDC_CHECK``, so the proof and the simulation check one text. In a
proof the checker follows one item picked by a free input that is held for
the trace, and in simulation it follows every item.

========================== ============================================================ ===== ========================= ========
Proof                      Properties                                                   Depth Size                      Engine
========================== ============================================================ ===== ========================= ========
``ctdc_acq_stream_order``  every grant is the next word of the packet (channels of the  1     NumCh = 2, full REC and   bitwuzla
                           mask in ascending order, words 0 to N - 1 from the start           SEG_LOG2
                           slot around the segment), and nothing is granted outside a
                           packet or after its last word
\                          the header beat first, with the header, the mask taken in    1     as above                  bitwuzla
                           the header cycle and REC/32, then REC/32 beats of each
                           channel of the mask with its TUSER, TLAST on the last beat
                           only (on the header with an empty mask), no beat outside a
                           packet
\                          ``read_free_o`` exactly on the acceptance of the last beat,  1     as above                  bitwuzla
                           and no start while a packet is in flight
``ctdc_acq_stream_data``   every lane of a granted word lands in its lane of the beat   1     NumCh = 2, one lane       bitwuzla
                           that holds it, in the accepted beat at its place in the            picked freely
                           packet
``ctdc_acq_slot``          every write reaches the bank of its address parity in every  2     NumCh = 4, full memory    yices
                           channel in its own cycle with its address, and no other
                           bank is written
\                          a read is granted exactly when it is requested and its bank  2     as above                  yices
                           is not written in that cycle
\                          a granted read returns in the next cycle the word last       2     as above                  yices
                           written at its channel and address
``ctdc_acq_delay``         every word leaves DelayBase + DELAY cycles after it was      4     NumCh = 1, DELAY 0 to 127 yices
                           presented, with its valid, contiguity flag, cycle and word
\                          no word presented before the reset or before the last load   4     as above                  yices
                           leaves the line
========================== ============================================================ ===== ========================= ========

In a one-off run outside the make targets, the delay line proof took 386 s
at NumCh = 4, so it runs with one channel. The banks of every channel are
copies of one generate block. The times of these proofs in ``make formal``
are listed under Results below.

Stream
~~~~~~

The checker numbers the packet's grants and beats itself and compares each
grant's channel and address and each accepted beat's TUSER, TLAST and header
with them. One granted word is picked by ``pick_i`` and its read data are
taken in the cycle after the grant. Beat k of a channel holds lanes off to 31
of word k in its low lanes and lanes 0 to off - 1 of word k + 1 in its high
lanes, so the checker compares the picked word with the one or two beats that
hold it when they are accepted. A lost, repeated or reordered beat puts the
wrong word in the beat at that place, so the free pick finds it. In the proof
the comparison is cut to one lane, picked by ``pick_lane_i`` and held, because
the whole 256-bit rotation did not finish in 4 minutes with either solver in
one-off runs outside the make targets. In simulation every lane is compared.

The proof is split in two tasks. The ``order`` task removes the tracked word
and its support. The ``data`` task proves the tracked word and its support
(the assertions named ``Track*_A``) and takes every other check of the
harness and the checker as given, which the ``order`` task proves without
them. The induction support gives shadow tags to the RAM stage, the previous
word and each FIFO entry, and ties the unit's request position, credits,
FIFO, output register and header beat to the checker's grant and beat
positions. In one-off runs outside the make targets at NumCh = 2, yices did
not finish the ``order`` task in 200 s, and bitwuzla closes both tasks.

Delay line
~~~~~~~~~~

The checker counts the cycles since the first cycle whose word may pass,
which is cycle 0 after reset and the cycle of the load pulse after a load. A
picked word is expected when its age reaches DelayBase + DELAY, and a load
after it was presented drops it, because it then leaves as a gap. So the
proof covers a DELAY change from the last load on: DELAY may change in the
cycle after every load pulse (assumed), words presented from the load cycle
on leave with the new delay, and the output of the load cycle itself still
comes from the old one. The contiguity flag expected for a word is computed
from the word before it, which does not count when it was presented before
the load. The support ties the entry pointer, the input stage, the priming
counter and the RAM entry of the picked word to the checker, and states that
the entry written in cycle 0 holds a gap.

Assumptions
~~~~~~~~~~~

============== =================================================================== =========================================================
Proof          Assumption                                                          Reason
============== =================================================================== =========================================================
all three      Reset is low in the first cycle and high after it                   Reset under traffic is tested by ``acq_reset`` and
                                                                                   ``acq_corner_reset``
all three      The picked channel, address, word or lane is held for the trace     One free pick stands for every item
stream         3 <= SEG_LOG2 <= 9, REC a multiple of 32 from 32 to                 ENABLE refuses other sets, and a segment is only queued
               (SEG_WORDS - 1) x 32, held from the packet start to its last beat   under an accepted set that layout writes cannot change
slot           The readout asks only for channels that exist                       ``ReadChannelInRange_A``
delay          DELAY changes only in the cycle after a load pulse                  ``DelayStable_A``
============== =================================================================== =========================================================

Header data, grants, read data, RD_MASK, RD_ENABLE, the queue state and TREADY
are free in every cycle of the stream proof. Writes, read requests, addresses
and data are free in the bank slot proof, and the ADC words, valid bits,
cycles and load pulses in the delay line proof.

Simulation checkers
~~~~~~~~~~~~~~~~~~~

============================ =================== ====================================================== ===================
Checker                      Bound into          Assertions                                             Proof
============================ =================== ====================================================== ===================
``ctdc_acq_read_checks``     ``ctdc_acq_read``   ``GrantInOrder_A``, ``BeatInPacket_A``,                ``ctdc_acq_stream``
                                                 ``HeaderBeat_A``, ``DataBeatChannel_A``,               (shared)
                                                 ``LastBeat_A``, ``FreeOnLastBeat_A``,
                                                 ``StartWhenIdle_A``, ``TrackedWord_A``,
                                                 ``TrackerFree_A``
``ctdc_acq_mem_checks``      ``ctdc_acq_mem``    ``WriteInCycle_A``, ``WriteOnlyOwn_A``,                ``ctdc_acq_slot``
                                                 ``GrantFreeBank_A``, ``GrantWhenFree_A``,              (shared)
                                                 ``ReadReturnsWord_A``
``ctdc_acq_delay_checks``    ``ctdc_acq_delay``  ``WordOnTime_A``, ``GapBeforeStart_A``                 ``ctdc_acq_delay``
                                                                                                        (shared)
============================ =================== ====================================================== ===================

The file is in the controller testbench's file list and in those of the
readout and delay line unit testbenches, and ``ctdc_acq_mem`` is only
checked in the controller testbench. In simulation the stream checker runs 32
trackers in turn, one for every 32nd grant, and ``TrackerFree_A`` fails if a
tracker is still busy when its turn comes. Eight were too few for channel
blocks of one beat with off set, where two words are granted per beat. The
bank slot and delay line checkers keep a copy of the whole memory and a shift
register of the last 129 presented words (parameter ``Every``) instead of
one picked item.

Yosys removes ``GrantFreeBank_A`` and ``WriteOnlyOwn_A`` from the slot proof
because they are the unit's own expressions and hold by construction. They
still run in simulation.

Planted faults
~~~~~~~~~~~~~~

Each proof was run against a fault planted in a copy of its unit, outside the
flow, and each failed. Rerun as a bounded check of 14 steps without the
induction support, each gave a trace that breaks the property itself:

========================== ==================================================== ===========================
Proof                      Fault                                                Failing check
========================== ==================================================== ===========================
``ctdc_acq_stream_order``  request k steps by 2                                 ``GrantInOrder_A``, step 4
``ctdc_acq_stream_data``   previous word loaded only with words that complete a ``TrackedWord_A``, step 6
                           beat
``ctdc_acq_slot``          read granted without the bank check                  ``GrantFreeBank_A``, step 1
``ctdc_acq_delay``         priming one cycle early                              ``GapBeforeStart_A``, step 2
========================== ==================================================== ===========================

Not proved
~~~~~~~~~~

* The stream at NumCh = 4, and the data path of the stream on more than one
  lane at a time in the proof. Channel walking and all 32 lanes are checked
  in simulation.
* The delay line at more than one channel.
* The header RAM of ``ctdc_acq_mem``, and that the readout's header and word
  addresses name the segment that the ring has queued.
* Liveness. A packet that never ends, or a request that is never granted, is
  not a failure of these proofs.

Results
~~~~~~~

In the latest run of ``make formal`` inside ``bash .ci/run`` on the present
tree, pinned to six cores beside the testbench builds and beside a second CI
run, all 40 proofs and checks of the four blocks passed. Its total time is
given in the Measured results section of the Crescent-TDC README. The
controller's and the decimator's lines were:

========================== ====== =====
Proof                      Status Time
========================== ====== =====
``ctdc_acq_delay``         PASS   22 s
``ctdc_acq_m60``           PASS   23 s
``ctdc_acq_m64``           PASS   3 s
``ctdc_acq_own``           PASS   4 s
``ctdc_acq_record``        PASS   8 s
``ctdc_acq_slot``          PASS   31 s
``ctdc_acq_stream_order``  PASS   89 s
``ctdc_acq_stream_data``   PASS   117 s
``ctdc_dec_m73``           PASS   2 s
========================== ====== =====

Acquisition decimator
---------------------

The decimator has one proof so far, the miter behind its mutant waiver. Its
invariants (the extended time, one output word per interval, the conversion's
order and the bounds of boxcar and peak samples) are checked in simulation by
the units' assertions and are not yet proved.

=== ========================== ========================================= ===== ========
Row File                       Mutant                                    Depth Engine
=== ========================== ========================================= ===== ========
M73 ``ctdc_dec_m73.sby``       placement threshold ``>=`` made ``>``     2     yices
=== ========================== ========================================= ===== ========

* M73. ``ctdc_dec_pack`` and its mutant copy, built from the mutant table at
  run time like the other miters, take the same free inputs, with one channel.
  The changed line only chooses the lane group and the shift of a cycle's
  samples from this cycle's setting, so the proof asserts that this placement
  is the same in both copies in every cycle. At k = 5 (k = 4 in peak detect)
  both branches of the choice give the same group and shift. With the copy's
  threshold moved one step further instead, the same proof fails at once.
