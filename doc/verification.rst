Crescent-TDC verification
=========================

The block is verified at the top level by a module-based SystemVerilog
testbench that was written from the interface specification alone. The macro
BFM models the rings in integer femtoseconds (T_ref = 2,222,222 fs, start ring
near 50 ps, stop ring near 46 ps) with seeded per-bin widths of 4 ps +/-40%, a
consumed trigger arm, random conversion delays, an asynchronous calibration
source of up to one hit per cycle, ring-period monitor counts with drift and
fault injection. APB and AXI4-Stream BFMs drive the registers and take the log
under random backpressure. A transaction-level reference model in SystemVerilog
functions gives the true trigger times, histograms, tables, gains and ordered
timestamps, and the scoreboard checks every event for its value and for its
exact cycle, S + 72. A NumPy script recomputes the cumulative histograms and
the error statistics from the dumped data.

The histogram engine and the sort network also have their own testbenches.
Every run is self-checking, uses a fixed seed, starts from random initial
state and runs with the RTL assertions on.

Tests
-----

========================= ==========================================================================
Test                      Checks
========================= ==========================================================================
``latency``               exactly 72 cycles on every event over random codes, channels and delays
``all_channels``          every channel in one cycle with inverted code order, ties on channel
``edge_interval``         interval exactly on a reference edge, overflow codes, 48-bit counter wrap
``extrapolate``           codes below and above the table, nominal table accuracy
``arming``                arming rules, TRIG_EN toggled during a conversion, late results
``rebase``                offset change and counter load under traffic
``reset``                 reset under traffic, APB access in the first cycle after reset
``cal_accuracy``          M = 22 calibration, 20,000 triggers, rms and peak error, NumPy agreement
``cal_model``             histograms, tables and edges of every calibration against the model
``cal_swaps``             swaps under traffic, versions, manual swap, restore through the window
``cal_starve``            quiet channel and minimum holdoff, watchdog and starved status
``cal_stuck``             stuck code and a source locked to the clock fail the table
``cal_holdoff``           calibration between triggers at HOLDOFF = age + 80, none at age + 60
``drift``                 +2% and -2% ring drift without recalibration, rms error
``drift_ramp``            hit-weighted reference of a collection during a ring ramp
``drift_manual``          manual swap long after its collection while the rings drift
``drift_noref``           no fault without a reference
``drift_fault``           zero, swapped and equal counts, gain of 4, V past 2^24
``restore_ref``           stored table and reference restored on drifted rings
``swap_guard``            refused swaps of failed, scanning and unwritten tables
``stream``                drops, gap markers and records under random and sustained backpressure
``stream_rebase``         rebase markers with traffic and with a full FIFO
``load_good``             loaded tables the check passes, end cycle of the check, swap and use
``load_bad``              loaded tables the check refuses, LOAD_FAIL, interrupt, refused SWAP
``load_meet``             window accesses, SHADOW_LOADED, SWAP, scheduler and reset during a check
``regs``                  reset values, access types, PSTRB, PSLVERR, W1C precedence, counters
``reset_ports``           reset during calibration and streaming, first-cycle access on each port
``unit_hist``             histogram engine: back-to-back hits in every parity pattern, 2^M stop,
                          saturation, watchdog, scan and CDF words
``unit_sort``             sort network on 2 and 8 lanes
``release_load``          second trigger result in the release cycle S + 57 taken, for every age
``release_early``         second trigger result at S + 56 dropped as pending, for every age
``lut_clamp``             codes on both sides of the X = 0 and X = 2^26 - 1 clamps, gains 0.46 and 1
``rebase_defer``          rebase held past one to eight cycles of events, each rebase kind
``rebase_full``           FIFO and output register filled to the specified depth, rebase with no
                          free entry, one drop behind its marker
``window_rmw``            partly strobed LUT_DATA and EDGE writes, read back, swapped in, looked up
========================= ==========================================================================

The run lists are ``dv/tests/regress.list`` and ``regress_b.list`` (``make
test``) and ``regress_long.list`` (``make test-long``), which calibrates all
eight channels at M = 22 and runs 1,000 swaps. Failing tests that are known
stay in the lists and are named in ``dv/tests/known_issues.list``.

Coverage
--------

The CI regression is also the coverage run. ``make ci`` builds the testbenches
with Verilator line coverage and the RTL cover points (``--coverage-line
--coverage-user``), runs both lists of ``make test`` and merges the data of the
passing runs. ``make coverage`` does the same in its own folder, and ``make
test`` runs the lists without coverage. Counts taken before the first reset
ends come from the random initial state, so a bound checker zeroes them at the
cycle-0 edge of the testbench (and when ``rst_ni`` rises in the unit
testbenches).

``scripts/coverage_report.py`` prints lines and branches per file, the largest
uncovered areas and every cover point never hit. The run fails when lines or
branches are below 90%, when any cover point is missed, or when a report
section is missing or a line of the data cannot be parsed. Exclusions are
listed with their reasons in ``dv/coverage_waivers.txt``: logic that feeds
only assertions, functions evaluated at elaboration, and default arms that no
state encoding reaches. Cover points take no waiver.

The last coverage run (``make test COVERAGE=1 JOBS=4``) took 33 minutes on a
shared, heavily loaded machine, 17 of them for the five builds. It credited 51
of the 61 runs and reached 95.1% of lines and 98.3% of branches, with 46 of
the 55 cover points hit. The two sort unit runs did not build in that run,
because the runner did not yet compile the lane stage they now use; with that
fixed they pass on their own but have not been rerun with the whole list. The
other missed points and the runs that were not credited are listed in
``dv/tests/known_issues.list``.

Formal proofs and their matching simulation checkers are described in
``doc/formal.rst``. The mutant table in ``dv/mutants/mutants.tsv`` holds 30
deliberate one-line faults, each applied to a copy of the RTL by ``make
mutants`` and run against the test named in its row.
