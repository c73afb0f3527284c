Protocol models
===============

Two Murphi models check the ordering and ownership rules of the trigger path before and beside the
RTL. They run under Rumur with ``make model``, which is not part of CI. Each model is kept at the
smallest size at which requests collide, and its idle fields are left undefined to keep the state
count down.

Trigger flow
------------

``dv/protocol/trigger_flow.m`` passes messages between the trigger FIFO, the quadrant engines and
the event builder. It has a FIFO of two entries, two engines, event FIFOs of two words, four
triggers, two EC0 commands, one link reset and one expiry, with L1IDs modulo 8. Engines write zero
or one hit per trigger. Overflow records keep the second count after an EC0 and the EC0-overflow
flag. The builder frames records and triggers, drains the event after a link reset in mid-frame and
resends the trigger. A ghost list of issued L1IDs checks that frames leave in order, one per
trigger, and every engine checks that the entry it reads is the one written in its turn. Deadlock
detection is on: with all triggers framed the model must stop in its final state.

The model found that freeing an entry as soon as the builder has framed it is not safe. The builder
frames an overflow record without the engines, so it can pass a record and free its place while an
engine still finishing an earlier trigger has not yet skipped the record. A trigger written into the
freed place is then read by that engine in the record's turn. We therefore free an entry only when
the builder and every engine have passed it. For trigger entries the two rules agree, because the
builder cannot frame a trigger before every engine has written its end marker. Setting
``FREE_ON_ENGINES`` to false shows the counterexample.

The model leaves out the data (hits are tokens), SECDED and upsets, the window and the index, busy,
and the timing of the expiry sweep (any entry may expire at any time, once per run).

Ring pipeline
-------------

``dv/protocol/ring_pipeline.m`` runs the ring write, the index, retirement with holds, the drop
range and one quadrant engine cycle by cycle. The ring has four entries in two banks with pointers
modulo 16, the tags run modulo 8, ``D`` is 1, ``L`` is 0, the window is 0 before and 0 after, the
latency is 3, so the retention is 6, and triggers expire at age 7. One hit may be written in each
cycle and one L1A may arrive in each crossing. The index is written in phase 0 and read in phase 1,
its output arrives two cycles later, ring reads return after two cycles and a read on the bank being
written waits one cycle. The engine waits for the window to close, looks up both ends, compares
them with the retire pointer as distances behind the write pointer, clamps or flags, and reads. The
ghost counts the hits stored for each crossing and checks at the end of each search that the frame
holds all of them, or is flagged dropped or expired, that no hit is framed twice, that no read
falls outside the live ring and that an expired flag is set only where a hit was lost.

Two rules had to be decided while writing it. The index entry of a crossing takes the write pointer
from before the write in its phase-0 cycle, because that write belongs to the new crossing. An
empty search range is flagged expired only when its start is older than the retire pointer, since
with few hits both ends of the range often equal the retire pointer and nothing was lost. Setting
``CLAMP_EMPTY_FIX`` to false gives the counterexample (a frame flagged expired with no hit missing).

The model leaves out the late path and the late-loss table, SECDED, more than one engine, trigger
FIFO overflow, the event FIFO credits and configuration changes. It also leaves out the engine's
compare of the window with the retire crossing, because without lost hits and configuration
changes retirement never passes a window before its search.

Runs
----

===================  ============  =================  ==========================
Model                States        Result             Time on 8 threads
===================  ============  =================  ==========================
trigger flow         638,179       no error           2 to 4 s
ring pipeline        19,844,337    no error           30 s idle, 117 s loaded
===================  ============  =================  ==========================

Figures from ``make model``. Both models stay well under five minutes.
