// Link receiver of the cluster engine: frame parsing, frame checks and event items.
module fv_cluster_receiver
  import fv_pkg::*;
  import fv_cluster_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                       i_run,
    input  logic      [    LINK_W-1:0] i_link_word,
    input  logic                       i_link_valid,
    input  settings_t                  i_settings,
    output logic                       o_item_valid,
    output raw_item_t                  o_item,
    output logic                       o_count_frames_in,
    output logic                       o_count_input_error,
    output logic                       o_count_discarded,
    output logic                       o_count_word_error,
    output logic                       o_mismatch
);

  localparam int HELD_W = HIT_W - LINK_W;  // hit words 0 and 1
  localparam int HIT_COUNTER_W = FRAME_COUNT_W + 1;  // one bit above the trailer's hit count

  typedef enum logic [2:0] {
    CLASS_IDLE    = 3'd0,
    CLASS_SYNC    = 3'd1,
    CLASS_FILL    = 3'd2,
    CLASS_HEADER  = 3'd3,
    CLASS_HIT     = 3'd4,
    CLASS_TRAILER = 3'd5,
    CLASS_UNKNOWN = 3'd6
  } word_class_e;

  typedef enum logic {
    FRAME_OUTSIDE = 1'b0,
    FRAME_INSIDE  = 1'b1
  } frame_state_e;

  typedef enum logic [2:0] {
    POSITION_START     = 3'd0,  // item start
    POSITION_HEADER_1  = 3'd1,
    POSITION_HEADER_2  = 3'd2,
    POSITION_HIT_1     = 3'd3,
    POSITION_HIT_2     = 3'd4,
    POSITION_TRAILER_1 = 3'd5,
    POSITION_TRAILER_2 = 3'd6,
    POSITION_DECIDE    = 3'd7   // next word decides the frame
  } position_e;

  typedef struct packed {
    frame_state_e             state;
    position_e                position;    // next word inside the frame
    logic                     armed;       // outside a frame, an idle or sync word was seen
    logic [HIT_COUNTER_W-1:0] hits;        // hits received in the open frame, saturating
    logic                     word_valid;  // input register holds a word
    logic                     item_valid;
  } control_t;

  localparam control_t CONTROL_RESET = '{
      state: FRAME_OUTSIDE,
      position: POSITION_START,
      armed: 1'b0,
      hits: '0,
      word_valid: 1'b0,
      item_valid: 1'b0
  };

  control_t              control_r;
  control_t              control_nxt;

  // INPUT REGISTER
  logic     [LINK_W-1:0] word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      word_r <= WORD_IDLE;
    end else if (i_link_valid) begin
      word_r <= i_link_word;
    end
  end

  // WORD CLASS
  word_class_e word_class;

  always_comb begin
    if (word_r == WORD_IDLE) begin
      word_class = CLASS_IDLE;
    end else if (word_r == WORD_SYNC) begin
      word_class = CLASS_SYNC;
    end else if (word_r == WORD_FILL) begin
      word_class = CLASS_FILL;
    end else if (word_r[LINK_W-1]) begin
      word_class = CLASS_HIT;
    end else if (word_r[LINK_W-1-:4] == MARKER_HEADER) begin
      word_class = CLASS_HEADER;
    end else if (word_r[LINK_W-1-:4] == MARKER_TRAILER) begin
      word_class = CLASS_TRAILER;
    end else begin
      word_class = CLASS_UNKNOWN;
    end
  end

  // FRAME DATA
  header_t                          header_r;
  settings_t                        settings_r;
  logic         [       HELD_W-1:0] held_r;  // hit words 0 and 1
  logic         [FRAME_COUNT_W-1:0] trailer_count_r;
  logic         [ ROC_STATUS_W-1:0] trailer_status_r;
  logic                             crc_match_r;
  logic                             crc_sync_r;  // trailer word 2 equals the sync word
  logic                             status_sync_r;  // trailer word 1 equals the sync word
  logic                             input_error_r;
  logic         [             15:0] crc_r;
  logic         [             15:0] crc_seed;
  logic         [             15:0] crc_next;

  // HIT OF THE CURRENT WORD
  fv_pkg::hit_t                     link_hit;
  logic         [        TAG_W-1:0] offset_full;
  raw_hit_t                         raw_hit;

  assign link_hit = {held_r, word_r};
  assign offset_full = link_hit.tag - header_r.tag + TAG_W'(header_r.window_before);

  always_comb begin
    raw_hit.column = link_hit.column;
    raw_hit.row = link_hit.row;
    raw_hit.toa = link_hit.toa;
    raw_hit.tot = link_hit.tot;
    raw_hit.cal = link_hit.cal;
    raw_hit.offset = (offset_full > TAG_W'(OFFSET_MAX)) ? OFFSET_W'(OFFSET_MAX) :
        offset_full[OFFSET_W-1:0];
  end

  // HITS RECEIVED
  // The count stops at 4,096, above every trailer count, so a longer frame never matches its
  // trailer. The end item takes the count saturated at 4,095.
  logic [FRAME_COUNT_W-1:0] hits_received;
  logic                     count_match;  // the trailer counts the hits received

  assign hits_received = control_r.hits[HIT_COUNTER_W-1] ? '1 : control_r.hits[FRAME_COUNT_W-1:0];
  assign count_match   = HIT_COUNTER_W'(trailer_count_r) == control_r.hits;

  // PARSER
  logic      open_frame;  // the word is header word 0 of a new frame
  logic      l1id_follows;  // the word's L1ID may follow the open frame's
  logic      frame_word;  // the word enters the CRC
  logic      take_header_1;
  logic      take_header_2;
  logic      take_hit_0;
  logic      take_hit_1;
  logic      take_trailer_0;
  logic      take_trailer_1;
  logic      take_trailer_2;
  logic      skip_error;  // skipped word inside a frame
  logic      frame_complete;
  logic      frame_cut;
  logic      item_valid;
  raw_item_t item;
  logic      count_frames_in;
  logic      count_input_error;
  logic      count_discarded;
  logic      count_word_error;

  assign frame_complete = crc_match_r && count_match;
  assign l1id_follows = (word_r[L1ID_W-1:0] == L1ID_W'(header_r.l1id + 1'b1)) ||
      (word_r[L1ID_W-1:0] == '0);

  // The status bits 11:10 of the readout chip are always 0, so a sync word in trailer word 1 marks
  // a link reset even where the CRC over the syncs happens to match.
  assign frame_cut = crc_sync_r && (word_class == CLASS_SYNC) && (!crc_match_r || status_sync_r);

  always_comb begin
    logic outside_word;  // the word is taken as a word outside a frame
    logic armed;

    control_nxt            = control_r;
    control_nxt.word_valid = i_run && i_link_valid;
    item_valid             = 1'b0;
    item                   = '0;
    outside_word           = 1'b0;
    armed                  = control_r.armed;
    open_frame             = 1'b0;
    frame_word             = 1'b0;
    take_header_1          = 1'b0;
    take_header_2          = 1'b0;
    take_hit_0             = 1'b0;
    take_hit_1             = 1'b0;
    take_trailer_0         = 1'b0;
    take_trailer_1         = 1'b0;
    take_trailer_2         = 1'b0;
    skip_error             = 1'b0;
    count_frames_in        = 1'b0;
    count_input_error      = 1'b0;
    count_discarded        = 1'b0;
    count_word_error       = 1'b0;

    if (control_r.word_valid) begin
      if (control_r.state == FRAME_OUTSIDE) begin
        outside_word = 1'b1;
      end else begin
        case (control_r.position)
          POSITION_HEADER_1: begin
            take_header_1        = 1'b1;
            frame_word           = 1'b1;
            control_nxt.position = POSITION_HEADER_2;
          end

          POSITION_HEADER_2: begin
            take_header_2                           = 1'b1;
            frame_word                              = 1'b1;
            control_nxt.position                    = POSITION_START;
            item_valid                              = 1'b1;
            item.kind                               = ITEM_START;
            item.payload.start.header               = header_r;
            item.payload.start.header.tag           = word_r[LINK_W-1-:TAG_W];
            item.payload.start.header.window_before = word_r[2*WINDOW_W-1-:WINDOW_W];
            item.payload.start.header.window_after  = word_r[WINDOW_W-1:0];
            item.payload.start.settings             = settings_r;
          end

          POSITION_HIT_1: begin
            take_hit_1           = 1'b1;
            frame_word           = 1'b1;
            control_nxt.position = POSITION_HIT_2;
          end

          POSITION_HIT_2: begin
            frame_word           = 1'b1;
            control_nxt.position = POSITION_START;
            item_valid           = 1'b1;
            item.kind            = ITEM_HIT;
            item.payload.hit.hit = raw_hit;
            if (!control_r.hits[HIT_COUNTER_W-1]) begin
              control_nxt.hits = control_r.hits + 1'b1;
            end
          end

          POSITION_TRAILER_1: begin
            take_trailer_1       = 1'b1;
            frame_word           = 1'b1;
            control_nxt.position = POSITION_TRAILER_2;
          end

          POSITION_TRAILER_2: begin
            take_trailer_2       = 1'b1;
            control_nxt.position = POSITION_DECIDE;
          end

          POSITION_DECIDE: begin
            item_valid = 1'b1;
            if (frame_cut) begin
              item.kind       = ITEM_DISCARD;
              count_discarded = 1'b1;
            end else begin
              item.kind                              = ITEM_END;
              item.payload.finish.finish.roc_status  = trailer_status_r;
              item.payload.finish.finish.hit_count   = hits_received;
              item.payload.finish.finish.input_error = input_error_r || !frame_complete;
              count_input_error                      = input_error_r || !frame_complete;
            end
            outside_word = 1'b1;
            armed        = 1'b1;
          end

          // item start
          default: begin
            case (word_class)
              CLASS_HIT: begin
                take_hit_0           = 1'b1;
                frame_word           = 1'b1;
                control_nxt.position = POSITION_HIT_1;
              end

              CLASS_TRAILER: begin
                take_trailer_0       = 1'b1;
                frame_word           = 1'b1;
                control_nxt.position = POSITION_TRAILER_1;
              end

              CLASS_SYNC: begin
                item_valid           = 1'b1;
                item.kind            = ITEM_DISCARD;
                count_discarded      = 1'b1;
                control_nxt.state    = FRAME_OUTSIDE;
                control_nxt.position = POSITION_START;
                control_nxt.armed    = 1'b1;
              end

              // A header of another L1ID is skipped as an unknown word, because one flipped bit
              // turns hit word 0 into a header word.
              CLASS_HEADER: begin
                if (l1id_follows) begin
                  item_valid                             = 1'b1;
                  item.kind                              = ITEM_END;
                  item.payload.finish.finish.hit_count   = hits_received;
                  item.payload.finish.finish.input_error = 1'b1;
                  count_input_error                      = 1'b1;
                  open_frame                             = 1'b1;
                end else begin
                  skip_error       = 1'b1;
                  count_word_error = 1'b1;
                end
              end

              // skipped without a count
              CLASS_FILL: begin
              end

              default: begin
                skip_error       = 1'b1;
                count_word_error = 1'b1;
              end
            endcase
          end
        endcase
      end

      // word outside a frame
      if (outside_word) begin
        control_nxt.state    = FRAME_OUTSIDE;
        control_nxt.position = POSITION_START;
        case (word_class)
          CLASS_IDLE, CLASS_SYNC: begin
            control_nxt.armed = 1'b1;
          end

          CLASS_HEADER: begin
            open_frame        = armed;
            control_nxt.armed = armed;
          end

          default: begin
            count_word_error  = armed;
            control_nxt.armed = 1'b0;
          end
        endcase
      end

      if (open_frame) begin
        control_nxt.state    = FRAME_INSIDE;
        control_nxt.position = POSITION_HEADER_1;
        control_nxt.hits     = '0;
        frame_word           = 1'b1;
        count_frames_in      = 1'b1;
      end
    end

    control_nxt.item_valid = item_valid;
  end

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
  assign crc_seed = open_frame ? CRC_INIT : crc_r;

  fv_crc16 u_crc (
      .i_word(word_r),
      .i_crc (crc_seed),
      .o_crc (crc_next)
  );

  // DATA REGISTERS
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      header_r         <= '0;
      settings_r       <= '0;
      held_r           <= '0;
      trailer_count_r  <= '0;
      trailer_status_r <= '0;
      crc_match_r      <= 1'b0;
      crc_sync_r       <= 1'b0;
      status_sync_r    <= 1'b0;
      input_error_r    <= 1'b0;
      crc_r            <= CRC_INIT;
    end else begin
      if (frame_word) begin
        crc_r <= crc_next;
      end

      if (open_frame) begin
        header_r.l1id <= word_r[L1ID_W-1:0];
        settings_r    <= i_settings;
        input_error_r <= 1'b0;
      end else if (skip_error) begin
        input_error_r <= 1'b1;
      end

      if (take_header_1) begin
        header_r.bcid         <= word_r[LINK_W-1-:BCID_W];
        header_r.trigger_type <= word_r[2+:TRIGGER_TYPE_W];
        header_r.overflow     <= word_r[1];
      end

      if (take_header_2) begin
        header_r.tag           <= word_r[LINK_W-1-:TAG_W];
        header_r.window_before <= word_r[2*WINDOW_W-1-:WINDOW_W];
        header_r.window_after  <= word_r[WINDOW_W-1:0];
      end

      if (take_hit_0) begin
        held_r[HELD_W-1:LINK_W] <= word_r[HELD_W-LINK_W-1:0];
      end

      if (take_hit_1) begin
        held_r[LINK_W-1:0] <= word_r;
      end

      if (take_trailer_0) begin
        trailer_count_r <= word_r[FRAME_COUNT_W-1:0];
      end

      if (take_trailer_1) begin
        trailer_status_r <= word_r[ROC_STATUS_W-1:0];
        status_sync_r    <= (word_r == WORD_SYNC);
      end

      if (take_trailer_2) begin
        crc_match_r <= (word_r == crc_r);
        crc_sync_r  <= (word_r == WORD_SYNC);
      end
    end
  end

  // OUTPUT REGISTERS
  raw_item_t item_r;
  logic      count_frames_in_r;
  logic      count_input_error_r;
  logic      count_discarded_r;
  logic      count_word_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_r              <= '0;
      count_frames_in_r   <= 1'b0;
      count_input_error_r <= 1'b0;
      count_discarded_r   <= 1'b0;
      count_word_error_r  <= 1'b0;
    end else begin
      if (item_valid) begin
        item_r <= item;
      end
      count_frames_in_r   <= count_frames_in;
      count_input_error_r <= count_input_error;
      count_discarded_r   <= count_discarded;
      count_word_error_r  <= count_word_error;
    end
  end

  assign o_item_valid        = control_r.item_valid;
  assign o_item              = item_r;
  assign o_count_frames_in   = count_frames_in_r;
  assign o_count_input_error = count_input_error_r;
  assign o_count_discarded   = count_discarded_r;
  assign o_count_word_error  = count_word_error_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Independent record of the open event as seen in the items
  logic event_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_open_r <= 1'b0;
    end else if (o_item_valid) begin
      event_open_r <= (o_item.kind == ITEM_START) || (o_item.kind == ITEM_HIT);
    end
  end

  a_start_outside_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && (o_item.kind == ITEM_START)) |-> !event_open_r);

  a_item_inside_event :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && (o_item.kind != ITEM_START)) |-> event_open_r);

  a_hits_apart :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_item_valid && (o_item.kind == ITEM_HIT)) |=>
      !(o_item_valid && (o_item.kind == ITEM_HIT)) [*2]);

  a_position_inside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (control_r.position != POSITION_START) |-> (control_r.state == FRAME_INSIDE));

  a_no_word_while_stopped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_run |=> !control_r.word_valid);

  a_hits_saturate :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      control_r.hits <= HIT_COUNTER_W'(1 << FRAME_COUNT_W));

  a_one_step_of_frame_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(count_input_error && count_discarded));
`endif

endmodule
