Cluster engine design note
==========================

The cluster engine is built from six units around one 80 MHz clock. Items flow in one direction,
from the input link through the receiver, the time-walk corrector and the event store to the
clusterer and the framer. The configuration unit holds the registers and counters and reaches the
coefficient table. Types and widths are in ``rtl/cluster/fv_cluster_pkg.sv``. What is seen at the
ports is in the cluster engine interface specification.

::

   link words ──► receiver ──► corrector ──► event store ──► clusterer ──► framer ──► output words
                  parse, CRC,  bin width,     1,024 x 64      3 CAM banks,  header,
                  cut, errors  walk           SRAM, event     seeds, FIFO   records,
                     │         │ coefficients list, runs         of items   trailer, CRC
                     │         └► coefficient table (256 x 64 SRAM, scrubber)
   I2C ◄──────────► configuration: registers, counters, coefficient access

Reset, run flags and triplication
---------------------------------

The reset pin passes through ``fv_reset_sync``, which gives the voted reset, one reset per
triplicated copy and the release chains. Each unit that gates a port (receiver, framer) takes an
out-of-reset flag from its own ``fv_run_flag``. Control state machines, pointers and counts that
steer data are kept in ``fv_tmr_reg`` with the vote in the feedback path, and every unit reports
a copy mismatch on ``o_mismatch``. Statistics are not triplicated.

Items
-----

Between the receiver, the corrector and the store, an event is a sequence of items (``item_kind_e``):
one ``ITEM_START`` with the header fields and the event's settings, one ``ITEM_HIT`` per hit, and
one ``ITEM_END`` with the readout status, or an ``ITEM_DISCARD`` when the frame was cut. At most
one item is passed per cycle. Two hits are at least three cycles apart, because every hit takes
three input words, while other items may follow each other in consecutive cycles.

Receiver
--------

``fv_cluster_receiver`` parses the link by position, as the specification's Input section gives.
It keeps the CRC and the hits-received count of the open frame, and decides a frame at the word
after its CRC word. It sends ``ITEM_START`` once header word 2 is taken, with the settings sampled
at header word 0, ``ITEM_HIT`` once hit word 2 is taken, with the crossing offset worked out, and
``ITEM_END`` or ``ITEM_DISCARD`` at the deciding word, or at the header or sync word that ends a
frame early.

=========================  ====  ==============  ===========================================
Port                       Dir   Type            Meaning
=========================  ====  ==============  ===========================================
``i_clk``                  in    logic
``i_rst_n``                in    logic           voted reset
``i_rst_tmr_n``            in    [3]             reset of each copy
``i_run``                  in    logic           out of reset; words are ignored while low
``i_link_word``            in    [16]
``i_link_valid``           in    logic
``i_settings``             in    settings_t      live ``MODE`` and ``TIME_CUT``
``o_item_valid``           out   logic
``o_item``                 out   raw_item_t
``o_count_frames_in``      out   logic           counter steps, one cycle each
``o_count_input_error``    out   logic
``o_count_discarded``      out   logic
``o_count_word_error``     out   logic
``o_mismatch``             out   logic
=========================  ====  ==============  ===========================================

Time-walk corrector and coefficient table
-----------------------------------------

``fv_walk_corrector`` is a fixed-latency pipeline through which every item passes in order. Only
hits are changed. It latches the correction enable of each ``ITEM_START``. For a hit it reads the
pixel's coefficient word, forms the bin width with ``fv_bin_divider`` (a pipelined shift-subtract
divider, two quotient bits per stage), then the products, each split over the two bytes of its
unsigned operand in one stage and added in the next, and saturates. It samples ``CAL_MIN``,
``CAL_MAX`` and ``BIN_DEFAULT`` as the item enters.

``fv_coefficient_table`` holds the 256 x 64 SRAM macro behind ``fv_sram_sp``. A word is
``{code, c2, c1, c0}`` with the 7-bit SECDED code over the 48 data bits in bits 54:48 and zeros
above. The corrector's read has the port in its cycle. The other cycles serve, in this order, the
clear after reset, the I2C commit, the I2C load, the scrubber's write-back and the scrubber's read.
While the clear has not reached an address, a read of it answers zero coefficients.

=========================  ====  ================  ==========================================
Port (corrector)           Dir   Type              Meaning
=========================  ====  ================  ==========================================
``i_clk``, ``i_rst_n``,    in
``i_rst_tmr_n``
``i_item_valid``           in    logic
``i_item``                 in    raw_item_t
``i_config``               in    cluster_config_t  ``cal_min``, ``cal_max``, ``bin_default``
``o_coef_read``            out   logic             read the word of ``o_coef_address``
``o_coef_address``         out   [8]
``i_coef_data``            in    [48]              ``{c2, c1, c0}``, ``COEF_READ_LATENCY``
                                                   cycles after the read
``i_coef_error``           in    logic             the word was uncorrectable
``o_item_valid``           out   logic             every item, a fixed 16 cycles after it came in
``o_item``                 out   item_t
``o_mismatch``             out   logic
=========================  ====  ================  ==========================================

=========================  ====  ================  ==========================================
Port (table)               Dir   Type              Meaning
=========================  ====  ================  ==========================================
``i_clk``, ``i_rst_n``,    in
``i_rst_tmr_n``
``i_read``                 in    logic             from the corrector
``i_read_address``         in    [8]
``o_read_data``            out   [48]              corrected, ``COEF_READ_LATENCY`` later
``o_read_error``           out   logic
``i_request``              in    coef_request_t    from the configuration unit, one-cycle pulses
``o_response``             out   coef_response_t
``o_count_single``         out   logic             scrubber found and corrected a single error
``o_count_double``         out   logic             scrubber found an uncorrectable word
``o_mismatch``             out   logic
=========================  ====  ================  ==========================================

Event store
-----------

``fv_event_store`` keeps the events in the 1,024 x 64 SRAM macro as a FIFO of SECDED words
(``store_word_t``). The write side takes the corrector's items and never stalls: a write takes the
port in its own cycle, and reads go in the other cycles. It keeps a committed write pointer, set at
each ``ITEM_END``, and an open write pointer, which goes back to the committed one at
``ITEM_DISCARD``. Admission, truncation and dropped events follow the specification. Each
committed event pushes one entry (``boundary_t``, 48 bits with a 7-bit SECDED code) onto the event
list, 64 entries in flops with triplicated pointers. A waiting dropped run (triplicated record) is
pushed as an entry of its own, ahead of every later event. The free pointer advances when the
clusterer releases an event, by the entry's word count. When the event list is empty and the
clusterer is idle, the free pointer is set to the committed write pointer, so words lost with an
uncorrectable entry come back.

Items are registered as they arrive, so each word is written, and shown on the tap, in the cycle
after its item reached the store. The clusterer can therefore load an event while it arrives.
``o_read_ready`` is low exactly in the cycles in which a word is written. Admission and truncation
use the pointers as they stand at the start of the cycle, so a release or a pop counts from the
next cycle. An entry pushed onto an empty list is shown on ``o_head`` two cycles after its end word
is written. The tap shows only what is written: ``ITEM_START`` of an admitted event with its
settings, every stored ``ITEM_HIT``, its ``ITEM_END``, and ``ITEM_DISCARD`` when an admitted open
event is rolled back.

=========================  ====  =================  =========================================
Port                       Dir   Type               Meaning
=========================  ====  =================  =========================================
``i_clk``, ``i_rst_n``,    in
``i_rst_tmr_n``
``i_item_valid``           in    logic
``i_item``                 in    item_t
``o_tap_valid``            out   logic
``o_tap_kind``             out   item_kind_e
``o_tap_hit``              out   corrected_hit_t
``o_tap_settings``         out   settings_t         with ``ITEM_START``
``i_read_valid``           in    logic              read request
``i_read_address``         in    [10]
``o_read_ready``           out   logic              the request is taken in this cycle
``o_response_valid``       out   logic              ``STORE_READ_LATENCY`` cycles after
                                                    the request was taken, in order
``o_response``             out   store_response_t
``o_head_valid``           out   logic              event list not empty
``o_head``                 out   boundary_head_t    oldest entry, checked
``i_head_pop``             in    logic
``i_release``              in    logic              free the words of one event
``i_release_words``        in    [11]
``i_reader_idle``          in    logic              the clusterer has no event in hand
``o_level``                out   [11]               words in use
``o_count_dropped``        out   logic
``o_count_truncated``      out   logic
``o_count_run_overflow``   out   logic
``o_count_store_error``    out   logic              uncorrectable word or entry read
``o_count_cal_fallback``   out   logic              stored hit with the fallback flag
``o_mismatch``             out   logic
=========================  ====  =================  =========================================

Clusterer
---------

``fv_clusterer`` takes events from the event list in order and sends output items
(``out_item_t``: a header, records, a trailer) through a 64-entry FIFO to the framer. It has three
CAM banks (``fv_cam_bank``) of 128 entries, handed out by ``fv_bank_allocator``, and the event
reader ``fv_cluster_reader``.

Each bank carries a triplicated state (free, loading from the tap, loaded from the tap, loading
from the store, loaded from the store, clustering), the store address of its event's start word
(its tag) and its hit count. A bank is given to a cluster-mode event at its first hit on the tap:
a free bank, or else the waiting bank with the fewest hits if it holds at most 16 (``EVICT_HITS``).
The hits are then inserted as they arrive. An event without hits takes no bank, ``ITEM_DISCARD``
frees the bank, and at the 129th hit the bank is given up. A look-ahead loader keeps its own queue
of committed events, fed by the tap, and loads cluster-mode events without a bank from the store,
in commit order, into free banks, working ahead of the reader so that a load overlaps the output
of the frames before it. The reader uses a bank only when its tag and hit count equal those of the
event-list entry, so a lost entry or a flipped queue entry never lends one event's clusters to
another. Banks and queue entries of events that the reader has passed are freed. If the reader
needs a bank and none is free, it takes the waiting bank of a later event, or the one the tap is
loading, so later events can never block it. The eviction order and the reader's position are
registered from the previous cycle's state, and the loader's queue is read a cycle ahead of its
decision. The queue has no reset, so an entry read at or past the write pointer is registered as
zeros, which keeps the triplicated read register and its mismatch flag known after power-up. When the loader and the tap both want a free bank in one cycle, the loader keeps the
lowest free bank and the tap takes the next one.

For each event-list entry the reader:

#. for a dropped run, sends a header-only frame per L1ID;
#. reads the start word and sends the header;
#. for an event in single-hit mode or with more than 128 hits, reads every hit word and sends it as
   a single-hit record; otherwise it claims the loaded bank, loading one first if no bank holds the
   event, and passes on its records;
#. reads the end word and sends the trailer's status, then releases the event's words.

An uncorrectable entry gives one frame with a zero header and status bit 15 only.

The reader reads the next event's start word while the framer still sends the records of the one
before, so header-only frames follow each other without gaps.

``fv_cam_bank`` inserts a hit in one cycle: every entry compares its key (descending TOT, ascending
pixel, ascending offset) with the new one, and the entries behind the insertion point shift by one.
The load count is triplicated and gives the occupancy, so entries at and past the count are unused.
The claimed bits are triplicated. Reset, clear and start mark the entries at and past the load
count as claimed, so the seed select sees the claimed bits only. The seed loop takes two cycles per
record: the first unclaimed entry is found by a two-level priority encoder (groups of eight) and
its key registered, then the time window is formed from the registered seed and every entry
compares itself with the seed in parallel, and the matches are claimed. The parity bit of each
claimed entry is checked. At the end of the event, the number of seeds plus mask bits must equal
the load count.

A start claims every occupied entry exactly once. With ``n`` occupied entries, ``o_done`` is high
at the latest ``2n + 3`` cycles after the start cycle (259 cycles for a full bank), plus one cycle
for each cycle in which a record waits with ``i_record_ready`` low. Each seed takes a select and a
claim cycle, and the final select and the drain take one cycle each.

Framer
------

``fv_cluster_framer`` turns each output item into three words, with the valid/ready handshake of the
output port. It counts the records, ORs their quality bits into status bit 14 and computes the CRC.

=========================  ====  ============  ===============================================
Port                       Dir   Type          Meaning
=========================  ====  ============  ===============================================
``i_clk``                  in    logic
``i_rst_n``                in    logic
``i_rst_tmr_n``            in    [3]
``i_run``                  in    logic
``i_item_valid``           in    logic
``i_item``                 in    out_item_t
``o_item_ready``           out   logic
``o_word``                 out   [16]
``o_valid``                out   logic
``i_ready``                in    logic
``o_count_frames_out``     out   logic
``o_mismatch``             out   logic
=========================  ====  ============  ===============================================

Configuration and status
------------------------

``fv_cluster_config`` holds the readout chip's I2C target with the engine's device address, the
triplicated registers, the sixteen counters, the sticky status and the coefficient access
registers. It turns a write of ``COEF_ADDRESS`` into a load request and a write of ``COEF_C2`` into
a commit, and loads ``COEF_C0`` to ``COEF_C2`` from each response.

Test access
-----------

The testbench injects upsets through these arrays, found by name below ``fv_cluster_top``:

* ``copy_r``, the three copies of each ``fv_tmr_reg``;
* ``memory`` of each SRAM model (``u_store.u_memory.u_model`` and
  ``u_coefficient_table.u_sram.u_model``);
* ``cam_entry_r``, the entries of each CAM bank;
* ``boundary_slot_r``, the event list entries (``u_store.u_list``).
