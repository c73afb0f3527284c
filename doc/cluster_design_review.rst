Cluster engine design review
============================

The plan of the cluster engine was reviewed before design work by a reviewer who had no part in
it, working concrete cases through it. Those findings are C1 to C5, and the plan was fixed for
them before the units were written. The refinement of the plan into the specification and the
design note changed some of the plan's choices (dropped runs as event-list entries, bank
allocation, the free-pointer recovery, reset clearing the coefficient table), so it was reviewed
again by a reviewer who had no part in it and read only the requirements, the plan and the
refinement. Those findings are F1 to F5. Tests are named by their testbench and the test inside
it. The top-level tests are those of ``dv/cluster/tb``, the chained test is ``dv/cluster/chain``.

.. list-table::
   :header-rows: 1
   :widths: 4 40 10 30 16

   * - Row
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - C1
     - The receiver recognised sync and header words anywhere. A link reset after trailer word 0
       puts syncs in the status and CRC places, the event leaves with false status bits, and the
       resend makes a second frame of the same L1ID. After a reset ending mid-frame, a third hit
       word with bits 15:12 equal to 1 opens a phantom frame, and calibration code 150 at tag 707
       gives a hit word equal to the sync word.
     - lost sync, duplicate frame
     - The receiver parses by position and decides a frame one word after its CRC word. A CRC
       failure with the sync burst in and after the trailer is a cut. After reset or a discard a
       header needs an idle or sync word first. A header inside a frame closes the open event
       with the input-error flag.
     - top-level ``link_reset_positions`` (a link reset at every word of the header, a hit and
       the trailer), ``data_patterns``, ``reset_mid_frame``, ``stray_after_reset``,
       ``input_errors``
   * - C2
     - Ready held low for 100 us at the target traffic fills the store after 60 events, and 39
       later frames are dropped whole with one flag. An EC0 in the gap makes the loss count
       unrecoverable.
     - lost frames
     - A triplicated dropped-run record (first L1ID, count, second count after an L1ID restart, OR
       of the status) is turned into header-only flagged frames. A second run while one waits is
       flagged and counted.
     - top-level ``long_backpressure`` (ready low 100 us with an EC0 in the gap), event store
       testbench (runs in sequence, after a restart, with a gap, count limits)
   * - C3
     - With two banks loading only committed events, alternating 100-hit frames of isolated hits
       and header-only frames at one word per cycle run the output at about 68% of the input
       rate, and the store overflows after about 125 us.
     - throughput miss
     - Loading follows the writer into the open event, an output FIFO frees a bank when its
       clustering ends, single-hit mode bypasses the CAM, and there are three banks.
     - top-level ``throughput_100_0``, ``throughput_100_1``, ``throughput_128``,
       ``throughput_header_only``, ``throughput_random``, ``throughput_singles_128``; clusterer
       testbench throughput mixes
   * - C4
     - The start word held no count, so an overfull event is found only at its 129th hit after
       its words may be freed, and an uncorrectable end word loses the event boundary and merges
       two frames.
     - corruption, lost sync
     - Boundaries go into an event list in flops with SECDED entries and triplicated pointers,
       written at commit. The reader reads by count, and words are freed only past a whole event,
       so an overfull event is read again from its start.
     - top-level ``overfull``, ``upsets``; event store testbench (double flips in store words and
       entries); clusterer testbench (uncorrectable start, hit and end words, overfull events of
       129 and 200 hits)
   * - C5
     - CAM occupancy and claimed bits were unprotected. A claimed bit flipping to 1 loses a hit
       from every record, and a flip reviving an unused entry sends a stale hit as a normal
       record.
     - unflagged corruption
     - Occupancy follows from the triplicated load count, the claimed bits are triplicated, and
       seeds plus mask bits are checked against the load count at the end of each event.
     - CAM bank testbench (flips of an entry, of one copy of the claimed bits and of the count,
       entries past the count), top-level ``cam_parity``, ``upsets``
   * - C6
     - ``CAL_MIN`` of 12 gave a bin width that wrapped in 16 bits.
     - wrong time
     - ``CAL_MIN`` is never below 16, a smaller write is clamped.
     - top-level ``registers``, ``cal_outside``
   * - C7
     - A scrub write-back could overwrite a word written through I2C since the scrubber read it.
     - lost configuration
     - The write-back is cancelled when the word was written since the scrub read.
     - corrector testbench (a commit at each of 41 delays after a flip, corrector idle and busy)
   * - C8
     - Mode, correction enable and ``TIME_CUT`` read live could change in mid-event, so the model
       could not tell which hits had which setting.
     - wrong frame
     - They are taken at header word 0 and travel with the event.
     - top-level ``mode_changes``
   * - C9
     - One multiplier cannot form the four products of a hit in its three cycles.
     - throughput miss
     - Each product has its own multiplier, split over two stages.
     - corrector testbench (hits three cycles apart)
   * - F1
     - Banks went to events at their first hit. After a 128-hit frame, back-to-back 1-hit frames
       took the other banks, later frames took the banks as they freed, and the reader, waiting
       for a bank for an earlier event, could wait forever.
     - hang
     - Banks carry their event's start address, a bank of a small waiting event may be taken by a
       new event, a look-ahead loader fills free banks from the store in commit order, and the
       reader may take the bank of any later event.
     - clusterer testbench (128 hits followed by 40 one-hit frames), top-level
       ``long_backpressure``
   * - F2
     - Frames of 128, 1, 1 and 128 isolated hits, repeated, with ready high: the second 128-hit
       event found every bank taken and was loaded from the store only when the reader reached
       it, so the output lost about 80 cycles per period and the store overflowed after about
       200 us.
     - throughput miss
     - The look-ahead loader, bank eviction for small waiting events, and an output FIFO of 64
       items.
     - clusterer testbench mixes (128, 1, 1, 128 and 128, 2, 2, 128), top-level
       ``throughput_mixes``
   * - F3
     - A double error in an event-list entry left the reader unsure whether to pop the queue of
       loaded banks, so later events took their neighbours' clusters with no flag.
     - unflagged corruption
     - The reader uses a bank only when its triplicated tag equals the entry's start address, and
       stale banks are freed by their position in the store. The lost entry gives one frame with
       a zero header and the internal-error flag.
     - clusterer testbench (uncorrectable heads of an event and of a run, a flipped tag copy),
       top-level ``upsets``
   * - F4
     - A link reset after trailer word 0 of header-only frame ``0x1123 0x0824 0x4A09 0x2000``:
       the CRC over ``1123 0824 4A09 2000 5AC3`` is ``0x5AC3``, so the frame was kept with false
       status bits and the resend gave a second frame.
     - duplicate frame
     - Trailer words 1 and 2 and the deciding word all sync words is a cut whatever the CRC, since
       the readout chip's status bits 11 and 10 are always 0. A cut after trailer word 1 whose
       true CRC equals the sync word remains, and the specification states it.
     - model self-test, top-level ``link_reset_positions``
   * - F5
     - One flipped input bit turned hit word 0 into a header word inside a frame, which closed the
       frame and opened a phantom frame with another trigger's L1ID.
     - extra frame
     - A header inside a frame is taken only with the next L1ID or 0, otherwise it is a skipped
       word.
     - model self-test, top-level ``input_errors``

Also checked and found consistent in the second review: store admission and truncation at the
edges, rollback and the free-pointer recovery, the event-list and store budgets at the readout
chip's target traffic, the dropped-run join rules across an L1ID wrap and EC0, the field widths
and SECDED code widths, alternating 100-hit and header-only frames with three banks, the store
port budget in single-hit mode, the latency bound, the clear of the coefficient table and the
receiver's handling of link resets that cut a header or a hit.
