Known issues
============

Each entry is one line and its reason. Tests that fail stay in the suite and are listed here, and
the top-level runner reports them without failing CI (``dv/tb/known_failures.txt``).

Missed targets
--------------

* The core clock is not met at the slow corner. After two rounds of RTL fixes ``make synth`` gives
  a worst slack of -0.908 ns and a total negative slack of -340 ns with ideal clocks. The worst
  paths lie inside the ring's drop-range table (vote, age compare, leave and clip, write) and run
  from the ring's read-ready through the engine's read pointer update. Registering the drop
  table's leave and clip compares gave -0.885 ns but changes the table's cycle behaviour, which
  its unit testbench checks, so it was not kept.

Failing tests
-------------

No test fails at present, so ``dv/tb/known_failures.txt`` is not needed.

Mutants
-------

The first draw of 30 rows (``dv/mutants/mutants.tsv``) was run with ``make mutants``: 25 were
killed and one is waived as equivalent (D1-06). The mutants do not run in CI yet, because these
four still need a test that kills them:

* D1-23 survives. It lets an uncorrectable trigger FIFO entry wait for its window to close before
  the head shows it closed. No matcher test checks that such an entry is closed at once.
* D1-28 survives. It changes the sync burst that the framer sends after recovering from an unused
  state code, which only an upset in two copies can reach and no builder test forces.
* D1-01 and D1-07 run past the wall-clock limit in the builder testbench, which is no kill. The
  builder testbench needs a cycle watchdog that ends such a run.

Weaknesses
----------

* Pixel latches with their valid bits, column FIFO contents, the collector's merge and encode
  registers and the late-report book are not protected. An upset there can corrupt a hit before it
  is encoded, or lose a late report, and the frame carries no flag. They lie outside the upset
  target's set (SRAM words, triplicated registers and command words).
* The link word and CRC registers are not protected. An upset there breaks the frame's CRC, so
  the receiver sees it.
* The trigger FIFO frees an entry on the builder pointer alone. It relies on every engine skipping
  an overflow record within two cycles, which the matcher testbench shows with a margin of three
  cycles and an assertion checks, instead of comparing the engine pointers.
* The collector's rule that retirement gets the index slot at least once every four crossings never
  fires, because a requester is not served again while its read is in flight. It is kept, and its
  branch is never taken.
* The quadrant engine searches one trigger at a time. At 1 MHz this is comfortable, but a unit test
  at 2.4 MHz with 7/7 windows and a slow ring fell behind and filled the ring (losses flagged).
* The on-time limit per quadrant and crossing is ``2 (L + 1)`` hits (18 at ``L = 8``), lower than
  the ``2 (D + L + 1)`` of the plan, because the first ring write of a crossing's hits comes ``D``
  crossings after it.
* Statistics counters sum the steps of all units and clamp the sum at 15 per cycle.

Not built or not run yet
------------------------

* Line and branch coverage, the formal proofs and their simulation twins, and the layout and
  gate-level steps of a release (``make pnr``) are not built. The column readout alone synthesizes
  to about 69,000 cells, above the size at which a block is laid out whole.
* The burst of back-to-back L1As absorbed without loss at 1,280 Mb/s has not been measured, so the
  specification does not state it yet.
* Configuration registers are included in the upset run only through their triplicated copies,
  and the three reset synchronizer chains are tested in their unit testbench only.
