Acquisition decimator microarchitecture
=======================================

The decimator has five units under ``ctdc_dec_top``. Words pass the input
unit, the reduction and the packing unit on a fixed pipeline, and triggers
pass the conversion unit beside them on one of their own. The two paths meet
only at the extended time E, which the input unit hands to the conversion
unit. Shared types, widths and latencies live in ``ctdc_dec_pkg``.

Every stage holds at most one add or compare of 32 bits or fewer. Wider
arithmetic (the 48-bit cycle steps, the 72-bit boxcar subtraction, the
epoch compare) is split in halves or thirds over consecutive stages.

Units
-----

=================== ===================================================================
Unit                Contents
=================== ===================================================================
ctdc_dec_in         ADC input register, contiguity, extended time E, the interval position c mod D, partial-word state and discards
ctdc_dec_reduce     per channel: the in-word tree (pick, minimum, maximum and sum over groups of lanes), the across-cycle accumulation, rounding
ctdc_dec_pack       placement of each cycle's samples into the output word, w_last and drops, output register, w and ``adc_valid_o``
ctdc_dec_ts         conversion of the TDC lanes and the engine record: boxcar offset, extended cycle, shift by k, fixed latency
ctdc_dec_regs       APB4 registers, settings rules, status, counters, interrupts
=================== ===================================================================

Interfaces between units
------------------------

The registers unit drives ``enable`` and ``dec`` (MODE and K) to the input and
conversion units. MODE and K change only while ENABLE is clear, and every
word and trigger carries the setting of the cycle it was taken in down its own
pipeline, so a write after ENABLE falls never reaches one in flight.

The input unit drives ``ext`` (``ext_t``) to the conversion unit. In cycle t it
holds E after the valid words presented up to cycle t - 4 (``ExtLag``), with
``seen`` clear until the first valid word after reset.

Events for the counters and interrupts reach the registers unit as one
``dec_event_t`` a cycle, aligned to the event cycles of the interface: a sent
word in its output cycle, a discard in cycle q + L_DW of the word or gap that
caused it, a drop in the cycle its word would have left, and the number of
valid lanes and records converted in their output cycle.
