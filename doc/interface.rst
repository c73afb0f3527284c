Fairview-ROC interface specification
====================================

Fairview-ROC is the digital readout of a 256-pixel timing ASIC. It latches time-of-arrival and
time-over-threshold hits per pixel, keeps them in a ring buffer per quadrant keyed by a 10-bit
crossing tag, matches them to level-1 triggers in a programmable window and sends one framed event
per trigger over a 16-bit word link. This note gives what is seen at the ports and registers. It is
the reference for the transaction-level model and the tests. The internals are in the design note.

Ports
-----

The top level is ``fv_roc_top``. There is one clock and no other clock domain. Pixel ``p`` is
column ``p / 16``, row ``p % 16``. Quadrant ``q`` holds columns ``4q`` to ``4q + 3``.

=================  =====  =========  ===========================================================
Port               Dir    Width      Meaning
=================  =====  =========  ===========================================================
``i_clk``          in     1          core clock, 80 MHz
``i_rst_n``        in     1          reset, active low, synchronous to ``i_clk``
``i_bc_strobe``    in     1          high in the first cycle of every crossing (every second cycle)
``i_fe_hit``       in     256        hit flag per pixel, sampled in the strobe cycle
``i_fe_toa``       in     256 x 10   time of arrival per pixel
``i_fe_tot``       in     256 x 9    time over threshold per pixel
``i_fe_cal``       in     256 x 10   TDC calibration code per pixel
``o_inject``       out    256        charge-injection enable per pixel
``i_command``      in     8          fast-command word, sampled in the strobe cycle
``i_i2c_address``  in     3          low three bits of the I2C device address
``i_scl``          in     1          I2C clock
``i_sda``          in     1          I2C data in
``o_sda_oe``       out    1          I2C data output enable, 1 pulls SDA low
``o_link_word``    out    16         link word
``o_link_valid``   out    1          high in each word slot
``o_busy``         out    1          trigger throttle request
=================  =====  =========  ===========================================================

Arrays of pixels are packed with pixel 0 in the lowest bits (``i_fe_toa[p]`` is bits
``10p + 9`` to ``10p``).

Reset
-----

``i_rst_n`` passes through a reset synchronizer of two stages. The internal reset starts two cycles
after ``i_rst_n`` is sampled low and ends two cycles after it is sampled high. While it is asserted:

* front-end hits are not latched and command words are ignored,
* the I2C target does not acknowledge,
* ``o_link_valid`` is low and ``o_link_word`` holds the idle word,
* ``o_inject`` and ``o_busy`` are low.

After power-up the outputs are defined from the first edge of the internal reset on, whatever
values the registers and RAMs start with.

Reset returns every register to its default, clears every counter, empties every FIFO and drops
every pending trigger. Hits and triggers from before the reset never appear after it. The link
starts with a sync burst when reset ends. The RAM contents are not cleared, but nothing written
before the reset is read after it.

Time base
---------

A crossing lasts two cycles. The cycle with ``i_bc_strobe`` high is phase 0. The chip predicts the
strobe and checks it in every cycle. A strobe in an unexpected cycle, or a missing one, steps the
strobe-error counter and the phase realigns to the strobe at once.

Hits and the command word are sampled in every predicted phase-0 cycle, also when the strobe is
missing from it. A strobe in a predicted phase-1 cycle is not sampled. It makes that crossing three
cycles long, and the next phase 0 is the second cycle after it. A strobe that comes one cycle late
is therefore counted twice, as missing and as unexpected, and the command word and hits presented
with it are ignored.

The crossing tag is a 10-bit count that is never realigned. It advances by one at the start of
every crossing, and the first crossing whose strobe cycle comes after the last reset cycle has
tag 1. Hits of a crossing are stamped with its tag. All
tag arithmetic is modulo 1,024, and ``age(x) = (tag_now - x) mod 1024``.

The BCID is a 12-bit count for frame headers. It advances by one per crossing like the tag, so the
first crossing after reset has BCID 1, and it wraps to 0 after ``ORBIT_LENGTH - 1``. After
``ORBIT_LENGTH`` is lowered to the current BCID or below, the BCID wraps to 0 in the next crossing.
A BC0 command makes the BCID of its own crossing 0. A BC0 arriving when the previous crossing's BCID
was not ``ORBIT_LENGTH - 1`` is off orbit: the BCID is still set to 0, the off-orbit counter steps
and the sticky status bit is set. The first BC0 after reset is never counted as off orbit. BC0 never
touches the crossing tag, the ring or pending triggers.

Every crossing is judged with the ``ORBIT_LENGTH`` in force in its second cycle. That value decides
the header BCID of a trigger it accepts and, where the crossing lasts two cycles, the wrap at its
end and whether a BC0 in the next crossing is on orbit. A crossing lengthened by a strobe error
takes these two from its last cycle instead. A BC0 in the crossing after the one in which
``ORBIT_LENGTH`` was lowered to the BCID or below is therefore off orbit.

Front end
---------

In each strobe cycle the chip samples ``i_fe_hit`` and, for every pixel with its flag high, the
three TDC values. A hit on a masked pixel is ignored, but a hit that a pixel already holds when it
is masked is still read out. Each pixel holds one hit until the column readout takes it. A second
hit arriving while the pixel still holds one, and the held hit is not being read in that cycle, is
lost: the pixel's 8-bit lost-hit counter and the lost-hit counter step. The column readout serves
every pixel of a column within 16 reads of that column.

Hits wait in the readout pipeline for at least ``D`` crossings before they are stored, where the
readout delay ``D`` is 3. A hit of crossing ``x`` is stored no earlier than the strobe cycle of
crossing ``x + D``, whatever the lengths of the crossings in between. A hit of crossing ``x`` is on
time if it is stored by the end of crossing ``x + D + L``, where ``L`` is the late bound (register
``LATE_BOUND``). At the start of crossing ``t`` every hit of crossing ``t - D - L - 1`` still
waiting is late. A late hit is discarded, counted in the late-hit counter and its crossing is
entered in the quadrant's late-loss table. Each quadrant stores at most one hit per cycle and the
first store of a crossing's hits comes ``D`` crossings after it, so at most ``2 (L + 1)`` hits of
one crossing in one quadrant are on time (18 at ``L = 8``), and one more for every cycle by which
strobe errors lengthen crossings ``x + D`` to ``x + D + L``. A calibration pulse on more pixels of a
quadrant than that loses the rest as late hits, and their frames carry the late flag.

A held hit leaves its pixel by the late check at the latest. A hit of crossing ``x`` that has not
been read by the end of crossing ``x + D + L`` is discarded as late in the next strobe cycle, and
the pixel takes that cycle's hit. This holds however long the collector holds the column back, so
a second hit is lost only within 18 crossings after the held hit's crossing (``D`` plus the largest
late bound, 15). That is, a hit of crossing ``y`` on an unmasked pixel can be missing from its
frames as a lost second hit only if the pixel had an unmasked hit in one of the crossings ``y - 18``
to ``y - 1``. No frame flag shows such a loss, only the lost-hit counters do.

A quadrant's ring holds 1,024 hits. When it is full, a new hit is dropped, counted in the
dropped-hit counter and its crossing is entered in the quadrant's drop-range table. Stored hits are
never overwritten. A hit is retired once it is older than the retention
``R = LATENCY + before + after + L_search + D + 2`` crossings and no pending trigger still needs it.

Triggers
--------

There is at most one trigger per crossing. The source is chosen by ``TRIGGER_SOURCE``:

==============  ============================================================================
Source          Trigger
==============  ============================================================================
external        an L1A command in crossing ``c`` gives a trigger with ``T = c - LATENCY``
self            a crossing ``x`` whose count of unmasked hit flags reaches ``SELF_THRESHOLD``
                gives a trigger with ``T = x``, accepted in crossing ``x + 1``
calibration     a CAL command in crossing ``c`` drives ``o_inject = INJECT_ENABLE`` during
                crossing ``C = c + 1``; an internal L1A follows in crossing ``C + CAL_DELAY``
                with ``T = C + CAL_DELAY - LATENCY``
==============  ============================================================================

Only the selected source makes triggers, so there is at most one per crossing. An external L1A in
the self or calibration mode is ignored and steps the ignored-L1A counter. A CAL command drives
``o_inject`` in every mode, but schedules an internal L1A only in the calibration mode. Up to four
calibration triggers can be scheduled at once. The L1A of a further CAL is counted as ignored, and
so is the second of two calibration L1As that fall due in one crossing (possible only after
``CAL_DELAY`` was lowered), that is the one whose CAL came later. The place of an internal L1A is
free again in the crossing in which it falls due, so a CAL in that crossing can take it.
``LATENCY`` and ``CAL_DELAY`` are read when the command is sampled, and each internal L1A keeps
the ``LATENCY`` read with its own CAL. ``o_inject`` takes
``INJECT_ENABLE`` as it is in the last cycle of the CAL's crossing (the cycle after the CAL is
sampled unless a strobe error lengthened that crossing) and holds it through crossing
``C``. A source change applies to commands sampled from the cycle in which the write takes effect.
The hit count of crossing ``x`` is judged two cycles after its strobe cycle, with the
``TRIGGER_SOURCE`` and ``SELF_THRESHOLD`` in force then, and with the ``PIXEL_MASK`` in force when
its hits were sampled. An internal L1A that falls due after the source has left the calibration mode
is dropped and counted as ignored.

Every accepted trigger takes the current L1ID, after which the L1ID advances modulo 4,096. EC0 makes
the next trigger take L1ID 0. A trigger accepted in the crossing of an EC0 is numbered before the
EC0 takes effect. The header BCID of a trigger is ``(BCID_now - age(T)) mod ORBIT_LENGTH``, where
``BCID_now`` is the BCID of the accepting crossing (after a BC0 of that crossing). In the one
crossing in which ``ORBIT_LENGTH`` has just been lowered to ``BCID_now`` or below, the header BCID
is ``BCID_now - (age(T) mod ORBIT_LENGTH)`` instead, which can be ``ORBIT_LENGTH`` or more.

The window of a trigger is crossings ``T - before`` to ``T + after``. The trigger takes ``before``
and ``after`` from ``WINDOW``, and its ``L_search``, as they are in the sixth cycle after the strobe
cycle of the accepting crossing. A later change of ``WINDOW`` or ``LATENCY`` affects later triggers
only. The frame of the trigger contains every stored hit whose crossing tag lies in the window,
exactly once, or it carries a flag that says why not.

The late bound used by searches is ``L_search`` (register ``SEARCH_LATE_BOUND``), which never falls
below the largest late bound in force during the last 1,024 crossings. A raised bound takes effect
at once. After a lowering, searches keep the old largest value until 1,024 crossings after the
write, and a further lowering in that time restarts the count. The window
of a trigger closes at the start of crossing ``T + after + D + L_search + 1``, with ``L_search``
taken with ``WINDOW``. With ``LATENCY >= after + D + L_search + 2`` the window is already closed
when an L1A arrives.

A trigger is pending from acceptance until the last word of its frame has left. Pending triggers
wait in a trigger FIFO of 32 places. An accepted trigger is judged against the places in the sixth
cycle after the strobe cycle of its accepting crossing, and takes a place if one is free in that
cycle. A place is free again from the cycle after the one in which the CRC word of the last frame
it stands for appears. A place is also kept until every quadrant has passed its entry, but every
quadrant has finished a trigger before its trailer is sent, and passes an overflow record before
the record's first frame ends, so this never delays the freeing. ``o_busy`` is high while 24 or
more places are taken, or while any quadrant's ring has fewer free entries than
``RING_BUSY_FREE``. A trigger judged while all 32 places are taken is not lost. It is counted in an
overflow record, which stands for one or more consecutive triggers, takes one place for all of them
and takes the next free place. For every trigger of a record the link carries a header-only frame with the overflow flag
and that trigger's L1ID. If an EC0 comes while a record waits, the record goes on counting the later
triggers from L1ID 0. A further EC0 before the record is placed steps the EC0-overflow counter and
sets the EC0-overflow status bit in that record's frames. The triggers after the second EC0 are
then numbered on from the first restart, so their L1IDs are wrong, and the flag says so. A record
counts at most 4,095 triggers before and 4,095 after an EC0. Further triggers while it waits step
the overflow counter but get no frame.

Triggers expire so that no search can alias across the tag wrap. The trigger FIFO marks every
pending trigger expired at the age of 960 crossings, and a quadrant that has not finished its search
of a trigger by the age of 956 crossings gives it up (its hold covers the widest window, 7 crossings
before ``T``, plus ``D``). A quadrant that finished its search in time reports its hits without the
flag, even when the trailer leaves later.

A quadrant also reports the flag when the first crossing of its window became older than the
retention ``R`` before the trigger was accepted (for example after a latency increase), whether or
not the window held hits, and when its window starts at crossing 0 or earlier, before the last
reset. An empty window that was never older than ``R`` is not expired. Here the retention limit
is the highest value of ``c - R`` over the crossings ``c`` up to the acceptance, with the ``R`` in
force in each, and a window older than ``R`` is one whose first crossing lies below the limit.
Retirement is served at least once every four crossings and lags by ``D``, so the flag is free
where the first crossing lies at most eight crossings below the limit, and where the limit passed
the first crossing, or the last earlier trigger that held it in that quadrant finished there, in
the eight crossings before the acceptance. A window that earlier pending triggers held in a
quadrant from the time it became older than ``R`` until the acceptance is still in that ring, and
its flag is free there too. A quadrant with the expired flag may still deliver the
hits it found before it stopped, and these are hits of the window like any other. The trailer's
expired bit is the OR of the quadrants' flags, and the
expired-trigger counter steps once for every trigger that any quadrant or the trigger FIFO found
expired.

From its acceptance until a quadrant has finished its search, a trigger keeps that quadrant's
retirement from passing the first crossing that it can need (``T - 7``, for the widest window),
whatever ``LATENCY`` does meanwhile. A hold older than 960 crossings stops retirement at the age of
960 instead, so the data of younger pending triggers is kept.

Fast commands
-------------

The command word is sampled in every strobe cycle and decoded by nearest codeword. The 16 codewords
differ pairwise in at least four bits. A word at distance 1 from a codeword is decoded and counted
as corrected. A word at distance 2 or more from every codeword is counted as a command error and
treated as IDLE. The all-zero and all-one words are at distance 2 or more from every codeword.

=========  ==========  ========================================
Codeword   Command     Action
=========  ==========  ========================================
``0xA9``   IDLE        none
``0x1D``   L1A         level-1 accept
``0x71``   BC0         BCID of this crossing is 0
``0xC5``   EC0         next trigger takes L1ID 0
``0x3A``   CAL         charge injection, calibration trigger
``0x8E``   LINK_RESET  link reset
``0x56``   L1A + BC0   both, the L1A sees the BCID after the BC0
``0xE2``   BC0 + EC0   both
``0x24``   reserved    ignored, counted
``0x90``   reserved    ignored, counted
``0x48``   reserved    ignored, counted
``0xFC``   reserved    ignored, counted
``0x03``   reserved    ignored, counted
``0xB7``   reserved    ignored, counted
``0x6F``   reserved    ignored, counted
``0xDB``   reserved    ignored, counted
=========  ==========  ========================================

Link
----

The link carries one 16-bit word per word slot. ``o_link_valid`` is high in one cycle of every 1, 2
or 4 cycles for 1,280, 640 or 320 Mb/s (``LINK_RATE``), and ``o_link_word`` changes only in those
cycles, except at the first edge of the internal reset, where it turns to the idle word. A rate
change takes effect between frames. Outside a frame, also during a sync burst or an idle run, the
first word that appears after the cycle in which the write takes effect still follows the word
before it at the old rate, and the words after it follow at the new rate. A frame is sent
at the rate in force in the cycle before its first word appears, up to and including the gap after
its CRC word. A frame cut by a link reset keeps its rate up to and including the gap after the
first sync word of the burst.

Between frames the link sends idle words. The 256th idle slot after a sync word carries a sync word
instead, so there are never more than 255 idle words in a row. After reset and after every link
reset the link sends a burst of 16 sync words.

============  ===========================================  ==========================
Word          Content                                      Bit 15
============  ===========================================  ==========================
idle          ``0x4B78``                                   0
sync          ``0x5AC3``                                   0
fill          ``0x3C96``, inside a frame while the next    0
              word is not ready
header 0      ``0x1`` in bits 15:12, L1ID in bits 11:0     0
header 1      BCID in 15:4, trigger type in 3:2, overflow  any
              flag in 1, 0 in 0
header 2      ``T`` in 15:6, before in 5:3, after in 2:0   any
hit 0         1 in bit 15, hit bits 46:32 in 14:0          1
hit 1         hit bits 31:16                               any
hit 2         hit bits 15:0                                any
trailer 0     ``0x2`` in bits 15:12, hit count in 11:0     0
trailer 1     status                                       any
trailer 2     CRC-16                                       any
============  ===========================================  ==========================

A frame is a header, the hits of quadrant 0, then of quadrants 1, 2 and 3, and a trailer. Fill
words may appear anywhere between the header and the trailer, but never inside a hit or inside the
header or trailer. The order of hits within one quadrant's part is free. The trigger type is 0 for
external, 1 for self and 2 for calibration triggers.

The 47-bit hit word is, from bit 46 down: column (4 bits), row (4), TOA (10), TOT (9), calibration
code (10) and crossing tag (10).

The CRC is CRC-16 with polynomial ``0x1021``, initial value ``0xFFFF``, no reflection and no final
XOR. It is computed over the 16-bit words, most significant bit first, of the header, every hit and
trailer words 0 and 1. Fill, idle and sync words are not included. The CRC therefore also protects
the hit count and the status.

Header-only frames have a trailer with hit count 0. The overflow frame of a record has BCID 0,
trigger type 0 and header word 2 equal to 0.

Trailer status:

=====  ================  ==================================================================
Bit    Name              Set when
=====  ================  ==================================================================
0      overflow          the frame stands for a trigger of an overflow record
1      dropped           a window crossing overlaps the drop-range table of some quadrant
2      late              a window crossing overlaps the late-loss table of some quadrant
3      expired           the trigger expired, or its window was retired or reaches back before
                         the last reset
4      index error       an index entry needed by the search was uncorrectable, or the two
                         entries gave a reversed range
5      hit error         an uncorrectable hit was discarded
6      link reset        the frame is resent after a link reset cut it
7      slot mismatch     a quadrant's part belonged to another trigger and was realigned
8      entry error       the trigger's own FIFO entry was uncorrectable
9      EC0 overflow      a second EC0 came while the overflow record waited
11:10  0
15:12  quadrants         bit ``12 + q`` when quadrant ``q`` reported any of bits 1 to 5 or 8
=====  ================  ==================================================================

The loss tables may over-cover: a frame may carry the dropped or late flag although none of its hits
was lost. They never under-cover.

A hit held in the builder for the link is checked once more as it is sent. A single error is
corrected and counted as an event word corrected. A double error found before the hit's first word
drops the hit, and one found later sends it, and both set the hit-error bit and count an event
word uncorrectable. Hit errors found in the builder set no quadrant bit. A frame resent after a
link reset carries every status bit gathered for its event, with the link-reset bit.

**Link reset.** Outside a frame, a link reset starts a sync burst. A link reset during a sync burst
restarts the burst. In mid-frame the frame is cut off at once and the sync burst is sent. In a
frame and outside one, the first sync word is sent in the first word slot from cycle ``s + 7``,
where ``s`` is the strobe cycle of the command. The rest of that trigger's data is then discarded,
and the trigger is sent again as a header and a trailer with hit count 0 and the link-reset status
bit. A receiver drops a frame cut by sync words, so every
trigger still yields exactly one complete or flagged frame.

Registers
---------

The I2C target answers at the 7-bit device address ``0b1110`` followed by ``i_i2c_address``.
Registers are 16 bits wide at 16-bit addresses. A write is: START, device address with write, the
register address high byte, low byte, then data high and low byte pairs. Each complete pair writes
one register and advances the address by one. An incomplete pair is discarded. A read is: START,
device address with write, register address high and low byte, repeated START, device address with
read, then data high and low bytes, again advancing by one register per pair. The master
acknowledges each byte and not the last one. The value of a register is captured once for both
bytes, so the two bytes belong together. A wrong device address is not acknowledged. A START or
STOP in the middle of a byte ends the transfer. The register address wraps from ``0xFFFF`` to
``0x0000``, in writes and reads alike. SCL may run at up to 1 MHz.

After reset the target ignores the bus until it sees a START. SCL and SDA are sampled in reset as
well, and the levels sampled at the edge that first samples ``i_rst_n`` high are the bus state from
which the target starts. Only an SDA fall under a high SCL after that edge is a START, so an SDA
held low under a high SCL when reset ends is not one.

Every configuration register is triplicated and refreshed in every cycle. The field bits of a write
are taken first, and a value outside the field's range then stores the nearest limit (so 600
written to ``LATENCY`` keeps bits 8:0, 88, and stores 88). Bits outside the fields read 0. Writes to
the read-only registers are ignored and CLEAR reads 0. Addresses not listed read 0 and ignore
writes.

When ``i_scl`` is first sampled low at the end of cycle ``n`` after the last bit of a low data byte,
the write of that pair takes effect in cycle ``n + 8``. From that cycle the register reads back the
new value, and a command or hit sampled in that cycle already sees it. CLEAR acts at the end of
that cycle, so what it clears reads 0 from the next cycle. In a read, when ``i_scl`` is first
sampled low at the end of cycle ``n`` after the acknowledge that precedes a register's high data
byte, the value sent is the register's value in cycle ``n + 7``.

================  ===================  ==================================================  ========
Address           Name                 Fields                                              Reset
================  ===================  ==================================================  ========
``0x0000``        CHIP_ID              read only                                           ``0xF5C0``
``0x0001``        LATENCY              8:0, 16 to 480 crossings                            480
``0x0002``        WINDOW               2:0 before, 6:4 after, 0 to 7 crossings each        1, 1
``0x0003``        LATE_BOUND           3:0, 0 to 15 crossings                              8
``0x0004``        LINK_RATE            1:0, 0 = 320, 1 = 640, 2 = 1,280 Mb/s               2
``0x0005``        TRIGGER_SOURCE       1:0, 0 external, 1 self, 2 calibration              0
``0x0006``        SELF_THRESHOLD       8:0, 1 to 256 hits                                  16
``0x0007``        CAL_DELAY            8:0, 16 to 511 crossings                            481
``0x0008``        ORBIT_LENGTH         11:0, 16 to 4,095 crossings                         3564
``0x0009``        RING_BUSY_FREE       10:0, 0 to 1,024 entries                            128
``0x000A``        CLEAR                write only: bit 0 clears the counters, bit 1 the    0
                                       lost-hit counters, bit 2 the sticky status bits
``0x000B``        STATUS               read only, see below                                0
``0x000C``        SEARCH_LATE_BOUND    read only, 3:0                                      8
``0x0010``-1F     PIXEL_MASK[c]        bit ``r`` masks pixel (``c``, ``r``)                0
``0x0020``-2F     INJECT_ENABLE[c]     bit ``r`` enables injection, pixel (``c``, ``r``)   0
``0x0040``-5D     COUNTER[k]           read only, 16-bit saturating counter ``k``          0
``0x0100``-1FF    LOST_COUNT[p]        read only, 7:0, lost hits of pixel ``p``            0
================  ===================  ==================================================  ========

STATUS bits are sticky until cleared, except bit 8: bit 0 off-orbit BC0, bit 1 strobe error, bit 2
command error, bit 3 an uncorrectable error in any stored word, bit 4 a triplication mismatch, bit 8
``o_busy`` now.

Counters, numbered as in ``COUNTER[k]``:

==  ============================  ==  ============================
k   Counter                       k   Counter
==  ============================  ==  ============================
0   hit corrected                 15  mismatch, builder
1   hit uncorrectable             16  mismatch, configuration
2   index corrected               17  BC0 off orbit
3   index uncorrectable           18  strobe error
4   event word corrected          19  dropped hits
5   event word uncorrectable      20  late hits
6   trigger entry corrected       21  lost second hits
7   trigger entry uncorrectable   22  ignored L1As
8   command corrected             23  triggers put in overflow records
9   command error                 24  expired triggers
10  command reserved              25  slot mismatches
11  mismatch, timing              26  accepted triggers
12  mismatch, collector           27  frames sent
13  mismatch, ring                28  EC0 overflows
14  mismatch, matcher             29  link resets
==  ============================  ==  ============================

A ``LOST_COUNT`` register stops at 255. COUNTER[27] counts every frame whose CRC word was sent,
resent frames and the header-only frames of overflow records included. A frame cut by a link reset
is not counted.

A counter and its STATUS bit show an event in a fixed cycle after it:

===================================================  ===========================================
Event                                                First cycle that shows it
===================================================  ===========================================
strobe error                                         the cycle in error + 3
command corrected, in error or reserved              strobe cycle of the command + 4
off-orbit BC0, ignored L1A                           strobe cycle of the crossing + 4
accepted trigger, trigger put in an overflow record  strobe cycle of the accepting crossing + 9
EC0 overflow, link reset                             strobe cycle of the command + 9
frame sent                                           the cycle in which its CRC word appears + 2
lost second hit, ``LOST_COUNT``                      strobe cycle of the hit + 1
lost second hit, COUNTER[21]                         strobe cycle of the hit + 5
===================================================  ===========================================

The lost-hit and late-hit counters add at most 15 in a cycle, and losses beyond that wait for the
following cycles, also across a CLEAR. STATUS bit 8 is ``o_busy`` of the cycle in which the register
is captured for the read.

Requests that meet
------------------

============================================  ======================================================
Case                                          Outcome
============================================  ======================================================
ring write and search read on one bank        the write goes first, the read is retried in the
                                              next cycle; not visible at the ports
retirement and searches on the index          one index read per crossing; retirement is served
                                              at least once every four crossings; not visible
trigger judged while all 32 places are taken  overflow record, header-only frames in order
trigger judged in the cycle after the CRC     the trigger takes the freed place
word that frees a place
EC0 and a trigger in one crossing             the trigger is numbered first
EC0 while an overflow record waits            the record counts on from L1ID 0; a second EC0
                                              steps the EC0-overflow counter and flags the frames
link reset in mid-frame                       frame cut, sync burst, trigger resent flagged
link reset at a frame boundary                sync burst, the next frame follows it
link reset during a sync burst                the burst restarts
BC0 off orbit                                 BCID set to 0, counted, sticky status; pending
                                              triggers keep their header BCID
strobe one cycle early or late                counted; the command word and hits presented with
                                              the strobe are ignored
register write and a command or hit           a command or hit sampled in the cycle in which the
                                              write takes effect sees the new value
``LATENCY`` change, triggers pending          pending triggers keep ``T`` and their data; later
                                              triggers, and calibration triggers not yet due,
                                              may find their data retired and are expired
``WINDOW`` change, triggers pending           applies to triggers whose accepting strobe cycle is
                                              at most six cycles before the write takes effect,
                                              and to every later one
``LATE_BOUND`` change                         the on-time check uses the new value at once;
                                              searches use ``L_search``
``LINK_RATE`` change                          takes effect between frames; outside a frame, from
                                              the gap after the next word
``TRIGGER_SOURCE`` change                     applies to commands sampled from the cycle in which
                                              the write takes effect, and to hit counts judged
                                              from then
``ORBIT_LENGTH`` change                       each crossing uses the value in force in its second
                                              cycle, a lengthened one its last cycle for the wrap
                                              and the BC0 check
BC0 after ``ORBIT_LENGTH`` is lowered         off orbit in the crossing after the write if the new
                                              length is at or below the BCID of the crossing in
                                              which the write takes effect
trigger accepted as ``ORBIT_LENGTH`` changes  uses the new length; if that is at or below
                                              ``BCID_now``, the header BCID is
                                              ``BCID_now - (age(T) mod ORBIT_LENGTH)``
``PIXEL_MASK`` write, pixel holding a hit     the held hit is still read out
``INJECT_ENABLE`` write and a CAL             ``o_inject`` takes the value in force in the last
                                              cycle of the CAL's crossing
CAL while a calibration trigger waits         each CAL schedules its own internal L1A
CAL with four calibration L1As waiting        no place, and its L1A is counted as ignored
CAL in the crossing in which a waiting        it takes the place of the L1A that falls due
calibration L1A falls due
counter step and CLEAR together               the clear wins: an event that would first show in
                                              the cycle after the write takes effect is lost
reset ends with SDA low under a high SCL      not a START, the target stays idle until SDA next
                                              falls under a high SCL
============================================  ======================================================

Numbers for verification
------------------------

==========================================  ===========================================
Quantity                                    Value
==========================================  ===========================================
readout delay ``D``                         3 crossings
retention ``R``                             ``LATENCY + before + after + L_search + D + 2``
expiry age                                  960 crossings
on-time hits per quadrant and crossing      ``2 (L + 1)`` with regular strobes
lost second hit after the held hit          within 18 crossings
busy on trigger FIFO places                 24 of 32 places taken
busy on ring space                          free entries below ``RING_BUSY_FREE``
sync burst                                  16 words
header latency, link idle                   at most 64 cycles after the strobe cycle of the
                                            crossing in which the window closes, or of the
                                            accepting crossing where that is later
back-to-back L1As absorbed without loss     largest burst after which every frame of a trigger
                                            accepted from the burst's first L1A until the link
                                            has caught up and one retention has passed is
                                            complete. Measured, not a bound: 9 at the target
                                            traffic, 32 trials of each size from 6 to 14 at one
                                            seed
target run                                  window 1 before and 1 after, late bound 8,
                                            latency 480, 1,280 Mb/s, 2% occupancy,
                                            1 MHz Poisson L1As
==========================================  ===========================================
