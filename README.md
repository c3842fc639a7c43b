# Crescent-TDC

Crescent-TDC is an eight-channel trigger interpolator for the trigger ASIC of a
14.4 GS/s real-time oscilloscope. It takes the lap codes of a Vernier TDC macro
and turns them into 48.24 fixed-point timestamps (a 48-bit core-cycle count and
a 24-bit fraction of the 2.22 ns core period) that leave on a trigger-position
bus exactly 72 core cycles after the stop edge. Each channel is calibrated by
code density into double-buffered tables that are swapped without a gap, and
ring drift is tracked with a gain between calibrations. Events are also logged
on a 128-bit AXI4-Stream port, and software reaches the block through 32-bit
APB4 registers.

```
              +-------------+  S+57  +-----------+  S+60  +------------+  S+64  +-------------------+
 macro ------>|   ingress   |------->|    lut    |------->|   drift    |------->|       merge       |---> tp_o (S+72)
 results      | input regs, |        | 2 banks x |        | 24x26 gain |        | sort, offset,     |
              | counter,    |        | 2048x24,  |        | multiply,  |        | FIFO, AXI4-Stream |---> stream log
 tag_o <------| pending     |        | swap      |        | divider    |        +-------------------+
              +------+------+        +-----^-----+        +-----^------+
                     | cal hits            | table writes       | monitor counts
              +------v------+        +-----+-----+              |
              | hist x ENG  |------->| cdf x ENG |       ring monitor
              | 2 x 2048x23 |  h[k]  | L[k], w   |
              +-------------+        +-----------+
 APB4 ------> seq: registers, arming state machines, calibration scheduler, interrupts ---> arms, irq_o
```

## Releases

Crescent-TDC is at release 1.0, and its ID register reads 0x43540100 (block
code "CT", version 1.0). Every feature of the requirements is built, and the
known-issues list holds no data corruption, hang or missing feature of it.
Since that release its RTL has changed only in assertion labels, which now
follow one rule, and in the RAM wrappers, which gained the acquisition
controller's macro shapes without changing the TDC's.

Release 1.1 adds the digital trigger engine below, whose ID register reads
0x54470100 (block code "TG", version 1.0). It is laid out whole at 450 MHz,
its netlist passes the gate-level check, and its proofs, coverage and mutants
meet their targets (results below).

Release 1.2 adds the acquisition-memory controller below, whose ID register
reads 0x41510100 (block code "AQ", version 1.0). Every feature of its
specification is built, its netlist passes the gate-level check, and its
proofs, coverage and mutants meet their targets. Like Crescent-TDC, it is laid
out unit by unit, and all seven units pass at 450 MHz. The whole block, past
global routing with positive slack, has not been routed to the end (see its
results and the known issues). A system test runs Crescent-TDC's
trigger-position bus into the controller. The known-issues list
holds no data corruption, hang or missing feature of any of the three
blocks.

The acquisition decimator below, with the controller's DEC setting (the
controller's ID now reads 0x41510101, version 1.1), is built and tested but
not yet released. Its proofs, the gate-level check of its netlist and its
layout are not done (see the known issues).

The tools were Verilator 5.052, slang 11.0, Yosys 0.69 with its slang front
end, SymbiYosys 0.68 with eqy and the yices, bitwuzla, boolector and abc
engines, Icarus Verilog 13.0, Python 3 with NumPy, gcc for the register header
check, ccache for the CI builds, and OpenROAD 26Q2 with the OpenROAD flow
scripts and their ASAP7 platform, whose fakeram7 SRAM and fakeregfile
register-file models stand in for the memories.

## Features

- Eight channels with two calibration engines (large build) or two channels
  with one engine (small build), both from the parameters of `ctdc_top`.
- Timestamp = stop-edge time minus the calibrated, drift-corrected interval
  minus a global insertion offset, with the fraction clamped to the trigger's
  cycle, so every group of events is sorted by fraction and the outputs are in
  time order.
- Exactly 72 cycles from capture to output for every event, with a 16-stage
  path after the last allowed result, a per-cycle odd-even merge sort and
  valid lanes packed from lane 0.
- Nominal linear table after reset, linear extrapolation past the calibrated
  span, overflow codes reported as flagged timestamps.
- Code-density calibration of 2^M hits (M = 16 to 22) at one hit per cycle
  through a banked read-modify-write histogram with forwarding, saturation and
  span checks, a collection watchdog and a round-robin scheduler.
- Hitless swap with an 8-bit version on every timestamp, automatic or manual,
  with a shadow-valid guard and restore of a stored table with its drift
  reference through the register window.
- Drift tracking from ring-period monitor counts with one shared radix-2
  divider, a hit-weighted reference per table and a pending gain for tables
  that wait for a swap.
- Check of tables loaded through the register window: order inside the span
  and the joins of the extensions are scanned before the table can be swapped.
- AXI4-Stream log through a FIFO of register-file banks (576 records in the
  large build, 192 in the small one) with drop counting, one gap marker per
  run of drops and rebase markers for counter loads and offset changes.

The ports, registers and timing are specified in Crescent-TDC interface
(`doc/interface.rst`), the units and their contracts in Crescent-TDC
microarchitecture (`doc/microarchitecture.rst`), and the software register
header is `sw/ctdc_regs.h`.

## Digital trigger engine

The digital trigger engine, `ctdc_trig_top`, is the first companion block of
Crescent-TDC and a top of its own in this repository. It watches the ADC
sample stream of up to four channels, 32 unsigned 8-bit samples per channel
and core cycle, and finds the trigger on an edge, on a pulse of a given
width, on a runt or at the end of a clocked serial bit pattern. Each accepted
trigger leaves on a fixed-latency trigger bus as a record with a timestamp in
the 48.24 format of the TDC, interpolated linearly between the two samples
around the threshold crossing.

```
 adc words  +--------------+ c2 +---------------+ c5 +--------------+ c6 +--------------+ c14
 ---------->|    front     |--->| width  serial |--->|    accept    |--->|    interp    |---> trig_o
 valid,     | selects,     |    | pulse, runt,  |    | mode, arming,|    | n/d by table,|
 cycle      | levels A B C,|--->| pattern       |    | holdoff,     |    | timestamp,   |
            | prefix scan  |    +---------------+    | force, auto  |    | record       |
            +------^-------+          ^              +------^-------+    +------+-------+
                   |                  |                     |                   |
 APB4 -----> regs: staging, APPLY mark, commands, status, counters, last record, interrupts ---> irq_o
```

Features:

- Large build with four ADC channels and small build with two, from the
  `NumCh` parameter of `ctdc_trig_top`. One primary source feeds levels A
  and B, and one clock source feeds level C, each with a threshold and a
  hysteresis.
- Every word of every cycle is judged, with no stall. Level states come from
  a parallel prefix over the 32 lanes with the state carried between words.
- Edge trigger on rising, falling or either slope. Pulse-width (glitch)
  trigger on positive, negative or either pulses with width below LO, above
  HI, inside or outside. Runt trigger of either polarity, optionally with the
  same width condition. Serial-pattern trigger on a 64-bit pattern and mask,
  with data sampled on level C crossings, up to 16 bits a word.
- Normal, single and auto arming, ARM, FORCE and ENABLE, holdoff in samples
  (at least 64) that ends mid-word, and at most one trigger per word.
- Settings are staged and applied by APPLY, whose mark travels down the
  pipeline with the word, so triggers in flight finish under the old settings.
  Inconsistent settings are refused with PSLVERR and a sticky CFG_ERR.
- Timestamps interpolated with a 255-entry reciprocal table and a split
  8 x 28 multiply to 19 bits of sub-sample phase. Every record leaves exactly
  14 cycles after the input register of the word holding its reference
  sample, with the mode, slope or polarity, measured width, forced flag and a
  16-bit sequence number.
- Counters of triggers, forced triggers and gaps, the last timestamp as a
  snapshot, and four interrupts.

The ports, registers and timing are specified in Digital trigger engine
interface (`doc/trig_interface.rst`), the units in Digital trigger engine
microarchitecture (`doc/trig_microarchitecture.rst`), and the software
register header is `sw/ctdc_trig_regs.h`. The file list is `rtl/ctdc_trig.f`.

## Acquisition-memory controller

The acquisition-memory controller, `ctdc_acq_top`, is the second companion
block of Crescent-TDC and a top of its own in this repository. It writes the
ADC sample stream of up to four channels, 32 samples per channel and cycle,
into on-chip SRAM divided into equal segments, and keeps one record per
segment: REC samples placed around a trigger from Crescent-TDC's
trigger-position bus or from the digital trigger engine. Each record is
aligned to its trigger to the sample, carries the 48.24 timestamp in its
header, and leaves in order on a 256-bit AXI4-Stream port while acquisition
goes on in the other segments.

```
 adc words  +-----------------+ q+2+DELAY +--------------------+ x+1 +-------------------+
 ---------->|      delay      |---------->|       write        |---->|        mem        |
            | input register, |           | W, F, runs, judge, |     | NumCh x 2 banks   |
            | contiguity,     |           | close, header,     |     | 256 x 256, header |
            | 2 SRAM banks/ch |           | bank writes        |     | RAM 64 x 128      |
            +-----------------+           +---^----------+-----+     +--+-----------^----+
 tp_i, trig_i +-----------------+  p+4        |          | close        | words     | requests
 ------------>|      trig       |------------+    +------v------+  +----v-----------+----+
              | select, t - PRE,|                 |     seg     |->|        read         |---> AXI4-Stream
              | R0, off, N      |                 | ring, done, |  | header, credits,    |
              +-----------------+                 | full, CLEAR |  | rotator, FIFO       |
                                                  +-------------+  +---------------------+
 APB4 -----> regs: layout settings and their rules, ENABLE check, CLEAR, status, counters ---> irq_o
```

Features:

- Large build with four ADC channels and eight TDC lanes, small build with
  two and two, from the `NumCh` and `NumTdc` parameters of `ctdc_acq_top`.
- A write of one word per channel in every valid cycle, never stalled or
  refused, at an address fixed by the word's own cycle.
- Trigger source: the engine's record or one TDC channel, with TDC
  overflow timestamps rejected and counted.
- Delay line of 0 to 127 words in SRAM, so that triggers that lag their
  words by up to 122 cycles are judged when their own word has been
  written.
- Segments of 8 to 512 words (64 down to 1), records of 32 to
  (SEG_WORDS - 1) x 32 samples with 0 to REC pre-trigger samples, and a
  record count after which acquisition is done.
- Every trigger judged once against the writer's state after that cycle's
  own write, with one outcome each: accepted, busy, early, late, range,
  full, overflow or broken. Records broken by a gap or jump, or aborted by
  ENABLE low, are counted and never sent.
- Readout of the oldest record as one packet (a header beat and REC/32
  beats per channel of the read mask), built by a lane rotator, under
  credits of an output FIFO, with any TREADY pattern.
- Layout settings writable only while acquisition is disabled and no record
  is queued, a consistency check at ENABLE, CLEAR, ten counters and four
  interrupts.
- A DEC setting (mode and k) for the decimated stream of the acquisition
  decimator. With k = 0 the controller works as before. With k > 0 a cycle
  without a word is a pause that keeps the run, the distance of a trigger
  advances only with contiguous words, and only a jump breaks a trigger.
  Every header carries its DEC, and ENABLE is refused in peak detect with an
  odd PRE. The ID reads version 1.1.

The ports, registers and timing are specified in Acquisition-memory
controller interface (`doc/acq_interface.rst`), the units in
Acquisition-memory controller microarchitecture
(`doc/acq_microarchitecture.rst`), and the software register header is
`sw/ctdc_acq_regs.h`. The file list is `rtl/ctdc_acq.f`.

## Acquisition decimator

The acquisition decimator, `ctdc_dec_top`, is the third companion block of
Crescent-TDC and a top of its own in this repository. It sits between the ADC
stream and the acquisition-memory controller and reduces each channel's
stream by D = 2^k (k = 0 to 16) in sample, peak-detect or boxcar mode, so that
the controller's 16,384 samples per channel can hold up to 65,536 times the
1.14 us they hold at full rate. It converts the timestamps of Crescent-TDC's
trigger-position bus and of the trigger engine's records to the decimated
time base, so the controller aligns its records to the decimated samples with
the sub-sample phase in the header. Crescent-TDC and the trigger engine keep
seeing the full-rate stream.

```
 adc words  +-----------------+ q+1 +-----------------+ q+4 +-------------------+ q+8
 ---------->|       in        |---->|     reduce      |---->|       pack        |---> adc_valid_o,
 valid,     | input register, |     | per channel:    |     | placement, w,     |     adc_cycle_o,
 cycle      | contiguity, E,  |     | tree, across-   |     | w_last and drops, |     adc_word_o
            | partial words   |     | cycle sums,     |     | output register   |
            +--+-----------+--+     | rounding        |     +---------^---------+
               | E         |        +-----------------+               |
               |           +------------------------------------------+ interval state and E, q+4
 tp_i, trig_i +v----------------+                                                 p+8
 ------------>|       ts        |------------------------------------------------------> tp_o, trig_o
              | boxcar offset,  |
              | epoch, shift    |
              +-----------------+
 APB4 -----> regs: MODE, K, ENABLE and their rules, status, counters, interrupts ---> irq_o
```

Features:

- Large build with four ADC channels and eight TDC lanes, small build with
  two and two, from the `NumCh` and `NumTdc` parameters of `ctdc_dec_top`.
  The outputs connect unchanged to the controller's inputs.
- Sample, peak-detect (the minimum and maximum of every 2D samples as a pair)
  and boxcar (the mean of D samples rounded half up) modes for every k from 0
  to 16 (peak detect from 1), with an in-word reduction tree and an
  across-cycle accumulation beyond one word. Every word of every channel is
  taken in every cycle, with no ready.
- An extended time whose low 48 bits are always the newest valid word's cycle
  and whose 16-bit wrap count steps only across the wrap, so decimated word
  numbers and converted timestamps continue across the 48-bit wrap.
- Exactly one output word for each aligned interval of D contiguous words,
  8 cycles after its last word. Intervals broken by a gap or jump are
  discarded and counted, and the interval after an unsent one is dropped when
  its number follows the last one sent, so the controller always sees a jump.
- Conversion of every TDC lane and the engine record in every cycle, 8 cycles
  after presentation: peak-detect triggers mapped to the first sample of
  their pair and boxcar triggers to the middle of their D samples, every other
  field unchanged. A converted timestamp resolves 2^(k - 24) T_ref, 8.7 ps at
  k = 16.
- MODE and K written only while disabled, a consistency check at ENABLE,
  four counters and two interrupts.

The ports, registers and timing are specified in Acquisition decimator
interface (`doc/dec_interface.rst`), the units in Acquisition decimator
microarchitecture (`doc/dec_microarchitecture.rst`), and the software
register header is `sw/ctdc_dec_regs.h`. The file list is `rtl/ctdc_dec.f`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file lists `rtl/ctdc.f` (Crescent-TDC), `rtl/ctdc_trig.f` (trigger engine), `rtl/ctdc_acq.f` (acquisition controller) and `rtl/ctdc_dec.f` (acquisition decimator), lint waivers in `rtl/lint/` |
| `dv/tb/` | top-level testbenches: macro, ADC, APB and stream BFMs, reference models, scoreboards |
| `dv/tests/` | test tasks and run lists, known issues in `known_issues.list` |
| `dv/unit/` | own testbenches of the histogram engine, the sort network, the trigger engine's prefix, width, serial, interpolation and register units, the acquisition controller's delay, trigger, writer, readout and register units, and the decimator's reduction, conversion and register units |
| `dv/gate/` | gate-level testbench for Icarus and the behavioural models of the ASAP7 macros |
| `dv/scripts/` | NumPy recomputation of histograms, error statistics, trigger records, acquisition records and decimated words and timestamps |
| `dv/mutants/` | the mutant table |
| `doc/` | interface and microarchitecture of each block, design review, verification, formal proofs |
| `formal/` | SymbiYosys harnesses, bound simulation checkers, eqy equivalence checks |
| `syn/` | OpenROAD flow configuration, constraints, timing script and layout report check |
| `sw/` | C register headers |
| `scripts/` | regression, elaboration, proof and mutant runners, coverage report, reciprocal table generator, register header check |

## Running

The test command is `make ci`, which runs `lint`, `elab`, `test` with
coverage, `formal` and `mutants`. `.ci/run` installs what is missing and calls
it. Synthesis, layout, the gate-level check and the long tier run outside CI
and need `FLOW_HOME` (the OpenROAD flow scripts) where they use the flow.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds of the four tops, the check of the generated reciprocal table, and the checks of the acquisition controller's and the decimator's C headers against their register maps |
| `make elab` | Yosys elaboration of both builds of the four tops with no latch, loop, undriven or multiply driven net |
| `make test` | every run in `dv/tests/regress.list`, `regress_b.list`, `trig_unit.list`, `trig_regress.list`, `acq_unit.list`, `acq_regress.list`, `acq_regress_b.list`, `sys_regress.list`, `dec_unit.list`, `dec_regress.list` and `sys_dec_regress.list`, both builds, with assertions on and random initial state (`COVERAGE=1` adds coverage) |
| `make coverage` | the same runs with line, branch and cover-point coverage, checked against the targets for each block |
| `make formal` | every SymbiYosys proof in `formal/` and the eqy equivalence checks of the waived mutants |
| `make mutants` | the mutant table, each fault applied to a copy and run against its test |
| `make test-long` | the long tier in `dv/tests/regress_long.list` |
| `make synth BUILD_SIZE=large` | synthesis for ASAP7 and timing at 450 MHz at the slow corner, before placement (`small` for the small build, `UNIT=ctdc_trig_top` for the trigger engine, `UNIT=ctdc_acq_top` for the acquisition controller, `UNIT=ctdc_dec_top` for the decimator) |
| `make pnr` | layout of the seven units one by one at the small-build parameters (`UNIT=ctdc_drift` for one, `UNIT=ctdc_top` for the whole block, `UNIT=ctdc_trig_top BUILD_SIZE=large` for the whole trigger engine, `UNIT=ctdc_acq_top` for the whole acquisition controller), each ended by the report check `syn/check.py` |
| `make pnr-acq` | layout of the acquisition controller's seven units one by one at the small-build parameters, each ended by `syn/check.py` (`ROUTE_CORES` sets the detailed router's threads of any layout) |
| `make gate` | the synthesized small-build netlists of Crescent-TDC, the trigger engine and the acquisition controller in Icarus from an unknown state, each on one top-level test (`UNIT=` selects one) |

## Measured results

Each figure names the target that measured it and the build it came from.
The simulation figures come from the fixed seeds of the run lists. Every
figure was measured on the release's RTL, constraints and flow settings,
except the rows for formal proofs, coverage, mutants and CI time, which come
from `bash .ci/run` of the present tree with all four blocks (the RTL of
Crescent-TDC differs from the release only in assertion labels and the RAM
wrappers' new shapes), and the layouts. The layouts of Crescent-TDC's seven
units, of the trigger engine and of the controller's units were run on the
present `syn/constraint.sdc`, with a 50 ps clock uncertainty for setup and
hold, a 25 ps hold repair margin and port delays taken from the propagated
clock at one of the design's own flops.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Accuracy after M = 22 calibration, 20,000 triggers | rms <= 1.6 ps, peak <= 5 ps | all eight channels: rms 1.35 ps, peak 4.00 ps over 20,008 events, NumPy check agrees (per channel below) | `make test-long` (`cal_accuracy large 31`), large build |
| Accuracy after +2% / -2% ring drift, no recalibration | rms <= 2.0 ps | all eight channels: rms 1.40 ps / 1.49 ps over 20,008 events each, worst channel 1.49 ps / 1.86 ps | `make test-long` (`drift large 32`), large build |
| Latency | exactly 72 cycles on every event | 72 on every checked event of every run | `make test` and `make test-long`, both builds |
| Swaps under traffic | 1,000, nothing lost, duplicated or half-written | 1,000 calibrated swaps, 155,039 events checked against the table of their version, 78.1 M cycles | `make test-long` (`cal_swaps small 40`), small build |
| Histogram rate | one hit per cycle | 2^22 hits collected in 4,200,855 cycles including the drain and scan | `make test` (`cal_accuracy`, `unit_hist`) |
| Clock, before placement | 450 MHz at the slow ASAP7 corner | worst setup slack +279 ps (register to register +279 ps), large build; +300 ps (+556 ps), small build | `make synth` |
| Clock, after layout | 450 MHz, WC and BC | every unit passes at both corners (layout table below) | `make pnr` |
| Size | | large build 150,406 cells, 90,665 um2, 20 SRAM and 18 register-file macros; small build 48,267 cells, 27,975 um2, 12 macros | `make synth` |
| Gate level | known control outputs from X, one top-level test | every control output known for 5,376 cycles after reset; 76 events exactly 72 cycles after capture with the specified timestamps and stream records | `make gate`, small build |
| Formal proofs | | 19 SymbiYosys proofs by k-induction (yices), the time order of the stream through the whole merge among them (five tasks, small build), and 2 eqy equivalence checks pass; with the trigger engine's ten, the acquisition controller's eight and the decimator's one, 40 of 40 in 485 s | `make formal` (in `bash .ci/run`, four cores, beside the test builds and three unit layouts) |
| Coverage | 90% of lines and branches, every cover point | 95.3% of lines (1,641 of 1,722), 98.6% of branches (696 of 706) of Crescent-TDC's RTL, every cover point of the four blocks (201 of 201) hit, over 318 of 318 passing runs, every exclusion with its reason in `dv/coverage_waivers.txt` | `make ci` (`make coverage`) |
| Mutants | 30, at most two waived | 74 rows of the four blocks: 68 killed, 6 waived (M07 and M25 of Crescent-TDC by eqy, M41 of the trigger engine, M60 and M64 of the acquisition controller and M73 of the decimator by miters, all in `make formal`) | `make mutants` (in `bash .ci/run`) |
| CI time | about 30 minutes on eight cores, under 90 minutes on two | 48.2 minutes (2,893 s) pinned to four of the eight cores (`taskset -c 4-7`) while unit layouts ran on the other four, for lint, elab, 318 runs with coverage, 40 proofs and 74 mutant rows; an earlier run pinned to two cores had built 20 of its 34 testbenches after 55 minutes, so the two-core figure is missed (known issue) | `bash .ci/run` |

Per-channel errors of the eight-channel runs, in ps:

| Channel | 0 | 1 | 2 | 3 | 4 | 5 | 6 | 7 |
|---|---|---|---|---|---|---|---|---|
| M = 22, rms | 1.32 | 1.30 | 1.37 | 1.44 | 1.29 | 1.33 | 1.43 | 1.32 |
| M = 22, peak | 3.54 | 3.22 | 4.00 | 3.92 | 3.24 | 3.46 | 3.94 | 3.61 |
| +2% drift, rms | 1.39 | 1.36 | 1.40 | 1.37 | 1.45 | 1.30 | 1.49 | 1.46 |
| -2% drift, rms | 1.86 | 1.71 | 1.41 | 1.33 | 1.31 | 1.32 | 1.41 | 1.52 |

The drift target has no peak figure. In the same `make test-long` runs
(`drift large 32`) the largest single error under drift is 8.4 ps at +2% and
10.9 ps at -2%, on codes outside the calibrated span (401 and 772 of the
20,008 events).

The top-level tests were also run on 313 fresh seeds (161 large, 152 small,
the long-tier tests among them) with no failure, on the tree before the two
fixes of the release audit (Design review, Release audit). Those runs are not
part of any make target.

### Layout

One whole-block layout of the small build was tried (`make pnr
UNIT=ctdc_top BUILD_SIZE=small`, 48,267 cells and 12 macros at 25% core
utilization). It went through floorplan, placement, clock tree and global
route, after which the worst setup slack at WC was -18.4 ps (total -66.2 ps),
on the path from the reset synchronizer to a fill register of the LUT. The
detailed router was then killed by the kernel for lack of memory at 50% of its
first iteration, with 19.2 GB in the router (20.0 GB peak for the run) and
5,247 violations still open, 2 h 21 min after the start, while a simulation
regression of two testbench builds ran beside it. The large build (150,406
cells) is larger still. The units are therefore laid out one by one at the
small-build parameters from the one `syn/config.mk` and
`syn/constraint.sdc`. A unit's ports get 20% of the cycle outside, because
the far side of each port is a register of a neighbouring unit. Input delays
are taken from the propagated clock at one of the unit's own flops, since in
the whole design one balanced tree clocks the neighbour too, and the earliest
input change is a fast-corner clock-to-Q of 35 ps. Setup and hold carry the
same 50 ps clock uncertainty, because no derate covers on-chip variation
between the launch and capture branches of the tree. Hold repair overfixes by
25 ps, since routing has taken up to 20 ps of hold slack from paths into the
register files, and it uses the PDK's HB hold buffers, up to one per instance
(`syn/ctdc_hold_buffers.tcl`). A unit input that feeds a register directly
therefore gets about 50 ps of hold buffers. `make pnr` lays out all seven
units, and each passes with every net routed, no detailed-router DRC
violation and no negative setup or hold slack at the WC and BC corners at
450 MHz.

| Unit | Standard cells, taps included | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Result |
|---|---|---|---|---|
| ctdc_ingress | 1,678 | +934 / +1,125 | +67.5 / +18.5 | pass |
| ctdc_hist (2 SRAM) | 6,563 | +865 / +1,328 | +60.8 / +16.4 | pass |
| ctdc_cdf | 3,910 | +718 / +1,258 | +62.8 / +19.7 | pass |
| ctdc_lut (4 SRAM) | 20,339 | +512 / +1,168 | +67.6 / +7.5 | pass |
| ctdc_drift | 19,252 | +234 / +1,036 | +60.7 / +20.8 | pass |
| ctdc_merge (6 register files) | 16,165 | +721 / +1,257 | +60.8 / +12.3 | pass |
| ctdc_seq | 8,139 | +548 / +1,233 | +61.0 / +18.4 | pass |

The table's figures come from `make pnr UNIT=<unit> BUILD_SIZE=small
NUM_CORES=2`, one run for each unit with two to four of them side by side, and
were checked by `syn/check.py`. ctdc_drift ran under the same constraints and
margins with the flow's default hold repair (BUFx2 buffers up to 20% of the
instances, `syn/` at commit 54a0dbd), which it passed within, and was not run
again with the HB buffers. Ingress took 4 minutes, cdf 12 (its router on one
thread), seq 17, drift 26, merge 32, hist 23 and lut 49 (not counting 70
minutes in which its router was held back for memory). The detailed router of
ctdc_lut peaked at 12.8 GB on two threads, and its first run was killed for
lack of memory beside the trigger engine's router.

In `make test`, simulation runs at about 20,000 to 40,000 cycles a second for
the large build and 70,000 to 150,000 for the small one.

### Digital trigger engine

The trigger engine's figures were measured on the present tree.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Latency | exactly L_TRIG cycles after the input register of the word | 14 cycles on every record of every run, checked bit for bit against the reference model | `make test` (`trig_regress.list`), both builds |
| Throughput | one word per channel every cycle, no stall | every word judged in every run, no ready on any port | `make test`, both builds |
| Tests | every mode, arming mode, command and corner case | 48 tests on each build, 96 of 96 runs pass, and the five unit testbenches pass | `make test` (`trig_regress.list`, `trig_unit.list`) |
| Independent check | NumPy recomputes the triggers from the dumped samples | agrees with every record of the 16 edge, pulse-width, runt and serial runs; interpolation error against the analog crossing with 8-bit codes and noise: rms 10 to 26 ps per run, peak 67 ps (one sample is 69.4 ps) | `make test` (`dv/scripts/ctdc_trig_check.py`) |
| Clock, before placement | 450 MHz at the slow ASAP7 corner, no path within 150 ps of the period | worst setup slack +727 ps (register to register +1,031 ps), large build, release 1.1; +742.0 ps (register to register +987.9 ps), small build | `make synth UNIT=ctdc_trig_top`, `BUILD_SIZE=small` for the small build |
| Size | | large build 53,614 cells, 7,665 um2, release 1.1; small build 51,672 cells, 7,312.0 um2; no macros | `make synth UNIT=ctdc_trig_top`, `BUILD_SIZE=small` for the small build |
| Clock, after layout | 450 MHz, WC and BC | whole large build flat: every net routed (71,143), no DRC violation, setup slack +430.5 ps (WC) and +653.9 ps (BC), hold slack +82.1 ps (WC) and +14.7 ps (BC) | `make pnr UNIT=ctdc_trig_top BUILD_SIZE=large NUM_CORES=4 ROUTE_CORES=2` |
| Gate level | known control outputs from X, one top-level test | every control output known for all 789 cycles after reset; 135 records (2 forced, 7 on lane 0, one wrapping at cycle 0) bit for bit and exactly 14 cycles after their input register, 69 APB checks; 53 s in Icarus | `make gate UNIT=ctdc_trig_top`, small build |
| Formal proofs | | prefix scan, front states and crossings, accept spacing and forcing rules, input-to-record latency and increasing timestamps (yices), and the serial qualifier's clock count, compaction and history against a sequential shift (bitwuzla), all by k-induction | `make formal` |
| Coverage | 90% of lines and branches of the trigger units, every cover point | 99.9% of lines (728 of 729), 99.0% of branches (283 of 286), every cover point hit | `make ci` (`make coverage`) |
| Mutants | at least 12 rows, each killed by a named test, at most one waived with a proof | 12 rows: 11 killed, M41 waived and proved equivalent by a SymbiYosys miter in `make formal` | `make mutants` |

The layout of the large build has 72,624 cells after repair (2,178 of them
taps, after hold repair inserted 9,478 HB hold buffers) in 9,242 um2 at the
flow's 45% core utilization. It took 2 h 17 min, 1 h 45 min of it in the
detailed router on two threads, which reached no violations in its seventh
pass and peaked at 18.9 GB. That is most of the machine's 24 GB, so no other
layout can run beside its router. The engine's first layout, under an earlier
input rule, stopped in clock-tree hold repair at the buffer limit (12,592
buffers, hold -223 ps at the ADC input registers), because the top's input
minimum delays were taken from the ideal clock against a tree about 250 ps
deep. Top inputs and outputs now take their delays from the propagated clock
at one of the block's own flops, as unit ports do, because in the chip one
balanced tree clocks the register on the far side too (syn/constraint.sdc
gives the reasons).

Both builds are above the 25,000 to 40,000 cells estimated for the large
build before its RTL was written. In the large build's report of `make synth
UNIT=ctdc_trig_top` the width qualifier (32 lanes of 24-bit widths
and compares, held over two stages) takes 32% of the area, the front 21%, the
serial qualifier 15%, the accept unit 12%, the interpolation 10% and the
registers 10%.

### Acquisition-memory controller

The controller's figures were measured on release 1.2's RTL, before the DEC
setting, except the rows of paused input, tests, coverage, mutants, the
gate-level check and the small build's synthesis, which come from the present
tree. With DEC at its reset value the controller behaves as release 1.2, and
every test of that release passes unchanged but for the ID's version.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Write rate | one word per channel in every valid cycle, no stall or refusal | every valid word written in every run; the writer has no ready and no refusal path | `make test` (`acq_*.list`), both builds |
| Readout, TREADY high, acquisition stopped | one beat a cycle apart from the specified idle cycles | 1 idle cycle after the header beat when off = 0 and 2 otherwise, none between channel blocks when off = 0 and 1 otherwise, none inside a block, at most 5 in a packet (large) and 3 (small); 2 idle cycles from a packet's last beat to the next header | `make test` (`acq_stream`), both builds |
| Readout, TREADY high, acquisition running | at most 3 + 2 x (channels - 1) idle cycles a packet, plus one per bank-phase break | after the header 2 or 3 (large), 1 to 3 (small); between blocks 1 (large), 0 or 2 (small); inside a block 1 in 3 of 61 packets (large) and 2 of 60 (small); at most 6 in a packet (bound 9) and 5 (bound 5) | `make test` (`acq_stream`), both builds |
| Readout, paused input (DEC.K >= 1) | at most 1 + M x (off != 0) + ceil(R / (D - 1)) idle cycles a packet, R its word reads | every packet of the paced tests within the bound, and the readout's unit testbench reaches it exactly for every D from 2 to 64 | `make test` (`acq_dec_idle`, `acq_dec_paused_*`, `unit_acq_read`), both builds |
| Dead time | the PRE samples of the next pre-window and the rest of word R1, no cycle lost | a trigger on sample 32 x (R1 + 1) + PRE - 1 is early and one on 32 x (R1 + 1) + PRE is taken, with F counted from word R1 + 1, in 8 records on each build | `make test` (`acq_corner_dead`), both builds |
| Header | on the port 3 cycles after the close when the readout is idle | every header checked against its earliest cycle and deadline | `make test`, both builds |
| Tests | every outcome, setting, command, both sources and the corner cases | 32 top-level tests on each build and 13 unit testbench runs, 77 of 77 runs pass, seven of the tests for DEC and paused input (k 1, 3, 5 and 10; k = 16 in the long tier) | `make test` (`acq_unit.list`, `acq_regress.list`, `acq_regress_b.list`) |
| Independent check | NumPy rebuilds the records from the dumped samples and triggers | agrees with every header and data beat of every dumped run (514 records over the 34 runs of the second list, measured on release 1.2); the `acq_dec_*` runs are not dumped, because the script does not know DEC (known issue) | `make test` (`dv/scripts/ctdc_acq_check.py`) |
| System test with Crescent-TDC | records aligned to the TDC's own timestamps | 5 tests on each build, 10 of 10 runs pass: every header equals its event on `tp_o` bit for bit, every record starts at the sample its timestamp names, and every true-trigger mark lies at PRE, or next to it only where the true time is within the accuracy bound (2.0 to 2.8 ps) of a sample boundary; overflow events rejected and counted, a table swap, the 48-bit wrap inside a record, and DELAY too short (every trigger late); NumPy agrees with every packet | `make test` (`sys_regress.list`), both builds |
| Coverage | 90% of lines and branches, every cover point | 100% of lines (717 of 717), 99.6% of branches (253 of 254), every cover point of the controller hit | `make ci` (`make coverage`) |
| Formal proofs | the five invariants of the specification, at reduced sizes where the full one does not close | segment ownership of writes and reads, one outcome per accepted trigger and records in accepted order (full segment range and cycle width, one or two channels), readout stream order and data under any TREADY (two channels, one lane of the word), the bank slot (four channels) and the delay line for every DELAY (one channel): 6 proofs by k-induction, 1 to 43 s each, with their checkers bound into the simulation runs | `make formal` (in `bash .ci/run`, two cores) |
| Mutants | at least 12 rows, each killed by a named test, at most two waived, each with a proof in `formal/` | 14 rows, two from each unit: 12 killed by unit tests and `acq_smoke`, M60 and M64 waived, each proved equivalent by a SymbiYosys miter | `make mutants`, `make formal` (in `bash .ci/run`) |
| Gate level | known control outputs from X, one top-level test | every control output known for all 644 cycles after reset; stream outputs 0 with TREADY held low through reset and the first 16 cycles after it (a TVALID flop without reset, planted in a copy of the netlist, fails this); 9 records (9 header and 72 data beats, one across the cycle wrap) bit for bit, each header exactly 3 cycles after its close, 30 beats held under TREADY low, 72 APB checks (ID version 1.1), with DEC at its reset value; 34 s in Icarus | `make gate UNIT=ctdc_acq_top`, small build |
| Clock, before placement | 450 MHz at the slow ASAP7 corner, no path within 150 ps of the period | worst setup slack +476 ps (input to register; register to register +1,047 ps), large build, release 1.2; +474.0 ps (register to register +911.8 ps), small build with DEC | `make synth UNIT=ctdc_acq_top`, `BUILD_SIZE=small` for the small build |
| Size | | large build 37,787 cells, 40,338 um2 with 19 macros (eight fakeram7_256x256, eight fakeram7_64x256, one fakeregfile_128x64, two fakeregfile_64x64); small build with DEC 30,193 cells, 22,046.7 um2 with 11 macros (release 1.2: 29,503 cells); the large build's figures are release 1.2's | `make synth UNIT=ctdc_acq_top`, `BUILD_SIZE=small` for the small build |
| Clock, after layout | 450 MHz, WC and BC, every net routed, no DRC | all seven units pass at both corners (table below); the whole small build passed global routing with +308.2 ps setup and +11.7 ps hold slack at WC under the earlier 20 ps hold uncertainty and was stopped in its detailed router's second pass | `make pnr UNIT=<unit> BUILD_SIZE=small NUM_CORES=2` (the units of `make pnr-acq`); `make pnr UNIT=ctdc_acq_top BUILD_SIZE=small ROUTE_CORES=2` (stopped in detailed routing) |

The large build is above the 15,000 to 30,000 cells estimated before its RTL
was written. In the report of `make synth UNIT=ctdc_acq_top` the delay line
(input register, even-delay and bypass register and output multiplexers,
11,844 cells) and the readout (output FIFO of four beats, output register,
previous word and rotator, 12,552 cells) take most of it.

The controller's seven units are laid out one by one at the small-build
parameters by `make pnr-acq`, from the same `syn/config.mk` and
`syn/constraint.sdc` as Crescent-TDC's units, so a unit's ports get the same
20% budget. The SRAM and register-file macros have all their pins on one edge.
In the delay and memory units, and in the whole block, they are therefore
placed in fixed columns (`syn/ctdc_acq_macros.tcl`) with that edge toward a
channel of cells, in a die sized around the columns, and the pins go on the
top and bottom edges. Those two units take 512 data bits from their ports
straight into input registers or macro pins, where hold repair puts most of
its HB buffers. The delay unit's die is 122.04 x 101.52 um at 65% utilization
after synthesis, and the memory unit's 143.64 x 174.96 um at 50%. Denser dies
were not tried.

| Unit | Standard cells, taps included | Setup slack WC / BC (ps) | Hold slack WC / BC (ps) | Result |
|---|---|---|---|---|
| ctdc_acq_trig | 3,400 | +997 / +1,393 | +68.0 / +22.5 | pass |
| ctdc_acq_delay (4 SRAM, 1 register file) | 11,430 | +618 / +895 | +76.6 / +6.8 | pass |
| ctdc_acq_write | 8,360 | +394 / +866 | +62.7 / +20.2 | pass |
| ctdc_acq_seg | 889 | +994 / +1,155 | +65.3 / +20.3 | pass |
| ctdc_acq_mem (4 SRAM, 2 register files) | 8,225 | +859 / +1,154 | +16.9 / +2.8 | pass |
| ctdc_acq_read | 15,497 | +894 / +1,109 | +64.8 / +21.1 | pass |
| ctdc_acq_regs | 4,684 | +756 / +1,046 | +58.3 / +19.7 | pass |

`make pnr-acq` lays out the seven units one after another. For the table each
unit was laid out by its own `make pnr UNIT=<unit> BUILD_SIZE=small
NUM_CORES=2`, two or three of them side by side and, for some, beside the
trigger engine's layout or a CI run. The trigger unit took 6 minutes, seg 3,
regs 8, write 16, mem 25, delay 30 and read 45 (5 of them paused for memory).
The memory unit's detailed router peaked at 7.1 GB.

The whole small build was laid out once more, with its macros in the same
kind of columns: acquisition banks on the outer edges and delay banks back to
back in the middle, so that each channel of cells faces one channel's
acquisition banks on one side and its delay banks on the other. The die
shrinks from 274 um square at 30% utilization to 224.64 x 174.96 um at 62%
(`make pnr UNIT=ctdc_acq_top BUILD_SIZE=small ROUTE_CORES=2`). Alone on the
machine it passed placement, clock tree and global routing, with +308.2 ps of
setup and +11.7 ps of hold slack at WC and no routing overflow, under the
earlier hold uncertainty of 20 ps and repair margin of 15 ps. Its detailed
router, on two threads, ended its first pass after 1 h 07 min with 10,883
violations and a peak of 14.8 GB, where the earlier run on four threads with
the larger die had 20.8 GB at 30% of that pass and was still growing. The
second pass went at the pace of the first, about an hour a pass, and was
stopped 10% in, so the whole block has not been laid out to the end.

Earlier whole-block runs on the large build failed detailed placement at 40%
utilization with a 2 um halo (buffers at the packed macro pins found no site)
and, at 30% with 20 um channels, reached global routing with +118.3 ps before
the router was killed for lack of memory at 24.3 GB, 20% into its first pass on
four threads (`make pnr UNIT=ctdc_acq_top BUILD_SIZE=large`).

### Acquisition decimator

The decimator's figures were measured on the present tree. Its proofs, the
gate-level check of its netlist and its layout have not been run (known
issues).

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Throughput | one word per channel every cycle and every trigger lane converted every cycle, no ready | every word taken and every lane and record converted in every run; no port has a ready | `make test` (`dec_regress.list`), both builds |
| Latency | L_DW and L_DT fixed for every mode and k | 8 cycles from an interval's last word to its output word, and 8 from a trigger to its converted lane or record, on every word, lane and record of every run, checked bit for bit against the reference model | `make test` (`dec_regress.list`), both builds |
| Tests | every mode at every k, every discard cause, the drop, the wrap and the corner cases | 19 top-level tests on each build, 42 of 42 runs pass, and 8 runs of the reduction, conversion and register unit testbenches pass | `make test` (`dec_unit.list`, `dec_regress.list`) |
| Design review | one test for each of D1 to D5 that fails on its fault | the tests of D1 to D4 each failed on a behavioural stand-in with its fault and passed on the other three (a one-off trial outside the make targets); D5 is the controller's `acq_dec_header` | `make test` |
| Independent check | NumPy recomputes the decimated words and converted timestamps from the dumped input | agrees with every word, lane and record of the dumped runs (`dec_modes`, `dec_jumps`, `dec_wrap`, `dec_random`) | `make test` (`dv/scripts/ctdc_dec_check.py`) |
| System test | Crescent-TDC and the engine through the decimator into the controller, every mode at k = 0, 1, 4, 5, 6, 10 and 16 across the builds | 6 tests, 13 of 13 runs pass: every converted lane and record at its cycle, every header against the TDC's or the engine's timestamp converted, with its DEC, and every sample against the decimation of the full-rate samples from the sample the header names; NumPy agrees with every packet | `make test` (`sys_dec_regress.list`), both builds |
| Coverage | 90% of lines and branches, every cover point | 99.8% of lines (539 of 540), 99.4% of branches (162 of 163), every cover point of the decimator hit | `make ci` (`make coverage`) |
| Mutants | two rows for each unit, each killed by a named test, at most one waived with a proof | 10 rows: 9 killed by top-level tests, M73 waived and proved equivalent by a SymbiYosys miter in `make formal` | `make mutants`, `make formal` |
| Clock, before placement | 450 MHz at the slow ASAP7 corner, no path within 150 ps of the period | worst setup slack +741.1 ps (register to output; register to register +972.9 ps), large build; +741.1 ps (register to register +1,056.9 ps), small build | `make synth UNIT=ctdc_dec_top`, `BUILD_SIZE=small` for the small build |
| Size | | large build 64,139 cells, 10,594.5 um2; small build 31,374 cells, 5,134.2 um2; no macros | `make synth UNIT=ctdc_dec_top`, `BUILD_SIZE=small` for the small build |

The large build is above the 20,000 to 40,000 cells estimated before its RTL
was written, and near the size whose whole-block layout took 19.2 GB of this
machine's 24 GB for the trigger engine. In the report of `make synth
UNIT=ctdc_dec_top` the reduction takes 23,951 cells, the conversion of nine
timestamps over eight stages 22,023 and the packing unit 14,441. At k = 0 every
word leaves unchanged after eight cycles, so the word path holds at least
seven words of 1,024 bits in flops in the large build. A trial synthesis of
the reduction without peak detect, outside the make targets, had about 10,000
fewer cells, so its minimum and maximum trees take most of that unit. The
first synthesis, before the tree took its exact widths, had 69,905 cells.

## Known issues

Known issues, missed targets and features not yet built are listed, each with
its reason, in `dv/tests/known_issues.list`. There are four:

- The acquisition controller has no finished whole-block layout. It is signed
  off unit by unit, and all seven units pass at 450 MHz (`make pnr-acq`). The
  whole small build (`make pnr UNIT=ctdc_acq_top BUILD_SIZE=small
  ROUTE_CORES=2`) passed global routing with +308.2 ps setup and +11.7 ps hold
  slack at WC under the earlier hold uncertainty of 20 ps, but its router
  takes about an hour a pass on the two threads that keep it in this machine's
  memory and was stopped in its second pass (see its results above).
- The acquisition decimator is built and tested but not signed off. Its
  SymbiYosys proofs, the gate-level check of its netlist and its whole-block
  layout have not been run, so it is not released. At 64,139 cells after
  synthesis its large build is above the plan's estimate (see its results).
- The controller's NumPy check (`dv/scripts/ctdc_acq_check.py`) does not know
  the DEC setting, so the tests of paused input are checked by the
  scoreboard alone.
- CI time on two cores is missed. `bash .ci/run` took 48.2 minutes pinned to
  four cores beside unit layouts; a run pinned to two cores had built 20 of
  its 34 testbenches after 55 minutes, and at the ratio measured then between
  two and six cores it would take about 110 minutes, above the 90-minute
  figure and close to CI's limit.
