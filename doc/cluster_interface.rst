Cluster engine interface specification
======================================

The cluster engine takes the event frames of one Fairview-ROC link, corrects the time of arrival
of every hit for time walk, groups neighbouring hits of one crossing into clusters and sends one
frame of cluster records per input frame. This note gives what is seen at the ports and
registers. It is the reference for the transaction-level model and the tests. The internals are in
the cluster engine design note.

Ports
-----

The top level is ``fv_cluster_top``. There is one clock and no other clock domain.

=================  =====  =====  ================================================================
Port               Dir    Width  Meaning
=================  =====  =====  ================================================================
``i_clk``          in     1      core clock, 80 MHz
``i_rst_n``        in     1      reset, active low, synchronous to ``i_clk``
``i_link_word``    in     16     input link word, the readout chip's ``o_link_word``
``i_link_valid``   in     1      input word valid, the readout chip's ``o_link_valid``
``o_word``         out    16     output word
``o_valid``        out    1      output word valid
``i_ready``        in     1      output word taken when ``o_valid`` and ``i_ready`` are high
``i_i2c_address``  in     3      low three bits of the I2C device address
``i_scl``          in     1      I2C clock
``i_sda``          in     1      I2C data in
``o_sda_oe``       out    1      I2C data output enable, 1 pulls SDA low
=================  =====  =====  ================================================================

The input carries at most one word per cycle and is never stalled. Once ``o_valid`` is high it
stays high, with ``o_word`` unchanged, until the word is taken. ``o_valid`` may be low between any
two words of the output, inside a frame as well as between frames. There are no idle, sync or fill
words on the output.

Reset
-----

``i_rst_n`` passes through a reset synchronizer of two stages. The internal reset starts two cycles
after ``i_rst_n`` is sampled low and ends two cycles after it is sampled high. While it is
asserted, input words are ignored, ``o_valid`` is low and the I2C target does not acknowledge.

Reset returns every register to its default, clears every counter and the sticky status, and
drops every event, whole or partial, received before it. After reset the receiver waits for an idle
or sync word before it accepts a header (see Input). The coefficient table is cleared to zero
coefficients by reset. The clear takes at most 1,024 cycles after the internal reset ends, and
every hit corrected meanwhile is corrected with zero coefficients, so a hit sees no difference.

Input
-----

The input follows the readout chip's link format (Fairview-ROC interface specification, Link).

==============  ====================================================
Word            Recognised at an item start by
==============  ====================================================
idle            equal to ``0x4B78``
sync            equal to ``0x5AC3``
fill            equal to ``0x3C96``
header          bits 15:12 equal to ``0x1``; two more words follow
hit             bit 15 set; two more words follow
trailer         bits 15:12 equal to ``0x2``; two more words follow
unknown         any other word
==============  ====================================================

The receiver parses by position. A word is classified only at an item start, that is outside a
frame, or inside a frame after a complete header, hit or trailer or after a fill or skipped word.
The second and third words of a header, hit or trailer are taken as they are, whatever their
value. Only words with ``i_link_valid`` high count.

Header fields are the readout chip's: L1ID in header word 0 bits 11:0, BCID in word 1 bits 15:4,
trigger type in word 1 bits 3:2, the overflow flag in word 1 bit 1, the trigger crossing tag ``T``
in word 2 bits 15:6, the window before in word 2 bits 5:3 and after in bits 2:0. A hit's 47 bits
(word 0 bits 14:0, word 1, word 2) are column (4 bits), row (4), TOA (10), TOT (9), calibration
code (10) and tag (10), from bit 46 down. The trailer holds the hit count in word 0 bits 11:0, the
status in word 1 and the CRC in word 2. The CRC is CRC-16 with polynomial ``0x1021``, initial value
``0xFFFF``, most significant bit first, over the header words, the hit words and trailer words 0
and 1, in the order received.

The crossing offset of a hit is ``(tag - T + before) mod 1024``, or 15 where that is above 15.

The receiver is in one of three states outside a frame or inside one.

**Outside a frame, armed.** Idle and sync words keep it armed. A header word opens a frame and
steps the frames-in counter. Any other word (hit, trailer, fill, unknown) is discarded, steps the
word-error counter and disarms the receiver.

**Outside a frame, disarmed.** This is the state after reset. An idle or sync word arms the
receiver. Every other word is discarded without a count.

**Inside a frame**, at an item start:

=============  ======================================================================================
Word           Action
=============  ======================================================================================
hit            the hit is taken with its next two words and passed on; the hits-received count steps
fill           skipped
trailer        trailer words 0 to 2 are taken, and the frame is decided at the next word
sync           the frame is cut: the event is discarded without output and the discarded counter
               steps; the receiver is outside a frame, armed
header         if its L1ID follows the open frame's (L1ID + 1 modulo 4,096, or 0), the open event is
               closed with the input-error flag and readout status 0, the input-error counter
               steps, and the word opens a new frame, and frames-in steps; any other L1ID is taken
               as an unknown word (below)
idle, unknown  skipped, the word-error counter steps and the event gets the input-error flag; the
               next word is again taken at an item start
=============  ======================================================================================

The frame is decided at the first valid word after trailer word 2:

* The CRC matches and the trailer's hit count equals the hits received: the event is complete.
* Trailer word 2 and the deciding word are sync words, and the CRC does not match or trailer
  word 1 is a sync word too: the frame was cut by the sender's link reset. The event is discarded
  without output, and the discarded counter steps. Where trailer word 1 is a sync word the CRC
  is not needed to decide, because the readout chip's status bits 11 and 10 are always 0 while the
  sync word has bit 11 set.
* Otherwise the event is kept with the input-error flag, and the input-error counter steps.

In each case the deciding word is then taken as a word outside a frame, armed. A kept event carries
the readout status of trailer word 1, bits 9:0.

Every frame whose header arrives is therefore either sent as exactly one output frame or counted as
discarded, and a cut frame is resent by the readout chip as a frame of its own. Two limits remain.
A frame cut after trailer word 1 whose true CRC equals the sync word (one frame content in 65,536)
is taken as complete, and its resend then gives a second frame of the same L1ID. A flipped input
bit that turns a hit word 0 into a header word with the next L1ID opens a frame of its own, which
fails its CRC and carries the input-error flag.

Per-event settings
------------------

The registers ``MODE`` and ``TIME_CUT`` are read in the cycle in which header word 0 of a frame is
taken, and hold for the whole event. A write changes the events whose header word 0 is taken after
the write is applied. For a header word 0 taken within four cycles of the write, either value may
be used.

Time-walk correction
--------------------

Each hit with TOA ``toa``, TOT ``tot`` and calibration code ``c`` is corrected with the three
coefficients ``c0``, ``c1``, ``c2`` of its pixel (16-bit two's complement each). Every intermediate
is exact. Shifts to the right of signed values round towards minus infinity.

#. Bin width. If ``CAL_MIN <= c <= CAL_MAX``, ``B = floor(800000 / c)``, the TDC reference period of
   3,125 ps times 256, over the code. Otherwise ``B = BIN_DEFAULT`` and the hit's
   calibration-fallback flag is set. Because ``CAL_MIN`` is at least 16, ``B`` fits 16 bits.
#. Times in ps: ``a = min(65535, (toa * B) >> 8)`` and ``u = min(65535, (tot * 2 * B) >> 8)``.
#. Walk: ``inner = c1 + ((c2 * u) >> 16)`` and ``w = c0 + ((inner * u) >> 12)``. So ``c0`` is in ps,
   ``c1`` in units of 2^-12 and ``c2`` in units of 2^-28 per ps.
#. Corrected time: ``t = a - w``, saturated to ``[-32768, 32767]``.

``CAL_MIN``, ``CAL_MAX`` and ``BIN_DEFAULT`` apply to the hits whose last word is taken after the
write is applied. For a hit whose last word is taken within four cycles of the write, either value
may be used.

``w`` is 0 when correction is disabled for the event (``MODE`` bit 1 clear at its header), and when
the pixel's coefficient word is uncorrectable, which also sets the hit's coefficient-error flag.
With correction disabled the coefficient word is not read, so the coefficient-error flag stays
clear. A
single-bit error in the word is corrected and the corrected coefficients are used. The pixel
address is ``column * 16 + row``.

Clustering
----------

Each event's hits are ordered by descending TOT, then ascending pixel address, then ascending
crossing offset. Hits equal in all three keep their order of arrival. Then, repeatedly:

#. the first hit in this order that is not yet claimed becomes the seed, and claims itself;
#. it claims every unclaimed hit whose column and row each differ from the seed's by at most 1, that
   has the seed's crossing offset and a different pixel, and whose corrected time differs from the
   seed's by at most ``TIME_CUT`` ps (``|t - t_seed| <= TIME_CUT``);
#. one record is sent for the seed and the hits it claimed;

until every hit is claimed. Records leave in the order of their seeds. The mask bit of a claimed
neighbour at column offset ``dc`` and row offset ``dr`` from the seed is:

=========  ========  ========  ========
           dr = -1   dr = 0    dr = +1
=========  ========  ========  ========
dc = -1    0         1         2
dc = 0     3         (seed)    4
dc = +1    5         6         7
=========  ========  ========  ========

In single-hit mode (``MODE`` bit 0 set at the header) every hit is its own record with an empty
mask, in the order of arrival. An event of more than 128 stored hits is sent in the same way, as
single-hit records in the order of arrival, with the overfull flag, whatever the mode. Hits
discarded for a full store are not counted here.

Output frame
------------

Each output frame has a header, one record per cluster and a trailer, three words each.

===========  ===================================================================
Word         Content
===========  ===================================================================
header 0     ``0x1`` in bits 15:12, L1ID in bits 11:0
header 1     BCID in 15:4, trigger type in 3:2, overflow flag in 1, 0 in 0
header 2     ``T`` in 15:6, before in 5:3, after in 2:0
record 0     record bits 47:32
record 1     record bits 31:16
record 2     record bits 15:0
trailer 0    ``0x2`` in bits 15:12, record count in bits 11:0
trailer 1    status
trailer 2    CRC-16
===========  ===================================================================

The header fields are the input frame's. The CRC is the input's CRC-16 (polynomial ``0x1021``,
initial value ``0xFFFF``, most significant bit first) over the header words, the record words and
trailer words 0 and 1.

Record, from bit 47 down:

=======  ======  ====================================================================
Bits     Width   Field
=======  ======  ====================================================================
47       1       1
46:43    4       seed column
42:39    4       seed row
38:35    4       crossing offset
34:27    8       mask of claimed neighbours
26:11    16      seed's corrected time ``t`` in ps, two's complement
10:1     10      TOT of the seed and the claimed hits, summed, saturating at 1,023
0        1       quality: some hit of the record has the calibration-fallback or the
                 coefficient-error flag, or failed its parity check in the clusterer
=======  ======  ====================================================================

Status word:

=====  ==================  =========================================================================
Bit    Name                Set when
=====  ==================  =========================================================================
9:0    readout status      the input trailer's status bits 9:0 (OR over the frames of a dropped run)
10     input error         the input frame failed its CRC or hit count, held a skipped word, or was
                           closed by a header
11     truncated           hits of the event were discarded because the store was full
12     overfull            the event had more than 128 stored hits and was sent as single hits
13     dropped             the frame stands for a dropped event, or an event was lost because it
                           could not join the waiting dropped run (run overflow)
14     fallback            some record of the frame has its quality bit set
15     internal error      an uncorrectable store word was read for the frame, a hit failed its
                           parity check, or the clusterer's claim count disagreed with the hits
=====  ==================  =========================================================================

An uncorrectable store word costs at most one record or the frame's header or status fields, and
sets bit 15. An uncorrectable hit word gives no record. The header and the status fields of
an uncorrectable start or end word are sent as read.

Frames leave in the order in which their headers arrived, one per kept event, and an output frame
is never longer than its input frame. A truncated frame holds at most one record per input hit.

The readout chip never sends two hits of one pixel in one crossing. Should a seed still claim two
or more hits of one pixel by the rule of Clustering, the record has one mask bit for that pixel and
its TOT sum is not defined. Its other fields follow the rules above. The claim check then sets
status bit 15 of the frame and steps the claim-error counter.

Event store, truncation and dropped events
------------------------------------------

Events wait in a store of 1,024 words: one word for the header, one per hit and one for the end of
the event. A frame whose header arrives while fewer than two words are free, or while the store's
event list is full, is dropped whole. A hit that arrives while fewer than two words are free is
discarded, and the event's frame is flagged truncated, so the end of an event always fits. The
event list holds 64 entries. An event's words are freed once its frame has been formed.

A dropped event that is kept (not cut) still yields a frame. Dropped events are gathered in a
dropped run, which holds the first L1ID, a count, a second count of L1IDs from 0 on after the
L1ID restarted, and the OR of the readout status bits. The run is placed in the event list as soon
as the list has room, ahead of every later event. A dropped event joins the waiting run when its
L1ID is the next after the run's last one (modulo 4,096), or, when the L1ID restarted, is the next
of the second count, starting at 0, and the count has room below 4,095. Otherwise it is lost, the
run-overflow counter steps, and the next stored event's frame carries the dropped flag. Each dropped
event steps the dropped counter.

A run yields one header-only frame per L1ID, in order: header 0 with the L1ID, header words 1 and
2 zero, record count 0, and the status with the run's readout status and the dropped flag.

The event list is protected by SECDED. An entry with a double-bit upset is lost: one frame with
every header field 0, record count 0 and only status bit 15 is sent in its place, and the frames
after it are unchanged. Where the lost entry was a dropped run, the frames of its other L1IDs are
lost with it.

Throughput and latency
----------------------

With ``i_ready`` held high the engine keeps up with the readout chip's link at one word per cycle
for any mix of frame sizes up to 128 hits, with no dropped or truncated event.

With the engine idle and ``i_ready`` high, and the deciding word in the cycle after the CRC word,
the output header word 0 leaves within 64 cycles of the input CRC word, and trailer word 2 within
``64 + 3 * records`` cycles of it.

Registers
---------

The I2C target is the readout chip's (Fairview-ROC interface specification, Registers) with the
device address ``0b1101`` followed by ``i_i2c_address``. Registers are 16 bits wide at 16-bit
addresses. Bits outside a field are ignored in writes and read as 0. Every configuration register
is triplicated and refreshed in every cycle. A write takes effect in cycle ``n + 8``, where ``n`` is
the cycle at whose end SCL is first sampled low after the last bit of the low data byte, as in the
readout chip.

==========  ================  ====  ==========  ==================================================
Address     Name              R/W   Reset       Fields
==========  ================  ====  ==========  ==================================================
``0x00``    ``ID``            R     ``0xC1E0``  engine identifier
``0x01``    ``MODE``          RW    ``0x0002``  bit 0 single-hit mode, bit 1 correction enable
``0x02``    ``TIME_CUT``      RW    250         time cut in ps, 16 bits
``0x03``    ``CAL_MIN``       RW    16          bits 9:0; a value below 16 is written as 16
``0x04``    ``CAL_MAX``       RW    1023        bits 9:0
``0x05``    ``BIN_DEFAULT``   RW    6250        bin width for codes outside the range, 16 bits
``0x06``    ``COEF_ADDRESS``  RW    0           pixel of the coefficient access, bits 7:0
``0x07``    ``COEF_C0``       RW    0           ``c0`` of the coefficient access
``0x08``    ``COEF_C1``       RW    0           ``c1``
``0x09``    ``COEF_C2``       RW    0           ``c2``; a write commits the word
``0x0A``    ``CLEAR``         W     0           bit 0 clears the counters, bit 1 the sticky status
``0x0B``    ``STATUS``        R     0           sticky status bits
``0x0C``    ``STORE_LEVEL``   R     0           store words in use, 0 to 1,024
``0x40+n``  counter ``n``     R     0           16-bit saturating counters
==========  ================  ====  ==========  ==================================================

Reads of other addresses return 0, and writes to them are ignored.

**Coefficient access.** A write to ``COEF_ADDRESS`` loads ``COEF_C0`` to ``COEF_C2`` from the table
word of that pixel (corrected) within 16 cycles. A write to ``COEF_C2`` writes ``{c2, c1, c0}`` of
the three registers to the table word at ``COEF_ADDRESS``, then advances ``COEF_ADDRESS`` by one
(wrapping from 255 to 0) and loads the three registers from the next pixel's word, within 16
cycles. A hit corrected 16 cycles or more after the commit sees the new word. Reads of ``COEF_C0``
to ``COEF_C2`` return the three registers. A table is therefore loaded by writing ``COEF_ADDRESS``
once and then ``COEF_C0``, ``COEF_C1`` and ``COEF_C2`` for each pixel, one I2C transfer per pixel,
because the register address of a transfer would run on from ``COEF_C2`` to ``CLEAR``.

A load or commit that arrives while the table is being cleared after reset is served once the
clear is done. A load of an uncorrectable word returns its data bits as read.

**Scrubbing.** The engine reads every coefficient word at least once every 2,048 cycles in cycles
that hits leave free. A single-bit error is written back corrected, unless the word was written
through I2C since it was read, and the coefficient single-error counter steps when the corrected
word is written back. An uncorrectable word steps the coefficient double-error counter at every
visit.

**Sticky status bits** (``STATUS``): bit 0 input (an input error, word error or discarded frame),
bit 1 loss (a dropped or truncated event or a run overflow), bit 2 overfull, bit 3 coefficient (a
single or double coefficient error), bit 4 internal (an uncorrectable store word, a CAM parity
error or a claim-count error), bit 5 triplication mismatch. A bit is set in the cycle after its
cause and cleared by ``CLEAR`` bit 1.

**Counters** step once per event or occurrence, saturate at 65,535 and are cleared by ``CLEAR``
bit 0.

===  ==================  ==============================================================
n    Counter             Steps once per
===  ==================  ==============================================================
0    frames in           header word 0 that opens a frame
1    frames out          output trailer word 2 taken
2    input errors        kept event with the input-error flag
3    discarded           frame cut by a sync word
4    word errors         word counted as a word error under Input
5    dropped             dropped event that was kept, whether it joined a run or not
6    truncated           event with the truncated flag
7    overfull            event sent as single hits for having more than 128 hits
8    calibration         hit with the calibration-fallback flag written to the store, also
     fallbacks           when its frame is later cut
9    coefficient single  single-bit error corrected by the scrubber
10   coefficient double  uncorrectable coefficient word found by the scrubber
11   CAM parity          hit that failed its parity check in the clusterer
12   triplication        cycle in which any triplicated register's copies disagree
     mismatch
13   run overflows       dropped event that could not join the waiting run
14   store errors        uncorrectable store or event-list word read
15   claim errors        event whose claim count disagreed with its hits
===  ==================  ==============================================================

Counters 7 and 8 count only hits and events that reached the store. Counters read by the tests
are read after the traffic has drained, since an occurrence is counted
up to a few hundred cycles after the words that caused it.

Requests that meet
------------------

* A register write within four cycles of a header word 0 applies to that event or to the next
  one, and which one is free.
* A coefficient commit and a hit of the same pixel: a hit corrected 16 cycles or more after the
  commit sees the new word; for an earlier hit either word may be used.
* A scrub write-back of a word that was committed through I2C since the scrubber read it is
  cancelled, so the I2C word stays.
* ``CLEAR`` in the same cycle as a counter step: the counter reads 0 or 1 afterwards, and which one
  is free.
* Reset in the middle of an I2C transfer ends it. Reset in the middle of an input frame drops the
  frame, and the output frame in progress is not finished.
