Acquisition-memory controller microarchitecture
===============================================

The controller has two paths that meet only in the writer. Words pass an input
register, a contiguity check and the delay line, and reach the writer, which
writes one word per channel in every valid cycle into the filling segment at
an address fixed by the word's own cycle. Triggers pass an input register, the
source select and two window stages, and then three distance stages inside
the writer, which judges each one against its state after that cycle's own
write. A closed record's header goes into the header RAM, and the readout
sends the oldest complete segment as one AXI4-Stream packet while the writer
goes on. The ports, registers and timing are given in the acquisition-memory
controller interface specification.

Stages
------

Trigger path, counted from the cycle p in which a trigger is presented:

======= ============================ ==================================================
Cycle   Register                     Contents
======= ============================ ==================================================
p + 1   ``ctdc_acq_trig`` input      ``tp_i`` lanes and the engine record, valid bits reset
p + 2   select                       the chosen trigger (lowest matching TDC lane, or the engine)
p + 3   window low                   t[31:0] - PRE with its borrow, t[52:32], ENABLE (armed)
p + 4   ``window_o``                 R0, off, N and the record fields
p + 5   ``ctdc_acq_write`` distance  (W - R0)[23:0] with borrow, advance, N - 1 - advance, run number
p + 6   saturated distance           (W - R0) as 12 bits, saturated to -1,024 .. 1,023, advance
p + 7   judgement                    d and N - 1 - d; outcome, accept and close-at-once
======= ============================ ==================================================

Word path, counted from the cycle q in which a word is presented:

=================== ============================ ==========================================
Cycle               Register                     Contents
=================== ============================ ==========================================
q + 1               ``ctdc_acq_delay`` input     valid, cycle and words; successor of the newest valid cycle
q + 2 + DELAY       writer input                 valid, contiguous, cycle, words (SRAM read data or a register)
q + 3 + DELAY       memory write                 address and words of the writer's word
=================== ============================ ==========================================

Readout, counted from the cycle s in which a packet starts:

======= ============================================================
Cycle   Work
======= ============================================================
s       header RAM read at the read index, ``read_start_o``
s + 1   header data, RD_MASK and DEC taken, first word request from the header data
s + 2   header beat in the output register
later   word requests while credits last, RAM data a cycle after the grant, rotator, FIFO, output register
======= ============================================================

Unit contracts
--------------

=================== ================================================ ==========================================
Unit                Inputs                                           Outputs
=================== ================================================ ==========================================
``ctdc_acq_trig``   ``tp_i``, ``trig_i``, layout, ENABLE             ``window_o`` in p + 4
``ctdc_acq_delay``  ADC ports, DELAY and its load pulse, DEC.K       ``info_o``, ``word_o`` at the writer
``ctdc_acq_write``  writer input, window, layout, ENABLE, CLEAR,     memory write, header write, ``close_o``,
                    ring state                                       ``event_o`` (one cycle late), ``status_o``
``ctdc_acq_seg``    ENABLE, start, CLEAR, close, read start, free    ring state
``ctdc_acq_mem``    memory write, word request, header ports         grant, read data, header read data
``ctdc_acq_read``   ring state, header data, grant, read data        header read, word requests, stream, free
``ctdc_acq_regs``   APB, events, status, free                        layout, ENABLE, RD_ENABLE, RD_MASK, pulses
=================== ================================================ ==========================================

The layout settings change only while acquisition is disabled and no segment
is complete, so the units read them directly or keep copies one cycle late.
``start_o``, ``clear_o`` and ``delay_load_o`` are high in cycle n + 1 of the
write that causes them.

ctdc_acq_trig
-------------

t is the concatenation of the timestamp's cycle and its sample index, so the
window needs one subtract of PRE, split at bit 32. The low half and its borrow
are registered with the high 21 bits, and the next stage takes the borrow
from the high half. R0 and off are then bit fields of t - PRE, and N adds one
to REC/32 when off is not zero. ENABLE is sampled with the low half, which is
the cycle the specification calls the start of the window arithmetic. Every
field of ``window_o`` is zero when it is not valid.

ctdc_acq_delay
--------------

The contiguity of a word is decided at the input, before the delay, because
the line keeps every cycle's entry in order. The previous cycle plus one is
registered a cycle ahead, so the input stage only compares 48 bits.

With DEC.K > 0 a cycle without a word is a pause. The previous-valid bit and
the successor are then held through it, so the compare is against the newest
valid word before the word, however long ago it came. With DEC.K = 0 both
follow the input register in every cycle.

A free-running 7-bit entry pointer writes the words of each channel into two
64 x 256 one-port banks, alternating with the pointer's bit 0, and valid,
contiguous and cycle into one 128-entry register file. An entry written in
cycle x is read in cycle x + DELAY for an odd DELAY, so from the other bank,
and its read data are the output. For an even DELAY the entry is read a cycle
earlier, in x + DELAY - 1, which is again the other bank, and one register
stage follows. DELAY = 0 takes the input register through that same register. Gap
entries are not written into the word banks.

The RAMs are not reset. A priming counter, cleared by reset and by the DELAY
load, holds the output's valid and contiguous bits low until the entry being
read was written after the clear. A load also clears the previous-valid bit,
so the first word after it starts a run.

ctdc_acq_write
--------------

The writer keeps W (the newest valid cycle), F and a 4-bit run number that
steps in every cycle without a contiguous word. F is 0 with no segment
filling, 1 after a jump word, and otherwise counts up to SEG_WORDS. With
DEC.K > 0 a cycle without a valid word is a pause, which keeps W, F, the run
number and a set record.

Distance. The window register is met with W and the run of the cycle before.
W - R0 is taken as two 24-bit halves in two stages, and the result is
saturated to a 12-bit signed value, beyond the reach of every compare. The
third stage adds the advance and forms N - 1 - d, the words still to come up
to R1. The advance is a 2-bit count carried with the trigger. It starts at one
for the judging cycle's own word and counts the contiguous words of cycles
p + 4 to p + 6, so the third stage is one add with the contiguous bit of
p + 6 as its carry, and N - 1 - advance is kept beside it in the same way. A
run advances W by one word per contiguous word, so the distance is right
whenever the run number has not changed. With DEC.K = 0 every cycle of a run
has a contiguous word, so the advance of a trigger that is not broken is
always four.

Judgement. Every compare runs on registers: d against F before the write, d
against SEG_WORDS and -SEG_WORDS, and N - 1 - d against 0. The valid and
contiguous bits of the cycle's own word then pick the result that holds for F
after the write (0 after a gap, 1 after a jump, F + 1 up to SEG_WORDS
otherwise). A pause in the judging cycle leaves the word out of d, so the
compares for it are taken one word lower on the same registers: d > F for
early or late, d <= -SEG_WORDS for range, and N - 1 - d < 0 for a close at
once. The outcome follows the specification's order in one priority chain.
Broken is a change of the run number or a cycle without a contiguous word
that is not a pause, and busy is a set record that is not abandoned in the
same cycle.

Record. An accepted trigger loads a countdown of the words up to R1, which
every contiguous word decrements, and the record closes when its last word is
at the input. With N - 1 - d at or below 0 the record closes in the judging
cycle. The header, including the sequence number, is written in the close
cycle from the record's fields or, for a close at once, from the judged
trigger's. A non-contiguous cycle before the close abandons the record, and
ENABLE low aborts it.

Writes. The writer's word is written one cycle later, registered, at the
filling segment's base plus the cycle's low SEG_LOG2 bits, which also puts it
in the bank of its cycle's parity. Events are registered once and reach the
registers a cycle after they happen.

ctdc_acq_seg
------------

The ring is the read and fill indices, the number of complete and reading
segments, a reading flag, a full flag, the REC_COUNT tally with the done flag,
and an availability register (a free segment exists and acquisition is not
done). The fill index is kept equal to the read index plus the count, and its
segment fills while ENABLE and the availability register are both set. A
close and a free in one cycle both take effect. Both indices are taken modulo
the number of segments of the present SEG_LOG2, so a SEG_LOG2 write after a
drain keeps every address inside the memory.

ctdc_acq_mem
------------

Each channel has two 256 x 256 banks behind ``ctdc_ram_sp``, one for even and
one for odd word addresses. A write goes to every channel's bank of its
address parity. A word request is granted unless it is for the bank being
written in the same cycle, so the write always wins its bank and the readout
retries. The read data of the granted channel and bank are selected with the
request's registered channel and bank. The header RAM is one 64 x 128
``ctdc_ram_2p``.

ctdc_acq_read
-------------

A packet starts when RD_ENABLE is set, a complete segment is queued and no
packet is in flight. The header read is issued in the start cycle, and in the
next cycle the header data give the output register its header beat, the
packet's channel mask and the first word request, so the header beat is on
the port two cycles after the start.

Word requests walk the channels of the mask in ascending order and, in each,
the stored words k = 0 to N - 1 from the header's start slot around the
segment's ring. A refused request holds its address. A request that completes
a beat needs a credit, and the credits count the four entries of the output
FIFO less the beats in the RAM stage and in the FIFO, so read data are never
dropped under backpressure. The rotator keeps the previous word and, with off
set, builds beat k from lanes off to 31 of word k and lanes 0 to off - 1 of
word k + 1. The block's first word then only loads the previous word. The
output register takes the header beat or the FIFO head, and it holds while
TREADY is low. ``read_free_o`` is the acceptance of the last beat. The header beat takes DEC
from the layout, like the beats per channel, because DEC cannot change while
a segment is complete or reading.

Measured in the readout's own testbench (``unit_acq_read`` in ``make test``)
with TREADY high, the idle cycles are 1 (off = 0) or 2 (off not 0) after the
header beat, and one more when the first request meets the writer's bank. Between channel blocks there is no idle cycle
with off = 0 and one with off set, plus one for the bank phase when the block
has an odd number of words while the writer writes. From the acceptance of a
packet's last beat to the next header beat there are two idle cycles.

The same testbench runs a writer that writes one word every D = 2 to 64
cycles. The measured idle cycles of every packet stay within the interface's
bound, and some packets reach it for every D. With D = 2 a long packet has
about one idle cycle per beat, because the reads stay in phase with the
written bank once they have met it.

ctdc_acq_regs
-------------

``ctdc_acq_regs`` decodes the address in the setup cycle's register, holds
the control and layout registers, applies the layout refusal, the ENABLE
check and the CLEAR rule in cycle n + 1, and drives the response in cycle
n + 2. The ENABLE check adds DEC, with ``ctdc_dec_pkg::dec_valid``, and an
even PRE in peak detect. It also holds IRQ_ENABLE. ``ctdc_acq_regs_stat`` holds the counters,
the sticky CFG_ERR, the interrupt status and ``irq_o``.

Storage
-------

=================================== ============== ====================== =====================
Storage                             Shape          Macro (ASAP7)          Large / small build
=================================== ============== ====================== =====================
acquisition banks                   256 x 256      ``fakeram7_256x256``   8 / 4
delay line word banks               64 x 256       ``fakeram7_64x256``    8 / 4
delay line valid, contiguous, cycle 128 x 50       ``fakeregfile_128x64`` 1 / 1
header RAM                          64 x 128       ``fakeregfile_64x64``  2 / 2
=================================== ============== ====================== =====================

Everything else is in flops, the largest pieces being the readout's output
FIFO (four beats of 259 bits) and the delay line's bypass and even-delay
register (one word per channel).
