// Matcher-local types and trigger window arithmetic.
package fv_matcher_pkg;

  import fv_pkg::*;

  // TRIGGER FIFO
  localparam int TRIGGER_PTR_W = TRIGGER_SLOT_W + 1;  // slot and wrap bit
  localparam int ENGINE_READERS = QUADRANTS;
  localparam int WINDOW_AGE_W = 6;  // after + D + late bound + 3 fits
  localparam int WINDOW_MAX = (1 << WINDOW_W) - 1;

  // ENGINE
  localparam int IN_FLIGHT_W = 3;  // accepted reads not yet checked, at most 4

  typedef enum logic [2:0] {
    ENGINE_FETCH        = 3'd0,
    ENGINE_WAIT         = 3'd1,
    ENGINE_LOOKUP_START = 3'd2,
    ENGINE_LOOKUP_END   = 3'd3,
    ENGINE_COMPARE      = 3'd4,
    ENGINE_READ         = 3'd5,
    ENGINE_MARKER       = 3'd6
  } engine_state_e;

  // Trigger FIFO entry after its SECDED check
  typedef struct packed {
    logic           valid;  // occupied
    logic           error;  // uncorrectable
    trigger_entry_t data;   // corrected
  } entry_view_t;

  // ACCEPTANCE GUARD
  localparam logic [1:0] GUARD_SETTLE = 2'd3;  // cycles from a close until its boundary is final

  // Newest T accepted
  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] tag;
  } newest_t;

  // Oldest hold of the accepted triggers that an engine may not have reached yet
  typedef struct packed {
    logic                     open_valid;
    logic [TAG_W-1:0]         open_tag;    // oldest hold of the open generation
    logic                     valid;
    logic [TAG_W-1:0]         tag;         // oldest hold of both generations
    logic                     closed;      // the closed generation waits for the engines
    logic [1:0]               settle;      // cycles until its boundary is final
    logic [TRIGGER_PTR_W-1:0] boundary;    // FIFO write pointer past its last trigger
  } guard_t;

  // OVERFLOW RECORD
  typedef struct packed {
    logic                      valid;
    logic [1:0]                trigger_type;
    logic [L1ID_W-1:0]         first;
    logic [RECORD_COUNT_W-1:0] count;
    logic [RECORD_COUNT_W-1:0] count_ec0;
    logic                      ec0_seen;      // later triggers count after the EC0
    logic                      ec0_overflow;
  } overflow_record_t;

  // WINDOW ARITHMETIC
  // Each function takes the whole time base and entry and reads a few of their fields.
  /* verilator lint_off UNUSEDSIGNAL */

  // Crossings from T to the start of the crossing whose index entry ends the search.
  function automatic logic [WINDOW_AGE_W-1:0] close_age(input trigger_entry_t entry);
    return WINDOW_AGE_W'(entry.window_after) + WINDOW_AGE_W'(READOUT_DELAY)
        + WINDOW_AGE_W'(entry.late_bound) + WINDOW_AGE_W'(1);
  endfunction

  // The closing crossing has started and its index entry is written, which is true from its
  // phase-1 cycle on.
  function automatic logic window_closed(input timebase_t now, input trigger_entry_t entry);
    logic [TAG_W-1:0] age;
    age = tag_age(now.tag, entry.tag);
    return (age > TAG_W'(close_age(entry))) || ((age == TAG_W'(close_age(entry))) && !now.phase0);
  endfunction

  // Loss tables are read three crossings after the window closes. The late tag is registered
  // before its table and the marker is written in the cycle after this one, so a late tag
  // reported by the collector up to four cycles after it became late is already entered.
  function automatic logic tables_ready(input timebase_t now, input trigger_entry_t entry);
    return tag_age(now.tag, entry.tag) >= TAG_W'(close_age(entry)) + TAG_W'(3);
  endfunction

  // Sticky bit or age of T, as the sweep and the head see it.
  function automatic logic entry_aged_out(input timebase_t now, input trigger_entry_t entry);
    return entry.expired || (tag_age(now.tag, entry.tag) >= TAG_W'(EXPIRY_AGE));
  endfunction

  // Crossing held for a trigger of crossing T. It assumes the widest window before T, so a later
  // trigger captured with a wider window than the one being searched is still covered.
  function automatic logic [TAG_W-1:0] hold_crossing(input logic [TAG_W-1:0] tag);
    return tag - TAG_W'(WINDOW_MAX) + TAG_W'(READOUT_DELAY);
  endfunction

  function automatic logic [TAG_W-1:0] hold_tag(input trigger_entry_t entry);
    return hold_crossing(entry.tag);
  endfunction

  // An engine also gives up when its hold passes the expiry age, because the ring then
  // releases the data.
  function automatic logic engine_expired(input timebase_t now, input trigger_entry_t entry);
    logic [TAG_W:0] hold_age;
    hold_age = {1'b0, tag_age(now.tag, entry.tag)} + (TAG_W + 1)'(WINDOW_MAX);
    return entry_aged_out(now, entry) || (hold_age >= (TAG_W + 1)'(EXPIRY_AGE + READOUT_DELAY));
  endfunction

  // Range [first, last] and window [low, high] share a tag. Both lie within the last 1,024
  // crossings, so ages order them.
  function automatic logic range_overlaps(input logic [TAG_W-1:0] now, input loss_range_t range,
                                          input logic [TAG_W-1:0] low,
                                          input logic [TAG_W-1:0] high);
    return range.valid && (tag_age(now, range.last) <= tag_age(now, low)) &&
        (tag_age(now, range.first) >= tag_age(now, high));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
