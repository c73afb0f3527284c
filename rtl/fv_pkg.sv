// Shared widths, field layouts and types of the Fairview-ROC readout.
package fv_pkg;

  // GEOMETRY
  localparam int COLUMNS = 16;
  localparam int ROWS = 16;
  localparam int PIXELS = COLUMNS * ROWS;
  localparam int QUADRANTS = 4;
  localparam int COLUMNS_PER_QUADRANT = COLUMNS / QUADRANTS;
  localparam int COLUMN_W = 4;
  localparam int ROW_W = 4;
  localparam int QUADRANT_W = 2;
  localparam int HIT_COUNT_W = 9;  // unmasked hit flags in one crossing, 0 to 256

  // TDC DATA
  localparam int TOA_W = 10;
  localparam int TOT_W = 9;
  localparam int CAL_W = 10;
  localparam int TDC_W = TOA_W + TOT_W + CAL_W;
  localparam int STAMP_W = 6;

  // TIME BASE
  localparam int TAG_W = 10;
  localparam int TAG_MODULUS = 1 << TAG_W;
  localparam int BCID_W = 12;
  localparam int L1ID_W = 12;
  localparam int CROSSINGS_W = TAG_W + 1;  // crossings since reset, saturating at TAG_MODULUS
  localparam int READOUT_DELAY = 3;  // D, crossings from a hit's own crossing to its earliest ring write
  localparam int EXPIRY_AGE = 960;  // trigger age at which entries and holds expire

  // CONFIGURATION FIELDS
  localparam int LATENCY_W = 9;
  localparam int LATENCY_MIN = 16;
  localparam int LATENCY_MAX = 480;
  localparam int WINDOW_W = 3;
  localparam int LATE_BOUND_W = 4;
  localparam int RATE_W = 2;
  localparam int SOURCE_W = 2;
  localparam int CAL_DELAY_W = 9;
  localparam int ORBIT_W = BCID_W;

  // HIT WORD AND RING
  localparam int HIT_W = 47;
  localparam int HIT_CODE_W = 7;
  localparam int HIT_CODEWORD_W = HIT_W + HIT_CODE_W;
  localparam int RING_DEPTH = 1024;
  localparam int RING_ADDR_W = 10;
  localparam int RING_PTR_W = RING_ADDR_W + 1;  // address and wrap bit
  localparam int RING_BANKS = 2;
  localparam int RING_BANK_DEPTH = RING_DEPTH / RING_BANKS;
  localparam int RING_BANK_ADDR_W = RING_ADDR_W - 1;
  localparam int RING_WORD_W = 64;
  localparam int LOSS_RANGES = 4;  // drop-range and late-loss table entries per quadrant

  // INDEX
  localparam int INDEX_DEPTH = TAG_MODULUS;
  localparam int INDEX_CODE_W = 5;
  localparam int INDEX_WORD_W = RING_PTR_W + INDEX_CODE_W;

  // TRIGGER FIFO
  localparam int TRIGGER_DEPTH = 32;
  localparam int TRIGGER_SLOT_W = 5;
  localparam int BUSY_OCCUPANCY = 24;
  localparam int TRIGGER_DATA_W = 64;
  localparam int TRIGGER_CODE_W = 8;
  localparam int TRIGGER_WORD_W = TRIGGER_DATA_W + TRIGGER_CODE_W;
  localparam int RECORD_COUNT_W = 12;

  // EVENT FIFO
  localparam int EVENT_DEPTH = 32;
  localparam int EVENT_PTR_W = 5;
  localparam int EVENT_CREDIT_W = EVENT_PTR_W + 1;
  localparam int EVENT_DATA_W = HIT_W + 1;
  localparam int EVENT_CODE_W = 7;
  localparam int EVENT_WORD_W = EVENT_DATA_W + EVENT_CODE_W;
  localparam int QUADRANT_HITS_W = 12;
  localparam int FRAME_HITS_W = 12;

  // LINK
  localparam int LINK_W = 16;
  localparam int SYNC_BURST = 16;  // sync words after reset and after a link reset
  localparam int SYNC_SPACING = 256;  // at most this many idle words between sync words
  localparam logic [LINK_W-1:0] WORD_IDLE = 16'h4B78;
  localparam logic [LINK_W-1:0] WORD_SYNC = 16'h5AC3;
  localparam logic [LINK_W-1:0] WORD_FILL = 16'h3C96;
  localparam logic [3:0] MARKER_HEADER = 4'h1;
  localparam logic [3:0] MARKER_TRAILER = 4'h2;
  localparam logic [15:0] CRC_POLY = 16'h1021;
  localparam logic [15:0] CRC_INIT = 16'hFFFF;

  // TRIPLICATION
  localparam int TMR_COPIES = 3;

  // FAST COMMANDS
  localparam int COMMAND_W = 8;
  localparam int COMMAND_CODES = 16;

  typedef enum logic [3:0] {
    CMD_IDLE       = 4'd0,
    CMD_L1A        = 4'd1,
    CMD_BC0        = 4'd2,
    CMD_EC0        = 4'd3,
    CMD_CAL        = 4'd4,
    CMD_LINK_RESET = 4'd5,
    CMD_L1A_BC0    = 4'd6,
    CMD_BC0_EC0    = 4'd7,
    CMD_RESERVED_8 = 4'd8,
    CMD_RESERVED_9 = 4'd9,
    CMD_RESERVED_A = 4'd10,
    CMD_RESERVED_B = 4'd11,
    CMD_RESERVED_C = 4'd12,
    CMD_RESERVED_D = 4'd13,
    CMD_RESERVED_E = 4'd14,
    CMD_RESERVED_F = 4'd15
  } command_e;

  // Coset of an extended Hamming (8,4) code, so every pair differs in at least four bits
  // and both all-zero and all-one words are two bits from every codeword.
  localparam logic [COMMAND_W-1:0] COMMAND_CODE[COMMAND_CODES] = '{
    8'hA9,  // IDLE
    8'h1D,  // L1A
    8'h71,  // BC0
    8'hC5,  // EC0
    8'h3A,  // CAL
    8'h8E,  // LINK_RESET
    8'h56,  // L1A + BC0
    8'hE2,  // BC0 + EC0
    8'h24,
    8'h90,
    8'h48,
    8'hFC,
    8'h03,
    8'hB7,
    8'h6F,
    8'hDB
  };

  // TRIGGER SOURCES AND RATES
  typedef enum logic [SOURCE_W-1:0] {
    SOURCE_EXTERNAL    = 2'd0,
    SOURCE_SELF        = 2'd1,
    SOURCE_CALIBRATION = 2'd2
  } source_e;

  typedef enum logic [RATE_W-1:0] {
    RATE_320  = 2'd0,
    RATE_640  = 2'd1,
    RATE_1280 = 2'd2
  } rate_e;

  typedef enum logic [1:0] {
    TRIGGER_EXTERNAL    = 2'd0,
    TRIGGER_SELF        = 2'd1,
    TRIGGER_CALIBRATION = 2'd2
  } trigger_type_e;

  // TIME BASE BUNDLE
  typedef struct packed {
    logic                   phase0;     // first cycle of a crossing (strobe cycle)
    logic [TAG_W-1:0]       tag;        // crossing tag, advances entering phase 0
    logic [CROSSINGS_W-1:0] crossings;  // crossings since reset, saturating
  } timebase_t;

  // HIT WORDS
  typedef struct packed {
    logic [ROW_W-1:0]   row;
    logic [TDC_W-1:0]   tdc;  // TOA, TOT, calibration code
    logic [STAMP_W-1:0] stamp;
  } column_hit_t;

  typedef struct packed {
    logic [COLUMN_W-1:0] column;
    logic [ROW_W-1:0]    row;
    logic [TOA_W-1:0]    toa;
    logic [TOT_W-1:0]    tot;
    logic [CAL_W-1:0]    cal;
    logic [TAG_W-1:0]    tag;
  } hit_t;

  typedef struct packed {
    hit_t                  hit;
    logic [HIT_CODE_W-1:0] code;
  } hit_codeword_t;

  // INDEX AND LOSS TABLES
  typedef struct packed {
    logic [RING_PTR_W-1:0]   pointer;
    logic [INDEX_CODE_W-1:0] code;
  } index_word_t;

  typedef struct packed {
    logic             valid;
    logic [TAG_W-1:0] first;
    logic [TAG_W-1:0] last;
  } loss_range_t;

  // INDEX READ RESPONSE
  typedef struct packed {
    logic [RING_PTR_W-1:0] pointer;    // corrected
    logic                  corrected;  // single-bit error fixed
    logic                  error;      // uncorrectable
    logic                  unwritten;  // entry not written since reset, or older than the index
  } index_response_t;

  // END-MARKER STATUS
  typedef struct packed {
    logic entry_error;    // trigger FIFO entry uncorrectable
    logic hit_error;      // an uncorrectable hit was discarded
    logic index_error;    // an index entry was uncorrectable or unwritten
    logic expired;        // trigger data retired or entry aged out
    logic late;           // window overlaps the late-loss table
    logic dropped;        // window overlaps the drop-range table
  } quadrant_status_t;

  localparam int QUADRANT_STATUS_W = $bits(quadrant_status_t);

  // EVENT FIFO WORDS
  typedef struct packed {
    logic [TRIGGER_SLOT_W-1:0]  slot;
    logic [QUADRANT_HITS_W-1:0] hits;
    quadrant_status_t           status;
    logic [HIT_W-TRIGGER_SLOT_W-QUADRANT_HITS_W-QUADRANT_STATUS_W-1:0] reserved;
  } end_marker_t;

  typedef struct packed {
    logic             marker;   // 1 for an end marker, 0 for a hit
    logic [HIT_W-1:0] payload;  // hit_t or end_marker_t
  } event_data_t;

  typedef struct packed {
    event_data_t             data;
    logic [EVENT_CODE_W-1:0] code;
  } event_word_t;

  // TRIGGER FIFO ENTRIES
  typedef enum logic [1:0] {
    ENTRY_TRIGGER  = 2'd0,
    ENTRY_OVERFLOW = 2'd1
  } entry_kind_e;

  typedef struct packed {
    logic [1:0]              kind;
    logic [1:0]              trigger_type;
    logic [L1ID_W-1:0]       l1id;         // first L1ID of an overflow record
    logic [BCID_W-1:0]       bcid;         // record: count before EC0
    logic [TAG_W-1:0]        tag;          // record: bits [9:0] of the count after EC0
    logic [WINDOW_W-1:0]     window_before;       // record: bits [11:10] of the count after EC0, EC0 overflow flag
    logic [WINDOW_W-1:0]     window_after;
    logic [LATE_BOUND_W-1:0] late_bound;   // search late bound captured at acceptance
    logic                    expired;      // sticky, set by the sweep
    logic [14:0]             reserved;
  } trigger_entry_t;

  typedef struct packed {
    trigger_entry_t            data;
    logic [TRIGGER_CODE_W-1:0] code;
  } trigger_word_t;

  // Trigger from the fast-command unit to the matcher
  typedef struct packed {
    logic [1:0]        trigger_type;
    logic [TAG_W-1:0]  tag;
    logic [L1ID_W-1:0] l1id;
    logic [BCID_W-1:0] bcid;
  } trigger_t;

  // Trigger FIFO head as the builder sees it
  typedef struct packed {
    logic                      valid;
    logic                      closed;       // window closed, header may go
    logic [TRIGGER_SLOT_W-1:0] slot;
    logic                      overflow;     // an overflow record
    logic                      entry_error;  // uncorrectable entry, framed as one flagged trigger
    logic [1:0]                trigger_type;
    logic [L1ID_W-1:0]         l1id;
    logic [BCID_W-1:0]         bcid;
    logic [TAG_W-1:0]          tag;
    logic [WINDOW_W-1:0]       window_before;
    logic [WINDOW_W-1:0]       window_after;
    logic                      expired;
    logic [RECORD_COUNT_W-1:0] count;        // record: triggers before EC0
    logic [RECORD_COUNT_W-1:0] count_ec0;    // record: triggers after EC0
    logic                      ec0_overflow; // record: a further EC0 came before placement
  } trigger_head_t;

  // FRAME STATUS (trailer second word)
  localparam int STATUS_OVERFLOW = 0;
  localparam int STATUS_DROPPED = 1;
  localparam int STATUS_LATE = 2;
  localparam int STATUS_EXPIRED = 3;
  localparam int STATUS_INDEX_ERROR = 4;
  localparam int STATUS_HIT_ERROR = 5;
  localparam int STATUS_LINK_RESET = 6;
  localparam int STATUS_SLOT_MISMATCH = 7;
  localparam int STATUS_ENTRY_ERROR = 8;
  localparam int STATUS_EC0_OVERFLOW = 9;
  localparam int STATUS_QUADRANT_LSB = 12;  // bits 15:12, quadrants whose part is flagged

  // CONFIGURATION BUNDLE
  typedef struct packed {
    logic [LATENCY_W-1:0]    latency;
    logic [WINDOW_W-1:0]     window_before;
    logic [WINDOW_W-1:0]     window_after;
    logic [LATE_BOUND_W-1:0] late_bound;         // write side and lateness check
    logic [LATE_BOUND_W-1:0] search_late_bound;  // largest bound of the last 1,024 crossings
    logic [RATE_W-1:0]       rate;
    logic [SOURCE_W-1:0]     source;
    logic [HIT_COUNT_W-1:0]  self_threshold;
    logic [CAL_DELAY_W-1:0]  cal_delay;
    logic [ORBIT_W-1:0]      orbit_length;
    logic [RING_PTR_W-1:0]   ring_busy_free;     // busy while a ring has fewer free entries
    logic [PIXELS-1:0]       pixel_mask;         // 1 masks the pixel
    logic [PIXELS-1:0]       inject_enable;
  } config_t;

  // ERROR AND STATISTICS COUNTERS
  typedef enum logic [4:0] {
    COUNT_HIT_CORRECTED       = 5'd0,
    COUNT_HIT_UNCORRECTABLE   = 5'd1,
    COUNT_INDEX_CORRECTED     = 5'd2,
    COUNT_INDEX_UNCORRECTABLE = 5'd3,
    COUNT_EVENT_CORRECTED     = 5'd4,
    COUNT_EVENT_UNCORRECTABLE = 5'd5,
    COUNT_ENTRY_CORRECTED     = 5'd6,
    COUNT_ENTRY_UNCORRECTABLE = 5'd7,
    COUNT_COMMAND_CORRECTED   = 5'd8,
    COUNT_COMMAND_ERROR       = 5'd9,
    COUNT_COMMAND_RESERVED    = 5'd10,
    COUNT_TMR_TIMING          = 5'd11,
    COUNT_TMR_COLLECTOR       = 5'd12,
    COUNT_TMR_RING            = 5'd13,
    COUNT_TMR_MATCHER         = 5'd14,
    COUNT_TMR_BUILDER         = 5'd15,
    COUNT_TMR_CONFIG          = 5'd16,
    COUNT_BC0_OFF_ORBIT       = 5'd17,
    COUNT_STROBE_ERROR        = 5'd18,
    COUNT_DROPPED_HITS        = 5'd19,
    COUNT_LATE_HITS           = 5'd20,
    COUNT_LOST_HITS           = 5'd21,
    COUNT_IGNORED_L1A         = 5'd22,
    COUNT_OVERFLOW_TRIGGERS   = 5'd23,
    COUNT_EXPIRED_TRIGGERS    = 5'd24,
    COUNT_SLOT_MISMATCH       = 5'd25,
    COUNT_TRIGGERS            = 5'd26,
    COUNT_FRAMES              = 5'd27,
    COUNT_EC0_OVERFLOW        = 5'd28,
    COUNT_LINK_RESETS         = 5'd29
  } counter_e;

  localparam int COUNTERS = 30;
  localparam int COUNTER_W = 16;
  localparam int COUNT_STEP_W = 4;  // largest increment one unit reports in one cycle is 15

  typedef logic [COUNTERS-1:0][COUNT_STEP_W-1:0] count_steps_t;

  // Summed steps are kept at full width, because the column readout and the quadrants step the
  // late-hit counter in the same cycle. The width also holds the configuration mismatch step.
  localparam int COUNT_SOURCES = 4 + 2 * QUADRANTS;  // four units, a collector and ring per quadrant
  localparam int COUNT_SUM_W = COUNT_STEP_W + $clog2(COUNT_SOURCES);

  typedef logic [COUNTERS-1:0][COUNT_SUM_W-1:0] count_sums_t;

  // SECDED CODE WIDTH: Hamming check bits plus overall parity
  function automatic int secded_code_w(input int data_w);
    int checks;
    checks = 0;
    while ((1 << checks) < data_w + checks + 1) begin
      checks++;
    end
    return checks + 1;
  endfunction

  // SECDED DATA POSITION: place of data bit `index` in the Hamming word, skipping powers of two
  function automatic int secded_data_position(input int index);
    int position;
    int placed;
    position = 0;
    placed   = -1;
    while (placed < index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        placed++;
      end
    end
    return position;
  endfunction

  // AGE OF A TAG
  function automatic logic [TAG_W-1:0] tag_age(input logic [TAG_W-1:0] now, input logic [TAG_W-1:0] tag);
    return now - tag;
  endfunction

endpackage
