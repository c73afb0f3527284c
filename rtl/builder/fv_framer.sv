// Link framer: word pacing, sync and idle words, frame sequencing and CRC.
module fv_framer (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                  [    fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                  [        fv_pkg::RATE_W-1:0] i_rate,
    // trigger FIFO head, whose expired bit is not used
    /* verilator lint_off UNUSEDSIGNAL */
    input  fv_pkg::trigger_head_t                              i_head,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                               o_head_pop,
    input  logic                                               i_link_reset,
    // event reader
    output logic                                               o_reader_start,
    output logic                  [fv_pkg::TRIGGER_SLOT_W-1:0] o_reader_slot,
    output logic                                               o_reader_drain,
    output logic                                               o_reader_release,
    input  logic                                               i_hit_valid,
    input  fv_pkg::event_word_t                                i_hit,
    output logic                                               o_hit_take,
    output logic                                               o_hit_corrected,
    output logic                                               o_hit_uncorrectable,
    input  logic                                               i_reader_done,
    input  logic                  [        fv_pkg::LINK_W-1:0] i_reader_status,
    // link
    output logic                  [        fv_pkg::LINK_W-1:0] o_link_word,
    output logic                                               o_link_valid,
    output logic                                               o_frame_sent,
    output logic                                               o_mismatch
);

  import fv_pkg::*;

  localparam int BURST_W = $clog2(SYNC_BURST);
  localparam int IDLE_W = $clog2(SYNC_SPACING);
  localparam int PACE_W = 2;

  typedef enum logic [2:0] {
    FRAME_SYNC      = 3'd0,
    FRAME_IDLE      = 3'd1,
    FRAME_HEADER_1  = 3'd2,
    FRAME_HEADER_2  = 3'd3,
    FRAME_BODY      = 3'd4,
    FRAME_TRAILER_1 = 3'd5,
    FRAME_TRAILER_2 = 3'd6
  } frame_state_e;

  typedef enum logic [1:0] {
    HIT_FIRST  = 2'd0,
    HIT_SECOND = 2'd1,
    HIT_THIRD  = 2'd2,
    HIT_DROP   = 2'd3
  } hit_word_e;

  typedef enum logic [1:0] {
    HEAD_NONE    = 2'd0,
    HEAD_TRIGGER = 2'd1,
    HEAD_RECORD  = 2'd2
  } head_state_e;

  typedef struct packed {
    frame_state_e              state;        // next word to send
    logic [BURST_W-1:0]        burst;        // sync words sent in this burst
    logic [IDLE_W-1:0]         idle_count;   // idle words since the last sync word
    logic [PACE_W-1:0]         pace;         // cycles to the next word slot
    logic [RATE_W-1:0]         rate;         // rate of the frame in progress
    logic                      link_valid;
    hit_word_e                 hit_word;     // next word of the hit being sent
    logic                      resend;       // frame was cut by a link reset
    head_state_e               head;
    logic                      after_ec0;
    logic [L1ID_W-1:0]         record_l1id;
    logic [RECORD_COUNT_W-1:0] record_left;  // record frames still to send in this part
    logic                      pop;
    logic                      pop_hold;     // head just popped may still be shown
    logic [TRIGGER_SLOT_W-1:0] popped_slot;
    logic [FRAME_HITS_W-1:0]   hit_count;    // hits sent in this frame
  } control_t;

  localparam control_t CONTROL_RESET = '{
      state: FRAME_SYNC,
      burst: '0,
      idle_count: '0,
      pace: '0,
      rate: RATE_1280,
      link_valid: 1'b0,
      hit_word: HIT_FIRST,
      resend: 1'b0,
      head: HEAD_NONE,
      after_ec0: 1'b0,
      record_l1id: '0,
      record_left: '0,
      pop: 1'b0,
      pop_hold: 1'b0,
      popped_slot: '0,
      hit_count: '0
  };

  control_t              control_r;
  control_t              control_nxt;
  logic     [LINK_W-1:0] link_word_r;
  logic     [LINK_W-1:0] word;
  logic     [      15:0] crc_r;
  logic     [      15:0] crc_seed;
  logic     [      15:0] crc_next;
  logic                  crc_update;

  logic                  slot_load;
  logic                  between_frames;
  logic                  in_frame;
  logic     [RATE_W-1:0] slot_rate;
  logic                  head_held;
  logic                  take;
  logic                  take_record;
  logic                  record_empty;
  logic                  frame_ready;
  logic                  body_done;
  logic                  frame_done;
  logic     [LINK_W-1:0] header_0;
  logic     [LINK_W-1:0] header_1;
  logic     [LINK_W-1:0] header_2;
  logic     [LINK_W-1:0] trailer_0;
  logic     [LINK_W-1:0] trailer_1;
  logic     [LINK_W-1:0] status;

  // Cycles between word slots, less one
  function automatic logic [PACE_W-1:0] pace_reload(input logic [RATE_W-1:0] rate);
    logic [PACE_W-1:0] reload;
    case (rate)
      RATE_320: reload = PACE_W'(3);
      RATE_640: reload = PACE_W'(1);
      default:  reload = PACE_W'(0);
    endcase
    return reload;
  endfunction

  // STATE DECODE
  assign slot_load = (control_r.pace == '0);
  assign between_frames = (control_r.state == FRAME_SYNC) || (control_r.state == FRAME_IDLE);
  assign in_frame = control_r.state inside {FRAME_HEADER_1, FRAME_HEADER_2, FRAME_BODY,
                                            FRAME_TRAILER_1, FRAME_TRAILER_2};
  assign slot_rate = between_frames ? i_rate : control_r.rate;

  // HEAD SELECTION
  // The head popped last may be shown for a cycle or two after the pop, so it is not taken again
  // until the head slot has moved on.
  assign head_held = control_r.pop_hold && (i_head.slot == control_r.popped_slot);
  assign take = (control_r.head == HEAD_NONE) && i_head.valid && i_head.closed && !head_held;
  assign take_record = i_head.overflow && !i_head.entry_error;
  assign record_empty = (i_head.count == '0) && (i_head.count_ec0 == '0);

  assign frame_ready = ((control_r.head == HEAD_TRIGGER) && (!control_r.resend || i_reader_done))
      || (control_r.head == HEAD_RECORD);
  assign body_done = (control_r.head == HEAD_RECORD) || (i_reader_done && !i_hit_valid);

  // HELD HIT CHECK
  event_data_t             hit_data;
  logic        [HIT_W-1:0] hit;
  logic                    hit_corrected;
  logic                    hit_uncorrectable;
  logic                    hit_bad;
  logic                    hit_dropped;
  logic                    hit_sent;
  logic                    hit_error_r;

  fv_secded_dec #(
      .DATA_W(EVENT_DATA_W)
  ) u_hit_check (
      .i_data         (i_hit.data),
      .i_code         (i_hit.code),
      .o_data         (hit_data),
      .o_corrected    (hit_corrected),
      .o_uncorrectable(hit_uncorrectable)
  );

  // A held word that decodes as an end marker has taken three or more flips.
  assign hit_bad = hit_uncorrectable || hit_data.marker;
  assign hit = hit_data.payload;

  // FRAME WORDS
  always_comb begin
    header_0 = {MARKER_HEADER, i_head.l1id};
    header_1 = {i_head.bcid, i_head.trigger_type, 1'b0, 1'b0};
    header_2 = {i_head.tag, i_head.window_before, i_head.window_after};
    // The expired flag is taken from the end markers alone. A quadrant that finished its search
    // before the entry aged out has sent its hits, and they stay unflagged.
    status = i_reader_status;
    status[STATUS_HIT_ERROR] = i_reader_status[STATUS_HIT_ERROR] | hit_error_r;
    status[STATUS_ENTRY_ERROR] = i_reader_status[STATUS_ENTRY_ERROR] | i_head.entry_error;
    if (control_r.head == HEAD_RECORD) begin
      header_0 = {MARKER_HEADER, control_r.record_l1id};
      header_1 = {{BCID_W{1'b0}}, 2'b00, 1'b1, 1'b0};
      header_2 = '0;
      status = '0;
      status[STATUS_OVERFLOW] = 1'b1;
      status[STATUS_EC0_OVERFLOW] = i_head.ec0_overflow;
    end
    status[STATUS_LINK_RESET] = control_r.resend;
  end

  assign trailer_0 = {MARKER_TRAILER, control_r.hit_count};
  assign trailer_1 = status;

  // SEQUENCER
  always_comb begin
    control_nxt            = control_r;
    word                   = link_word_r;
    crc_update             = 1'b0;
    o_reader_start         = 1'b0;
    o_reader_drain         = 1'b0;
    o_reader_release       = 1'b0;
    o_hit_take             = 1'b0;
    hit_dropped            = 1'b0;
    hit_sent               = 1'b0;
    frame_done             = 1'b0;
    control_nxt.pop        = 1'b0;

    // pacing
    control_nxt.link_valid = slot_load;
    if (slot_load) begin
      control_nxt.pace = pace_reload(slot_rate);
      if (between_frames) begin
        control_nxt.rate = i_rate;
      end
    end else begin
      control_nxt.pace = control_r.pace - 1'b1;
    end

    if (control_r.pop_hold && !head_held) begin
      control_nxt.pop_hold = 1'b0;
    end

    // take the head
    if (take) begin
      if (!take_record) begin
        control_nxt.head = HEAD_TRIGGER;
        o_reader_start   = 1'b1;
      end else if (!record_empty) begin
        control_nxt.head        = HEAD_RECORD;
        control_nxt.after_ec0   = (i_head.count == '0);
        control_nxt.record_l1id = (i_head.count == '0) ? '0 : i_head.l1id;
        control_nxt.record_left = (i_head.count == '0) ? i_head.count_ec0 : i_head.count;
      end else begin
        control_nxt.pop         = 1'b1;
        control_nxt.pop_hold    = 1'b1;
        control_nxt.popped_slot = i_head.slot;
      end
    end

    if (i_link_reset) begin
      // A cut frame is sent again once the burst is out and its event is drained.
      control_nxt.state    = FRAME_SYNC;
      control_nxt.burst    = '0;
      control_nxt.hit_word = HIT_FIRST;
      if (slot_load) begin
        word              = WORD_SYNC;
        control_nxt.burst = BURST_W'(1);
      end
      if (in_frame) begin
        control_nxt.resend = 1'b1;
        o_reader_drain     = (control_r.head == HEAD_TRIGGER);
      end
    end else if (slot_load) begin
      case (control_r.state)
        FRAME_SYNC: begin
          word                   = WORD_SYNC;
          control_nxt.idle_count = '0;
          control_nxt.burst      = control_r.burst + 1'b1;
          if (control_r.burst == BURST_W'(SYNC_BURST - 1)) begin
            control_nxt.state = FRAME_IDLE;
          end
        end

        FRAME_IDLE: begin
          if (frame_ready) begin
            word                  = header_0;
            crc_update            = 1'b1;
            control_nxt.hit_count = '0;
            control_nxt.state     = FRAME_HEADER_1;
          end else if (control_r.idle_count == IDLE_W'(SYNC_SPACING - 1)) begin
            word                   = WORD_SYNC;
            control_nxt.idle_count = '0;
          end else begin
            word                   = WORD_IDLE;
            control_nxt.idle_count = control_r.idle_count + 1'b1;
          end
        end

        FRAME_HEADER_1: begin
          word              = header_1;
          crc_update        = 1'b1;
          control_nxt.state = FRAME_HEADER_2;
        end

        FRAME_HEADER_2: begin
          word                 = header_2;
          crc_update           = 1'b1;
          control_nxt.hit_word = HIT_FIRST;
          control_nxt.state    = FRAME_BODY;
        end

        FRAME_BODY: begin
          if (control_r.hit_word == HIT_SECOND) begin
            word                 = hit[31:16];
            crc_update           = 1'b1;
            control_nxt.hit_word = HIT_THIRD;
          end else if (control_r.hit_word == HIT_THIRD) begin
            word                 = hit[15:0];
            crc_update           = 1'b1;
            control_nxt.hit_word = HIT_FIRST;
            o_hit_take           = 1'b1;
            hit_sent             = 1'b1;
          end else if (control_r.hit_word == HIT_DROP) begin
            // The take of a dropped hit waits for this slot, so the check stays out of the pop
            // path of the reader and the FIFOs.
            word                 = WORD_FILL;
            control_nxt.hit_word = HIT_FIRST;
            o_hit_take           = 1'b1;
          end else if (i_hit_valid && hit_bad) begin
            word                 = WORD_FILL;
            control_nxt.hit_word = HIT_DROP;
            hit_dropped          = 1'b1;
          end else if (i_hit_valid) begin
            word                  = {1'b1, hit[HIT_W-1:32]};
            crc_update            = 1'b1;
            control_nxt.hit_count = control_r.hit_count + 1'b1;
            control_nxt.hit_word  = HIT_SECOND;
          end else if (body_done) begin
            word              = trailer_0;
            crc_update        = 1'b1;
            control_nxt.state = FRAME_TRAILER_1;
          end else begin
            word = WORD_FILL;
          end
        end

        FRAME_TRAILER_1: begin
          word              = trailer_1;
          crc_update        = 1'b1;
          control_nxt.state = FRAME_TRAILER_2;
        end

        FRAME_TRAILER_2: begin
          word              = crc_r;
          frame_done        = 1'b1;
          control_nxt.state = FRAME_IDLE;
        end

        // unused codes restart the link
        default: begin
          control_nxt.state = FRAME_SYNC;
          control_nxt.burst = '0;

          // The code may have hidden a frame in progress, so a held head is sent again flagged.
          control_nxt.hit_word = HIT_FIRST;
          if (control_r.head != HEAD_NONE) begin
            control_nxt.resend = 1'b1;
            o_reader_drain     = (control_r.head == HEAD_TRIGGER);
          end
        end
      endcase
    end

    // frame sent
    if (frame_done) begin
      control_nxt.resend = 1'b0;
      if ((control_r.head == HEAD_RECORD) && (control_r.record_left != RECORD_COUNT_W'(1))) begin
        control_nxt.record_left = control_r.record_left - 1'b1;
        control_nxt.record_l1id = control_r.record_l1id + 1'b1;
      end else if ((control_r.head == HEAD_RECORD) && !control_r.after_ec0
                   && (i_head.count_ec0 != '0)) begin
        control_nxt.after_ec0   = 1'b1;
        control_nxt.record_l1id = '0;
        control_nxt.record_left = i_head.count_ec0;
      end else begin
        control_nxt.head        = HEAD_NONE;
        control_nxt.pop         = 1'b1;
        control_nxt.pop_hold    = 1'b1;
        control_nxt.popped_slot = i_head.slot;
        o_reader_release        = (control_r.head == HEAD_TRIGGER);
      end
    end
  end

  assign o_reader_slot = i_head.slot;

  fv_tmr_reg #(
      .WIDTH      ($bits(control_t)),
      .RESET_VALUE(CONTROL_RESET)
  ) u_control (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (control_nxt),
      .o_q       (control_r),
      .o_mismatch(o_mismatch)
  );

  // CRC
  assign crc_seed = (control_r.state == FRAME_IDLE) ? CRC_INIT : crc_r;

  fv_crc16 u_crc (
      .i_word(word),
      .i_crc (crc_seed),
      .o_crc (crc_next)
  );

  // HELD HIT RESULT
  // A hit is counted when it leaves the hold. The held word does not change until then, so the
  // last word sees every upset since the first. A double error found after the first word can no
  // longer drop the hit and only flags the frame.
  assign o_hit_corrected = hit_sent && hit_corrected && !hit_bad;
  assign o_hit_uncorrectable = hit_dropped || (hit_sent && hit_bad);

  // DATA REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      link_word_r <= WORD_IDLE;
      crc_r       <= CRC_INIT;
      hit_error_r <= 1'b0;
    end else begin
      link_word_r <= word;
      if (crc_update) begin
        crc_r <= crc_next;
      end
      // kept over a cut, so the resent frame carries it
      if (o_reader_start) begin
        hit_error_r <= 1'b0;
      end else if (o_hit_uncorrectable) begin
        hit_error_r <= 1'b1;
      end
    end
  end

  assign o_link_word  = link_word_r;
  assign o_link_valid = control_r.link_valid;
  assign o_head_pop   = control_r.pop;
  assign o_frame_sent = frame_done;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic frame_open_r;
  logic reset_edge_r;  // the last edge sampled the reset
  logic header_sent;
  logic state_legal;
  logic state_recovered;

  assign state_legal = control_r.state inside {FRAME_SYNC, FRAME_IDLE, FRAME_HEADER_1,
      FRAME_HEADER_2, FRAME_BODY, FRAME_TRAILER_1, FRAME_TRAILER_2};

  // Independent record of frame boundaries as seen on the link
  assign header_sent = slot_load && !i_link_reset && (control_r.state == FRAME_IDLE) && frame_ready;
  assign state_recovered = slot_load && !state_legal;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      frame_open_r <= 1'b0;
    end else if (i_link_reset || frame_done || state_recovered) begin
      frame_open_r <= 1'b0;
    end else if (header_sent) begin
      frame_open_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    reset_edge_r <= !i_rst_n;
  end

  // The reset edge turns the word to the idle word outside a slot. After a reset of one cycle that
  // change is seen in the first cycle out of reset, so it is let through there.
  a_word_changes_in_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $changed(
      o_link_word
  ) |-> o_link_valid || (reset_edge_r && (o_link_word == WORD_IDLE)));

  a_frames_not_interleaved :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) header_sent |-> !frame_open_r);

  a_trailer_closes_open_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_done |-> frame_open_r);

  a_frame_state_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) frame_open_r == in_frame);

  a_pop_valid_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_pop |-> i_head.valid);

  a_head_stays :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (control_r.head != HEAD_NONE) |-> i_head.valid);

  a_head_slot_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ((control_r.head != HEAD_NONE) && $past(
      control_r.head != HEAD_NONE
  )) |-> $stable(
      i_head.slot
  ));

  a_take_closed_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take |-> (i_head.valid && i_head.closed));

  a_hit_take_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_hit_take |-> i_hit_valid);

  a_hit_word_in_body :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (control_r.hit_word != HIT_FIRST) |-> (control_r.state == FRAME_BODY));

  a_drop_holds_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (control_r.hit_word == HIT_DROP) |-> i_hit_valid);

  a_hit_error_in_trigger_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_hit_uncorrectable |-> (control_r.head == HEAD_TRIGGER));

  a_pace_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) control_r.pace <= pace_reload(
      control_r.rate
  ) || between_frames);

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) state_legal);
`endif

endmodule
