// Widths, word layouts and types of the cluster engine.
package fv_cluster_pkg;

  import fv_pkg::*;

  // INPUT FRAMES
  localparam int ROC_STATUS_W = 10;  // readout chip status bits carried to the output
  localparam int FRAME_COUNT_W = 12;  // hit or record count of a trailer
  localparam int TRIGGER_TYPE_W = 2;
  localparam int OFFSET_W = 4;  // crossing offset within the window
  localparam int OFFSET_MAX = (1 << OFFSET_W) - 1;

  // TIME-WALK CORRECTION
  localparam int T_REF_PS = 3125;
  localparam int BIN_SHIFT = 8;
  localparam int BIN_NUMERATOR = T_REF_PS << BIN_SHIFT;  // 800,000
  localparam int BIN_NUMERATOR_W = 20;
  localparam int BIN_W = 16;
  localparam int CAL_FLOOR = 16;  // CAL_MIN is never below this, so the bin width fits BIN_W
  localparam int PS_W = 16;  // a and u, unsigned, saturating
  localparam int COEF_W = 16;  // c0, c1, c2, signed
  localparam int C2_SHIFT = 16;
  localparam int C1_SHIFT = 12;
  localparam int TIME_W = 16;  // corrected time, signed, saturating
  localparam int TIME_CUT_W = 16;

  // COEFFICIENT TABLE
  localparam int COEF_DEPTH = 256;
  localparam int COEF_ADDR_W = 8;
  localparam int COEF_DATA_W = 3 * COEF_W;
  localparam int COEF_CODE_W = secded_code_w(COEF_DATA_W);
  localparam int COEF_WORD_W = 64;
  localparam int COEF_READ_LATENCY = 3;  // read request to corrected data, in cycles
  localparam int CLEAR_CYCLES = 1024;  // bound on the table clear after reset
  localparam int SCRUB_PERIOD = 2048;  // bound on the cycles between visits of one word
  localparam int COEF_ACCESS_CYCLES = 16;  // bound on an I2C load or commit

  // EVENT STORE
  localparam int STORE_DEPTH = 1024;
  localparam int STORE_ADDR_W = 10;
  localparam int STORE_PTR_W = STORE_ADDR_W + 1;  // address and wrap bit
  localparam int STORE_WORD_W = 64;
  localparam int STORE_DATA_W = 57;
  localparam int STORE_CODE_W = secded_code_w(STORE_DATA_W);
  localparam int STORE_READ_LATENCY = 3;  // accepted request to response, in cycles
  localparam int BOUNDARY_DEPTH = 64;
  localparam int BOUNDARY_PTR_W = 7;  // address and wrap bit
  localparam int BOUNDARY_DATA_W = 48;
  localparam int BOUNDARY_CODE_W = secded_code_w(BOUNDARY_DATA_W);
  localparam int RUN_COUNT_W = 12;

  // CLUSTERER
  localparam int CAM_BANKS = 3;
  localparam int CAM_BANK_W = 2;
  localparam int CAM_ENTRIES = 128;
  localparam int CAM_INDEX_W = 7;
  localparam int CAM_COUNT_W = 8;  // 0 to CAM_ENTRIES
  localparam int MASK_W = 8;
  localparam int TOT_SUM_W = 10;
  localparam int OUTPUT_FIFO_DEPTH = 64;
  localparam int OUTPUT_FIFO_PTR_W = 7;  // address and wrap bit

  // OUTPUT FRAMES
  localparam int RECORD_W = 3 * LINK_W;
  localparam logic [15:0] ENGINE_ID = 16'hC1E0;

  // OUTPUT STATUS FLAGS
  localparam int FLAG_INPUT_ERROR = 10;
  localparam int FLAG_TRUNCATED = 11;
  localparam int FLAG_OVERFULL = 12;
  localparam int FLAG_DROPPED = 13;
  localparam int FLAG_FALLBACK = 14;
  localparam int FLAG_INTERNAL = 15;

  // EVENT SETTINGS
  // Taken from the registers at an event's header word 0 and kept with the event.
  typedef struct packed {
    logic                  singles;   // single-hit records instead of clusters
    logic                  correct;   // time-walk correction enabled
    logic [TIME_CUT_W-1:0] time_cut;  // ps
  } settings_t;

  // HEADER FIELDS
  typedef struct packed {
    logic [L1ID_W-1:0]         l1id;
    logic [BCID_W-1:0]         bcid;
    logic [TRIGGER_TYPE_W-1:0] trigger_type;
    logic                      overflow;
    logic [TAG_W-1:0]          tag;
    logic [WINDOW_W-1:0]       window_before;
    logic [WINDOW_W-1:0]       window_after;
  } header_t;

  // HITS
  typedef struct packed {
    logic [COLUMN_W-1:0] column;
    logic [ROW_W-1:0]    row;
    logic [TOA_W-1:0]    toa;
    logic [TOT_W-1:0]    tot;
    logic [CAL_W-1:0]    cal;
    logic [OFFSET_W-1:0] offset;
  } raw_hit_t;

  typedef struct packed {
    logic cal_fallback;  // calibration code outside [CAL_MIN, CAL_MAX]
    logic coef_error;    // coefficient word uncorrectable, w taken as 0
  } hit_flags_t;

  typedef struct packed {
    logic [COLUMN_W-1:0]      column;
    logic [ROW_W-1:0]         row;
    logic [OFFSET_W-1:0]      offset;
    logic signed [TIME_W-1:0] time_ps;
    logic [TOT_W-1:0]         tot;
    hit_flags_t               flags;
  } corrected_hit_t;

  // EVENT END
  typedef struct packed {
    logic [ROC_STATUS_W-1:0]  roc_status;   // trailer word 1, bits 9:0
    logic [FRAME_COUNT_W-1:0] hit_count;    // hits received, saturating
    logic                     input_error;
  } end_t;

  // ITEMS FROM THE RECEIVER AND THE CORRECTOR
  typedef enum logic [1:0] {
    ITEM_START   = 2'd0,
    ITEM_HIT     = 2'd1,
    ITEM_END     = 2'd2,
    ITEM_DISCARD = 2'd3
  } item_kind_e;

  localparam int ITEM_DATA_W = $bits(header_t) + $bits(settings_t);

  typedef struct packed {
    header_t   header;
    settings_t settings;
  } start_item_t;

  typedef struct packed {
    logic [ITEM_DATA_W-$bits(raw_hit_t)-1:0] unused;
    raw_hit_t                                hit;
  } raw_hit_item_t;

  typedef struct packed {
    logic [ITEM_DATA_W-$bits(corrected_hit_t)-1:0] unused;
    corrected_hit_t                                hit;
  } hit_item_t;

  typedef struct packed {
    logic [ITEM_DATA_W-$bits(end_t)-1:0] unused;
    end_t                                finish;
  } end_item_t;

  typedef union packed {
    start_item_t   start;
    raw_hit_item_t hit;
    end_item_t     finish;
  } raw_payload_t;

  typedef union packed {
    start_item_t start;
    hit_item_t   hit;
    end_item_t   finish;
  } payload_t;

  typedef struct packed {
    item_kind_e   kind;
    raw_payload_t payload;
  } raw_item_t;

  typedef struct packed {
    item_kind_e kind;
    payload_t   payload;
  } item_t;

  // STORE WORDS
  typedef enum logic [1:0] {
    WORD_START = 2'd0,
    WORD_HIT   = 2'd1,
    WORD_END   = 2'd2
  } word_kind_e;

  localparam int STORE_BODY_W = STORE_DATA_W - 2;

  typedef struct packed {
    logic                     truncated;    // hits were discarded for want of space
    logic [ROC_STATUS_W-1:0]  roc_status;
    logic [FRAME_COUNT_W-1:0] hit_count;
    logic                     input_error;
  } store_end_t;

  typedef struct packed {
    logic [1:0]              kind;  // word_kind_e
    logic [STORE_BODY_W-1:0] body;  // header_t, corrected_hit_t or store_end_t in the low bits
  } store_data_t;

  typedef struct packed {
    store_data_t             data;
    logic [STORE_CODE_W-1:0] code;
  } store_word_t;

  // Read response of the store, after the SECDED check
  typedef struct packed {
    store_data_t data;           // corrected
    logic        corrected;
    logic        uncorrectable;
  } store_response_t;

  // BOUNDARY QUEUE ENTRIES
  localparam int BOUNDARY_BODY_W = BOUNDARY_DATA_W - 1;

  typedef struct packed {
    logic [BOUNDARY_BODY_W-(STORE_ADDR_W+STORE_PTR_W+1+TIME_CUT_W+1)-1:0] unused;
    logic [STORE_ADDR_W-1:0] start;  // address of the start word
    logic [STORE_PTR_W-1:0] words;  // start, hits and end
    logic singles;
    logic [TIME_CUT_W-1:0] time_cut;
    logic run_overflow;  // a dropped event could not join the waiting run
  } event_boundary_t;

  typedef struct packed {
    logic [BOUNDARY_BODY_W-(L1ID_W+2*RUN_COUNT_W+ROC_STATUS_W)-1:0] unused;
    logic [L1ID_W-1:0] first_l1id;
    logic [RUN_COUNT_W-1:0] count;  // frames from first_l1id on
    logic [RUN_COUNT_W-1:0] second_count;  // frames from L1ID 0 on, after a restart
    logic [ROC_STATUS_W-1:0] roc_status;  // OR over the dropped frames
  } run_boundary_t;

  typedef union packed {
    event_boundary_t event_entry;
    run_boundary_t   run_entry;
  } boundary_body_t;

  typedef struct packed {
    logic           run;   // 1: dropped run, 0: stored event
    boundary_body_t body;
  } boundary_t;

  // Head of the boundary queue, after the SECDED check
  typedef struct packed {
    boundary_t entry;
    logic      uncorrectable;
  } boundary_head_t;

  // CLUSTER RECORDS
  typedef struct packed {
    logic                     marker;   // always 1
    logic [COLUMN_W-1:0]      column;
    logic [ROW_W-1:0]         row;
    logic [OFFSET_W-1:0]      offset;
    logic [MASK_W-1:0]        mask;
    logic signed [TIME_W-1:0] time_ps;
    logic [TOT_SUM_W-1:0]     tot_sum;
    logic                     quality;
  } record_t;

  // CAM ENTRIES
  typedef struct packed {
    logic [COLUMN_W-1:0]      column;
    logic [ROW_W-1:0]         row;
    logic [OFFSET_W-1:0]      offset;
    logic signed [TIME_W-1:0] time_ps;
    logic [TOT_W-1:0]         tot;
    hit_flags_t               flags;
    logic                     parity;   // even parity over the fields above
  } cam_entry_t;

  // OUTPUT ITEMS, CLUSTERER TO FRAMER
  typedef enum logic [1:0] {
    OUT_HEADER  = 2'd0,
    OUT_RECORD  = 2'd1,
    OUT_TRAILER = 2'd2
  } out_kind_e;

  typedef struct packed {
    logic [RECORD_W-LINK_W-1:0] unused;
    logic [LINK_W-1:0]          status;  // bit 14 is ORed with the record quality bits
  } trailer_item_t;

  typedef struct packed {
    logic [RECORD_W-$bits(header_t)-1:0] unused;
    header_t                             header;
  } header_item_t;

  typedef union packed {
    header_item_t  header;
    record_t       record;
    trailer_item_t trailer;
  } out_payload_t;

  typedef struct packed {
    out_kind_e    kind;
    out_payload_t payload;
  } out_item_t;

  // COUNTERS
  typedef enum int {
    COUNT_FRAMES_IN     = 0,
    COUNT_FRAMES_OUT    = 1,
    COUNT_INPUT_ERRORS  = 2,
    COUNT_DISCARDED     = 3,
    COUNT_WORD_ERRORS   = 4,
    COUNT_DROPPED       = 5,
    COUNT_TRUNCATED     = 6,
    COUNT_OVERFULL      = 7,
    COUNT_CAL_FALLBACKS = 8,
    COUNT_COEF_SINGLE   = 9,
    COUNT_COEF_DOUBLE   = 10,
    COUNT_CAM_PARITY    = 11,
    COUNT_TMR_MISMATCH  = 12,
    COUNT_RUN_OVERFLOWS = 13,
    COUNT_STORE_ERRORS  = 14,
    COUNT_CLAIM_ERRORS  = 15
  } counter_e;

  localparam int CLUSTER_COUNTERS = 16;

  // STICKY STATUS BITS
  localparam int STICKY_INPUT = 0;  // input error, word error or discarded frame
  localparam int STICKY_LOSS = 1;  // dropped, truncated or run overflow
  localparam int STICKY_OVERFULL = 2;
  localparam int STICKY_COEF = 3;  // coefficient single or double error
  localparam int STICKY_INTERNAL = 4;  // store word uncorrectable, CAM parity or claim count
  localparam int STICKY_TMR = 5;
  localparam int STICKY_W = 6;

  // REGISTERS
  localparam int REGISTER_W = 16;
  localparam logic [3:0] CLUSTER_DEVICE_BASE = 4'b1101;

  localparam logic [REGISTER_W-1:0] ADDRESS_ID = 16'h0000;
  localparam logic [REGISTER_W-1:0] ADDRESS_MODE = 16'h0001;
  localparam logic [REGISTER_W-1:0] ADDRESS_TIME_CUT = 16'h0002;
  localparam logic [REGISTER_W-1:0] ADDRESS_CAL_MIN = 16'h0003;
  localparam logic [REGISTER_W-1:0] ADDRESS_CAL_MAX = 16'h0004;
  localparam logic [REGISTER_W-1:0] ADDRESS_BIN_DEFAULT = 16'h0005;
  localparam logic [REGISTER_W-1:0] ADDRESS_COEF_ADDRESS = 16'h0006;
  localparam logic [REGISTER_W-1:0] ADDRESS_COEF_C0 = 16'h0007;
  localparam logic [REGISTER_W-1:0] ADDRESS_COEF_C1 = 16'h0008;
  localparam logic [REGISTER_W-1:0] ADDRESS_COEF_C2 = 16'h0009;
  localparam logic [REGISTER_W-1:0] ADDRESS_CLEAR = 16'h000A;
  localparam logic [REGISTER_W-1:0] ADDRESS_STATUS = 16'h000B;
  localparam logic [REGISTER_W-1:0] ADDRESS_STORE_LEVEL = 16'h000C;
  localparam logic [REGISTER_W-1:0] ADDRESS_COUNTER = 16'h0040;  // + counter

  localparam int MODE_SINGLES = 0;
  localparam int MODE_CORRECT = 1;
  localparam logic [1:0] MODE_RESET = 2'b10;
  localparam int TIME_CUT_RESET = 250;
  localparam int CAL_MIN_RESET = 16;
  localparam int CAL_MAX_RESET = 1023;
  localparam int BIN_DEFAULT_RESET = 6250;

  localparam int CLEAR_COUNTERS = 0;
  localparam int CLEAR_STICKY = 1;

  // Live settings from the configuration unit
  typedef struct packed {
    settings_t        settings;
    logic [CAL_W-1:0] cal_min;
    logic [CAL_W-1:0] cal_max;
    logic [BIN_W-1:0] bin_default;
  } cluster_config_t;

  // Coefficient access from the configuration unit to the table
  typedef struct packed {
    logic                   load;     // fetch the word at address into the staging registers
    logic                   commit;   // write {c2, c1, c0} at address
    logic [COEF_ADDR_W-1:0] address;
    logic [COEF_DATA_W-1:0] data;     // {c2, c1, c0}
  } coef_request_t;

  typedef struct packed {
    logic                   valid;  // data holds the word fetched by the last load
    logic [COEF_DATA_W-1:0] data;   // corrected {c2, c1, c0}
  } coef_response_t;

endpackage
