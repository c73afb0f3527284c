Formal proofs
=============

``make formal`` runs one SymbiYosys proof for each folder of ``dv/formal`` and ends with one line
``N passed, N failed``. Yosys takes only immediate assertions, so each folder holds a wrapper
around the unit with the helper registers its properties need (counters, shadow copies, a watched
item). The RTL is read with ``SYNTHESIS`` defined, which leaves its own assertions out, and each
proof checks that it elaborated exactly the assertions it was written with. The readout chip's
proofs run at the package sizes, and the cluster engine's at the small sizes in the table, which
the units take as parameters with the package values as defaults. Every proof but allocator is
unbounded (k-induction with the smtbmc engine and Yices). The allocator proof is bounded: it checks
every trace of up to 16 cycles from reset at two banks and of up to 13 cycles at three banks, with
Bitwuzla, and is no proof beyond those depths. A cover task next to each proof must reach the
watched and bounding cases, so no proof passes vacuously. A failing, undecided or timed-out proof
fails the target.

=============  ==========================================================  =============  =========
Proof          Property                                                    Size           Induction
                                                                                          depth
=============  ==========================================================  =============  =========
tmr_reg        Two agreeing copies decide the output. After a cycle with   1 and 69 bits  2
               every copy out of reset the copies agree and hold the
               written value, and after a cycle with every copy in reset
               they hold the reset value. The copies start free, which
               covers every upset.
column         A waiting latch is passed over by at most 15 reads of its   16 rows        4
               column, so it is read within 16 reads. Each read that
               passes it moves the token at least one row closer.
ring           Occupancy never exceeds the ring, the retire pointer moves  1,024 entries  3
               by at most the occupancy and never passes the write
               pointer, and no write lands on a live address.
credits        Credits, reads on the port, reads in flight, words on the   32 words       6
               way to the event FIFO, words in it and pops whose credit
               is returning add up to 32. No word meets a full FIFO or a
               returning hit, and a watched word leaves once, unchanged
               and in order.
trigger_order  Entries leave the trigger FIFO in write order with the      32 entries     1
(entries)      head fields they were written with, each exactly once.
trigger_order  Entries are formed from the accepted triggers one after     32 entries     1
(record)       another without gap or overlap, one frame per trigger, and
               a watched trigger is framed with its own L1ID, overflow
               records included.
secded         The SECDED pair returns a clean 64-bit codeword unchanged   64 data bits   1
               and unflagged.
event_list     The event list releases the committed events of the event   4 entries,     3
               store in commit order. It holds exactly the committed       1,024 words
               events and placed runs not yet popped, so a rolled-back
               event is never listed and no entry leaves twice. A watched
               event is at the head, with its start address and word
               count, once the entries listed before it have been popped.
scrub          A scrub write-back of the coefficient table carries a word  8 words        6
               read from its own address after the last write of that
               address by the clear or I2C, so a commit since the scrub
               read cancels the write-back.
cam_bank       After a start every occupied entry is claimed exactly       8 entries      4
               once, as a seed or as a match, and no other entry is
               claimed. The loop ends with ``o_done`` within ``2n + 2``
               loop cycles of ``n`` occupied entries, not counting
               cycles in which a record waits with ready low.
allocator      No two banks hold or load one event (equal tag and hit      2 banks of 2   16 cycles
               count). A held claim is granted within ``hits + 5``         entries, 4     from reset
               cycles, not counting cycles in which a load's read waits    queue entries  (bounded)
               for the port, for any sequence of event sizes.
allocator      The same properties with three banks.                       3 banks of 2   13 cycles
(three)                                                                    entries, 4     from reset
                                                                           queue entries  (bounded)
=============  ==========================================================  =============  =========

Together the two trigger_order tasks give the order of frames. Entries cover the triggers in
acceptance order, the FIFO delivers the entries in that order, and the builder expands each head
into its frames.

Environment
-----------

Every proof except tmr_reg and secded starts in reset and ties the three reset chains to the voted
reset. The run flag equals the voted reset, as in the chip. The ring proof builds it from release
chains that lead the reset by one cycle, and the units that take the flag as a port get the voted
reset. Inputs not named here are free.

* The ring banks return free data, and the index may answer a retire request with any pointer and
  flags. The full flag is a register, so the ring proof also shows that it is set exactly when the
  occupancy equals the ring size.
* In the credits proof a ring read returns two cycles after acceptance, the reader pops only a
  word that is present, and the credit comes back one cycle later through a triplicated register
  as in the builder.
* In the trigger_order proofs the builder pops only a held entry (a valid, closed head in the
  entries task). The four engine pointers start at zero and step by at most one entry a cycle, at
  any time, but never past the write pointer. The proofs show that the FIFO never laps an engine. L1IDs come from a counter that restarts after an EC0, which applies after a
  trigger in the same cycle. A record counts at most 4,095 triggers, where its counts saturate.
  Triggers that a record counts after a second EC0 are flagged by design, so their L1IDs are not
  checked.
* In the event_list proof the items follow the corrector's order (a start outside an event, every
  other item inside one), the store SRAM returns free data, and the reader pops only a shown head
  and releases at most the committed words. Commits and rollbacks are taken from the tap.
* In the scrub proof the SRAM returns free data, and corrector reads and I2C requests are free.
  Each register between the SRAM and the write-back carries a tag of the watched address: the
  word was read from it, and it has not been written by the clear or a commit since. The data
  is left free because the property does not depend on the SECDED code.
* In the cam_bank proof the hits and ``i_record_ready`` are free. Inserts come only below the full
  count and outside the loop, a start comes alone and outside the loop, and a clear may come at any
  time, as the bank's own assertions require.
* The allocator proof keeps an event list of four entries and a reader around the allocator. Tap
  items are framed by a start and an end or discard item, and a start comes only while the list
  has room. Each end item commits its event to the list. The reader takes the events in list
  order, claims a cluster-mode event of 1 to 2 hits when it chooses and holds the claim until the
  grant, which starts the bank. It frees the bank and pops the event when it chooses, and pops
  other events without a claim (the single-hit path). Its position is the head event's start, or
  the end of the last event once the list is empty. The store port takes a read when it chooses,
  and answers it three cycles later with free data, and an abort drops the answers in flight.
* The grant bound assumes that the reader claims only a committed event and holds the claim until
  the grant. The reader's own reads, which the output paces, take the store port first, so cycles
  in which a load's read waits for the port are left out of the count. Every claim is then granted
  as long as the port takes the loader's reads eventually, whatever the output's ready does. The
  bound counts from the first cycle of the claim, and a claim that needs a full load waits for its
  hits, the read latency and one cycle each for the decision and the loaded state. At the package
  size this is 133 cycles.
* Two banks keep the eviction cases within the depth: the cover task reaches a claim whose bank
  was taken by a later event, and which is granted after a full load, at cycle 14. With three
  banks the cover task reaches the eviction of one of three waiting banks at cycle 11, but such a
  claim only at cycle 18, beyond the depth, so the three-bank task leaves that cover out. Event
  sizes such as 2, 1, 1, 2 (the 128, 1, 1, 128 pattern at two entries) need longer traces, so only
  the simulation twins check them.
* The allocator proof uses a one-copy model of the triplicated register. This is sound without
  upsets because the tmr_reg proof shows that the copies agree and hold the written value whenever
  their resets agree, as they do here.
* The trigger_order proofs use a clean model of the SECDED pair (constant code, data passed
  through). This is sound without upsets because every word enters the trigger FIFO through the
  encoder, and the secded proof shows that the real decoder returns such a word unchanged.

Simulation twins
----------------

Each property is also written as concurrent SVA in a bind module next to its proof. The unit
testbench loads it, so both simulators check it in every run of ``make test``, and a failing twin
fails that testbench.

============================  ========================  =====================  =============
Bind module                   Bound into                Testbench              Proof
============================  ========================  =====================  =============
``fv_tmr_reg_sva``            ``fv_tmr_reg``            ``tb_tmr_reg``         tmr_reg
``fv_column_sva``             ``fv_column``             ``tb_collector``       column
``fv_ring_manager_sva``       ``fv_ring_manager``       ``tb_ring``            ring
``fv_quadrant_engine_sva``    ``fv_quadrant_engine``    ``tb_matcher``         credits
``fv_event_fifo_sva``         ``fv_event_fifo``         ``tb_builder``         credits
``fv_trigger_matcher_sva``    ``fv_trigger_matcher``    ``tb_matcher``         trigger_order
``fv_cam_bank_sva``           ``fv_cam_bank``           ``tb_cam_bank``,       cam_bank
                                                        ``tb_clusterer``
``fv_bank_allocator_sva``     ``fv_bank_allocator``     ``tb_clusterer``       allocator
``fv_event_store_sva``        ``fv_event_store``        ``tb_event_store``     event_list
``fv_coefficient_table_sva``  ``fv_coefficient_table``  ``tb_walk_corrector``  scrub
============================  ========================  =====================  =============

The twins check every address, word and trigger where the proofs watch one. The engine twin counts
the words it has sent and not had back, because the event FIFO is not in the matcher testbench.
The trigger twin keeps the accepted L1IDs in a queue and takes the FIFO as empty from its
pointers, because the head shows a new entry a cycle after its write. After an uncorrectable entry,
which leaves as one flagged frame, it resumes at the next empty FIFO.

The event store twin keeps every committed event and placed run in a queue, in order, and checks
each head against it. An uncorrectable entry keeps its place in the queue, and only its fields go
unchecked. The table twin tags every address read, so it checks each write-back of every word.

The allocator's own assertion ``a_one_bank_per_event`` is the twin of the bank property, so the
allocator twin holds only the grant bound, ``hits + 5`` cycles at the package size as in the proof.
