Fairview-ROC design note
========================

Fairview-ROC is built from seven units on one 80 MHz clock. The top level ``fv_roc_top`` wires
them together and adds up their counter steps, and holds no other logic. What the chip does at its
ports and registers is fixed in the interface specification. Here we describe the structure behind
it for those who read the RTL and take it to layout. The figures below are read off the RTL,
and the module that holds each one is named with it.

Units
-----

==============  =============================  ================================================
Unit            Module, instance               Submodules
==============  =============================  ================================================
timing          ``fv_timing``                  ``fv_command_decode``, ``fv_trigger_bcid``
                ``u_timing``
column readout  ``fv_column_readout``          16 ``fv_column`` with 16 ``fv_pixel_latch``
                ``u_column_readout``           each, two ``fv_count_spreader``
collector       ``fv_quadrant_collector``      four ``fv_column_fifo``,
                ``g_quadrant[q].u_collector``  ``fv_late_reporter``, ``fv_crossing_index``
ring manager    ``fv_ring_manager``            two ring banks (``fv_sram_sp``),
                ``g_quadrant[q].u_ring``       ``fv_range_table`` (drop ranges)
matcher         ``fv_trigger_matcher``         ``fv_trigger_fifo`` with ``fv_overflow_record``,
                ``u_matcher``                  ``fv_trigger_head``, four ``fv_range_table``,
                                               four ``fv_quadrant_engine`` with
                                               ``fv_hit_filter``
builder         ``fv_event_builder``           four ``fv_event_fifo``, ``fv_event_reader``,
                ``u_builder``                  ``fv_framer`` with ``fv_crc16``
configuration   ``fv_config``                  ``fv_i2c_target`` with ``fv_sync`` and two
                ``u_config``                   ``fv_i2c_filter``, ``fv_status_counters``
==============  =============================  ================================================

The reset synchronizer ``fv_reset_sync`` sits at the top level. Shared widths, word layouts and
the bundles ``timebase_t`` and ``config_t``, which all units receive, are in ``fv_pkg``. Local
types are in ``fv_column_pkg``, ``fv_ring_pkg``, ``fv_matcher_pkg``, ``fv_timing_pkg`` and
``fv_config_pkg``.

Time base and phases
--------------------

``fv_timing`` predicts the strobe with a one-bit phase register and realigns it to the strobe at
once. The crossing tag advances in the phase-0 cycle, so the units see the new crossing's tag in
the same cycle as ``timebase.phase0``. The 11-bit ``crossings`` field counts crossings since reset
and saturates at 1,024, which tells the index which entries have been written since reset and the
engines which windows reach back before it. The first crossing after reset counts as 1. The
work of a crossing is split over its two cycles as follows.

=================================================  =================================================
Phase 0 (strobe cycle)                             Phase 1
=================================================  =================================================
front-end hits captured (``fv_pixel_latch``)       command decoded, trigger accepted (``fv_timing``)
command word and settings captured (``sample_r``)  index read slot (``fv_crossing_index``)
index entry written (``fv_crossing_index``)        lateness result reported
                                                   (``fv_quadrant_collector``, ``fv_column``)
waiting hits compared with the late tag
late-loss ranges clipped (``fv_range_table``)
=================================================  =================================================

Fast-command and timing unit
----------------------------

The phase, the tag, crossings and BCID counters, the command state and four calibration slots
(``CAL_SLOTS`` in ``fv_timing_pkg``) are triplicated. The phase and the counters have no reset
input. While the voted reset is low they are loaded through their next value, so the phase follows
the strobe and the edge that ends reset already counts the phase 0 it enters.

The command word is captured at the end of the strobe cycle together with ``source``, ``latency``
and ``cal_delay``, so a register write acts on commands sampled after it. ``fv_command_decode``
matches the word against the 16 codewords in the next cycle, the decode cycle, in which all of the
command's actions take effect. The self-trigger count arrives from the column readout two cycles
after its strobe cycle and is taken at the next decode cycle. A second count that reaches the
threshold before then is counted as an ignored L1A.

Each calibration slot holds the due crossing of its internal L1A, the ``latency`` sampled with its
CAL and the slots whose CAL came earlier (``ahead``). When two slots fall due together the one with
the earlier CAL makes the trigger, and the candidate takes ``T`` from that slot's latency, not from
the current setting. A slot that falls due is free for a CAL decoded in the same crossing.

The header BCID is ``(BCID_now - age(T)) mod ORBIT_LENGTH``. ``fv_trigger_bcid`` reduces the age,
which is below 1,024, by conditional subtraction of ``ORBIT_LENGTH`` times 2\ :sup:`k` for ``k``
from 5 down to 0 (``QUOTIENT_W`` is 6 because the orbit is at least 16). It makes two subtractions
per stage over three stages and the final wrap in a fourth. The trigger, EC0 and link-reset pulses
travel beside the data through five triplicated pulse registers, so the matcher and the builder see
them in the order in which they were decoded.

==========  ===================  ===============================================================
Cycle       Module               Register loaded at the end of the cycle
==========  ===================  ===============================================================
strobe      ``fv_timing``        ``sample_r`` (command word, source, latency, calibration delay)
``d``       ``fv_timing``        decode, source select, L1ID and ``T`` into reduction stage 0
``d+1..3``  ``fv_trigger_bcid``  reduction stages 1 to 3
``d+4``     ``fv_trigger_bcid``  final subtraction into ``trigger_r``
``d+5``     ``fv_trigger_fifo``  entry encoded and written while ``o_trigger_valid`` is high
``d+6``     ``fv_trigger_fifo``  entry at the builder slot read into ``head_word_r``
``d+7``     ``fv_trigger_head``  head word decoded into ``head_r``
==========  ===================  ===============================================================

A command sampled in crossing ``c`` thus reaches the matcher in the phase-0 cycle of crossing
``c + 3``. With an empty FIFO the builder sees it in its head register three cycles later. The
matcher also takes the trigger and its ``T`` from reduction stage 0 (``o_accepted``), four cycles
ahead of the FIFO write, and the rings take the ``LATENCY`` of the last command sample
(``o_latency``).
``o_inject`` is a register loaded on entry to phase 0 with ``INJECT_ENABLE`` for the one crossing
after a CAL.

Column readout
--------------

Each ``fv_column`` holds 16 pixel latches, a rotating-token arbiter and a bus register. A latch
keeps 29 bits of TDC data and a 6-bit age, which it counts up in every strobe cycle, so no
compare needs the incoming tag. The arbiter grants the lowest requesting row at or
after the token and moves the token to the row after the one served, which bounds the wait of a
latch to 16 reads of the column. A read happens whenever the bus register is free. The bus register
(``bus_hit_r``) holds its hit until the column FIFO in the collector takes it. Only the token and
the bus valid bit are triplicated.

Lateness is decided by age rather than by tag equality. In a phase-0 cycle a latch or bus hit whose
age is at least ``D + L + 1`` crossings is discarded, and the column registers a late pulse
for the next cycle. Comparing ages also catches the crossings passed over when the late bound is
lowered. A latch that is read or found late in the strobe cycle takes that cycle's new hit.

**Wait of a held hit.** We bound the wait in crossings for the worst backpressure of the
collector with a regular strobe. The merge then never stalls, because the ring takes or drops each
write in the cycle it is shown. The merge pops one hit per cycle and serves the four column FIFOs
round robin, so a full FIFO is popped within four cycles. In the cycle after the pop the bus
register moves into the FIFO and the column reads again. With all four columns of a quadrant
backed up, a column is therefore read once every four cycles, that is once in two crossings. A hit
latched in the strobe cycle of crossing ``x`` sees its first read at most four cycles later, and
its 16th read comes at most 60 cycles after that, in crossing ``x + 32``. After a strobe error the
collector's write register can also hold the merge (see Quadrant collector), which only delays
reads that the late check below bounds anyway.

The late check comes first. A latch whose age reaches ``D + L + 1`` in a strobe cycle drops its
hit in that cycle and takes the new one, so the hit of crossing ``x`` is read by the end of
crossing ``x + D + L`` or dropped in the strobe cycle of crossing ``x + D + L + 1``. A second hit
can then be lost at most ``D + L`` crossings after the held one, 11 at the default late bound and
18 at the largest, which is the bound of the specification. A late bound raised while a hit waits
moves its check later, but never past the largest bound.

Each column registers three tallies per cycle (unmasked hit flags, late discards and lost hits),
and ``fv_column_readout`` sums them in a second register stage. The hit count goes to the
self-trigger two cycles after its strobe cycle, tagged with its crossing. The late and lost sums
can reach 272 in one cycle, far above the 4-bit counter step, so each passes through
``fv_count_spreader``. It keeps a 16-bit saturating backlog and releases at most 15 per cycle.

Quadrant collector
------------------

The collector is a four-stage pipeline from the column bus to the ring. With the two stages of the
column readout, a hit takes at least six cycles from capture to ring write, which with a regular
strobe is the readout delay ``D`` of 3 crossings (``READOUT_DELAY`` in ``fv_pkg``), as in the
table below. A crossing lengthened by a strobe error brings its hits to the write register early,
and the write register holds a hit until its crossing is ``D`` crossings old. No hit is therefore
stored before the index entry of its crossing plus ``D``, where the search of a window starting at
that crossing begins.

====================  =========================  =============================================
Cycle                 Module                     Register loaded at the end of the cycle
====================  =========================  =============================================
0 (phase 0, ``x``)    ``fv_pixel_latch``         latch takes TDC data and age
1                     ``fv_column``              token grant into ``bus_hit_r``
2                     ``fv_column_fifo``         push into the column FIFO
3                     ``fv_quadrant_collector``  round-robin pop into ``merge_hit_r``
4                     ``fv_quadrant_collector``  stamp extended to the 10-bit tag in ``hit_r``
5                     ``fv_quadrant_collector``  age class, SECDED encode into
                                                 ``write_codeword_r``
6 (phase 0, ``x+3``)  ``fv_ring_manager``        bank write, write pointer step
====================  =========================  =============================================

The merge serves the four column FIFOs round robin, starting after the column served last. Each
column FIFO holds four entries in ``fv_ram_flop`` with one read port per entry, so that all stamps
can be compared in one cycle. Stamp extension takes the latest crossing, up to the current one,
whose low six bits equal the stamp. An assertion checks that a merged hit is less than 32 crossings
old (``STAMP_AGE_LIMIT``).

The write register's hit is written only while its age at the tag of that cycle is ``D`` to
``D + L`` crossings. To keep the compare out of the write cycle, the age is classed one cycle
ahead against the current tag (``D`` or more, ``D - 1``, ``D + L``, above ``D + L``) in a
triplicated register, and the write cycle adds one crossing if it is a strobe cycle. A younger hit
is held, and the merge and hit registers wait behind it. An older hit is not written, and its tag
is reported late and counted. ``o_write_valid`` is thus two gates after the votes of the write
valid bit, the age class and the phase.

**Late reports.** In each phase-0 cycle the collector forms the late tag ``t - D - L - 1`` and
compares its low six bits with each hit still waiting in the column FIFOs and the merge, hit and
write registers. The result is combined with the column readout's late pulses in the next cycle.
``fv_late_reporter`` gives the matcher at most one late tag per cycle. The cycle after a check
carries its result, and any other cycle carries the oldest pending tag from a 64-bit book indexed
by age. Pending tags come from write-side drops and from crossings passed over when the late bound
is lowered. The book counts ages from a local copy of the last cycle's tag and moves up one place
in each strobe cycle, and a tag leaves at the top when it turns 64 crossings old. The search and
the drop therefore never wait for the incoming tag.

**Index.** ``fv_crossing_index`` writes entry ``tag`` in each phase-0 cycle with the ring write
pointer from before that cycle's write, and its 5-bit code. Phase-1 cycles form the read slot. A
lookup goes first. Each requester holds its request until its done pulse and is not granted again
while its read is in flight, so a retire request passed over in one slot is granted in the next
(``a_retire_served_next_slot``) while the strobe is regular. The read takes three stages (macro access, output register
``rdata_r``, SECDED decode into ``response_r``), so the done pulse comes three cycles after the
grant. An entry whose age is not below the crossings since reset is returned as unwritten.

Ring-buffer manager
-------------------

The ring of a quadrant is two banks of 512 x 64 interleaved on address bit 0, which hold the 54-bit
hit codeword and ten zero bits. A write is accepted in the cycle the collector presents it unless
the ring holds 1,024 entries, in which case the hit is dropped and its tag goes to the drop table.
A read is refused (``o_read_ready`` low) in a cycle whose accepted write goes to the same bank. A
full flag is kept beside the write pointer, with its next value formed in parallel for a retire
move and for none, so the ready is a few gates after registers (the full flag, bit 0 of the write
pointer, the collector's write valid bit and age class, the phase and the run flag). The
engine keeps the read on the port, and because successive writes alternate banks it goes through in
the next cycle. Only the bank select lies between the macro outputs and ``read_data_r``. Read data
are valid two cycles after acceptance (``a_read_returns``).

**Retirement.** One retire request is always outstanding, and its tag is recomputed whenever a
response returns. The tag is the oldest of ``tag - R``, the engine's hold and the matcher's guard.
A hold or guard older than 960 crossings gives ``tag - 960`` instead. Retirement then
stops at the expiry age, and the data of the younger triggers waiting behind the old one is kept.
The retention ``R = LATENCY + before + after + L_search + D + 2`` is formed from the current
window and late bound settings and the ``LATENCY`` of the last command sample, and registered
(``retention_r``, reset to the largest retention). A lowered ``LATENCY`` therefore reaches the
target one cycle after the hold of a trigger whose command was sampled before the write (see
Holds from acceptance below). The
response is registered (``response_r``) and applied in the next cycle. Its fields are loaded only
with a done pulse, and the pointer and error bit only from a written entry, so the copies never
hold what reset did not define (the index returns old RAM contents for an unwritten entry). The retire pointer moves to
the returned pointer only if the entry is correct and written and its distance behind the write
pointer is at most the occupancy, so it moves neither backward nor past the write pointer.
``o_retire_crossing`` holds the newest crossing moved to. It only moves forward, because the
engines judge a window retired from it, and a response for an older crossing that returns the
retire pointer itself leaves it in place. Until the first move it reads ``tag + D + 1``, so that
no loss range can leave and no window counts as retired before retirement has started.

**Range tables.** The ring's drop ranges and the matcher's late-loss ranges use one module,
``fv_range_table``. It holds four ranges of first and last tag in a triplicated register, because
one flipped valid bit would lose a flag. A tag that is already covered, or older than the limit,
changes nothing. A tag one crossing past the newest range extends it, and with no free entry the
newest range widens to take it. A range whose last tag is older than the limit
``retire_crossing - D`` leaves, and a range that stays has its first tag clipped up to the limit.
To keep the vote, the age compare and the leave and clip logic off one path, the limit is
registered, compared with the ranges in the next cycle, and leave and clip are applied in the
cycle after, from compare results held in the same triplicated register. A range therefore
stays up to two cycles longer, which only over-covers. Compare results are not applied to an entry
written by a new tag in the same cycle. The input ``i_apply`` says in which cycles leave and clip
take effect: every cycle for the drop ranges, phase-0 cycles for the late-loss ranges. The
assertions ``a_leaves_behind_limit`` and ``a_clips_behind_limit`` check that no range leaves or is
clipped ahead of the limit. Before the first retire move ``o_retire_crossing`` reads
``tag + D + 1``, so no range leaves. ``o_ring_low`` is registered from the free-entry count
against ``RING_BUSY_FREE``.

Trigger matcher
---------------

**Trigger FIFO.** ``fv_trigger_fifo`` keeps 32 entries of 72 bits (64 data bits and an 8-bit code)
in ``fv_ram_flop``. There are six read ports (four engines, the head and the sweep) and two write
ports. The new-entry port is the higher one, so it wins over a sweep write-back to the same slot.
The write and builder pointers (6 bits each) and the sweep pointer (5 bits) share one triplicated
register. Occupancy is the write pointer less the builder pointer, and ``o_busy`` is registered
from it, from an engine that has fallen 24 entries behind the write pointer, and from the
quadrants' ``o_ring_low``.

``fv_overflow_record`` keeps the record in a triplicated register and places it in the first cycle
an entry is free. A trigger in the placing cycle joins the record, which keeps L1ID order. The
placed record reuses entry fields. ``bcid`` carries the count before EC0, ``tag`` and the upper
bits of ``window_before`` carry the count after EC0, and ``window_before[0]`` carries the
EC0-overflow flag.

The sweep visits one slot per cycle in three stages. It registers the word, decodes it into a
repair register (the corrected entry, or the entry with its sticky ``expired`` bit set once
``age(T)`` has reached 960), and encodes and writes it back in the third cycle. It writes only if
the slot was occupied both when read and now. The new entry and the overflow record are encoded
side by side, and the free-entry decision only selects one of the two codewords. An uncorrectable
entry is counted once per filling of its slot, by the sweep or, if the sweep has not reached it
yet, at the head pop.

The head port reads the array at the registered builder pointer into ``head_word_r`` with no pop
or write bypass in front of it, so a new entry reaches the head one cycle after it is written.
``fv_trigger_head`` decodes that word, derives ``closed`` and ``expired``, and registers the result
in each cycle. An uncorrectable entry is closed at once, without waiting for its window.

**Quadrant engines.** Each ``fv_quadrant_engine`` walks the FIFO with a triplicated pointer. We
decode the entry at that pointer into ``entry_r`` in each cycle instead of keeping a copy, so the
SECDED-protected array stays the only long-lived copy of the trigger fields. The register is
stale for one cycle after the pointer moves.

=======================  ===============================================================
State                    Action
=======================  ===============================================================
``ENGINE_FETCH``         waits for a valid entry, skips overflow records, sets the
                         hold to ``T - 7 + D``
``ENGINE_WAIT``          waits until ``age(T)`` exceeds ``after + D + L + 1``, or
                         equals it in phase 1
``ENGINE_LOOKUP_START``  index lookup of crossing ``T - before + D``
``ENGINE_LOOKUP_END``    index lookup of crossing ``T + after + D + L + 1``, window
                         judged against the retire crossing and the reset
``ENGINE_COMPARE``       start, end and retire pointer compared as distances
                         behind the write pointer
``ENGINE_READ``          one read per cycle over ``[start, end)`` while a credit is free
``ENGINE_MARKER``        end marker written once a credit is free and, for a
                         searched trigger, ``age(T)`` has reached the close
                         age plus three
=======================  ===============================================================

``L`` here is the search late bound captured in the entry. The hold assumes the widest window
before ``T`` (7 crossings), so a later trigger with a wider window is still covered. The hold
stays valid until the engine takes the next trigger or finds the FIFO empty with no trigger on its
way, also while a marker waits for a credit. A trigger is on its way from the cycle of its
acceptance pulse until its FIFO write, so a hold is never dropped in the cycle of a pulse. Once it
is older than 960 crossings it follows ``tag - 960``, so that a long wait cannot wrap it round to a
young tag.

An engine gives a search up with the expired flag once ``age(T)`` reaches 956, because its hold
``T - 7 + D`` then turns 960 old. It checks this at the fetch, while it waits for the window, at
the compare and before every read, so no read is made after the hold has let retirement pass the
window. A search whose reads were all made before then writes its marker without the flag, also
when the marker waits for a credit past that age.

**Holds from acceptance.** Every pending trigger is held from the cycle after the timing unit's
acceptance pulse, four cycles ahead of its FIFO write. That hold reaches the ring one cycle before
a ``LATENCY`` written after the trigger's command sample can reach a retire target. An engine
without a hold takes the trigger's hold from the pulse. A held trigger covers every later one
whose ``T`` is no older, because the engines take the entries in order. A trigger whose ``T`` is
older than that of an earlier one, after a ``LATENCY`` or ``TRIGGER_SOURCE`` change or between
calibration triggers of different latencies, may find every engine holding a younger crossing.
It enters the matcher's guard instead, which keeps two generations of such triggers:

* The open generation takes each one, and closes whenever no closed generation waits. A trigger
  that arrives in the cycle of a close opens the next generation.
* The closed generation's boundary is the FIFO write pointer once its last entry has been
  written, three cycles after the close.
* The closed generation leaves once every engine pointer has reached its boundary.

The guard given to the rings is the oldest hold of both generations, and follows ``tag - 960``
past that age as a hold does. It holds retirement in all four quadrants. The guard takes 45
triplicated bits (135 registers): the oldest hold and its valid bit for each generation (22), the
closed flag, the boundary and its settling count (9), the newest ``T`` accepted with its valid bit
(11), and the count of cycles to the FIFO write, which keeps an idle engine's hold (3).

An index entry that was not written since reset belongs to a window reaching back before the
reset, and its error flag is ignored because the RAM holds no valid code there. At the end lookup
the engine also compares the window's first write crossing ``T - before + D`` with the ring's
retire crossing, and its first crossing ``T - before`` with the crossings since reset. A window
that retirement has passed, or that starts at crossing 0 or earlier, is expired whether its range
is empty or not, because hits lost to it left only loss ranges, and these leave with retirement.
While the strobe is regular, a retire target is applied at most eight cycles after it is formed,
and the end lookup comes at least 15 cycles after the hold from acceptance has reached the ring,
so every target formed without that hold has been applied by then. The compare order is entry
error, expiry, a failed lookup (an unwritten entry, or an uncorrectable one with the index error,
and no reads), a reversed range (index error), end at or behind the retire pointer (expired, no
reads), then start behind it (clamped, expired). A window judged expired at the end lookup keeps
the flag, and the hits still in the ring are read. An empty range is otherwise clean. The reasons
for these rules and for the index write rule are given in the notes Protocol models and Design
review. A search whose entry expires or turns
uncorrectable is stopped once its reads in flight have returned.

``fv_hit_filter`` registers each returned word, checks it by SECDED, filters its tag against
``[T - before, T + after]`` modulo 1,024 and encodes the event word into ``event_word_r``. The end
marker goes through the same encoder.

=====  ===================  =====================================================
Cycle  Module               Search read, register loaded at the end of the cycle
=====  ===================  =====================================================
0      ``fv_ring_manager``  read accepted, bank macro access
1      ``fv_ring_manager``  bank select into ``read_data_r``
2      ``fv_hit_filter``    ``data_r``
3      ``fv_hit_filter``    check, window filter and encode into ``event_word_r``
4      ``fv_event_fifo``    event FIFO write
=====  ===================  =====================================================

**Loss tables.** Each quadrant has one ``fv_range_table`` fed by the collector's late tags, with
the limit ``retire_crossing - D`` applied in phase-0 cycles. The late tag is registered in the
matcher before the table. From the start of a search the engine ORs the tables' overlaps with
its window into its triplicated result register, so a marker that waits for a credit past the
expiry age, when the ranges have left, still carries the dropped and late flags. The marker is
not written before three crossings after the window closes (``tables_ready`` in
``fv_matcher_pkg``, registered in the result), and takes its flags from the registered result, so
a late tag reported up to four cycles after it became late is already entered. The engine compares against its own
registered copy of the tag, which is safe because every tag it compares is older by then.

Event builder
-------------

Each quadrant's ``fv_event_fifo`` holds 32 words of 55 bits in ``fv_ram_flop`` with triplicated
pointers. It drops a write into a full FIFO to keep its pointers consistent, and an assertion
reports it, since the engine credits rule it out.

``fv_event_reader`` reads one event from quadrant 0 to 3. Each FIFO keeps its oldest word in
``head_r``. The reader has one decoder per FIFO head and selects the decoded word of the quadrant
it reads, which keeps the quadrant select off the pop path. It decides in the same cycle whether
the word leaves, so it can take one word per cycle. A hit is encoded again and held in ``hit_r`` as a 55-bit event word
until the framer has sent it, and an end marker with the expected slot ends the quadrant. An older
marker is discarded and a newer one is left in place, and both set the slot-mismatch bit. An
uncorrectable word is discarded with the hit-error bit. After a link reset in mid-frame the reader
drains the rest of the event without passing hits.

``fv_framer`` keeps its sequencer in one triplicated register of 69 bits, which holds the frame
state, the sync burst and idle counts, the pacing count, the rate of the frame, the record
expansion and the hit count. A word slot comes when the pacing count reaches zero, and the count is
then reloaded with 3, 1 or 0. The rate is adopted only between frames. The framer takes a head that
is valid and closed, starts the reader for a trigger and expands a record into one header-only
frame per trigger, continuing from L1ID 0 with the count after EC0. The pop is registered, and
``pop_hold`` keeps the popped head from being taken again while the head register catches up. The
CRC is advanced over a 16-bit word in one cycle by ``fv_crc16`` and is seeded in the idle state.
The link word is registered in ``link_word_r``.

The sequencer's state field does not use every code. Two upsets in one cycle can leave the
majority on an unused code. The framer then sends a sync burst, as after a link reset, and a frame
that was cut is sent again as a header and trailer with the link-reset bit while the reader drains
the rest of that event.

The framer decodes ``hit_r`` while it forms the three hit words, so a single error in the held
word never reaches the link. A double error found before the first word drops the hit. Two fill
words go out in its place, the hit is taken in the second slot and the trailer carries the
hit-error bit. A double error found at the last word can no longer drop the hit and only sets the
hit-error bit. A held word that decodes as an end marker is treated as a double error. The
hit-error bit of the held hits is kept over a link reset, so the resent frame carries it.

The expired bit of the trailer comes from the end markers alone. The expired bit of the head is
not used, because a quadrant that finished its search before the entry aged out has already sent
its hits.

Configuration and status
------------------------

``fv_config`` holds the scalar settings in one triplicated 64-bit register (``settings_t``) and the
16 mask and 16 injection-enable columns in 32 more. All copies are rewritten in each cycle. A write
clamps each field into its range. The search late bound has a separate triplicated register with an
11-bit hold count. A raised bound is taken at once, and a lowered one is held back for 1,024
crossings (``SEARCH_HOLD_CROSSINGS``), a further lowering restarting the count.

``fv_i2c_target`` brings SCL, SDA and the three address pins in through a two-stage ``fv_sync``,
which has no reset so that it samples the bus during reset too. SCL and SDA then pass
``fv_i2c_filter``, which lets a change through after five stable cycles. In the first cycle after
reset each filter takes its line as its level and gives no edge, so an SDA held low under a high
SCL as reset ends is not a START. An
SDA edge under a high SCL counts as START or STOP only once SCL has stayed high for a further 12
cycles (``CONDITION_CYCLES``). The target state and both filters are triplicated, and the byte
shift and data registers are plain. A read takes the register value in the cycle after the request.

``fv_status_counters`` registers the steps on entry and keeps 30 saturating 16-bit counters and
five sticky bits, which are set from the steps. The clear pulses are registered, and a clear wins
over a step in the same cycle.

Meeting 80 MHz
--------------

The clock period is 12.5 ns. We keep the logic between registers short in each unit as follows.

* Timing. The command word is registered before decoding, and the BCID modulo is split over three
  stages of two conditional subtractions and a final stage (``fv_trigger_bcid``).
* Column readout. The hit count is added in two stages, column tallies and then their sum, and the
  late and lost sums are registered before the spreaders.
* Collector. Merge, stamp extension and the age class with encoding each take a stage, and the
  write valid is two gates after them. The index output goes straight into ``rdata_r`` and is
  decoded in the next stage.
* Ring. Only the bank select lies between the macro outputs and ``read_data_r``
  (``fv_ring_manager`` allows for a slow-corner access of 6.5 ns). The range tables register
  their leaving limit and their compare results, so the vote, the age compare and leave and clip
  take three cycles. ``o_read_ready`` is formed from registers and the collector's write valid.
  The retention is registered, so no adder of the settings lies before the retire target.
* Matcher. Trigger FIFO words are decoded into registers (``entry_r``, ``head_r``) before the
  engines and the framer use them, which keeps the six-port array multiplexer and the decoder off
  their state logic. The head word is registered before its decoder. ``fv_hit_filter`` checks,
  filters and re-encodes in the cycle after ``data_r``. The engine computes its next search state
  for a taken and a refused read in advance, and the ring's ``o_read_ready`` only selects between
  them. The window's compare with the retire crossing and the reset goes straight into the
  engine's result register at the end lookup.
* Builder. The reader decodes the FIFO head register and encodes the hit again before
  ``hit_r``. The framer decodes ``hit_r`` in front of the link word and CRC registers. The take
  of a dropped hit waits for the next slot, which keeps that decoder off the pop path of the
  reader and the FIFOs. The CRC covers one word per cycle, and the link word is registered.
* Configuration. Counter steps are registered in each unit, added across units in ``fv_roc_top``
  and registered again on entry to ``fv_status_counters``.

A triplicated register adds one majority gate per bit to its feedback path.

RAMs
----

===============  =====================  ==========  =========================================
RAM, count       Where                  Size        Implementation, output register
===============  =====================  ==========  =========================================
ring bank, 8     ``fv_ring_manager``    512 x 64    ``RM_IHPSG13_1P_512x64_c2_bm_bist``,
                 ``g_bank[b].u_sram``               ``read_data_r`` after the bank select
index, 4         ``fv_crossing_index``  1,024 x 16  ``RM_IHPSG13_1P_1024x16_c2_bm_bist``,
                 ``u_index``                        ``rdata_r`` with no logic before it
trigger FIFO, 1  ``fv_trigger_fifo``    32 x 72     flops, 6 read and 2 write ports,
                 ``u_entries``                      ``entry_r``, ``head_r``, ``sweep_word_r``
event FIFO, 4    ``fv_event_fifo``      32 x 55     flops, 1 read and 1 write port,
                 ``u_storage``                      ``head_r`` in ``fv_event_fifo``
column FIFO, 16  ``fv_column_fifo``     4 x 39      flops, 4 read and 1 write port,
                 ``u_storage``                      ``merge_hit_r`` in the collector
===============  =====================  ==========  =========================================

``fv_sram_sp`` accepts only the two macro sizes and stops elaboration on any other. It ties the
delay pin high, the bit mask to all ones and the BIST pins to zero. Its read enable is low during
writes, so the macro output keeps the last word read, as the simulation model ``fv_sram_model``
does. ``fv_ram_flop`` has combinational reads and applies its write ports in order.

Protection
----------

====================================  ==========================  ==========================
State                                 Protection                  Where
====================================  ==========================  ==========================
FSMs, pointers, credits, holds, L1ID  triplicated, voted in the   table below
                                      feedback path
phase, tag, crossings, BCID           triplicated, reset through  ``fv_timing``
                                      the next value
configuration, search late bound      triplicated, rewritten in   ``fv_config``
                                      every cycle
drop and late-loss ranges             triplicated                 ``fv_range_table``
stored words                          SECDED                      table below
command word                          distance-4 code             ``fv_command_decode``
late reporter book                    none                        ``fv_late_reporter``
data in flight                        none                        pixel latches, column bus,
                                                                  merge and hit registers,
                                                                  link word, CRC
statistics                            none                        counters, sticky bits,
                                                                  lost-hit counters
====================================  ==========================  ==========================

The copies in ``fv_tmr_reg`` carry ``keep`` so that synthesis does not join them, and
``o_mismatch`` flags any disagreement. Each unit ORs its flags into one step of the mismatch
counter named after it, and the column readout steps the collector's.

=======================  =========  ===============================================================
Unit                     Instances  Triplicated contents
=======================  =========  ===============================================================
timing                   12         phase, counters (tag, crossings, BCID), command state, four
                                    calibration slots, five pulse stages in ``fv_trigger_bcid``
column readout           16         token and bus valid bit of each column
collector, per quadrant  6          four column FIFO pointer pairs, merge pointer and pipeline
                                    valid bits, index read stages
ring, per quadrant       8          write pointer, retire pointer, retire crossing, retire request,
                                    retire response, read stages, retention, drop table
matcher                  29         FIFO pointers, overflow record, four late-loss tables, cycles
                                    to the FIFO write, newest ``T``, guard, and per engine its
                                    state and pointer, hold, search pointers, credits and result
builder                  7          four event FIFO pointer pairs, event pop return, reader
                                    control, framer control
configuration            37         settings, search late bound, 16 mask and 16 injection columns,
                                    I2C target, two line filters
=======================  =========  ===============================================================

With four quadrants this makes 157 instances. The SECDED codes are extended Hamming codes from
``fv_secded_enc`` and ``fv_secded_dec``, with the width given by ``secded_code_w`` in ``fv_pkg``.

=============  ======  =========================  ======================  ======================
Word           Bits    Encoder                    Checkers                On a double error
=============  ======  =========================  ======================  ======================
hit            47 + 7  ``fv_quadrant_collector``  ``fv_hit_filter``       hit discarded, hit
                                                                          error in the marker
index          11 + 5  ``fv_crossing_index``      ``fv_crossing_index``   index error to the
                                                                          engine, no retire move
trigger entry  64 + 8  ``fv_trigger_fifo``        sweep,                  entry error in all
                       (entry and sweep)          ``fv_trigger_head``,    markers, one flagged
                                                  ``fv_quadrant_engine``  frame
event word     48 + 7  ``fv_hit_filter``,         ``fv_event_reader``,    word or held hit
                       ``fv_event_reader`` (held  ``fv_framer`` (held     discarded, hit-error
                       hit)                       hit)                    bit
=============  ======  =========================  ======================  ======================

All checkers correct a single error. Only the sweep writes a corrected trigger entry back, and
only the sweep counts trigger entry errors.

**Reset chains.** ``fv_reset_sync`` has three separate two-stage chains, which have no reset and
are marked ``keep``. Chain ``k`` resets copy ``k`` of each ``fv_tmr_reg``, so an upset in one
chain resets one copy and the vote repairs it. The voted output ``rst_n`` resets the plain flops
that have a reset. The phase and counter registers of ``fv_timing`` take
no chain and are reset through their next value.

**Out-of-reset flags.** The voted reset reaches some 35,000 registers, so after layout it is a deep
buffer tree and any logic cone it enters becomes a long path. It therefore drives only the reset
terms of registers. Ports that must refuse transfers while their unit is in reset (hit sampling,
command words, the collector's ready, the ring's write accept and read ready, trigger and pop
terms) take the unit's own flag from ``fv_run_flag`` instead. The flag is three ``keep`` flops fed
by the three chains one stage before their end and voted, so it rises in the cycle in which the
internal reset ends and the port timing of the specification is unchanged. Its fan-out stays
inside the unit, and an upset in one flop is outvoted. Timing, the column readout, each collector
and ring, the matcher and the builder have one flag each. The configuration unit has none, because
no logic there takes the reset outside register reset terms.

Inter-unit timing
-----------------

==================  ==================  ============================================
Signal              From, to            Timing
==================  ==================  ============================================
``timebase``        timing, all         voted registers, tag steps in phase 0
``column_valid``    column readout,     one hit per column and cycle, held until
                    collector           taken, withdrawn only when late
``hit_count``       column readout,     two cycles after the strobe cycle
                    timing
``write_valid``     collector, ring     never stalled, dropped on a full ring
``late_tag``        collector, matcher  at most one tag per cycle
``retire_request``  ring, collector     held until done, granted in phase 1, done
                                        three cycles after the grant
``lookup_request``  engine, collector   as for ``retire_request``
``read_valid``      engine, ring        refused on a bank clash with a write, data
                                        two cycles after acceptance
``hold_tag``        engine, ring        ``T - 7 + D`` from the acceptance pulse or
                                        the fetch until the engine moves on,
                                        follows ``tag - 960`` past that age
``guard_tag``       matcher, rings      oldest hold of the triggers older than an
                                        earlier one, until every engine has passed
                                        them, follows ``tag - 960`` past that age
``accepted``        timing, matcher     with ``T``, one cycle after the decode cycle
``latency``         timing, rings       ``LATENCY`` of the last command sample
``trigger``         timing, matcher     with ``ec0`` and ``link_reset``, five cycles
                    and builder         after the decode cycle, at most one trigger
                                        per crossing
``event_word``      engine, builder     four cycles after read acceptance, sent
                                        only against a credit
``event_pop``       builder, engine     credit return one cycle after the word
                                        leaves
``head``            matcher, builder    registered head, ``head_pop`` registered
``count_steps``     all,                up to 15 per counter and cycle, summed
                    configuration       at full width in ``fv_roc_top``
==================  ==================  ============================================

**Event FIFO credits.** Each engine starts with 32 credits (``EVENT_DEPTH``). It takes one for each
read it puts on the ring port and one for its end marker. It gets one back for each returned word
that the filter discards and for each pop by the reader. A credit is therefore held for each read
in flight, and the FIFO cannot overflow.

**Freeing trigger FIFO entries.** The framer pops an entry after its trailer, or after the last
frame of a record. The entry is free for a new trigger only when the builder pointer and all four
engine pointers have passed it. For a trigger entry the engines have passed it by the pop, because
the reader needs all four end markers before the trailer. Engines write no marker for an overflow
record, so a busy engine may still sit on a popped record. Each engine pointer is compared with the
write pointer with its wrap bit inverted, and the FIFO takes no new entry while an engine would be
lapped. The assertions ``a_engine_within_fifo`` and ``a_engine_slot_kept`` check that no engine
falls outside the occupied range and that no slot is written while an engine is still on it.

Counter sources
---------------

======================================  ===========================  ==============================
Counter                                 Source                       Step
======================================  ===========================  ==============================
hit corrected, uncorrectable            ``fv_hit_filter``, four      ring word returned to a search
index corrected, uncorrectable          ``fv_crossing_index``, four  response for a written entry
event word corrected, uncorrectable     ``fv_event_reader``,         word leaving an event FIFO,
                                        ``fv_framer``                drained words included, and
                                                                     held hit leaving the framer
trigger entry corrected, uncorrectable  ``fv_trigger_fifo`` sweep    visit, an uncorrectable entry
                                                                     once per filling
command corrected, error, reserved      ``fv_timing``                decode cycle
mismatch, six counters                  each unit                    any disagreement in the cycle
BC0 off orbit, strobe error             ``fv_timing``                off-orbit BC0, cycle with a
                                                                     wrong strobe
dropped hits                            ``fv_ring_manager``          write on a full ring
late hits                               ``fv_column_readout``,       latch and bus discards
                                        ``fv_quadrant_collector``    (spread), write-side drops
lost second hits                        ``fv_column_readout``        pixel second hits (spread)
ignored L1As                            ``fv_timing``                L1A out of mode, self-trigger
                                                                     out of mode or overtaken, CAL
                                                                     without a free slot, due
                                                                     calibration L1A not taken
triggers put in overflow records        ``fv_overflow_record``       trigger absorbed
EC0 overflows                           ``fv_overflow_record``       further EC0 while a waiting
                                                                     record has seen one
expired triggers                        ``fv_trigger_matcher``       head pop of an expired entry
                                                                     or one with an expired marker
slot mismatches                         ``fv_event_reader``          older or newer marker found
accepted triggers                       ``fv_trigger_matcher``       trigger pulse
frames sent                             ``fv_framer``                trailer sent
link resets                             ``fv_event_builder``         link-reset pulse
======================================  ===========================  ==============================
