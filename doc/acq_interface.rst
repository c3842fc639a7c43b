Acquisition-memory controller interface
=======================================

The acquisition-memory controller, ``ctdc_acq_top``, writes the ADC sample
stream of up to four channels, 32 samples per channel and core cycle, into
on-chip SRAM divided into equal segments. Each segment keeps one record: a
window of REC samples placed around a trigger timestamp, taken from the
trigger-position bus of Crescent-TDC or from the digital trigger engine. A
record is aligned to its trigger to the sample and carries the full 48.24
timestamp in its header. Complete records leave in order on a 256-bit
AXI4-Stream port while acquisition goes on in the other segments. Software
reaches the controller through 32-bit APB4 registers.

We describe the controller as software and a testbench see it. The units
inside are described in the acquisition-memory controller microarchitecture
notes.

Builds
------

Both builds come from one parameter set.

======== ========= ========== ==============================================
Build    ``NumCh`` ``NumTdc`` Memory
======== ========= ========== ==============================================
large    4         8          512 words of 32 samples per channel
small    2         2          512 words of 32 samples per channel
======== ========= ========== ==============================================

``NumTdc`` is the number of lanes of the trigger-position bus, which is the
TDC's channel count.

Clock, reset and cycle numbering
--------------------------------

There is one clock, ``clk_i``, the core clock of Crescent-TDC (T_ref =
2,222,222 fs in the testbench). Cycles are numbered as in the Crescent-TDC
interface: a signal "is in cycle n" between rising edges n and n+1, and an
input "is presented in cycle n" when it is sampled at edge n+1.

``rst_ni`` is asynchronous and active low and is synchronized inside, so the
internal reset ends at the second rising edge at which ``rst_ni`` is high. The
cycle after that edge is cycle 0. While the controller is in reset every
output is low, ``pready_o`` and ``axis_tvalid_o`` included. A reset discards
every word, trigger, record and packet in flight: all segments become free,
every register returns to its reset value, and a packet that was being sent
ends without its remaining beats. A transfer whose setup phase is sampled
during reset, or that is in progress when ``rst_ni`` falls, waits in its
access phase and is answered as if its setup phase were in cycle 0. The
blocks that drive ``tp_i``, ``trig_i`` and the ADC ports are reset together
with the controller.

Ports
-----

=================== ====== ============================ ==============================================
Port                Dir    Type                         Meaning
=================== ====== ============================ ==============================================
``clk_i``           in     logic                        core clock
``rst_ni``          in     logic                        asynchronous reset, active low
``adc_valid_i``     in     logic                        the words of this cycle are samples
``adc_cycle_i``     in     ``cyc_t`` (48 bits)          core cycle of lane 0 on the TDC time base
``adc_word_i``      in     ``word_t [NumCh-1:0]``       32 unsigned 8-bit samples per channel, lane 0 first
``tp_i``            in     ``tp_lane_t [NumTdc-1:0]``   trigger-position bus of Crescent-TDC
``trig_i``          in     ``trig_rec_t``               trigger record of the digital trigger engine
``axis_tvalid_o``   out    logic                        AXI4-Stream TVALID
``axis_tready_i``   in     logic                        AXI4-Stream TREADY
``axis_tdata_o``    out    logic [255:0]                TDATA
``axis_tuser_o``    out    logic [2:0]                  TUSER: [0] header beat, [2:1] channel
``axis_tlast_o``    out    logic                        TLAST, on the last beat of a record
``psel_i`` ...      in     APB4                         ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i`` (12 bits), ``pwdata_i``, ``pstrb_i``, ``pprot_i``
``prdata_o`` ...    out    APB4                         ``prdata_o``, ``pready_o``, ``pslverr_o``
``irq_o``           out    logic                        any enabled interrupt status bit is set
=================== ====== ============================ ==============================================

The types are those of the Crescent-TDC, trigger engine and controller
packages. Every input except ``axis_tready_i`` is registered on entry, and
every output is driven from a flop. ``axis_tready_i`` acts in its own cycle,
as the AXI4-Stream handshake needs.

Samples and triggers
--------------------

ADC words arrive as at the trigger engine. Words of consecutive cycles with
``adc_valid_i`` high are contiguous samples when ``adc_cycle_i`` steps by one.
A cycle with ``adc_valid_i`` low is a gap, and a valid word whose cycle is not
the previous cycle's plus one (modulo 2^48) is a jump. A word is contiguous
when it is valid and the word presented in the cycle before it was valid with
the cycle before its own. The first valid word presented after reset or after
a write of DELAY is not contiguous, whatever DEC. A run is a sequence of
contiguous words, and every gap or jump ends one.

TRIG_SRC selects the trigger source. With TRIG_SRC.TDC clear it is
``trig_i``: a record with valid set is a trigger. With TRIG_SRC.TDC set it is
the TDC channel TRIG_SRC.CH: a lane of ``tp_i`` with valid set and channel
equal to TRIG_SRC.CH is a trigger. Crescent-TDC gives at most one such lane a
cycle. If several lanes match, the lowest lane is taken and the others are
ignored. A TDC trigger with its overflow flag set carries no time and is
rejected as overflow. With the setup phase of a TRIG_SRC write in cycle n,
triggers presented in cycle n + 1 or later come from the new source.

For a trigger with timestamp ts the trigger sample is t = ts.cycle x 32 +
ts.frac[23:19], an absolute sample index of 53 bits. Its record is the REC
samples from s0 = t - PRE on (modulo 2^53). The record's first stored word is
R0 = s0 >> 5, its lane offset is off = s0 mod 32, and it spans N = REC/32 +
(off != 0) stored words, the last being R1 = R0 + N - 1 (word numbers are
cycles, modulo 2^48).

With the acquisition decimator in front of the controller, the words are
decimated words and the timestamps are on the decimated time base, and DEC
makes the controller take a cycle without a word as a pause (see Paused
input).

Acquisition
-----------

Delay line
~~~~~~~~~~

Every word passes a delay line of DELAY cycles (0 to 127) before the writer.
A word presented in cycle q is at the writer's input in cycle q + 2 + DELAY,
with its valid and cycle, so gaps and jumps reach the writer as they were
presented. After reset, only words presented in cycle 0 or later reach the
writer. After a write of DELAY whose setup phase is in cycle n, only words
presented in cycle n + 1 or later do, except that the writer's word of cycle
n + 1 still comes from the old delay. The cycles in between reach the writer
as gaps. We call the cycle in which a word is at the writer's input its writer
cycle.

Triggers reach the controller later than their words: an engine record 15
cycles after the word that holds its trigger sample was presented to the
engine, a TDC timestamp 74 cycles or more after the edge. DELAY lets software
hold the words back so that each trigger is judged when its own word has just
been written. If the trigger of a sample in the word with cycle c is presented
to the controller in cycle c + Lt and that word in cycle c + La, the trigger is
judged in the writer cycle of word c + Lt + 5 - La - DELAY (see Judgement).
Software sets

* DELAY = Lt - La + 5,

so that the trigger is judged in the writer cycle of its own word (see Paused
input for the rule with the decimator). For the trigger engine fed with the
same words in the same cycles, Lt - La = 15 and DELAY = 20. For Crescent-TDC,
Lt is 74 plus the insertion offset in whole cycles (rounded up), so DELAY =
79 + ceil(O) - La. A larger DELAY makes triggers arrive before their words,
which the controller accepts too, but a trigger judged before the previous
record has closed is refused as busy, so the dead time grows with the excess.

Segments
~~~~~~~~

SEG_LOG2 = k divides each channel's 512 words into 2^(9-k) segments of
SEG_WORDS = 2^k words (k = 3 to 9). All channels use the same addresses. The
word of cycle c written into segment s lies at address s x SEG_WORDS + (c mod
SEG_WORDS), so the filling segment is a ring of SEG_WORDS words and a word's
place depends only on its own cycle.

Each segment is free, filling (owned by the writer, at most one), complete
(queued for readout) or reading (being sent, at most one). Segments are used
in index order as a ring: the filling segment is always the one after the
complete and reading ones, starting from segment 0 after reset and CLEAR.
The ring keeps its index when SEG_LOG2 is written and uses it modulo the
present number of segments.

Writer
~~~~~~

Acquisition runs while CTRL.ENABLE is set, acquisition is not done, and a
segment is free. The writer then owns one filling segment and writes every
word at its input into it, in every writer cycle with a valid word. It never
stalls or refuses a word. It keeps

* W, the cycle of the newest valid word at its input (whether written or not),
* F, the number of words written into the filling segment since it started
  filling or since the last gap or jump, saturating at SEG_WORDS,
* the run number, which changes in every writer cycle without a contiguous
  word.

A gap sets F to 0, and a jump word sets F to 1. A segment starts filling with
F = 0. In a writer cycle with a contiguous word, F becomes min(F + 1,
SEG_WORDS). Words W - F + 1 to W are then all in the segment. When no segment
is filling, nothing is written and F is 0.

Judgement
~~~~~~~~~

A trigger presented in cycle p is judged once, in cycle j = p + 7, against the
writer's state after the write of cycle j itself. Its distance is d = W - R0,
in words, a signed number taken modulo 2^48. The distance is formed from the
writer's W before writer cycle p + 4 and advanced by one word a cycle, so it
is only right while every writer cycle from p + 4 to j has a contiguous word.
When one of them has none, the run has changed and the trigger is broken. The
outcome is the first condition that holds, in this order:

===== ========== ============================================================= ==========================
Order Outcome    Condition                                                     Counter
===== ========== ============================================================= ==========================
1     overflow   TDC trigger with the overflow flag                            OVERFLOW_COUNT
2     full       ENABLE was clear in cycle p + 2, or no segment fills in j     FULL_COUNT
3     busy       the filling segment already holds a trigger in cycle j        BUSY_COUNT
4     broken     a writer cycle from p + 4 to j has no contiguous word         BROKEN_COUNT
5     range      d < -SEG_WORDS                                                RANGE_COUNT
6     late       d >= F and F = SEG_WORDS                                      LATE_COUNT
7     early      d >= F and F < SEG_WORDS                                      EARLY_COUNT
8     accepted   otherwise, so -SEG_WORDS <= d < F                             (none until the close)
===== ========== ============================================================= ==========================

An accepted trigger sets the filling segment's record. Because W and F include
the word of cycle j, a word written in the judging cycle counts, and the
pre-window can never be overwritten unseen. A trigger with d < 0 waits for
words that have not arrived, and one with d >= N - 1 finds its whole record
already written.

Close
~~~~~

The record closes in the writer cycle in which word R1 is written, or in the
judging cycle itself when R1 <= W then. At the close the header is written, the
segment becomes complete and is queued, TAKEN_COUNT counts the record, and the
next segment starts filling in the next writer cycle if a segment is free,
ENABLE is set and REC_COUNT records have not been taken. The word after R1 is
the first word of the next segment, so no word is lost at a change of segment.

A trigger judged in the cycle of a close sees the closing segment and is busy.
An accept or a close decided in a cycle governs the writes from the next cycle
on.

A gap or jump at the writer after the accept and before the close abandons the
record in its writer cycle. BROKEN_COUNT counts it, the segment stays filling
and holds no trigger from the next cycle on, and its words are overwritten. A
record therefore never holds samples that are not contiguous.

Dead time
~~~~~~~~~

With DELAY chosen as above, a trigger is judged in the writer cycle of its own
word, so a trigger whose word is R1 or earlier is busy. The first trigger that
can be accepted after a record that ends in word R1 has R0 >= R1 + 1, that is
t >= 32 x (R1 + 1) + PRE. The dead time after a record is therefore the rest
of word R1 after the record's last sample, plus the PRE samples of the next
pre-window, with no cycle lost at the change of segment.

With paused input (see Paused input) the rule is the same in decimated
samples, each of which spans D input samples. A trigger in decimated word R1
is judged no later than the writer cycle in which R1 is written, which is the
close, so it is busy. A trigger in a later word is judged after the close,
possibly before its own word is written, and it can be accepted when R0 >= R1 +
1. The dead time is therefore the rest of word R1 plus PRE decimated samples,
that is D times as many input samples.

Memory full, done and disable
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When a close leaves every segment complete or reading, acquisition stops
writing and triggers are full. STATUS.FULL and the FULL interrupt rise. The readout frees segments, and
a segment freed in cycle z (the last beat of its packet is accepted in cycle
z) starts filling in writer cycle z + 1 when acquisition was stopped only for
want of a free segment.

With REC_COUNT = R > 0, the close of the R-th record since ENABLE rose or
since CLEAR makes acquisition done: no segment is filling from the next cycle,
STATUS.DONE and the DONE interrupt rise, and triggers are full. Done ends when
ENABLE rises again (written clear, then set) or at CLEAR. REC_COUNT = 0 takes
records without limit.

ENABLE written low with its setup phase in cycle n stops acquisition from
cycle n + 2: no word of writer cycle n + 2 or later is written, and a record
that is set but not closed is abandoned in cycle n + 2 and counted in
ABORTED_COUNT. The filling segment becomes free again, complete segments stay
queued, and the readout goes on. ENABLE written high in cycle n starts
acquisition in cycle n + 2 at the segment after the queued ones, and triggers
presented in cycle n or later can be accepted. A trigger presented earlier
began its window arithmetic while ENABLE was clear and is full.

Paused input
~~~~~~~~~~~~

The acquisition decimator sends at most one word every D = 2^k cycles and
holds ``adc_valid_i`` low in between. DEC tells the controller so. Software
sets DEC.MODE and DEC.K equal to the decimator's MODE and K (see Acquisition
decimator interface, Registers). With DEC.K = 0 the controller works exactly as
described in the sections above. With DEC.K > 0 a cycle with ``adc_valid_i``
low is a pause, not a gap:

* W, F and the run number keep their values through a pause.
* An accepted record is not abandoned by a pause.
* A valid word is contiguous when its cycle is W + 1 (modulo 2^48), where W is
  the cycle of the newest valid word before it, whatever cycles came between.
* A valid word whose cycle is not W + 1 is a jump. It acts as a jump does
  with DEC.K = 0: F becomes 1, the run changes, and an accepted record is
  abandoned and counted in BROKEN_COUNT.

The judgement follows the same order. The distance advances by one word for
each writer cycle from p + 4 to j with a contiguous word, so it stays right
across pauses, and a trigger is broken (order 4) when one of those cycles holds
a jump. A pause in the judging cycle leaves W and F as they were, and the
trigger is judged against them. A record that is accepted in a pause and has
R1 <= W closes in that cycle.

The contiguous bit is decided as a word enters the delay line, so the words
that are in the line when DEC is written keep the contiguity of the old
setting. Every header beat carries the DEC the record was taken under (see
Readout). DEC is a layout setting, so it cannot change while a record is
queued or being read.

ENABLE is refused when DEC is not consistent (see Layout settings). In peak
detect a stored pair of samples is the minimum and the maximum of one span,
and the decimator maps each trigger to the first sample of its pair, so PRE
must be even there for a record to hold whole pairs.

The DELAY rule of Delay line holds with the decimator between the ADC and the
controller, with Lt and La measured at the decimator's inputs. The decimator
delays words and triggers by the same L_DW = L_DT = 8 cycles, so

* DELAY = Lt - La + 5 for every k, and DELAY = 20 with the trigger engine fed
  with the same words in the same cycles.

A decimated word leaves the decimator L_DW cycles after the last input word of
its interval. A trigger in an earlier input word of the interval is therefore
judged up to D - 1 writer cycles before its own decimated word is written. Its
distance is then negative, and it is accepted when -SEG_WORDS <= d and no
earlier condition holds, as any trigger that arrives ahead of its words.

Readout
-------

With CTRL.RD_ENABLE set and a complete segment queued, the readout takes the
oldest one and sends it as one packet: a header beat, then for each channel
set in the packet's channel mask, in ascending order, REC/32 data beats. The
channel mask is the value of RD_MASK in the cycle before the header beat is
first on the port. TLAST is set on the last beat of the packet (on the header
beat when the mask is 0). The segment is freed in the cycle in which the last
beat is accepted (TVALID and TREADY high), and READ_COUNT counts it.

Beat k (0 to REC/32 - 1) of channel c holds samples s0 + 32k to s0 + 32k + 31
of channel c, lane i of TDATA being sample s0 + 32k + i:

* TDATA[8i+7:8i] = sample s0 + 32k + i,
* TUSER = {c, 1'b0}.

The header beat has TUSER = 3'b001 and

======================== ====================================================
TDATA bits               Field
======================== ====================================================
[71:0]                   ts, the trigger's timestamp as received
[87:72]                  sequence number: records closed since reset or CLEAR, before this one, modulo 2^16
[96:88]                  start: R0 mod SEG_WORDS
[102:97]                 segment index
[107:103]                off
[108]                    source: 1 for a TDC channel, 0 for the engine
[111:109]                TDC channel (0 for the engine)
[119:112]                TDC LUT version (0 for the engine)
[120]                    engine forced flag (0 for the TDC)
[122:121]                engine mode (0 for the TDC)
[123]                    engine negative flag (0 for the TDC)
[127:124]                0
[131:128]                channel mask of the packet (bits NumCh and up are 0)
[145:136]                data beats per channel, REC/32
[161:160]                DEC.MODE of the record
[172:168]                DEC.K of the record
other bits               0
======================== ====================================================

TVALID, TDATA, TUSER and TLAST hold while TVALID is high and TREADY low, and
TREADY low stalls only the readout. A packet is never cut, except by a reset.
RD_ENABLE written low lets the packet in flight finish and starts no other.

Timing with TREADY high
~~~~~~~~~~~~~~~~~~~~~~~

The header beat of a record that closes in writer cycle x is on the port in
cycle x + 3 when the readout is idle, RD_ENABLE is set and no older record is
queued, and never earlier. Otherwise a packet's header beat comes at most 3 cycles after the last
beat of the packet before it was accepted, or after RD_ENABLE is set (from the
write's cycle n + 2).

Inside a packet, with TREADY high, beats follow each other in consecutive
cycles except for at most 3 + 2 x (M - 1) idle cycles in all, where M is the
number of channels in the packet's mask, plus at most one for each break in
the alternation of the written bank during the packet (a gap or jump after
which the written word's cycle parity no longer follows the clock's).

The idle cycles come from the header read, the extra stored word of each
channel when off is not 0, and the bank phase: a read of the acquisition
memory waits while the writer writes its bank, which is the bank of the
written word's cycle parity. With the writer stopped there are 1 (off = 0) or
2 idle cycles after the header beat and none (off = 0) or one between channel
blocks. A writer that writes in every cycle can add one idle cycle where the
reads meet its bank, at most once per channel block. A stretch without writes
can move such a cycle from the start of a block into it, so only the total is
bounded.

With paused input (DEC.K = k >= 1) the writer writes at most one word every
D = 2^k cycles. A write refuses only the request for its own bank in its own
cycle, and the retry in the next cycle is granted because nothing is written
then. Two refused requests are therefore at least D cycles apart, with D - 1
granted ones between them. A packet makes R = M x (REC/32 + (off != 0)) word
requests, so inside it there are at most

* 1 + M x (off != 0) + ceil(R / (D - 1)) idle cycles with TREADY high.

Note that D is even: once a request has been refused, the reads of a block can
meet the written bank at every later write, so long packets come close to the
bound. At k = 1 such a packet takes about twice its number of beats.

Registers
---------

APB4 timing
~~~~~~~~~~~

The controller follows the APB conventions of Crescent-TDC. With the setup
phase in cycle n, the access is decoded in cycle n + 1 with ``pready_o`` low,
and ``pready_o`` is high in cycle n + 2 with ``pslverr_o`` and ``prdata_o``. A
write takes effect at the edge that ends cycle n + 1, so the new value is seen
from cycle n + 2, and a read returns the value of cycle n + 1.

``pslverr_o`` is set for an unmapped address, a write to a read-only register,
a refused layout write, a refused CLEAR and a refused ENABLE. An erroring write
changes nothing, and ``prdata_o`` is 0 whenever ``pslverr_o`` is set.
``pprot_i`` and ``paddr_i[1:0]`` are ignored. Byte lanes with ``pstrb_i`` low are left unchanged on
writable registers and count as zero on W1C and command registers. Write-only
registers read as 0, and bits outside the fields read as 0 and are ignored on
writes.

Map
~~~

====== ============== ====== ============= ==========================================================
Offset Name           Access Reset         Fields
====== ============== ====== ============= ==========================================================
0x000  ID             RO     0x41510101    [31:16] block code 0x4151, [15:8] major 1, [7:0] minor 1
0x004  CONFIG         RO     build         [7:0] NumCh, [15:8] NumTdc, [19:16] log2 of words per channel (9)
0x008  CTRL           RW     0             [0] ENABLE, [1] RD_ENABLE
0x00C  CMD            WO     0             [0] CLEAR
0x010  STATUS         RO,W1C 0             [0] ENABLED, [1] FILLING, [2] PRE_FULL, [3] REC_SET, [4] FULL, [5] DONE, [6] READING, [8] CFG_ERR (W1C), [22:16] QUEUED
0x014  IRQ_STATUS     W1C    0             [0] RECORD, [1] DONE, [2] FULL, [3] ERROR
0x018  IRQ_ENABLE     RW     0             same bits as IRQ_STATUS
0x020  SEG_LOG2       RW,L   6             [3:0] k
0x024  PRE            RW,L   0             [13:0] samples before the trigger sample
0x028  REC            RW,L   32            [13:0] samples per record
0x02C  REC_COUNT      RW,L   0             [31:0] records to take, 0 for no limit
0x030  DELAY          RW,L   0             [6:0] cycles
0x034  TRIG_SRC       RW,L   0             [0] TDC, [10:8] CH
0x038  RD_MASK        RW     all channels  [NumCh-1:0] channels to read out
0x03C  DEC            RW,L   0             [1:0] MODE (0 sample, 1 peak detect, 2 boxcar, 3 reserved), [12:8] K
0x040  TAKEN_COUNT    RC     0             records closed
0x044  READ_COUNT     RC     0             records sent
0x048  BUSY_COUNT     RC     0             triggers judged busy
0x04C  EARLY_COUNT    RC     0             triggers judged early
0x050  LATE_COUNT     RC     0             triggers judged late
0x054  RANGE_COUNT    RC     0             triggers judged out of range
0x058  FULL_COUNT     RC     0             triggers judged full
0x05C  OVERFLOW_COUNT RC     0             TDC triggers with the overflow flag
0x060  BROKEN_COUNT   RC     0             triggers judged broken and accepted records abandoned
0x064  ABORTED_COUNT  RC     0             accepted records abandoned by ENABLE low
====== ============== ====== ============= ==========================================================

Layout settings
~~~~~~~~~~~~~~~

The registers marked L (SEG_LOG2, PRE, REC, REC_COUNT, DELAY, TRIG_SRC and
DEC) are the layout settings. A write to one of them is refused with
``pslverr_o`` unless, in cycle n + 1, ENABLE is clear and no segment is
complete or reading. No queued record is therefore ever read under another
layout. RD_MASK can be written at any time.

The settings are checked when a write of CTRL sets ENABLE while it is clear.
The set is consistent when

* 3 <= SEG_LOG2 <= 9,
* REC is a multiple of 32 and 32 <= REC <= (SEG_WORDS - 1) x 32,
* PRE <= REC,
* TRIG_SRC.TDC is clear or TRIG_SRC.CH < NumTdc,
* DEC.MODE is not 3, DEC.K <= 16, and DEC.K >= 1 when DEC.MODE is peak detect,
* PRE is even when DEC.MODE is peak detect.

An inconsistent set refuses the whole CTRL write with ``pslverr_o``, ENABLE and
RD_ENABLE keep their values, and STATUS.CFG_ERR and IRQ_STATUS.ERROR are set.

Commands and control
~~~~~~~~~~~~~~~~~~~~

CTRL.ENABLE starts and stops acquisition as described above. A write that sets
ENABLE while it is clear also clears STATUS.DONE and restarts the count of
records towards REC_COUNT.

CMD.CLEAR discards every queued record and makes every segment free. It is
accepted only when, in cycle n + 1, ENABLE is clear, no packet is in flight
(as for STATUS.READING), and RD_ENABLE is clear or no segment is complete. Otherwise it is refused with
``pslverr_o``. It also clears STATUS.DONE, the count towards REC_COUNT and the
header sequence number, and segment 0 is the next to fill.

Status
~~~~~~

STATUS returns the state after the updates of cycle n.

=============== ===================================================================
Field           Meaning
=============== ===================================================================
ENABLED         CTRL.ENABLE
FILLING         ENABLED, and neither FULL nor DONE
PRE_FULL        FILLING, and F > ceil(PRE / 32), so a trigger in word W or later finds its pre-window written
REC_SET         the filling segment holds an accepted trigger
FULL            every segment is complete or reading
DONE            REC_COUNT records have been taken
READING         a packet is in flight, from two cycles before its header beat is first on the port until its last beat is accepted
CFG_ERR         sticky, set by a refused ENABLE, cleared by writing 1
QUEUED          complete and reading segments, 0 to 64
=============== ===================================================================

Counters and interrupts
~~~~~~~~~~~~~~~~~~~~~~~

Counters (RC) count up to 2^32 - 1 and stay there, and any write clears them
whatever its strobes. A write and an increment in the same cycle n + 1 leave
the counter holding that increment. An event in cycle e (a judgement in cycle
j, a close or an abandoned record in its writer cycle, an abort in the first
cycle with ENABLE low, a freed segment) is seen by reads whose setup phase is
in cycle e + 1 or later.

IRQ_STATUS bits are set by events: RECORD by every close, DONE when STATUS.DONE
rises, FULL when STATUS.FULL rises, and ERROR by a refused ENABLE and by every
count of BROKEN_COUNT or ABORTED_COUNT. A bit set by an event in cycle e is
seen by reads with setup in cycle e + 1 or later, a W1C write and a set in the
same cycle n + 1 leave it set, and ``irq_o`` is high from cycle e + 3 when
the bit is enabled. For DONE and FULL, e is the cycle of the close that
causes them (STATUS shows them a cycle earlier than IRQ_STATUS). For a refused
ENABLE, e is the setup cycle n of the CTRL write.

Where requests meet
-------------------

* A judgement and a close in one cycle: the trigger is busy.
* A judgement and a pause in one cycle (DEC.K > 0): W and F keep their
  values and the trigger is judged against them. A set record stays set, so
  the trigger is busy.
* A judgement and a gap or jump in one cycle: the gap or jump is part of the
  writer's state after that cycle, so an accepted record of the segment is
  abandoned first and the trigger sees F after the gap (0) or jump (1); its
  run has changed, so it is broken unless an earlier condition holds.
* A trigger during a run restart: broken, whichever side of the restart its
  word lies on.
* ENABLE low with records queued and a packet in flight: the packet and the
  queued records are sent, the filling segment is freed and its record
  counted aborted.
* CLEAR with records queued: accepted only as stated above, so never while a
  packet is in flight.
* RD_ENABLE low mid-packet: the packet is finished.
* A layout write with a record queued or a packet in flight: refused.
* Memory full and a segment freed in one cycle: the freed segment is the next
  to fill, from the next writer cycle.
* A close and a freed segment in one cycle: both take effect, and the count of
  queued records is unchanged.
* Reset mid-record and mid-packet: everything in flight is lost (see Clock,
  reset and cycle numbering). The first access after reset is answered in
  cycle 2 of the new numbering as usual.
