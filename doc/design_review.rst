Design review
=============

The plan was reviewed before design work by reviewers who had no part in it. They worked concrete
cases through it and reported only faults they could show. A second reading of the plan added the
cases S1 to S5, and the protocol models added M1 and M2. The change that holds every trigger from
its acceptance and judges windows against the retire crossing was reviewed in the same way, which
added V1 to V6. The table keeps each failing case, its
severity, the fix and the test or run that covers it. Tests are named by their testbench and the
test or scenario inside it; the top-level tests are those of ``dv/tb``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - R1
     - Latency 480, window 1/1, ``L`` 8. A late or dropped hit of crossing ``T`` is entered in a
       loss table, and the entry leaves once older than the retention, while the engine reaches
       the end marker of trigger ``T`` later. The frame misses the hit without a flag.
     - unflagged loss
     - A loss-table entry leaves only when its last tag is older than the retire crossing less
       ``D``.
     - ring testbench ``ring_full`` (with the check that no range leaves early), matcher testbench
       "late-loss table overlap" and "loss flags kept while a marker waits past expiry",
       top-level ``late_first_crossing``
   * - R2
     - Self-trigger, ``L`` 0, window 0/0. A 64-hit burst lands in one quadrant before ``T`` and a
       hit of ``T`` waits behind it past the window close. No late tag is known yet, so the frame
       looks complete.
     - unflagged loss
     - Lateness is declared in the crossing it happens by comparing every waiting hit with the
       tag that has just become late, and end markers read the tables one crossing after the
       window closes.
     - collector testbench, bursts scenario (64-hit bursts at ``L`` 0, 8 and 15), top-level
       ``burst_past_close`` (``L`` 0 and 8, external L1A and self-trigger)
   * - R3
     - The hit/end-marker type bit of an event FIFO word lay outside the SECDED code. One flip
       ends a quadrant's part early and shifts every later frame.
     - lost sync
     - Each event FIFO word is one codeword over the type and payload, re-encoded by the engine.
     - builder testbench ``event_word_errors`` and ``held_hit_upsets``
   * - R4
     - 640 Mb/s at 1 MHz: a queued trigger reaches its engine at a true age of 1,100, which reads
       as 76, and the engine searches crossing ``T + 1024``.
     - unflagged corruption
     - A sweep sets a sticky expired bit at age 960, and expired entries are framed with the flag
       without touching index or ring.
     - matcher testbench "expiry at age 960", top-level ``expiry`` and ``overload`` (640 and
       320 Mb/s at 1 MHz)
   * - R5
     - A trigger released at 960 lets retirement pass the next trigger's data. Clamping only the
       start gives a range of about 1,470 addresses.
     - hang, then mass loss
     - Start, end and retire pointer are compared as distances behind the write pointer, and an
       end that is not newer than the retire pointer gives an empty, expired range.
     - matcher testbench "retired end gives an empty expired result", ring-pipeline model,
       top-level ``overload`` and ``latency_change``
   * - R6
     - Self-trigger at latency 480: the header BCID was ``BCID_now - latency``, 480 crossings off
       the hits.
     - wrong frame
     - The BCID is ``BCID_now - age(T)`` for every source.
     - timing testbench (trigger BCID of every source), top-level ``self_trigger`` and
       ``calibration``
   * - R7
     - Calibration on all 64 pixels of a quadrant: one ring write per cycle lets only a few tens
       of hits of a crossing be on time.
     - documented limit
     - Kept. The first store of a crossing's hits comes ``D`` crossings after it, so the limit
       is ``2 (L + 1)``, 18 at ``L`` 8, which the specification states. The excess is flagged
       late.
     - top-level ``calibration`` within the limit and ``calibration_limit`` above it
   * - R8
     - More than about 17 back-to-back L1As at 1,280 Mb/s fill the ring with held data before the
       trigger FIFO reaches 24.
     - flagged loss, late busy
     - Busy is also raised while a ring has fewer free entries than ``RING_BUSY_FREE``.
     - top-level ``ring_overflow`` (24 back-to-back L1As), ``l1a_burst_20`` and
       ``burst_absorbed``
   * - R9
     - The slow-corner access time of the macros (6.5 ns ring, 7.2 ns index) leaves too little of
       12.5 ns for SECDED and tag filtering or a retire-pointer update.
     - timing miss
     - Every macro output is registered before logic.
     - ``make synth``
   * - R10
     - The late bound is lowered from 15 to 0 with triggers pending. A hit written on time under
       15 lies past the end of a later search computed with 0.
     - unflagged loss
     - Searches and window-close waits use the largest late bound of the last 1,024 crossings.
     - I2C testbench (search late bound), top-level ``late_bound_change``
   * - R11
     - A flip in an overflow record's count or type bit, or in ``T``, duplicates or loses frames
       or shifts quadrant data by one event.
     - lost sync
     - Trigger FIFO entries are SECDED-protected and corrected by the sweep, end markers carry the
       slot number checked by the builder, and the window-close wait is bounded from acceptance.
     - matcher testbench "single upset in a trigger FIFO entry", the double-upset cases and
       "uncorrectable entry closed at once", builder testbench ``slot_mismatch_realign``,
       top-level ``upsets_flop_ram`` (trigger FIFO words), ``tmr_at_use_control`` and
       ``tmr_at_use_overflow``
   * - R12
     - 320 Mb/s with the trigger FIFO full: an L1A waits in an overflow record, EC0 comes, and the
       next L1A needs a second record.
     - lost or misnumbered frame
     - A waiting record keeps a second count for triggers after an EC0, and a further EC0 before
       placement is counted and flagged.
     - matcher testbench "overflow record across EC0" and "second EC0 before the record is placed",
       top-level ``overflow_ec0`` and ``tmr_at_use_overflow``, trigger-flow model, formal proof
       trigger_order (record)
   * - S1
     - Noisy pixels lose hits in every crossing, so one loss range grows without bound and wraps
       the tag space. A trigger at age 480 then lies outside the stored range and its frame is not
       flagged.
     - unflagged loss
     - Every crossing, the first tag of each live range is moved up to the retire crossing less
       ``D``, so no range can reach 1,024.
     - ring testbench ``ring_full`` (clipping), ring-pipeline model
   * - S2
     - One upset in the single reset synchronizer resets all three copies of every triplicated
       register, losing the pending triggers and the configuration.
     - lost sync
     - Three reset synchronizer chains, one for each copy of every triplicated register, so an
       upset in one chain resets one copy and the vote repairs it.
     - common testbenches ``tb_reset_sync`` (upset in one chain, with the run flag) and
       ``tb_tmr_reg`` (one copy in reset), top-level ``reset_chain_upset`` and ``run_flag_upset``
   * - S3
     - A quadrant with no hits: start, end and retire pointer are equal and the frame is flagged
       expired although nothing was lost. At low occupancy about half of all frames are affected.
     - false flag
     - An empty range is expired only when the retire crossing has passed the window's first
       write crossing ``T - before + D``, or the window reaches back before the reset.
     - matcher testbench "empty windows are not expired", "empty window behind the retire
       pointer" and "retired window whose hits were all late", ring-pipeline model
   * - S4
     - Window settings and BCID in a trigger FIFO entry were unprotected. A flip in ``before``
       narrows the search and the frame leaves incomplete and unflagged.
     - unflagged loss
     - The whole entry, with BCID, window, late bound and expired bit, is one SECDED codeword.
     - matcher testbench "single upset in a trigger FIFO entry" and the double-upset cases
   * - S5
     - The CRC did not cover the trailer. One link bit error clearing the dropped bit makes an
       incomplete event look complete.
     - unflagged loss
     - The CRC covers header, hits and trailer words 0 and 1.
     - builder testbench, CRC of every frame checked by an independent table-driven CRC
   * - M1
     - The builder frames an overflow record and frees its entry while an engine still finishing
       an earlier trigger has not skipped the record. A new trigger written there is read in the
       record's turn.
     - lost sync
     - An entry is freed only when the builder and all four engine pointers have passed it.
     - trigger-flow model, matcher testbench "overflow record framed while an engine is busy"
       (with an engine held on the record)
   * - M2
     - The index entry of a crossing took the write pointer after the write of its phase-0 cycle,
       so that hit fell outside its own crossing's range.
     - unflagged loss
     - The index entry takes the pointer from before the phase-0 write.
     - ring-pipeline model, collector testbench (index model in every scenario)
   * - V1
     - Window 7/0, ``LATENCY`` 480, 320 Mb/s. An engine has compared its range at age 500 and
       waits for a credit until age 958. The hold follows ``tag - 960`` from age 957, and the
       ring, full, writes new hits into the window's first crossing before the reads. The note
       did not say that an engine gives up at age 956.
     - documentation, unflagged loss as read
     - The engine gives a search up with the expired flag at age 956, at the fetch, in the wait,
       at the compare and before every read. The design note now says so.
     - matcher testbench "expiry during a search" and cover point R4 (search given up at age
       956), top-level ``expiry``
   * - V2
     - Calibration triggers P and X in order, ``LATENCY`` lowered to 16 while quadrant 0 is still
       short of credits for P. Quadrant 3 finishes P, drops its hold, and retires X's window
       before X is accepted. The specification said a trigger holds retirement until every
       quadrant has finished.
     - documentation
     - Each ring follows its own engine's hold, and the specification now says that a trigger
       holds each quadrant until that quadrant has finished. X's window is then older than
       ``R`` in quadrant 3 and flagged there.
     - top-level ``retired_window_random`` (calibration triggers under ``LATENCY`` writes, with
       the model's holds per trigger)
   * - V3
     - CAL with ``LATENCY`` 100, lowered to 81 ten crossings later, so the window is ``R + 5``
       old at acceptance. A target formed up to three crossings before it is applied leaves the
       window unretired and unflagged, against the band of ``R + 1`` to ``R + 4``, and the band's
       two clauses disagreed.
     - wrong flag
     - One band in the specification and the model: the flag is free up to eight crossings
       below the retention limit and for eight crossings after the limit passed the window or
       its last hold ended.
     - model self-test (band edges at 8 and 9 crossings), top-level ``retired_window_random``,
       ``latency_change`` and ``calibration_latency``
   * - V4
     - An engine finds the FIFO empty in the cycle of an acceptance pulse and drops its hold,
       and ``LATENCY`` lowered one cycle after the command reaches a target before the fetch.
       The note did not say whether the pulse counts as a trigger on its way.
     - documentation
     - A trigger is on its way from the cycle of its pulse until its FIFO write, so no hold is
       dropped in that cycle. The design note now says so.
     - matcher testbench "LATENCY lowered just after an acceptance", top-level
       ``latency_decrease_pending`` (writes 1 to 10 cycles after the accepting strobe)
   * - V5
     - An older trigger is accepted in the cycle in which the guard's open generation closes.
       The boundary, settled three cycles after the close, could leave its entry outside the
       closed generation.
     - documentation
     - A trigger that arrives in the cycle of a close opens the next generation. The design note
       now says so.
     - matcher testbench "older trigger behind a busy engine" and "guard of an older trigger
       past the expiry age"
   * - V6
     - Defaults, four calibration triggers waiting to fall due, ``LATENCY`` lowered by 18 or more.
       Their ``T`` keeps the old ``LATENCY`` but retention follows the new one, so all four find
       their windows retired, which the row on a ``LATENCY`` change did not say.
     - documentation
     - The row of the specification's table of meeting requests now names calibration triggers
       not yet due.
     - model self-test (a calibration trigger held or not held across a lowering), top-level
       ``calibration_latency``
