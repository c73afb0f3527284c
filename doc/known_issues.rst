Known issues
============

Each entry is one line and its reason. A top-level test that fails stays in the suite and is listed
in ``dv/tb/known_failures.txt``. Each line there gives the test name and then a stable part of the
text of an error the test reports, and a test with several such errors has a line for each. A name
of the form ``TEST/SEED`` matches only a run of the seed sweep (``make -f dv/tb/top.mk soak``). The
runner reports a listed run as a known failure, without failing CI, only when every error of the
run contains one of its texts. Any other error fails the suite, and so does a design assertion that
stops the simulation, the cycle watchdog, a crash or a time-out of the run.

Missed targets
--------------

* Busy fraction. In the target run of the default suite (seed 107) busy is asserted 0.000% of the
  time, under the 0.1% of the requirements. Over 50 seeds of the same run the mean is 0.032%, but
  4 seeds exceed 0.1% (seeds 20, 26, 35 and 44, worst 0.439% at seed 35). In each, a burst of
  L1As (27 in 500 crossings against 12.5 on average at seed 20) keeps the link about 93% full,
  the frames still to be sent hold their hits in the rings, and the ring threshold raises busy.
  The test ``target_busy_seed20`` keeps this case in the default suite as a known failure.
* Test command time on two cores. Pinned to two cores, ``.ci/run`` had run for 87 minutes with 11
  of its 60 mutant rows left, so it takes more than the 90 minutes aimed at there. Pinned to six
  cores it took 36 min 36 s.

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
* In a crossing lengthened by a strobe error the read slots of the index come in consecutive
  cycles, so the assertion that a passed-over retire request is granted in the next slot checks
  nothing there. A granted lookup keeps the index busy for three cycles, so the retire request
  still gets the next free slot.
* The quadrant engine searches one trigger at a time. At 1 MHz this is comfortable, but a unit
  test at 2.4 MHz with 7/7 windows and a slow ring fell behind and filled the ring (losses
  flagged).
* The on-time limit per quadrant and crossing is ``2 (L + 1)`` hits (18 at ``L = 8``), lower than
  the ``2 (D + L + 1)`` of the plan, because the first ring write of a crossing's hits comes ``D``
  crossings after it. The specification states ``2 (L + 1)``.
* The run flags (``fv_run_flag``) have no reset, like the reset chains that feed them. They are
  known from the third edge with ``i_rst_n`` low, and the reset-from-X run (``make gate-reset``)
  shows every output known from then on. The unit testbenches start them low, as after a reset pin
  held low before the first clock edge.
* The synthesis script aims at 92% of the period. At the default aim of the full period the
  layout estimate keeps only about 0.1 ns to spare, because synthesis trades any spare time for
  area, and each RTL path fix moved the latest path to another unit at the same margin.
* A second hit on a pixel whose held hit has not been read is lost without a frame flag, and only
  the lost-hit counters show it. Under the collector's backpressure a held hit can wait until the
  late check drops it, so the specification allows such a loss up to 18 crossings after the held
  hit (``D`` plus the largest late bound), and the model excuses exactly that. At a lower late
  bound the readout frees the pixel sooner (11 crossings at ``L = 8``), so the excuse is wider
  than the design needs there. In four runs of the seed sweep a second hit was lost 9 crossings
  after the held one (``late_first_crossing`` seeds 5, 7 and 12, ``target`` seed 34).
* A CLEAR of the lost-hit and late-hit counters does not clear the counts that
  ``fv_count_spreader`` still has to add (at most 15 are added per cycle). After a burst of losses
  right before a CLEAR, COUNTER[21] can read a nonzero value while every ``LOST_COUNT`` reads 0.
  The specification states this.
* A trigger accepted in the crossing in which ``ORBIT_LENGTH`` is lowered to the current BCID or
  below gets the header BCID ``BCID_now - (age(T) mod ORBIT_LENGTH)``, which can be at or above the
  new length. The specification states this.
* ``WINDOW`` and ``L_search`` are taken six cycles after the accepting strobe cycle, ``LATENCY`` at
  the strobe, so a write that lands in between gives one trigger the new window and the old
  latency. The specification states this.
* A strobe that comes one cycle late is counted twice as a strobe error, and the command word and
  hits of that crossing are taken from the cycle without strobe.
* The I2C filters take the line levels sampled at the edge that ends reset as their starting state
  without filtering them, so a spike on exactly that edge becomes the starting level.
* The upset tests cannot run on the synthesized netlist, because they find their targets by the
  RTL's array names, which synthesis turns into separate flip-flops. The netlist runs only the
  smoke test (``make gate-smoke``).
* Verilator reads an assertion's disable term after the edge, so an attempt from the last reset
  cycle is checked only in the four-state simulator. The timing and collector unit testbenches
  release reset at the edge in both strobe phases for this reason.
* A probe fault in the trigger FIFO (a sweep write-back without the occupancy check at write time)
  is not caught by the matcher testbench, because no test pops an entry that needs repair between
  the sweep's check and its write-back. It is not a row of the mutant table.
* The top-level harness drives complete I2C byte pairs, so an incomplete register pair and a START
  or STOP inside a byte are tested only in the unit testbenches.
* One acceptance guard serves all four quadrants. After a ``LATENCY`` or trigger-source change
  that makes a trigger older than an earlier one, the guard holds retirement in every ring until
  the slowest engine has passed that trigger, which at high occupancy can fill rings or raise
  busy. A guard per quadrant would cost about 370 more registers.
* The free band of the expired flag (first-crossing ages ``R + 1`` to ``R + 4`` at acceptance)
  was derived for a regular strobe. A retire move lands up to eight cycles after its target is
  formed, so repeated strobe errors right after an acceptance could in principle let a move land
  after the engine has judged the window. No test drives that.
* After a strobe error the collector holds a hit until its crossing is ``D`` crossings old, and
  the hits queued behind it wait as long. One of them can then turn late, and its frames carry
  the late flag.
* The top-level harness drives four kinds of strobe error (missing, early, late and staying late,
  extra). In ``strobe_errors_random`` no window starts at a lengthened crossing, so there only the
  collector's assertion would show an early write.
* A top-level test has no time-out of its own. A hang is caught by the time-out of the whole
  suite (900 s, 3,600 s in the coverage build), which then fails every test as a time-out, and
  the seed sweep has no time-out at all.
* The top-level checker counts a trigger whose frame never arrived, and an overflow record, as
  holding retirement, so the expired flag of a later window can be free where the chip had no
  hold.
* The model and the harness are inexact in places no current test reaches. The model clears
  every counter at a CLEAR as if its events showed four cycles after their strobe, while
  COUNTER[26] shows them nine cycles after. It judges a crossing's self-trigger count in the
  crossing itself rather than two cycles after its strobe, so it can be one crossing off across a
  ``TRIGGER_SOURCE`` or ``SELF_THRESHOLD`` write. The link check accepts any word spacing while an
  I2C transfer is in progress.

Coverage holes
--------------

``make coverage`` reaches every line and branch of the readout chip's RTL outside the two
exclusion rules (assertion-only code and an elaboration-only function) but one, listed below. The
cluster engine's holes are listed with its other entries below.

* The trigger FIFO's count of an uncorrectable entry at its pop (``fv_trigger_fifo``, the
  ``pop_count`` arm) is not reached. It needs an entry with a double upset that the builder pops
  before the sweep has counted it, and no test of the current suite does that.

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
  laid out, so paths between units are only budgeted by the port delays.
* The PDK's DRC and LVS have not been run on the unit layouts. They are not a sign-off step of a
  block, and the global metal density rules can only be judged on the assembled chip.
* The default seed sweep (``make -f dv/tb/top.mk soak``) has not been run end to end. Its tests
  were run over 12 to 50 seeds each, 561 runs in all.

Cluster engine
--------------

The entries below are those of the cluster engine. Its top-level suite lists its known failures in
``dv/cluster/tb/known_failures.txt``, in the same form and under the same rule.

* Three hits of one pixel in one crossing next to a seed, which the readout chip never sends, give
  a record whose TOT sum the specification leaves undefined. The engine counts one of the three
  hits in the sum. ``equal_keys`` holds such a frame to every other field, status bit 15 and the
  claim-error counter, but not to the sum.
* The chained test (``dv/cluster/chain``) checks each chip at the link between them. The readout
  chip's frames are held to its own model with the excuses of its top-level checker, so a second
  hit on a busy pixel or a late hit with the late flag may be missing. Over seeds 1 to 8 the
  readout chip lost one second hit in the traffic of seed 3 and one late hit in that of seeds 5
  and 7, and the engine's frames matched its model fed with what was sent. The readout chip's
  ``LOST_COUNT`` registers are not read to confirm an excused second hit, as its own suite does,
  because the chained harness has no master on the readout chip's I2C port. The second run of a
  seed (random ready) takes the readout traffic of the next seed, so seeds 1 to 3 of ``make test``
  drive four different readout traffics, not six.
* Pipeline registers between the units (the corrector's stages, the receiver's and the store's
  item registers, the output FIFO and the framer's word register) are not protected. An upset
  there can corrupt a record without a flag. They lie outside the upset run's targets
  (triplicated registers, SRAM words, CAM entries, event-list entries and input words).
* A frame cut after trailer word 1 whose true CRC equals the sync word (one frame content in
  65,536) is taken as complete, and the readout chip's resend then gives a second frame of the same
  L1ID. A flipped input bit that turns a hit word 0 into a header word with the next L1ID opens a
  flagged frame of its own. The specification states both limits.
* An event-list entry with a double-bit upset is lost. It gives one frame with a zero header and
  the internal-error flag, and where it was a dropped run the frames of its other L1IDs are lost.
* The allocator proof is bounded. It checks every trace of up to 16 cycles from reset at two banks
  of two entries, which holds the eviction of a waiting bank and its reload on demand, and of up
  to 13 cycles at three banks, which holds an eviction but no reload. Longer patterns of event
  sizes are checked only in simulation, where the twin of the grant bound runs through the
  clusterer testbench's mixes (128, 1, 1, 128 repeated among them).
* After a long stop of the output, one-hit frames waiting behind 128-hit events that hold two
  banks go through one bank at about 15 cycles per frame instead of about 9 until those events are
  reached. This slows only the catch-up after a stop.
* The three CAM banks take most of the engine's area (about 73,000 of the engine's 291,000 cells
  each after synthesis).
* Mutant rows C1-22 and C1-24 (reset values of the reader's ``reads_left`` and ``l1id``) stay
  waived. Each field is loaded before it is first read, so no test can kill them. An equivalence
  proof in the form of row C1-28 fails on the triplicated register's partitions, because the
  proof starts those registers from free states while the reset value sits at their input.
* ``make coverage`` measures the engine with its own figures. Three statements that no input
  reaches are excluded. Two of them are the reader's event taking the tap's bank, and the third
  gives back the tap's bank at a second start while an event is open. Other holes remain:

  * Three more unreachable arms are left in the count, because an exclusion rule cannot name them
    apart from reached code on the same line. The coefficient table's port is never left idle in
    a rewind cycle, since a rewind needs a waiting write-back, which takes any port cycle that is
    otherwise free. The implicit else arms of the allocator's two tests for a demand target are
    the claim that finds no bank at all.
  * The store-error backlog in ``fv_event_store`` saturates only with more than four steps
    pending, that is an uncorrectable response and an uncorrectable head popped together in
    several cycles running. No test does that. In that case counter 14 would miss one step,
    while the specification has it count every uncorrectable word.
  * No test saturates one of the engine's 16-bit counters (``fv_cluster_counters``).
* ``make pnr-cluster`` lays out the engine's units alone. The clusterer is laid out with 8 CAM
  entries per bank and one bank alone with 64, not 128, so the seed select and the parallel
  compare of a full bank have not been timed after layout. The one bank of 64 entries has the
  least setup slack of the engine's units (2.262 ns at the slow corner, from the seed through the
  compare to the gather registers). The clusterer at 8 entries per bank still has 50,135 cells
  after synthesis, above the 40,000 at which a block is laid out whole, because about 37,000 of
  its cells do not depend on the entry count (output FIFO, bank allocator, reader). It was laid
  out whole at that size. The corrector and its coefficient table are laid out apart, and the
  engine's top level is not laid out. The DRC and LVS of the PDK have not been run on these units,
  as on the readout chip's.
* The engine's netlist runs only the top-level test ``smoke`` at gate level. Synthesis flattens
  the test-access arrays that the upset tests and the coefficient-table tests flip, so those tests
  run on the RTL alone.
