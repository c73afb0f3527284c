Known issues
============

Each entry is one line and its reason. A top-level test that fails stays in the suite and is listed
in ``dv/tb/known_failures.txt``, which the top-level runner reports without failing CI. No test
fails at present, so that file does not exist.

Missed targets
--------------

No target of the requirements is missed in the figures that ``make test``, ``make synth`` and
``make coverage`` measure (see the README). The timing margin after layout rests on an estimate,
because the top level has not been laid out (see below).

Weaknesses
----------

* Pixel latches with their valid bits, column FIFO contents, the collector's merge and encode
  registers and the late-report book are not protected. An upset there can corrupt a hit before it
  is encoded, or lose a late report, and the frame carries no flag. They lie outside the upset
  target's set (SRAM words, triplicated registers and command words).
* The link word and CRC registers are not protected. An upset there breaks the frame's CRC, so
  the receiver sees it.
* An overflow record counts at most 4,095 triggers before and 4,095 after an EC0. Further
  triggers while it waits step the overflow counter but get no frame, as the specification
  states. Reaching this needs the link to stall for about 4 ms at 1 MHz.
* With strobe errors, read slots of the index can come four or more cycles apart, and a lookup
  may then win two slots in a row. The assertion that a passed-over retire request is granted in
  the next slot does not apply there. The wait stays bounded by the two lookups per trigger of
  each engine.
* The quadrant engine searches one trigger at a time. At 1 MHz this is comfortable, but a unit
  test at 2.4 MHz with 7/7 windows and a slow ring fell behind and filled the ring (losses
  flagged).
* The on-time limit per quadrant and crossing is ``2 (L + 1)`` hits (18 at ``L = 8``), lower than
  the ``2 (D + L + 1)`` of the plan, because the first ring write of a crossing's hits comes ``D``
  crossings after it. The specification states ``2 (L + 1)``.
* The run flags (``fv_run_flag``) have no reset, like the reset chains that feed them. The unit
  testbenches start them low, as after a reset pin held low before the first clock edge, so that
  the four-state runs see known write enables from that edge on.
* The synthesis script aims at 92% of the period. At the default aim of the full period the
  layout estimate keeps only about 0.1 ns to spare, because synthesis trades any spare time for
  area, and each RTL path fix moved the latest path to another unit at the same margin.

Coverage holes
--------------

``make coverage`` reaches every line and branch of the RTL outside the two exclusion rules
(assertion-only code and an elaboration-only function).

* The saturation of the backlog in ``fv_count_spreader`` is reached only by the spreader's own
  testbench, which holds the input at its largest value until more events are pending than a
  16-bit counter holds. No collector or top-level test saturates it.
* An arm whose only statement is ``return`` counts as unreached in the coverage of the simulator
  even when it runs, because the counter lands after the jump. Functions with several arms
  therefore assign a result in each arm and return it once, as ``pace_reload`` in ``fv_framer``
  and ``reduce`` in ``fv_trigger_bcid`` do.

Not built or not run yet
------------------------

* ``make pnr`` lays out seven units alone (configuration, timing, event builder, trigger matcher,
  ring manager, quadrant collector, column readout) from one config and SDC. The top level is not
  laid out, so paths between units are only budgeted by the port delays. No LVS has been run, and
  the DRC of the layout kit has been run on the timing unit only, which fails only the metal
  density and fill rules because the units carry no fill.
* The gate-level checks of a release (the synthesized netlist in the top-level smoke test, and the
  netlist started from X in the four-state simulator) have not been built.
