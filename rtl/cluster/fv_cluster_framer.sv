// Output framer of the cluster engine: three words per item, record count, status and CRC.
module fv_cluster_framer
  import fv_pkg::*;
  import fv_cluster_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic      [TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                       i_run,
    input  logic                       i_item_valid,
    input  out_item_t                  i_item,
    output logic                       o_item_ready,
    output logic      [    LINK_W-1:0] o_word,
    output logic                       o_valid,
    input  logic                       i_ready,
    output logic                       o_count_frames_out,
    output logic                       o_mismatch
);

  typedef enum logic [1:0] {
    POSITION_0 = 2'd0,
    POSITION_1 = 2'd1,
    POSITION_2 = 2'd2
  } position_e;

  typedef struct packed {
    logic                     held;       // item register holds an item
    position_e                position;   // next word of the held item
    logic                     in_frame;   // a header was loaded and its trailer not yet
    logic [FRAME_COUNT_W-1:0] records;    // records of the open frame, saturating
    logic                     out_valid;  // output register holds a word
    logic                     out_last;   // the word is trailer word 2
  } control_t;

  localparam control_t CONTROL_RESET = '{
      held: 1'b0,
      position: POSITION_0,
      in_frame: 1'b0,
      records: '0,
      out_valid: 1'b0,
      out_last: 1'b0
  };

  control_t               control_r;
  control_t               control_nxt;
  out_item_t              item_r;
  logic                   quality_r;
  logic      [      15:0] crc_r;
  logic      [      15:0] crc_seed;
  logic      [      15:0] crc_next;
  logic      [LINK_W-1:0] word_r;

  // HANDSHAKES
  logic                   taken;
  logic                   free;  // the output register can take a word
  logic                   load;
  logic                   item_done;
  logic                   take_item;

  assign taken = o_valid && i_ready;
  assign free = i_run && (!control_r.out_valid || i_ready);
  assign load = free && control_r.held;
  assign item_done = load && (control_r.position == POSITION_2);
  assign o_item_ready = i_run && (!control_r.held || item_done);
  assign take_item = o_item_ready && i_item_valid;

  // WORDS OF THE HELD ITEM
  header_t              header;
  logic    [LINK_W-1:0] status;
  logic    [LINK_W-1:0] word;
  logic                 header_first;
  logic                 record_first;
  logic                 trailer_last;

  assign header = item_r.payload.header.header;

  always_comb begin
    status                = item_r.payload.trailer.status;
    status[FLAG_FALLBACK] = status[FLAG_FALLBACK] || quality_r;
  end

  always_comb begin
    word = '0;
    case (item_r.kind)
      OUT_HEADER: begin
        case (control_r.position)
          POSITION_0: word = {MARKER_HEADER, header.l1id};
          POSITION_1: word = {header.bcid, header.trigger_type, header.overflow, 1'b0};
          default:    word = {header.tag, header.window_before, header.window_after};
        endcase
      end

      OUT_RECORD: begin
        case (control_r.position)
          POSITION_0: word = item_r.payload[2*LINK_W+:LINK_W];
          POSITION_1: word = item_r.payload[LINK_W+:LINK_W];
          default:    word = item_r.payload[0+:LINK_W];
        endcase
      end

      default: begin
        case (control_r.position)
          POSITION_0: word = {MARKER_TRAILER, control_r.records};
          POSITION_1: word = status;
          default:    word = crc_r;
        endcase
      end
    endcase
  end

  assign header_first = (item_r.kind == OUT_HEADER) && (control_r.position == POSITION_0);
  assign record_first = (item_r.kind == OUT_RECORD) && (control_r.position == POSITION_0);
  // An unused kind code is sent as a trailer, so a frame still ends.
  assign trailer_last = !(item_r.kind inside {OUT_HEADER, OUT_RECORD})
      && (control_r.position == POSITION_2);

  // SEQUENCER
  always_comb begin
    control_nxt = control_r;

    if (load) begin
      control_nxt.out_valid = 1'b1;
      control_nxt.out_last  = trailer_last;
      case (control_r.position)
        POSITION_0: control_nxt.position = POSITION_1;
        POSITION_1: control_nxt.position = POSITION_2;
        default:    control_nxt.position = POSITION_0;
      endcase
      if (header_first) begin
        control_nxt.in_frame = 1'b1;
        control_nxt.records  = '0;
      end
      if (record_first && (control_r.records != '1)) begin
        control_nxt.records = control_r.records + 1'b1;
      end
      if (trailer_last) begin
        control_nxt.in_frame = 1'b0;
      end
    end else if (free) begin
      control_nxt.out_valid = 1'b0;
      control_nxt.out_last  = 1'b0;
    end

    if (item_done) begin
      control_nxt.held = 1'b0;
    end
    if (take_item) begin
      control_nxt.held = 1'b1;
    end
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
  assign crc_seed = header_first ? CRC_INIT : crc_r;

  fv_crc16 u_crc (
      .i_word(word),
      .i_crc (crc_seed),
      .o_crc (crc_next)
  );

  // DATA REGISTERS
  logic count_frames_out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      item_r             <= '0;
      quality_r          <= 1'b0;
      crc_r              <= CRC_INIT;
      word_r             <= '0;
      count_frames_out_r <= 1'b0;
    end else begin
      if (take_item) begin
        item_r <= i_item;
      end

      if (load) begin
        word_r <= word;
        if (!trailer_last) begin
          crc_r <= crc_next;
        end
        if (header_first) begin
          quality_r <= 1'b0;
        end else if (record_first) begin
          quality_r <= quality_r || item_r.payload.record.quality;
        end
      end

      count_frames_out_r <= taken && control_r.out_last;
    end
  end

  assign o_word             = word_r;
  assign o_valid            = i_run && control_r.out_valid;
  assign o_count_frames_out = count_frames_out_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Independent record of the output stream: words owed by the items taken, the word position in
  // the stream and the frame state seen from the words themselves.
  localparam int OWED_W = 3;

  logic [OWED_W-1:0] owed_r;
  logic [       1:0] stream_position_r;
  logic              stream_in_frame_r;
  logic              stream_trailer_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      owed_r            <= '0;
      stream_position_r <= '0;
      stream_in_frame_r <= 1'b0;
      stream_trailer_r  <= 1'b0;
    end else begin
      owed_r <= owed_r + (take_item ? OWED_W'(3) : '0) - (taken ? OWED_W'(1) : '0);
      if (taken) begin
        stream_position_r <= (stream_position_r == 2'd2) ? 2'd0 : stream_position_r + 1'b1;
        if (stream_position_r == 2'd0) begin
          stream_trailer_r <= (o_word[LINK_W-1-:4] == MARKER_TRAILER);
          if (o_word[LINK_W-1-:4] == MARKER_HEADER) begin
            stream_in_frame_r <= 1'b1;
          end
        end
        if ((stream_position_r == 2'd2) && stream_trailer_r) begin
          stream_in_frame_r <= 1'b0;
        end
      end
    end
  end

  a_valid_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (o_valid && !i_ready) |=> o_valid);

  a_word_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !i_run)
      (o_valid && !i_ready) |=> $stable(
      o_word
  ));

  a_three_words_per_item :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) owed_r <= OWED_W'(4));

  a_items_sent_whole :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!control_r.held && !control_r.out_valid) |-> (owed_r == '0));

  a_header_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (taken && (stream_position_r == 2'd0) && !stream_in_frame_r) |->
      (o_word[LINK_W-1-:4] == MARKER_HEADER));

  a_header_outside_frame :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (taken && (stream_position_r == 2'd0) && stream_in_frame_r) |->
      (o_word[LINK_W-1-:4] != MARKER_HEADER));

  a_trailer_last :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (taken && control_r.out_last) == (taken && (stream_position_r == 2'd2) && stream_trailer_r));

  a_frame_state_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (!control_r.held && !control_r.out_valid) |-> (stream_in_frame_r == control_r.in_frame));

  a_item_position_start :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      take_item |-> (control_nxt.position == POSITION_0));

  a_position_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      control_r.position inside {POSITION_0, POSITION_1, POSITION_2});
`endif

endmodule
