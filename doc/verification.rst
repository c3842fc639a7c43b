Crescent-TDC verification
=========================

The block is verified at the top level by a module-based SystemVerilog
testbench that was written from the interface specification alone. It drives
``ctdc_top`` through three bus-functional models and checks every output
against a transaction-level reference model. The histogram engine and the sort
network also have testbenches of their own. Every run is self-checking, uses a
fixed seed, starts from random initial state and runs with the RTL assertions
on. The top-level testbench also carries the simulation checkers of the formal
proofs, which ``formal/ctdc_checks.sv`` binds into the units.

Assertion labels are written in CamelCase and end in ``_A``, cover point labels
end in ``_C`` and a labeled assumption ends in ``_M``. The rule holds in the
RTL, in the simulation checkers and in the proof harnesses.

Testbench
---------

The top level is ``dv/tb/tb_ctdc.sv``. It selects a test with ``+TEST=`` and a
seed with ``+SEED=``, and the build comes from its ``NumCh`` and ``NumEng``
parameters. The tests are tasks in ``dv/tests/*.svh`` that the testbench
includes and dispatches by name.

============================ ==============================================================
Part                         What it does
============================ ==============================================================
``ctdc_macro_bfm``           Models the rings in integer femtoseconds (T_ref = 2,222,222 fs,
                             start ring 50 ps, stop ring 46 ps) with seeded per-bin widths
                             of 4 ps +/-40%. It consumes the trigger arm, presents results
                             at random ages, runs a calibration source of up to one hit per
                             cycle at random phase while ``cal_arm_o`` is high, and returns
                             ring-period monitor counts after a random delay, with drift and
                             fault injection.
``ctdc_apb_bfm``             APB4 master. It records the setup and ready cycles of every
                             transfer and checks ``PSLVERR`` against the call, one wait state
                             on every transfer but a window access, which takes two or more,
                             and known read data.
``ctdc_axis_sink``           AXI4-Stream sink with held or random ``TREADY`` and a record
                             log.
``ctdc_scoreboard``          Checks every event on ``tp_o`` for its value, version, lane
                             order and its exact cycle, S + 72, tracks the time base and the
                             arming rules from the pins, and checks the stream log record by
                             record against the groups it has seen.
``ctdc_ref_pkg``             Reference model in SystemVerilog functions and classes. It gives
                             the true trigger times, histograms, tables and edges of every
                             collection, the check of a loaded table, drift gains and the
                             expected stream records.
``dv/scripts/ctdc_stats.py`` NumPy recomputation of the cumulative histograms, tables and
                             error statistics from the data the accuracy tests dump. The
                             test fails when the script disagrees or a target is missed.
============================ ==============================================================

A test run ends with ``TEST PASSED`` only when the testbench, the scoreboard,
the APB model and the stream sink report no error, and the runner also fails a
run whose log holds a Verilator error such as a failed assertion. A cycle watchdog
(``+MAXCYC=``, 2,000,000 cycles by default) and a wall-clock limit in the
runner end a run that hangs, and such a run fails.

Tests
-----

The builds column gives the builds each test runs on in ``make test``. Both
means the large and the small build.

==================== ========== ==================================================================
Test                 Builds     Checks
==================== ========== ==================================================================
``latency``          both       72 cycles on every event under random traffic on every channel, 3%
                                overflow codes and random stream backpressure
``all_channels``     both       every channel in one cycle with codes in inverted, rising, equal
                                and shuffled order, lanes sorted by fraction and then channel
``edge_interval``    both       intervals of exactly 2 T_ref and just above T_ref, on and 1 fs
                                below a bin edge, overflow traffic, traffic across the 48-bit
                                counter wrap
``extrapolate``      both       nominal-table error within each code's bin and the bin-spread
                                bound, codes past both table edges and codes 0, 1 and 2,047
``arming``           both       TRIG_EN cleared during a conversion and around its result, results
                                of age 0, 57, 100 and 130, a second result while one waits, a long
                                HOLDOFF under traffic, ERR_AGE and ERR_PEND
``rebase``           both       15 offset, counter and combined rebases under traffic, a second
                                REBASE refused while one is pending, active offset registers
``reset``            both       four resets at random points under traffic and backpressure, ID
                                read in cycle 0 with one wait state, CONFIG, traffic after reset
``cal_accuracy``     large      M = 22 calibration of one channel per engine, 20,000 triggers, rms
                                and peak error, NumPy recomputation of tables and errors
``cal_model``        both       every channel at M = 16 with manual swap, each table, its edges,
                                the histogram recovered from its words and V_ref against the
                                model, read from the shadow bank and again after the swap
``cal_swaps``        both       16 (small) or 24 (large) calibrated swaps under traffic on every
                                channel, a SWAP swept from six cycles before to six after a
                                lookup, a refused SWAP naming an unready channel, manual swap,
                                restore of a stored table with its reference
``cal_starve``       both       quiet channel aborted by the watchdog, STARVED and its interrupt,
                                W1C, starved again at minimum holdoff under continuous triggers
                                with no hit counted
``cal_stuck``        small      one stuck code fails on saturation, a source locked to the clock
                                fails the span, the failed table is written but never swapped
``cal_holdoff``      both       trigger age 12, a collection completes at HOLDOFF = age + 80, and
                                at age + 60 ``cal_arm_o`` never rises and the watchdog aborts
``drift``            large      +2% and -2% ring drift after calibration without recalibration,
                                gains against the model, rms error, codes outside the span, NumPy
                                check of the errors
``drift_ramp``       both       rings ramp by 0.2% during an M = 17 collection (M = 16 on the
                                small build), V_ref within the range given by the delivered hits,
                                accuracy after the swap
``drift_manual``     large      table waits for a manual swap while the rings drift by 1%, the
                                swap loads the gain against its own reference
``drift_noref``      large      drifting rings without calibration give NO_REF, gain 1.0 and no
                                drift fault or interrupt
``drift_fault``      small      zero, swapped, both-zero and equal monitor counts, gain near 3
                                without a fault, gain of 4 and V past 2^24 as faults, W1C
``drift_swap_div``   small      SWAP placed at 16 delays after the monitor counts, some during the
                                division, CH_GAIN equal to the gain of the previous or the current
                                window against the new reference
``restore_ref``      small      M = 22 table saved through the window, reset, restored with its
                                reference on rings 2% slower, gain near 1.02, rms error
``swap_guard``       both       SWAP refused for an unwritten bank after reset, during a scan,
                                after a window write to a Ready shadow and for a failed table,
                                then a passing table swaps
``stream``           both       no drop with ready high, random backpressure from 60% down to 2%,
                                a sustained stall with ``tp_o`` running, DROP_EVENTS against the
                                gap markers, drop interrupt, counter clear
``stream_rebase``    large      offset, counter and combined rebase under traffic, rebase with the
                                FIFO full and gap markers on both sides of its marker
``regs``             both       reset values, access types, clamped fields, unmapped addresses,
                                PSTRB, counter snapshot, accesses in the first cycles after reset
                                and around INIT_DONE, HOLDOFF write timing, W1C against a set in
                                the same cycle, counter saturation, CAL_STRAY and CAL_EXCESS, LUT
                                window rules
``apb_reset_meet``   both       an ID read or HOLDOFF write with its setup phase sampled in reset,
                                and a write whose access phase meets a reset, each answered in
                                cycle 2 after reset without PSLVERR and taking effect
``reset_ports``      large      three resets in mid-collection with the stream full, ID read in
                                the first cycle, stream port idle, register reset values, then
                                calibration and stream again
``load_good``        both       loaded tables the check passes (calibrated, shifted, flat and
                                stepped outside the span, joins at their limits, sums past 2^24,
                                one-word span, whole code range), end cycle of the check, swap and
                                lookups under traffic
``load_bad``         both       loaded tables the check refuses (inverted pair inside the span and
                                at each end, each join off by one, k_lo above k_hi), LOAD_FAIL and
                                its interrupt, refused SWAP, one command for two channels
``load_meet``        both       window accesses and commands during a check of 2,048 words,
                                scheduler held off a checking channel, reset during a check,
                                SHADOW_LOADED before INIT_DONE
``load_after_abort`` both       watchdog abort of the last channel leaves shadow V_ref 0, a table
                                restored without EDGE_VREF is Ready as soon as its check passes,
                                swaps in with gain 1.0 and NO_REF, and its events carry the new
                                version
``release_load``     both       second result in S + 57 of the first is taken, first and second
                                ages 1, 17, 40 and 56 on every channel
``release_early``    both       second result in S + 56 is dropped as pending, first ages 4 to 11
                                on every channel, ERR_PEND
``lut_clamp``        both       narrow table with the largest step, codes on both sides of the X =
                                0 and X = 2^26 - 1 clamps at a gain below 0.5 and at 1.0
``rebase_defer``     both       REBASE placed against zero to NumCh cycles of consecutive events
                                is applied in the first free cycle, for each rebase kind
``rebase_full``      both       FIFO and output register filled to the specified depth, rebase
                                with no free entry, one drop behind its marker, record order after
                                the drain
``window_rmw``       both       partly strobed LUT_DATA and EDGE writes read back, refused on the
                                active bank, swapped in and looked up
``window_lookup``    both       active-bank window reads with lookups from three cycles before to
                                three after the request, wait states added only by a lookup of
                                channel 0 in the request cycle, word and index read back
``unit_hist``        unit       histogram engine with ``ctdc_cdf`` behind it, every 4-cycle
                                pattern of two bins at both parities, 2^M stop with excess hits,
                                saturation, watchdog aborts, span and total limits, reset in
                                mid-collection, every bin and table word against the testbench's
                                own model
``unit_sort``        unit       sort network on 8 and 2 lanes against a behavioural sort with
                                random, sparse, equal, inverted, full and narrow groups, latency
==================== ========== ==================================================================

Run lists
---------

A run-list line is ``<test> <large|small> <seed> [plusargs]``, and
``scripts/regress.sh OUT LIST...`` builds what the lines need and runs them.
Tests named ``unit_*`` run their own testbench. ``unit_sort`` takes 8 lanes on
a large line and 2 on a small one.

=============================== ================== ==========================================
List                            Target             Runs
=============================== ================== ==========================================
``dv/tests/regress.list``       ``make test``      17 runs, the trigger-path tests on both
                                                   builds and the unit testbenches
``dv/tests/regress_b.list``     ``make test``      50 runs, calibration, drift, stream,
                                                   register, table-load and corner tests
``dv/tests/regress_long.list``  ``make test-long`` ``cal_accuracy`` and ``drift`` on all
                                                   eight channels, 1,000 calibrated swaps
                                                   in ``cal_swaps`` on the small build, and
                                                   the controller's ``acq_dec_paused_k16``
                                                   on both builds
=============================== ================== ==========================================

The long tier is not part of CI. It runs with a wall-clock limit of 4,000 s per
run instead of 1,500 s. A failing test that is listed with its build in
``dv/tests/known_issues.list`` is reported as KNOWN and does not fail the run.
It stays in its list.

Coverage
--------

The CI regression is also the coverage run. ``make ci`` sets ``COVERAGE=1``,
so ``make test`` builds the testbenches with Verilator line coverage and the
RTL cover points (``--coverage-line --coverage-user``) and merges the data of
the passing runs. ``make coverage`` does the same in its own folder. A failing
run adds nothing, known or not. Counts taken before the first reset ends come
from the random initial state, so ``dv/tb/ctdc_cov_clear.sv`` is bound into
each testbench and zeroes them at the edge that starts cycle 0 (and when
``rst_ni`` rises in the unit testbenches).

``scripts/coverage_report.py`` reads the merged data for ``rtl/*.sv`` and
prints lines and branches per file, the largest uncovered areas, the branch
arms never taken and every cover point never hit. The run fails when lines or
branches are below 90%, when any cover point is missed, when a passing run left
no data, or when the data cannot be merged, parsed or judged (a line that does
not parse, or no line, branch or cover points at all). Exclusions are listed
with their reasons in ``dv/coverage_waivers.txt``. They take out logic that
feeds only assertions, functions evaluated at elaboration, and default arms
that no state encoding reaches. A waiver that matches nothing fails the run.
Cover points take no waiver.

Mutants
-------

The mutant table ``dv/mutants/mutants.tsv`` holds 74 one-line faults, 37 in
control logic and 37 in data logic. The first draw of 30 rows gave four or five
to each of the seven units. Two later draws were restricted to named files with
``scripts/mutants.py draw --files``, and each took half its rows from control
logic. They added six rows from the interrupt and LUT window parts of the
register block (M31 to M36) and two from the check of a loaded table (M37 and
M38). Six more draws took two rows, one of each kind, from each unit of the
trigger engine (M39 to M50), seven more from each unit of the acquisition
controller (M51 to M64), and five more from each unit of the acquisition
decimator (M65 to M74). The lines were drawn with ``shuf`` from a fixed
random source, and each fault was taken from a fixed list of operators. Each
row gives the file, line, old text, new text, the run-list line of the test
that catches it and, for a survivor, the reason it is waived. Later draws only
add rows.

The draw leaves out the assertion sections, every line of an assertion or
cover macro, and the macro branch of the RAM wrappers (``CTDC_ASAP7``), which
no simulation compiles. ``ctdc_lane_stage``
and the behavioural model of ``ctdc_ram_2p`` hold no line that an operator of
the list changes, so they have no row. The rows of the later draws failed their
tests as follows.

=== ========================= ======= ======================= ========================================
Row Line                      Kind    Killed by               Failure seen
=== ========================= ======= ======================= ========================================
M31 ``ctdc_regs_irq.sv:110``  control ``cal_stuck small 8``   CAL_PASS interrupt on a failed table
M32 ``ctdc_regs_irq.sv:115``  data    ``stream small 14``     drop interrupt with ``TREADY`` held high
M33 ``ctdc_regs_win.sv:67``   data    ``window_rmw small 36`` EDGE_STEP reads 0 after a partial write
M34 ``ctdc_regs_win.sv:90``   data    ``window_rmw small 36`` LUT_DATA reads every field bit set
M35 ``ctdc_regs_win.sv:130``  control ``window_rmw small 36`` ``CheckNoShadowWindow_A`` in the LUT
M36 ``ctdc_regs_win.sv:146``  control ``window_rmw small 36`` no ``PREADY`` on a partly strobed write
M37 ``ctdc_lut_check.sv:84``  data    ``load_bad small 30``   ``CheckPassMeansValid_A`` on a step down
M38 ``ctdc_lut_check.sv:142`` control ``load_good small 28``  a passing table reported as failed
=== ========================= ======= ======================= ========================================

The trigger engine's rows run against the unit testbenches where the unit has
one, and against a top-level test for the accept unit.

=== ============================== ======= ==================================
Row Line                           Kind    Test
=== ============================== ======= ==================================
M39 ``ctdc_trig_front.sv:140``     control ``unit_trig_prefix large 1``
M40 ``ctdc_trig_front.sv:210``     data    ``unit_trig_prefix large 1``
M41 ``ctdc_trig_width.sv:213``     data    survives, waived with a proof
M42 ``ctdc_trig_width.sv:335``     control ``unit_trig_prefix large 1``
M43 ``ctdc_trig_serial.sv:152``    control ``unit_trig_serial large 1``
M44 ``ctdc_trig_serial.sv:168``    data    ``unit_trig_serial large 1``
M45 ``ctdc_trig_accept.sv:259``    control ``trig_auto_timeout large 135``
M46 ``ctdc_trig_accept.sv:308``    data    ``trig_random large 189``
M47 ``ctdc_trig_interp.sv:146``    data    ``unit_trig_interp large 1``
M48 ``ctdc_trig_interp.sv:195``    control ``unit_trig_interp large 1``
M49 ``ctdc_trig_regs.sv:451``      control ``unit_trig_regs large 1``
M50 ``ctdc_trig_regs_stat.sv:57``  data    ``unit_trig_regs large 1``
=== ============================== ======= ==================================

M45 survived ``trig_random``, whose auto-mode stretches are short, and is
caught by the auto timeout test, where the timer must count words outside the
holdoff. M41 changes the reset value of the negative runt flag. The flag is
read only together with the restart bit, and the first valid word after reset
is always a restart, so the fault cannot reach an output. A SymbiYosys miter
of the width unit and its mutant copy proves this under two facts of the
front, which a second proof shows (Crescent-TDC formal proofs, Equivalent
mutants), so the row is the trigger engine's one waiver.

The acquisition controller's rows run against the unit testbenches, and the
memory unit's against ``acq_smoke``.

=== ============================== ======= ==================================
Row Line                           Kind    Test
=== ============================== ======= ==================================
M51 ``ctdc_acq_trig.sv:168``       data    ``unit_acq_trig large 1``
M52 ``ctdc_acq_trig.sv:176``       control ``unit_acq_trig large 1``
M53 ``ctdc_acq_delay.sv:97``       control ``unit_acq_delay large 1``
M54 ``ctdc_acq_delay.sv:163``      data    ``unit_acq_delay large 1``
M55 ``ctdc_acq_write.sv:383``      data    ``unit_acq_write large 1``
M56 ``ctdc_acq_write.sv:396``      control ``unit_acq_write large 1``
M57 ``ctdc_acq_seg.sv:120``        data    ``unit_acq_write large 1``
M58 ``ctdc_acq_seg.sv:147``        control ``unit_acq_write large 1``
M59 ``ctdc_acq_mem.sv:45``         control ``acq_smoke large 1``
M60 ``ctdc_acq_mem.sv:50``         data    survives, waived with a proof
M61 ``ctdc_acq_read.sv:264``       control ``unit_acq_read large 1``
M62 ``ctdc_acq_read.sv:277``       data    ``unit_acq_read large 1``
M63 ``ctdc_acq_regs.sv:378``       data    ``unit_acq_regs large 1``
M64 ``ctdc_acq_regs_stat.sv:122``  control survives, waived with a proof
=== ============================== ======= ==================================

The decimator's rows run against its top-level tests.

=== ============================== ======= ==================================
Row Line                           Kind    Test
=== ============================== ======= ==================================
M65 ``ctdc_dec_ts.sv:263``         data    ``dec_smoke large 501``
M66 ``ctdc_dec_ts.sv:322``         control ``dec_smoke large 501``
M67 ``ctdc_dec_regs.sv:234``       control ``dec_regs large 529``
M68 ``ctdc_dec_regs.sv:287``       data    ``dec_smoke large 501``
M69 ``ctdc_dec_in.sv:141``         control ``dec_smoke large 501``
M70 ``ctdc_dec_in.sv:187``         data    ``dec_reset large 519``
M71 ``ctdc_dec_reduce.sv:129``     data    ``dec_modes large 503``
M72 ``ctdc_dec_reduce.sv:285``     control ``dec_modes large 503``
M73 ``ctdc_dec_pack.sv:90``        control survives, waived with a proof
M74 ``ctdc_dec_pack.sv:258``       data    ``dec_smoke large 501``
=== ============================== ======= ==================================

M70 resets the first stage of the wrap step to valid, so the first cycle after
reset loads E and the first word then steps the count. It survived
``dec_smoke``, so the last phase of ``dec_reset`` now starts the stream after a
reset with a first word above 2^47, where the triggers' epochs show the step. M73 moves the boundary between the
in-word and the across-word placement by one k, where both give the same
placement, and a SymbiYosys miter proves the two copies equal (Crescent-TDC
formal proofs, Acquisition decimator). It is the decimator's one waiver.

M60 changes the reset value of the register that selects the read data of a
granted read, and M64 that of the register that finds the rise of the ring's
done flag. The readout uses read data only in the cycle after a grant, which
loads the register, and the done flag is itself 0 in the first cycle after a
reset, so neither fault can reach an output. Each unit's own outputs do differ,
so each proof takes in the unit that consumes them. SymbiYosys miters prove
both equivalent in ``make formal`` (Crescent-TDC formal proofs, Equivalent
mutants), and both rows are waived. The controller may waive two rows.
``scripts/mutants.py`` refuses a waiver of the controller that names no proof
file in ``formal/`` that exists, and a run with such a waiver fails.

After M60 was waived we ran its miter alone, which passed by k-induction, and
the rows of the memory and register units again (``scripts/mutants.py run
--units acq_mem,acq_regs``). M59 and M63 were killed, and M60 and M64 survived
and were accepted as waived. On a copy of the table in which M60's waiver
named a proof file that does not exist and M64's named none, both waivers were
refused and the run failed. The other rows were not run again.

``make mutants`` copies ``rtl/``, ``dv/``, ``scripts/`` and ``formal/`` into
``build/mutants/<id>``, applies the row to the copy and runs its test line
through ``scripts/regress.sh`` with a limit of 900 s. A mutant's testbench is
built with the same options as the coverage run, through the compiler cache in
``build/ccache``, so only the generated files that the fault changes are
compiled again. Only the build log of a row's testbench is kept, because the
objects of all rows took about 13 GB. A row is killed when that run fails. The
run fails when a row survives without a waiver or a known-issue line, no longer
builds, times out or has lost its line, and when a block has more waived rows than it may
(two of Crescent-TDC, one of the trigger engine and two of the acquisition
controller). A survivor
named in ``dv/tests/known_issues.list`` is reported as such and does not fail
the run. The five waived rows, M07 and M25 of Crescent-TDC, M41 of the
trigger engine and M60 and M64 of the acquisition controller, are proved equivalent in
``make formal`` (Crescent-TDC formal proofs, Equivalent mutants). ``scripts/mutants.py follow --since REV`` moves rows whose
lines have moved, and ``scripts/mutants.py check`` only lints each mutant on
both builds.

Gate-level check
----------------

``make gate`` runs ``dv/gate/run.sh``, which simulates the small build's
netlist from ``make synth BUILD_SIZE=small`` in Icarus with the ASAP7 RVT cell
models from ``FLOW_HOME`` and our own behavioural models of the macros in
``dv/gate/ctdc_gate_macros.v``, where one SRAM model and one register-file
model serve every macro shape under its own name. It fails when the netlist is
missing. The testbench ``dv/gate/ctdc_gate_tb.v`` starts the netlist from X,
enables both channels and runs 8 directed rounds of triggers (range edges,
ties, order, overflow, ages 1 and 56) and 40 random rounds on a fixed seed. It
checks the following:

* Every control output is low in reset and known in every cycle after it.
* ``cycle_o`` and ``tag_o`` follow the cycle number.
* Each trigger leaves on ``tp_o`` exactly 72 cycles after capture, with the
  timestamp given by the testbench's own model of the nominal table at gain
  1.0 and with version 0, in packed and ordered lanes.
* ``trig_arm_o`` is low two cycles after each result.
* The stream records match the events on ``tp_o`` in order.

It passes only with at least 50 events, 500 checked cycles after reset and 3
in reset.

``make gate`` also runs the trigger engine's small netlist from ``make synth
UNIT=ctdc_trig_top BUILD_SIZE=small`` (``UNIT=`` selects one of the three). Its
testbench ``dv/gate/ctdc_trig_gate_tb.v`` starts from X, programs edge mode on
either slope (threshold 120, hysteresis 12, holdoff 100) on channel 1 with
channel 0 as a decoy, and drives 640 words with three gaps. Its own model,
written from the specification's formulas, computes every record before the
run. It checks that every control output is known after reset and that
``trig_o`` is zero while not valid, every record bit for bit exactly 14 cycles
after its input register (135 records, two of them forced, seven on lane 0
and one wrapping at cycle 0), and 69 APB answers (reset values, a refused
APPLY, answer cycles, FORCE, counters, the LAST_TS snapshot and ``irq_o``).

The third netlist is the acquisition controller's, from ``make synth
UNIT=ctdc_acq_top BUILD_SIZE=small`` (29,503 cells and 473.5 ps of setup slack
at synthesis). It instantiates four macro shapes, and we model each of
``fakeram7_256x256``, ``fakeram7_64x256``, ``fakeregfile_128x64`` and
``fakeregfile_64x64`` with contents that start as X. The testbench
``dv/gate/ctdc_acq_gate_tb.v`` starts from X and sets 16-word segments, PRE 40,
REC 128 and DELAY 5. It drives 460 contiguous words in which each sample is a
function of its absolute sample index and channel, and ``adc_cycle_i`` wraps
to 0 at word 299. Each trigger is presented in the cycle of its own word. Six
come from the engine (one of them busy). After ENABLE low and a TRIG_SRC
write, four come on TDC channel 1 (one with the overflow flag, one on both
lanes). Decoys are placed on the source and the channel not selected.
TREADY is held low through reset and until cycle 16 after it, and then it is
low in every third cycle. The testbench's own model computes each
judgement, each close cycle and every beat from the specification's formulas
before the run. It checks the following:

* Every output is low in reset. TVALID, TLAST, TUSER, PREADY, PSLVERR and
  ``irq_o`` are known in every cycle after it, and TDATA whenever TVALID is
  high.
* TVALID, TDATA, TUSER and TLAST are 0 in cycles 0 to 15, while TREADY is
  still low and no packet can have started.
* Each header beat is on the port exactly 3 cycles after its close, and every
  beat matches the model bit for bit (9 records, 9 header and 72 data beats,
  with one record across the wrap and one with a lane offset of 0).
* A beat held under TREADY low keeps every field.
* 72 APB answers cover ID, CONFIG, reset values, answer cycles, a refused
  layout write, STATUS, the counters and IRQ_STATUS. ``irq_o`` must rise exactly 3
  cycles after the first close.

It passes only when every expected record and beat is seen, with at least 10
held beats, 560 checked cycles after reset and 3 in reset, TREADY low in every
reset cycle and 16 cycles checked with TREADY low after reset. Each of four
faults planted earlier in copies outside the flow failed the check: the
expected samples moved by one place, the inputs of two TDATA flops swapped in
the netlist, TLAST stuck at 0, and the readout's busy flop left without its
reset (X on the control outputs from the first record).

A TVALID flop left without its reset used to pass, because with TREADY high
the output register is free and loads 0 during reset. We planted that fault
in a copy of the small netlist by replacing the TVALID flop
(``DFFASRHQNx1_ASAP7_75t_R``) with the plain ``DFFHQNx1_ASAP7_75t_R`` on the
same D, CLK and QN nets. The testbench without the TREADY window passed on
that copy. With the window it fails from the first clock edge in reset, where
TVALID is still X, and it stops at its error limit in cycle 6 with TVALID X.
On the unchanged netlist ``make gate UNIT=ctdc_acq_top`` passes in 29 s.

Formal proofs
-------------

The proofs, their bound simulation checkers and the eqy checks of the waived
mutants are described in Crescent-TDC formal proofs.

Make targets
------------

The four tops are ``ctdc_top``, ``ctdc_trig_top``, ``ctdc_acq_top`` and
``ctdc_dec_top``. The layout targets ``make pnr`` and ``make pnr-acq`` check no function, and their
results are under Measured results in the README.

======================= ======================================================================
Target                  What it runs
======================= ======================================================================
``make lint``           Verilator ``-Wall`` and slang on both builds of the four tops, the
                        check of the generated reciprocal table and the checks of the
                        controller's and the decimator's C headers against their
                        register maps (``scripts/ctdc_regs_check.py``)
``make elab``           Yosys elaboration of both builds of the four tops
                        (``scripts/elab.sh``)
``make test``           the eleven run lists ``regress.list``, ``regress_b.list``,
                        ``trig_unit.list``, ``trig_regress.list``, ``acq_unit.list``,
                        ``acq_regress.list``, ``acq_regress_b.list``, ``sys_regress.list``,
                        ``dec_unit.list``, ``dec_regress.list`` and
                        ``sys_dec_regress.list``, with coverage when ``COVERAGE=1``
``make coverage``       the same runs with coverage, in ``build/coverage``
``make test-long``      ``regress_long.list``
``make formal``         every proof in ``formal/`` and the eqy checks (``scripts/formal.sh``)
``make mutants``        the mutant table
``make mutants-draw``   a draw of new rows for the mutant table, up to 30
``make synth``          synthesis of one top for ASAP7 (``ctdc_top`` unless ``UNIT=`` names
                        another, the large build unless ``BUILD_SIZE=small``), which gives
                        the netlists of the gate-level check
``make gate``           the gate-level check of the small-build netlists of the three tops,
                        or of the one named by ``UNIT=``
``make ci``             ``lint``, ``elab``, ``test`` with coverage, ``formal`` and ``mutants``
======================= ======================================================================

CI run
------

``.ci/run`` installs what is missing and runs ``make ci``. After ``lint`` and
``elab``, ``make formal`` runs beside ``make test`` with coverage, and ``make
mutants`` follows the test runs, so that every mutant build finds the objects of
the coverage build in the compiler cache. The proofs need no testbench and use
about one core, so they start with the testbench builds. The builds, runs and
mutant rows run at nice 5 because a proof has the tightest time limit. Each
step takes its parallelism from the cores it finds: as many builds, runs or
mutant rows at once as there are cores.

On two cores most of the time goes into the C++ compile of the generated code.
The logic is compiled at Verilator's ``-Os``. Each initial block of a testbench,
with the tests it calls inlined, becomes one coroutine of up to 200,000 lines
that GCC needs minutes to optimize, while a run spends little time in it, so
files that hold such code and no logic are compiled at ``-O0``. In the trigger
engine's and the controller's testbenches the testbench is inlined into the root
class, and the file with its main sequence also holds the scheduler's loop
functions. We compile that file at ``-O0`` too, because optimizing it took
minutes per build, although the runs of these testbenches are slower for it.

Results
-------

The measured figures are in the README's results table, each with the target
that measured it. Coverage is measured by ``make ci`` (or ``make coverage``),
latency and the rate of the histogram by ``make test``, accuracy, drift and the
1,000 swaps by ``make test-long``, the mutant outcomes by ``make mutants``, the
netlist check by ``make gate`` and the proofs by ``make formal``. The long tier
was last run on the release's RTL of Crescent-TDC, which has changed since only
in assertion labels and the RAM wrappers' new shapes.

Digital trigger engine
----------------------

The trigger engine, ``ctdc_trig_top``, has a top-level testbench of its own,
``dv/tb/tb_ctdc_trig.sv``, written from the trigger engine interface
specification and the port list of the top level. It runs one word per channel
every cycle from an ADC model, drives the registers through the APB model and
checks every output cycle against a reference model. The build comes from its
``NumCh`` parameter (4 for the large build, 2 for the small one).

Testbench
~~~~~~~~~

============================ ==============================================================
Part                         What it does
============================ ==============================================================
``ctdc_trig_adc_bfm``        Draws piecewise-linear waveforms per channel in integer
                             femtoseconds (steps, ramps, pulses, clocked serial frames and
                             Gaussian noise) and samples them 32 times per cycle to 8-bit
                             codes. It presents gaps on request and dumps the samples for
                             the NumPy check.
``ctdc_apb_bfm``             The APB4 master of Crescent-TDC, shared. The testbench gives it
                             one wait-state rule: APPLY may take one to eight wait states,
                             every other transfer exactly one.
``ctdc_trig_ref_pkg``        The reference model (below).
``ctdc_trig_scoreboard``     Feeds the model the ADC words, APB signals and reset seen at
                             the ports, and compares every cycle: ``trig_o`` bit for bit
                             with its exact output cycle, every APB response with its
                             cycle, ``pslverr_o`` and read data, and ``irq_o``. While the
                             engine is in reset every output must be low. A predicted record
                             that never leaves, or a record that was not predicted, is an
                             error.
============================ ==============================================================

A test ends with 20 idle cycles, after which every predicted record must have
been seen. It passes only with no error from the scoreboard, the models or the
test, at least one checked APB response, and at least the number of checked
records that the test sets for itself, so a test that checks nothing fails. A
cycle watchdog (``+MAXCYC``, 400,000 cycles by default) fails a run that does
not finish.

The edge, pulse-width, runt and serial tests also dump the ADC samples, the
active set of their one APPLY, the ENABLE cycle and every record seen, and
call ``dv/scripts/ctdc_trig_check.py``, which recomputes the records with NumPy
on its own. A non-zero exit, or a script that cannot run, fails the test. The
dumps go to ``+DUMPDIR`` (``build/trig_dump`` by default). With
``+DUMP_MODEL`` the model's predictions are dumped in place of the records
seen, which checks the model against the NumPy check without a design.

Reference model
~~~~~~~~~~~~~~~

The model is a class in ``dv/tb/ctdc_trig_ref_pkg.sv`` that is stepped once per
rising edge with the inputs of that cycle. It applies the specification in the
plain sequential way:

* the staging registers, APPLY with its consistency rules, and the mark on the
  word presented two cycles after the setup phase,
* levels A, B and C sample by sample with hysteresis and the restart rules,
  then the qualifiers of every mode, with start-seen state cleared at a
  restart, the width saturated at 2^24 - 1, the runt same-sample rule and the
  serial history with its bit count,
* the accept unit one word per cycle in the word's judging cycle (input cycle
  + 5), with commands acting first in the word they meet, arming, holdoff in
  absolute sample positions, pending FORCE and the auto timer,
* the reciprocal table as ceil(2^27 / d) and the timestamp arithmetic modulo
  2^72,
* the register side: counters, the LAST_TS snapshot, IRQ_STATUS and the
  read value of every register in cycle n + 1.

Where the specification leaves a choice open the model takes the reading
below.

* STATUS.HOLDOFF, ARMED, SINGLE_DONE and FORCE_PENDING in a read with its
  setup phase in cycle n show the accept unit's state after judging the word
  of cycle n, and HOLDOFF compares the holdoff end with lane 0 of the word
  judged in cycle n + 1.
* IRQ_STATUS.SINGLE_DONE shows from two cycles after the judging cycle of the
  single trigger.

Tests
~~~~~

Every test runs on both builds. The tests are tasks in
``dv/tests/ctdc_trig_tests_*.svh``, selected with ``+TEST=``. Where a test
counts records or checks a timestamp on its own, the expected value is worked
out in the test from the stimulus and the specification, apart from the model.
The ``trig_review_*`` tests cover the cases of Design review, Digital trigger
engine, and the table names each case by its label there.

========================== ==================================================================
Test                       Checks
========================== ==================================================================
``trig_edge_*``            edge mode with a rising, falling or either slope on a random walk
                           through the hysteresis band, random levels and channels, NumPy
                           check
``trig_width_*``           pulse-width mode under each condition (below, above, inside,
                           outside), each polarity among them, NumPy check
``trig_runt_pos``,         runt mode of each polarity without the width condition, NumPy
``_neg``, ``_either``      check
``trig_runt_below``,       runt mode with the width condition, one test per condition, NumPy
``_above``, ``_inside``,   check
``_outside``
``trig_serial_rise``,      serial mode with the clock on rising or falling crossings, random
``_fall``                  frames holding a 12-bit pattern, NumPy check
``trig_single``            single mode: one record per burst of five edges, SINGLE_DONE and
                           ARMED, ARM re-arms, ARM while armed does nothing
``trig_auto_timeout``      auto mode with no signal at AUTO_TIMEOUT 0, 1 and random, forced
                           records exactly AUTO_TIMEOUT + 2 cycles apart at HOLDOFF 64
``trig_auto_meet``         a real edge at lanes 17, 0, 31 and 5 of the word in which the
                           timer forces a trigger: the real record wins
``trig_auto_holdoff``      HOLDOFF 20,000 samples, AUTO_TIMEOUT 200 words and an edge every
                           700 words: ten real records and no forced one, then one forced
                           record after the last edge
``trig_force``             FORCE alone (whole-cycle timestamp), FORCE meeting a real edge at
                           lanes 0, 13 and 31, FORCE while disabled ignored, FORCE during a
                           holdoff pending until its end
``trig_force_single``      FORCE as the single trigger, ARM and FORCE in one write, FORCE
                           beside a real single trigger not fired by the next ARM
``trig_force_after_done``  FORCE written while SINGLE_DONE is set: ignored, no FORCE_PENDING
                           and nothing fired by the next ARM
``trig_single_rearm``      after a single trigger, ARM with FORCE and ARM with a crossing at
                           lanes 0, 31 and two random lanes in the first word they meet:
                           one record from that word, SINGLE_DONE in STATUS and IRQ_STATUS
                           and ``irq_o`` after every round
``trig_enable``            ENABLE toggled 24 times under traffic in normal or auto mode
``trig_lane0``             lane 0 crossing with a borrow, n = d at lane 0, a sample on the
                           threshold, a fall to T - H (no crossing) and one code below it
                           (n = 0), timestamps computed in the test
``trig_cycle_wrap``        crossings before and after the 48-bit wrap of ``adc_cycle``, and a
                           FORCE pending over a gap at the last two cycles before the wrap,
                           taken on the word of cycle 0 with the timestamp 0
``trig_width_limits``      pulses of widths LO - 1, LO, LO + 1, HI - 1, HI, HI + 1, 1 and 2 HI
                           under all four conditions, record count and widths
``trig_width_saturate``    one pulse of 2^24 + 101 samples (about 524,300 cycles, run with
                           ``+MAXCYC=600000``) with HI = 2^24 - 2: one record of width
                           2^24 - 1
``trig_fast_square``       a crossing on every sample (16 of each slope per word) in width
                           and edge modes
``trig_serial_fast``       a serial clock on every second sample (16 clock crossings per
                           word) and a 64-bit pattern over 80 words, a frame with one bit
                           flipped
``trig_holdoff_midword``   crossings every three samples with HOLDOFF 10 (applied as 64) and
                           random values up to 364, so holdoffs end inside words
``trig_apply_stages``      APPLY set up at every offset from -6 to 15 cycles from a
                           trigger's input cycle, switching T_A between 100 and 140: the
                           record's lane follows the threshold of its own word
``trig_serial_restart``    a one-word gap or an APPLY mark inside a 12-bit pattern: no match,
                           and a match in every frame without one
``trig_review_t1``         T1, settings changed under a trigger in flight: APPLY of T_A = 60
                           (and of width mode) 0 to 8 cycles after the input cycle of a
                           crossing from 90 to 120 at T_A = 100, timestamp and mode of the
                           old set
``trig_review_t2``         T2, a restart while the signal is high: APPLY or a one-word gap
                           while high in positive runt mode on a full swing and in glitch
                           mode on 7,200-sample pulses falling 10 samples after the restart,
                           only the real runts and glitches trigger
``trig_review_t3``         T3, the auto timer, holdoff and FORCE: auto with HOLDOFF 100,000
                           samples and AUTO_TIMEOUT 500 words (no forced record), the timeout
                           meeting a real edge, FORCE beside a real single trigger and the
                           next ARM
``trig_review_t4``         T4, B and A crossed on one sample: full-swing steps at lanes 0 and
                           31 in both directions are no runts, real runts of both polarities
                           between them all are
``trig_review_t5``         T5, forced timestamps and the lane 0 boundary: FORCE pending over
                           gaps of 1 to 3 words gives exactly ``adc_cycle x 2^24`` of the
                           next word, lane 0 with a borrow, n = d at lane 0, lane 0 at cycle
                           0 wrapping to the top of the 72-bit range
``trig_regs``              ID and CONFIG from the register map, reset values, read-write
                           registers with random strobes, read-only writes refused, write-only
                           reads, APPLY with bit 0 or its strobe clear, unmapped addresses,
                           STATUS writes
``trig_apply_refuse``      every refusal rule with PSLVERR, CFG_ERR and its interrupt, W1C
                           with strobes, the active set kept, and the accepted boundary of
                           each rule
``trig_apb_timing``        200 back-to-back transfers of every kind answered in cycle n + 2,
                           APPLY in n + 9
``trig_counters``          TRIG_COUNT, FORCED_COUNT and GAP_COUNT under traffic, clearing
                           writes with all strobes low, a clearing write in the cycle of an
                           increment
``trig_last_ts``           snapshot reads before any LAST_TS0 read, LAST_TS0 set up two, one
                           and zero cycles before a record's cycle, the other words read after
                           the next record
``trig_irq``               each interrupt source with its enable and ``irq_o``, W1C with
                           strobes low, a W1C meeting a record's set
``trig_reset_traffic``     eight resets with records in flight in auto mode, none after the
                           reset, an access set up in cycle 0 after each
``trig_apb_reset_meet``    transfers set up during reset and transfers in progress when
                           ``rst_ni`` falls, answered in cycle 2 as if set up in cycle 0
``trig_random``            40 phases of random settings (one in six inconsistent), noisy
                           random waveforms or serial frames, gaps, FORCE, ARM, ENABLE,
                           interrupt and counter writes and register reads
========================== ==================================================================

The saturated width needs 2^24 samples, so ``trig_width_saturate`` is the one
long run of the list. The counters are not run to saturation, which would take
2^32 records.

Run list
~~~~~~~~

``dv/tests/trig_regress.list`` holds every test on both builds with a fixed
seed, and ``scripts/regress.sh`` builds the trigger engine testbench for lines
named ``trig_*``.

Results
~~~~~~~

In ``make test`` every line of ``dv/tests/trig_regress.list`` passes on both
builds, 48 tests each. A run checks from one record (``trig_width_saturate``)
to a few hundred (``trig_random``), bit for bit and at their exact cycles, and
the NumPy check agrees with the records of all sixteen dumped tests on both
builds.

The model's own predictions were also dumped with ``+DUMP_MODEL`` for the
sixteen dumped tests at three seeds each, and they agree with the NumPy check.
This was a one-off run outside the make targets.

Acquisition-memory controller
-----------------------------

The controller's testbench was written from Acquisition-memory controller
interface and the controller's top-level ports. It reuses the
project's APB master, ADC model, stream sink and clock module, and runs the
digital trigger engine beside the controller on the same ADC stream, so a
test can take triggers from the real engine or from a model.

Testbench
~~~~~~~~~

============================ ==============================================================
Part                         What it does
============================ ==============================================================
``tb_ctdc_acq``              Top level with ``ctdc_acq_top``, ``ctdc_trig_top``, the models
                             and the test dispatch, a cycle watchdog (``+MAXCYC``) and the
                             tasks a test can call.
``ctdc_trig_adc_bfm``        The ADC model of the trigger engine, with a pattern mode in
                             which every sample is a hash of its absolute sample index and
                             its channel, so a record shifted by one sample fails, and with
                             gaps and cycle jumps. It can also present one word every D
                             cycles, as the decimator sends them, with further pauses before
                             chosen words.
``ctdc_acq_tdc_bfm``         Events of several TDC channels per cycle on ``tp_i``, with
                             overflow flags, versions and unused lanes filled at random.
``ctdc_acq_trig_bfm``        Engine records on ``trig_i``. Both trigger models place a
                             trigger on a chosen sample, a chosen number of cycles before or
                             after its word.
``ctdc_axis_sink``           The stream sink of Crescent-TDC, with the data width, a TUSER
                             port and long-held TREADY stalls as parameters.
``ctdc_acq_ref_pkg``         The reference model (below).
``ctdc_acq_scoreboard``      Feeds the model the ports of every cycle and checks every
                             stream beat bit for bit and in order, that no record is missing
                             or extra, the AXI4-Stream hold rules, the header's earliest
                             cycle and deadline, the idle cycles of each packet, ``irq_o``
                             in every cycle, every APB answer and the outputs in reset.
============================ ==============================================================

Reference model
~~~~~~~~~~~~~~~

The model is a class stepped once per cycle with the ports' values. It applies
the specification in order: the delay line and its priming, W, F and the run
number, the distance and judgement of every trigger in its cycle p + 7 with
the specified order, the close, abandon and abort of records, the segment
ring, REC_COUNT and done, the header and every data beat (from its own copy of
the pattern hash, or from the samples as presented when a test leaves the
pattern), the counters, STATUS, IRQ_STATUS and every APB answer. Where the
specification leaves a choice open, the model takes these readings:

* STATUS.FULL rises at the last close, when every segment is complete or
  reading.
* A counter-clearing write set up in cycle n keeps the event of cycle n and
  drops that of cycle n - 1.
* A refused ENABLE sets CFG_ERR and IRQ_STATUS.ERROR from cycle n + 2.
* A header never appears before cycle x + 3 of its close, and a packet starts
  only while RD_ENABLE is set.
* Between a record being queued and its header, where a packet in flight
  cannot be seen at the ports, either answer to CLEAR is accepted. No run hit
  this window.
* With DEC.K above 0, a DELAY write that strobes byte 0 makes the next word
  not contiguous.
* The idle bound of paused input takes the fewest cycles between two writes of
  the packet when they are closer than D, and the bound of a writer that writes
  in every cycle when two writes are adjacent.

Tests
~~~~~

Every test runs on both builds. ``dv/scripts/ctdc_acq_check.py`` recomputes
the records of every test but the ``acq_dec_*`` tests with NumPy from its dump
(samples and triggers presented, beats received) and must agree with every
header and data beat. The script does not know DEC yet (the header field and
paused input), so the ``acq_dec_*`` tests are checked by the scoreboard alone.

========================== ==================================================================
Test                       Checks
========================== ==================================================================
``acq_smoke``              engine source, DELAY 20, records read out
``acq_outcomes``           every outcome as each trigger was built for: busy until a close
                           and at it, close at once, a record waiting for its words,
                           abandoned, aborted, done and its end, memory full and freed
``acq_tdc``                TDC source with several channels a cycle, overflow, versions
``acq_regs``               reset values, read-only and unmapped addresses, strobes, the
                           ENABLE check at each limit, layout refusals, CLEAR, counters,
                           a clearing write meeting an event, interrupts
``acq_stream``             random and long-held TREADY, RD_MASK changes, idle cycles with
                           acquisition running (gaps and jumps of both parities) and
                           stopped, header-only packets
``acq_random``             random layouts and traffic, both sources, jumps, RD_ENABLE changes
``acq_reset``              resets mid-record and mid-packet, an access in the first cycle
                           after each
``acq_review_a1`` to       one per case of Design review, Acquisition-memory controller (A1
``acq_review_a5``          to A5)
``acq_corner_window``      trigger samples on lanes 0 and 31, off = 0, PRE = 0 and PRE = REC,
                           d = -SEG_WORDS and one beyond, triggers before and after their
                           words, DELAY 0, odd, even and 127
``acq_corner_wrap``        records across the 48-bit cycle wrap
``acq_corner_breaks``      gaps and jumps in the pre-window and after the accept
``acq_corner_full``        memory full and freed by the readout, a close and a free in one
                           cycle
``acq_corner_count``       REC_COUNT reached and restarted
``acq_corner_seglog2``     every SEG_LOG2 from 3 to 9
``acq_corner_abort``       ENABLE low mid-record
``acq_corner_refuse``      CLEAR and layout writes refused while records are queued or a
                           packet is in flight
``acq_corner_busy``        a judgement and a close in one cycle
``acq_corner_dead``        the dead time after a record ending in word R1: a trigger on sample
                           32 x (R1 + 1) + PRE - 1 is early, one on 32 x (R1 + 1) + PRE is
                           accepted, with F counted from word R1 + 1
``acq_corner_reset``       reset mid-record and mid-packet with an access in cycle 0 after it
``acq_system``             the trigger engine and the controller on one ADC stream, the engine
                           in edge mode, DELAY 20: every record's sample PRE is the sample of
                           its engine trigger at the crossing, and its header carries the
                           engine's timestamp
``acq_system_pattern``     the same on the pattern samples with the full scoreboard
``acq_dec_paused_k1`` to   paused input at k 1, 3, 5, 10 and 16 with pauses of every length
``acq_dec_paused_k16``     (k 16, 3.5 M cycles a run, in ``regress_long.list``):
                           triggers judged before (d = -1) and after their words, a record
                           accepted in a pause that closes at once, busy in a pause, a jump
                           in the pre-window, after the accept and in cycles p + 4 to j, the
                           first word after a DELAY write, records across pauses, dead time
``acq_dec_regs``           DEC strobes, refusals while enabled and with a record queued, the
                           ENABLE checks (reserved mode, K > 16, peak detect with K = 0 or an
                           odd PRE), the header's DEC field under each mode
``acq_dec_header``         records queued under one DEC and read after a change (Design
                           review, Acquisition decimator, D5)
``acq_dec_idle``           readout idle cycles with paused input (k 1 to 3) against the
                           specified bound
========================== ==================================================================

The unit testbenches of ``ctdc_acq_delay``, ``ctdc_acq_trig``,
``ctdc_acq_write`` (with ``ctdc_acq_seg``), ``ctdc_acq_read`` and
``ctdc_acq_regs`` check each unit against a small model of their own and fail
when one of their listed corner cases was not reached.

The checkers of the controller's proofs (``formal/ctdc_acq_own_checks.sv`` and
``formal/ctdc_acq_stream_checks.sv``) are bound into the units of the
top-level testbench and of the delay, writer and readout unit testbenches, so
every property that is proved at a reduced size is also checked at the build
sizes in each of these runs.

Run lists
~~~~~~~~~

``dv/tests/acq_unit.list`` runs the unit testbenches, and
``dv/tests/acq_regress.list`` and ``dv/tests/acq_regress_b.list`` run every
top-level test on both builds but ``acq_dec_paused_k16``, whose two runs of
3.5 M cycles each took about 4 minutes apiece and are in the long tier. ``scripts/regress.sh`` builds the controller's
testbench for lines named ``acq_*`` and a unit testbench for ``unit_acq_*``.

System test of Crescent-TDC and the acquisition controller
-----------------------------------------------------------

The controller's block tests take TDC triggers from a model of the
trigger-position bus. The system testbench ``dv/tb/tb_ctdc_sys.sv`` puts
``ctdc_top`` and ``ctdc_acq_top`` on one clock instead, with ``tp_o`` of the
TDC driving ``tp_i`` of the controller directly and TRIG_SRC selecting one TDC
channel. The ADC words carry cycle numbers taken from the TDC's own
``cycle_o``, so every record is placed by a timestamp of the real TDC on the
time base of its samples. Like the block testbenches, it was written from the
interface specifications and the top-level ports.

======== ============================ ============================
Build    ``ctdc_top``                 ``ctdc_acq_top``
======== ============================ ============================
large    ``NumCh`` 8, ``NumEng`` 2    ``NumCh`` 4, ``NumTdc`` 8
small    ``NumCh`` 2, ``NumEng`` 1    ``NumCh`` 2, ``NumTdc`` 2
======== ============================ ============================

Testbench
~~~~~~~~~

============================ ==============================================================
Part                         What it does
============================ ==============================================================
``ctdc_macro_bfm``           The TDC's macro model, with its seeded bin widths or nominal
                             4 ps bins, and its true trigger times.
``ctdc_scoreboard``          The TDC's scoreboard and reference model, unchanged, so every
                             event on ``tp_o``, the time base, the arming rules and the
                             TDC's own stream log are checked as in ``tb_ctdc``.
``ctdc_sys_adc``             The ADC words (below). The word with cycle number c is
                             presented La cycles after ``cycle_o`` read c.
``ctdc_acq_scoreboard``      The controller's scoreboard and reference model, which judge
                             every trigger taken from ``tp_o`` and check every stream beat
                             against the samples as presented, every counter, STATUS,
                             IRQ_STATUS, ``irq_o`` and APB answer.
``ctdc_apb_bfm``             Two instances, one for each block.
``ctdc_axis_sink``           Two instances, for the TDC's 128-bit log and the controller's
                             256-bit stream.
============================ ==============================================================

The tests are in ``dv/tests/ctdc_sys_tests.svh``, and the testbench takes the
shared test support of ``dv/tb/ctdc_tb_support.svh`` like the other tops.

Time base, samples and settings
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

================================ ====================== ===============================================
Setting                          Value                  Reason
================================ ====================== ===============================================
Front-end latency La             64 cycles              A result arrives at most 58 cycles after its
                                                        edge's cycle, and the true time lies up to 3
                                                        cycles before that cycle, so every true time
                                                        is known before the word that holds it is
                                                        built.
Insertion offset O               2.5 cycles             The macro model's edges are the true times
                                 (5,555,555 fs)         plus O, and the TDC's OFFSET subtracts the same
                                                        value (2 cycles, fraction 0x800000), which is
                                                        exact in the 48.24 format. A perfect TDC
                                                        therefore stamps the true time.
Lt                               77 cycles              74 plus O rounded up to whole cycles
DELAY                            18                     Lt - La + 5, as the Delay line section of the
                                                        controller's interface gives it
Pattern                          0 to 254               a 64-bit mix of the absolute sample index and
                                                        the ADC channel, reduced modulo 255
Mark                             0xFF                   on every ADC channel, at the sample that holds
                                                        the true time of each trigger of the selected
                                                        channel, overflow results included
================================ ====================== ===============================================

The true time comes from the macro model's truth output, as its stop cycle and
its phase from the start of cycle S - 2. The driver turns it into the
testbench cycle that holds it and the phase inside that cycle, and marks
sample ``cycle_o`` x 32 + floor(32 x phase / T_ref) of that cycle. A counter
load makes the time base pass the same indices again, so a mark belongs to the
layout (epoch) in which it was placed.

The accuracy bound is derived from the table in use. For every code that an
interval in (T_ref, 2 T_ref] can give, we take the larger distance between
the code's fraction and the two ends of its bin in the macro model, and the
bound is the largest of these plus 1 fs. The gain stays 1.0, because every
table is loaded with V_ref = 0. With nominal 4 ps bins and the nominal table
the bound is 2.0 ps. The other tests load the table that an M-hit code-density
calibration gives on the model's own seeded bins (4 ps +/-40%), rounded to
whole hits, through the LUT window, and their bounds are 2.80 ps to within
0.01 ps in every run.

Checks
~~~~~~

Every packet of the controller is checked for the following:

* The header timestamp and version equal an event of the selected channel on
  ``tp_o`` bit for bit, without the overflow flag, and the source and channel
  fields name that channel.
* The start word and lane offset follow from s0 = t - PRE, where t is the
  sample named by the timestamp's cycle and its top five fraction bits.
* Every sample of every channel block is the sample of its absolute index
  s0 + i, the pattern or a mark, so sample PRE is the sample t.
* The record's own true time, the one nearest its timestamp, lies within the
  bound of the timestamp. Its mark is at sample PRE, or at PRE + 1 or PRE - 1
  only where the true time lies within the bound of the sample boundary that
  the timestamp crossed. Marks of other triggers inside a record are at their
  own true times.
* The number of packets equals the number of accepted triggers, and in each
  phase the selected channel's triggers have only the outcomes listed for the
  test.

``dv/scripts/ctdc_sys_check.py`` repeats the packet checks with NumPy from a
dump of the layouts, bounds, true times, ``tp_o`` events of the selected
channel and every beat of the stream (to ``+DUMPDIR``, ``build/sys_dump`` by
default). It finds the marks in each record on its own, compares their places
with the true times, and computes the pattern with its own copy of the mix. A
failing script, a missing dump or a missing Python fails the test.

The controller's model predicts the beats from the samples as presented, and
it keeps them. The testbench drops samples presented more than 8,192 cycles
before, so a record read out later than that would fail on unknown samples.

Tests
~~~~~

Every test runs on both builds. The selected channel is drawn from the seed.

==================== ==================================================================
Test                 Checks
==================== ==================================================================
``sys_smoke``        nominal bins and table, single triggers on every channel, 8-word
                     records, then 200-word records with PRE of 100 words, which hold
                     the marks of busy triggers and give early and full triggers
``sys_lanes``        every channel in one cycle with the selected one at each rank of
                     the edge phases, so on every lane of ``tp_o``, 12% overflow
                     results on every channel, OVERFLOW_COUNT against the overflow
                     events on ``tp_o``, 70% random TREADY
``sys_swap``         a table loaded through the window and swapped in during
                     acquisition, records of both versions
``sys_wrap``         four rounds, each with the TDC counter loaded 600 to 800 cycles
                     before 2^48 and the ADC cycle numbers following it, one trigger
                     placed a quarter cycle either side of the wrap, so that its record
                     holds the wrap, and traffic on every channel after it
``sys_delay``        DELAY 18, then DELAY 0 with 16-word segments (every trigger late or
                     early), then DELAY 6 with 64-word segments (the record is already
                     written when the trigger is judged and closes at once)
==================== ==================================================================

Run list and results
~~~~~~~~~~~~~~~~~~~~

``dv/tests/sys_regress.list`` runs each test on both builds, and
``scripts/regress.sh`` builds the system testbench for lines named ``sys_*``.

=============== ====== ======== ======= ===================== =========== ======= ====== ========
Run             Build  Cycles   Packets Packets one sample    Largest     Bound   Result Run time
                                        off, within the bound error (ps)  (ps)           (s)
=============== ====== ======== ======= ===================== =========== ======= ====== ========
``sys_smoke``   large  27,982   178     2                     1.99        2.00    pass   13
``sys_lanes``   large  47,423   404     7                     2.66        2.80    pass   16
``sys_swap``    large  37,343   261     6                     2.71        2.80    pass   12
``sys_wrap``    large  25,709   68      0                     2.62        2.80    pass   7
``sys_delay``   large  40,340   166     3                     2.65        2.80    pass   13
``sys_smoke``   small  27,203   191     3                     1.99        2.00    pass   7
``sys_lanes``   small  35,400   241     1                     2.73        2.80    pass   7
``sys_swap``    small  37,314   260     3                     2.74        2.80    pass   7
``sys_wrap``    small  25,261   63      0                     2.53        2.80    pass   5
``sys_delay``   small  40,245   166     3                     2.63        2.80    pass   6
=============== ====== ======== ======= ===================== =========== ======= ====== ========

The figures come from ``make test``, which runs
``dv/tests/sys_regress.list`` with the other run lists. The run times include
the NumPy check, with four runs at once. The large build simulates 2,000 to
3,500 cycles a second and the small one 4,000 to 7,000. The NumPy check agreed
with every packet of these runs. Further figures of the runs are these:

* ``sys_smoke``: the 200-word records held 124 (large) and 116 (small) marks of
  other triggers. The phase judged 15 triggers accepted, 16 busy, 20 early and
  108 full on the large build, and 29, 30, 42 and 59 on the small one.
* ``sys_lanes``: the selected channel left on each of the eight lanes in 42 to
  68 events (large) and on each of the two in 140 and 142 (small).
  OVERFLOW_COUNT read 47 and 41, the number of its overflow events on
  ``tp_o``.
* ``sys_swap``: 190 packets carried version 1 and 71 version 2 (large), 192
  and 68 (small).
* ``sys_wrap``: four packets held the wrap of the count on each build.
* ``sys_delay``: the three settings judged 80 accepted, 87 late and 84
  accepted (large) and 84, 84 and 80 (small), besides overflow results.

The same five tests also passed with two more seeds each on the large build
and six more on the small one (40 runs). Those seeds are in no run list, so
the runs were made outside the make targets and no make target repeats them.

Two faults planted in copies of the testbench outside the tree were caught by
the system checks and the NumPy check in ``sys_smoke`` and ``sys_lanes`` on
the small build, while both scoreboards reported nothing, because each block
behaved as its own model predicts:

* OFFSET programmed one sample (2^19) above the insertion offset: every
  packet was about 69 ps from its true time and one sample early.
* ADC words carrying the samples of the cycle after their cycle number: every
  record held the pattern of the wrong word and no mark at its own true time.

The NumPy check also failed on dumps edited by hand (one data byte, one true
time moved by a sample, one header moved by a sample, no packets) and stopped
on a line it could not parse.

Acquisition decimator
---------------------

The decimator's testbench was written from Acquisition decimator interface,
the decimator package and the top's ports, without the RTL bodies. It reuses
the project's APB master, ADC model, TDC and engine-record models, clock
module and test support. The samples are the ADC model's pattern or, chosen by
the test, a ramp, a constant, a step at a chosen sample or random words.

Testbench
~~~~~~~~~

============================ ==============================================================
Part                         What it does
============================ ==============================================================
``tb_ctdc_dec``              Top level with ``ctdc_dec_top``, the models, the test dispatch,
                             a cycle watchdog (``+MAXCYC``) and the tasks a test can call.
``ctdc_dec_ref_pkg``         The reference model, and ``dec_ref_convert`` and
                             ``dec_ref_reduce``, which the system test also uses.
``ctdc_dec_scoreboard``      Feeds the model the ports of every cycle and checks every
                             output word, the held values between words, every lane of
                             ``tp_o`` and the record on ``trig_o`` at L_DW and L_DT (lanes
                             left invalid must be 0), ``irq_o``, every APB answer and the
                             outputs in reset. It also writes the dump for NumPy.
============================ ==============================================================

Reference model
~~~~~~~~~~~~~~~

The model is a class stepped once per cycle. It keeps E, the partial words,
discards, orphaned words, the unsent flag, w_last and drops as the interface
defines them, decimates every interval and converts every lane and record.
Where the interface leaves a choice open, it takes these readings:

* An event in cycle e shows in reads set up in cycle e + 1 or later, and not
  in a read set up in cycle e.
* A counter-clearing write set up in cycle n keeps the event of cycle n, and a
  refused ENABLE shows CFG_ERR and IRQ_STATUS.ERROR from cycle n + 2.
* BUILDING is compared only when the partial word has held still for ten
  cycles around its sample point.
* ``irq_o`` must be high when an enabled status bit was set in its cycle and
  the one before, and low when none was set in its cycle or the two before.
* A MODE or K write while ENABLE is set is refused whatever its strobes.

Tests
~~~~~

Every test runs on both builds. ``dv/scripts/ctdc_dec_check.py`` rebuilds the
output words and converted timestamps with NumPy from the dumps of
``dec_modes``, ``dec_jumps``, ``dec_wrap`` and ``dec_random`` (input words and
triggers presented, outputs seen) and must agree with every one.

======================================== ==========================================================
Test                                     Checks
======================================== ==========================================================
``dec_smoke``                            boxcar at k = 2, words, triggers, STATUS and counters
``dec_modes``                            every k from 0 to 16 in every mode (peak detect from 1),
                                         the high k one mode at a time
``dec_handover``                         k = 4, 5 and 6 in every mode with dense triggers, BUILDING
                                         in the middle of a k = 6 interval
``dec_gaps``                             gaps on the first, a middle and the last word of
                                         intervals, and over the end of one and the start of the
                                         next
``dec_jumps``                            forward and backward jumps mid-interval and onto an
                                         interval's first word, with and without a partial word
``dec_enable``                           ENABLE lowered and raised mid-interval, words and triggers
                                         taken before it fell, a drop after ENABLE low between two
                                         intervals
``dec_wrap``                             the 48-bit wrap in the stream, triggers stamped before the
                                         wrap that arrive after it and the reverse, a trigger in the
                                         cycle of the wrap word
``dec_reset``                            reset mid-interval after a wrap, an APB transfer set up in
                                         cycle 0 and one in its access phase when the reset falls
``dec_boxcar_limits``                    boxcar means exactly half way, all-zero and all-255 input,
                                         at k = 16 too
``dec_peak_constant``                    peak detect on constant input
``dec_tdc_lanes``                        every TDC lane in one cycle with overflow lanes, in every
                                         mode, unused lanes with random contents leaving as 0
``dec_engine_record``                    an engine record with every field set
``dec_regs``                             reset values, read-only and unmapped addresses, strobes,
                                         W1C bits, counter clears
``dec_settings``                         MODE and K refused while enabled, every inconsistent pair
                                         refusing ENABLE with CFG_ERR, IRQ_STATUS.ERROR and
                                         ``irq_o``
``dec_random``                           settings, gaps, jumps both ways, wraps, ENABLE changes,
                                         resets, register traffic and triggers at random
``dec_gap_keeps_extended_time``          Design review, Acquisition decimator, D1
``dec_step_back_drops_follower``         D2
``dec_peak_trigger_on_pair_start``       D3
``dec_boxcar_trigger_at_sample_middle``  D4
======================================== ==========================================================

The unit testbenches of ``ctdc_dec_reduce`` (every mode at k = 0 to 6, then
random settings up to k = 16, against a sequential model), ``ctdc_dec_ts``
(every lane against a model of the interface's formulas in wide integer
arithmetic, with E at the 48-bit wrap and at exactly 2^47 from the newest
cycle, every mode and k, ENABLE changes and resets) and ``ctdc_dec_regs``
check each unit on its own. Counter saturation needs 2^32 events and is not
reached in simulation.

Run lists
~~~~~~~~~

``dv/tests/dec_unit.list`` runs the unit testbenches and
``dv/tests/dec_regress.list`` every top-level test on both builds.
``scripts/regress.sh`` builds the decimator's testbench for lines named
``dec_*`` and a unit testbench for ``unit_dec_*``.

System test with the acquisition decimator
------------------------------------------

The testbench ``dv/tb/tb_ctdc_sys_dec.sv`` puts ``ctdc_top``, the trigger
engine ``ctdc_trig_top``, the decimator ``ctdc_dec_top`` and
``ctdc_acq_top`` on one clock. The full-rate ADC words of ``ctdc_sys_adc`` go
to the engine and to the decimator, the TDC's ``tp_o`` and the engine's
``trig_o`` go to the decimator, and the decimator's outputs drive the
controller. The decimator's MODE and K and the controller's DEC always hold
the same setting, and DELAY follows the rule of the controller's interface,
which is the same for every k (18 for the TDC, 20 for the engine). Like the
other testbenches, it was written from the interface specifications and the
top-level ports.

======== ============================ ============================ ============================
Build    ``ctdc_top``                 ``ctdc_dec_top``             ``ctdc_acq_top``
======== ============================ ============================ ============================
large    ``NumCh`` 8, ``NumEng`` 2    ``NumCh`` 4, ``NumTdc`` 8    ``NumCh`` 4, ``NumTdc`` 8
small    ``NumCh`` 2, ``NumEng`` 1    ``NumCh`` 2, ``NumTdc`` 2    ``NumCh`` 2, ``NumTdc`` 2
======== ============================ ============================ ============================

Testbench
~~~~~~~~~

============================ ==============================================================
Part                         What it does
============================ ==============================================================
``ctdc_macro_bfm``,          As in the system test, with nominal bins and the nominal
``ctdc_scoreboard``,         table.
``ctdc_sys_adc``
``ctdc_trig_top``            The engine in edge mode on ADC channel 0 at level 128, with a
                             holdoff of a few records.
``ctdc_dec_scoreboard``      The decimator's scoreboard, which checks every output word,
                             converted lane and record, and every register answer.
``ctdc_acq_scoreboard``      The controller's scoreboard on the decimated stream, taking
                             the samples as presented.
``ctdc_apb_bfm``             Four instances, one for each block.
``ctdc_axis_sink``           Two instances, for the TDC's log and the controller's stream.
============================ ==============================================================

The tests are in ``dv/tests/ctdc_sys_dec_tests.svh``. A test runs phases, each
with one setting and one layout. Between phases both blocks are disabled, the
readout is drained, and the controller's records and both blocks' counters are
cleared.

Checks
~~~~~~

* Every lane of the decimator's ``tp_o`` and its ``trig_o`` equals, L_DT
  cycles after presentation, the input with its timestamp converted under the
  setting and ENABLE of the presentation cycle, or 0. The testbench follows
  the settings from the decimator's APB and tracks E from the input words on
  its own. The conversion is ``dec_ref_convert`` of the decimator's reference
  package.
* Every header timestamp is the converted timestamp of a trigger of the
  phase's source (the selected TDC channel without the overflow flag, or the
  engine), and its DEC field, source, channel, start word and offset agree with
  the phase and with s0 = t' - PRE.
* Every sample of every channel equals the decimation (``dec_ref_reduce``) of
  the full-rate samples of the driver's sample function, from input sample
  s' x D on for sample s' (the pair's 2D samples in peak detect), with s' on
  the extended time base.
* The number of packets checked equals the number the controller's scoreboard
  compared, and every phase has at least its number of packets. No trigger of
  the selected source is judged broken, out of range or late.

``dv/scripts/ctdc_sys_dec_check.py`` repeats the packet checks with NumPy from a
dump of the settings, the runs of full-rate words, every trigger taken by the
decimator and every beat (to ``+DUMPDIR``, ``build/sys_dec_dump`` by default),
with the full-rate samples of every record in a binary file beside it. It
computes E, the conversion and the decimation on its own. A failing script, a
missing dump or a missing Python fails the test.

Each wrap phase takes a new epoch of the driver's marks, because the counter
load passes the same counts again and a mark of a later phase would otherwise
appear in the samples of an earlier record.

Tests
~~~~~

The k of each test differ between the builds, so the two builds together run
every mode at k = 0, 1, 4, 5, 6, 10 and 16 (peak detect from k = 1).

==================== ===================== ===================== =====================================
Test                 k, large build        k, small build        Checks
==================== ===================== ===================== =====================================
``sys_dec_sample``   0, 1, 4, 10           0, 5, 6, 10           sample mode, TDC triggers on every
                                                                 channel, short records above k = 6
``sys_dec_peak``     1, 5, 10              4, 6, 1               peak detect with an even PRE
``sys_dec_boxcar``   0, 6, 4               1, 5, 10              boxcar, triggers moved to the middle
                                                                 of their D samples
``sys_dec_engine``   boxcar 4, peak 6,     sample 5, boxcar 1,   the engine's records converted and
                     sample 0              peak 4                selected by TRIG_SRC
``sys_dec_k16``      sample                peak, boxcar          k = 16 (``+DEC_MODE``), one record of
                                                                 one word after the first decimated
                                                                 word of an interval-aligned count
``sys_dec_wrap``     sample 0, boxcar 4    peak 1, sample 5      the TDC count loaded before 2^48,
                                                                 records before and after the wrap
                                                                 and one holding it
==================== ===================== ===================== =====================================

Run list
~~~~~~~~

``dv/tests/sys_dec_regress.list`` runs every test on both builds, with
``sys_dec_k16`` once for each mode, and ``scripts/regress.sh`` builds the
testbench for lines named ``sys_dec_*``.

=================== ====== ======== ======= ========
Run                 Build  Cycles   Packets Run time
                                            (s)
=================== ====== ======== ======= ========
``sys_dec_sample``  large  27,095   30      8
``sys_dec_peak``    large  24,023   20      11
``sys_dec_boxcar``  large  12,645   26      6
``sys_dec_engine``  large  7,439    17      3
``sys_dec_k16``     large  134,138  1       45
``sys_dec_wrap``    large  13,701   10      6
``sys_dec_sample``  small  27,089   28      5
``sys_dec_peak``    small  10,532   26      2
``sys_dec_boxcar``  small  24,017   21      6
``sys_dec_engine``  small  6,753    17      2
``sys_dec_k16``     small  134,136  1       41
``sys_dec_k16``     small  134,160  1       30
``sys_dec_wrap``    small  13,811   10      3
=================== ====== ======== ======= ========

The figures come from the runs of ``dv/tests/sys_dec_regress.list`` in
``scripts/regress.sh`` with two runs at once. The two small ``sys_dec_k16``
runs are peak detect and boxcar, in that order. The NumPy check agreed with
every packet. It also failed on dumps edited by hand (one data byte changed,
every trigger moved by a sample), and the lane checks and the NumPy check both
failed when the decimator was replaced by a pass-through at k = 0 in a copy
of the testbench outside the tree.
