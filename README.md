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
- AXI4-Stream log with drop counting, one gap marker per run of drops and
  rebase markers for counter loads and offset changes.

The ports, registers and timing are specified in `doc/interface.rst`, the
units and their contracts in `doc/microarchitecture.rst`, and the software
register header is `sw/ctdc_regs.h`.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | SystemVerilog RTL, file list `rtl/ctdc.f`, lint waivers in `rtl/lint/` |
| `dv/tb/` | top-level testbench: macro, APB and stream BFMs, reference model, scoreboard |
| `dv/tests/` | test tasks and run lists, known issues in `known_issues.list` |
| `dv/unit/` | own testbenches of the histogram engine and the sort network |
| `dv/scripts/` | NumPy recomputation of histograms and error statistics |
| `dv/mutants/` | the mutant table |
| `doc/` | interface, microarchitecture, design review |
| `syn/` | OpenROAD flow configuration, constraints and timing script |
| `sw/` | C register header |

## Running

The test command is `make ci`, which runs `lint`, `elab`, `test` and
`mutants`. `.ci/run` installs what is missing and calls it.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | Yosys elaboration of both builds with no latch, loop, undriven or multiply driven net |
| `make test` | every run in `dv/tests/regress.list` and `regress_b.list`, both builds, with assertions on and random initial state |
| `make test-long` | the long tier in `dv/tests/regress_long.list` |
| `make mutants` | the mutant table, each fault applied to a copy and run against its test |
| `make synth` | synthesis of the large build for ASAP7 and timing at 450 MHz (needs `FLOW_HOME`) |
| `make pnr` | the full OpenROAD flow of the large build (outside CI) |

## Measured results

Each figure names the target that measured it. The simulation figures come from
the fixed seeds of the run lists.

| Target | Requirement | Measured | Measured by |
|---|---|---|---|
| Accuracy after M = 22 calibration, 20,000 triggers | rms <= 1.6 ps, peak <= 5 ps | rms 1.30 ps, peak 3.65 ps over 20,002 events (channels 0 and 1), NumPy check agrees | `make test` (`cal_accuracy`) |
| Accuracy after +2% / -2% ring drift, no recalibration | rms <= 2.0 ps | rms 1.37 ps / 1.46 ps | `make test` (`drift`) |
| Latency | exactly 72 cycles on every event | 72 on every checked event of every run | `make test` |
| Swaps under traffic | 1,000, nothing lost, duplicated or half-written | 1,000 calibrated swaps, 155,039 events checked against the table of their version, small build, 78 M cycles | the `cal_swaps small 40` line of `make test-long` |
| Histogram rate | one hit per cycle | 2^22 hits collected in 4,200,826 cycles including the drain and scan | `make test` (`cal_accuracy`, `unit_hist`) |
| Clock | 450 MHz at the slow ASAP7 corner | worst setup slack +8.8 ps after synthesis (register to register +477 ps), before placement, measured before the last stream FIFO change | `make synth` |
| Size, large build | | 187,886 cells, 91,844 um2, 20 RAM macros | `make synth` |
| Formal proofs | | 7 of 7 proved by k-induction | `make formal` |
| Line and branch coverage | 90% | 99.9% of lines, 99.2% of branches, 38 of 45 cover points, measured before the last register-block timing change | `make coverage` |
| Mutants | 30, at most two waived | 28 killed, 2 waived as equivalent | `make mutants` |

The full eight-channel accuracy and drift runs of `make test-long` have been
run for two channels per run only (`+CH_MASK`), with the same figures as
above. Simulation runs at about 20,000 to 40,000 cycles a second for the
large build and 70,000 to 150,000 for the small one.

## Known issues

Known issues, missed targets and features not yet built are listed, each with
its reason, in `dv/tests/known_issues.list`.
