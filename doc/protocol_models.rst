Protocol models
===============

Two Murphi models check the ordering, ownership and progress rules of the trigger path before and
beside the RTL. They run under Rumur with ``make model``, which is not part of CI. Each model is
kept at the smallest size at which requests collide, and its idle fields are left undefined to keep
the state count down.

Trigger flow
------------

``dv/protocol/trigger_flow.m`` passes messages between the trigger FIFO, the quadrant engines and
the event builder. It has a FIFO of two entries, two engines, event FIFOs of two words, four
triggers, two EC0 commands, one link reset and one expiry, with L1IDs modulo 8. Engines write zero
or one hit per trigger. Overflow records keep the second count after an EC0 and the EC0-overflow
flag. The builder frames records and triggers, drains the event after a link reset in mid-frame and
resends the trigger. A ghost list of issued L1IDs checks that frames leave in order, one per
trigger, and every engine checks that the entry it reads is the one written in its turn.

The model is not timed, so a stall shows as a deadlock. Its only rule that changes nothing is
enabled in the final state alone, in which every trigger is framed, no record waits, the builder
and every engine have passed every entry and the event FIFOs are empty. Any other state with no rule
enabled is reported as a deadlock, for example an engine that never skips a record left as the last
entry.

The model found that freeing an entry as soon as the builder has framed it is not safe. The builder
frames an overflow record without the engines, so it can pass a record and free its place while an
engine still finishing an earlier trigger has not yet skipped the record. A trigger written into the
freed place is then read by that engine in the record's turn. We therefore free an entry only when
the builder and every engine have passed it. For trigger entries the two rules agree, because the
builder cannot frame a trigger before every engine has written its end marker. Setting
``FREE_ON_ENGINES`` to false shows the counterexample.

The model leaves out the data (hits are tokens), SECDED and upsets, the window and the index, busy
and all timing (any entry may expire at any time, once per run).

Ring pipeline
-------------

``dv/protocol/ring_pipeline.m`` runs the ring write, the index, retirement with holds, the drop
range and one quadrant engine cycle by cycle. The ring has four entries in two banks with pointers
modulo 16, the tags run modulo 8, ``D`` is 1, ``L`` is 0, the window is 0 before and 0 after, the
latency is 3, so the retention is 6, and triggers expire at age 7. One hit may be written in each
cycle and one L1A may arrive in each crossing. The trigger queue has two places. An L1A that finds
both taken starts an overflow record, or joins the one that waits, and the record takes the first
free place. The engine skips a record in one cycle. The index is written in phase 0 and read in
phase 1, its output arrives two cycles later, ring reads return after two cycles and a read on the
bank being written waits one cycle. The engine waits for the window to close, looks up both ends,
compares them with the retire pointer as distances behind the write pointer, clamps or flags, and
reads. The ghost counts the hits stored for each crossing and checks at the end of each search that
the frame holds all of them, or is flagged dropped or expired, that no hit is framed twice, that no
read falls outside the live ring and that an expired flag is set only where a hit was lost.

Retirement is held by the oldest pending trigger that is neither a record nor expired, from its
acceptance on. An invariant checks that the retire pointer never passes the index entry of the first
crossing (``T + D``) of any such trigger.

Every trigger must have its end marker written within ``DEADLINE`` = 16 cycles of the close of its
window, whether or not it is flagged expired. The model counts the cycles from the close for every
queued trigger and starts no further cycle once one has waited 16, so a late marker leaves a state
with no rule enabled and the checker reports a deadlock. With the close as cycle 0, the bound
comes from these steps:

* A trigger expires in cycle 10 (age 7), and it is accepted in cycle 2.
* The engine looks at the expired bit only when it takes a trigger and while it reads. Once taken,
  a trigger goes through both lookups, the return of the end pointer and the compare. If it expired
  meanwhile, its marker is written 7 cycles after a take in phase 0, or 6 after a take in phase 1.
  Retirement never takes a lookup slot here, because it is served in the phase-1 cycles between two
  searches.
* A trigger taken right after its acceptance (cycle 3) has its marker by cycle 11, at the latest
  when its reads stop at expiry and the reads in flight have returned.
* A trigger queued behind one of these is at least one crossing younger, so it is taken by its own
  cycle 10. If it has expired by then its marker follows at once, and if it is taken in cycle 8 or 9
  its marker comes in cycle 15. A record between the two costs one cycle, but the trigger behind it
  is then at least two crossings younger.
* A trigger further back has expired when it is taken, and its marker follows at once.

The checker reaches the marker in cycle 15. With ``DEADLINE`` at 15 it reports a deadlock, so the
bound is exact. Setting ``LOOKUP_FIRST`` to false gives the counterexample of an engine that
starves, in which retirement takes every index slot and the first trigger is still waiting for its
first lookup when its 16 cycles are up.

Two rules had to be decided while writing it. The index entry of a crossing takes the write pointer
from before the write in its phase-0 cycle, because that write belongs to the new crossing. An
empty search range is flagged expired only when its start is older than the retire pointer, since
with few hits both ends of the range often equal the retire pointer and nothing was lost. Setting
``CLAMP_EMPTY_FIX`` to false gives the counterexample (a frame flagged expired with no hit missing).

The model leaves out the late path and the late-loss table, SECDED, more than one engine, the frames
of an overflow record, the event FIFO credits and configuration changes. Without a change of
``LATENCY`` the hold never binds, because a trigger expires before its first crossing is older than
``tag - R``, and no window can lose its crossings to retirement before its search. For the same
reason the model leaves out the engine's compare of the window with the retire crossing.

Runs
----

===================  ============  ============  ========  =====================
Model                States        Rules fired   Result    Time on 2 threads
===================  ============  ============  ========  =====================
trigger flow         638,179       2,436,759     no error  4 s
ring pipeline        33,661,393    89,118,116    no error  263 s, machine loaded
===================  ============  ============  ========  =====================

Figures from ``make model MODEL_THREADS=2``. The ring pipeline uses most of the five minutes
allowed for a model on two threads.
