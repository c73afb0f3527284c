// Top level of the Fairview-ROC readout.
module fv_roc_top
  import fv_pkg::*;
(
  input  logic                              i_clk,
  input  logic                              i_rst_n,
  input  logic                              i_bc_strobe,
  input  logic [PIXELS-1:0]                 i_fe_hit,
  input  logic [PIXELS-1:0][   TOA_W-1:0]   i_fe_toa,
  input  logic [PIXELS-1:0][   TOT_W-1:0]   i_fe_tot,
  input  logic [PIXELS-1:0][   CAL_W-1:0]   i_fe_cal,
  output logic [PIXELS-1:0]                 o_inject,
  input  logic [COMMAND_W-1:0]              i_command,
  input  logic [         2:0]               i_i2c_address,
  input  logic                              i_scl,
  input  logic                              i_sda,
  output logic                              o_sda_oe,
  output logic [LINK_W-1:0]                 o_link_word,
  output logic                              o_link_valid,
  output logic                              o_busy
);

  // RESET
  logic                                                rst_n;
  logic         [TMR_COPIES-1:0]                       rst_tmr_n;
  logic         [TMR_COPIES-1:0]                       release_tmr_n;

  // SHARED STATE
  timebase_t                                           timebase;
  config_t                                             cfg;
  count_steps_t                                        steps_timing;
  count_steps_t                                        steps_column;
  count_steps_t [ QUADRANTS-1:0]                       steps_collector;
  count_steps_t [ QUADRANTS-1:0]                       steps_ring;
  count_steps_t                                        steps_matcher;
  count_steps_t                                        steps_builder;
  count_sums_t                                         steps_all;

  // TRIGGERS
  logic                                                accepted;
  logic         [     TAG_W-1:0]                       accepted_tag;
  logic         [ LATENCY_W-1:0]                       sampled_latency;
  logic                                                guard_valid;
  logic         [     TAG_W-1:0]                       guard_tag;
  logic                                                trigger_valid;
  trigger_t                                            trigger;
  logic                                                ec0;
  logic                                                link_reset;

  // COLUMN BUS
  logic         [   COLUMNS-1:0]                       column_valid;
  column_hit_t  [   COLUMNS-1:0]                       column_hit;
  logic         [   COLUMNS-1:0]                       column_ready;
  logic         [   COLUMNS-1:0]                       column_late;
  logic                                                hit_count_valid;
  logic         [HIT_COUNT_W-1:0]                      hit_count;
  logic         [     TAG_W-1:0]                       hit_count_tag;
  logic                                                lost_clear;
  logic         [    PIXELS-1:0][7:0]                  lost_count;

  // PER QUADRANT
  logic         [ QUADRANTS-1:0]                       write_valid;
  hit_codeword_t [QUADRANTS-1:0]                       write_codeword;
  logic         [ QUADRANTS-1:0][RING_PTR_W-1:0]       write_pointer;
  logic         [ QUADRANTS-1:0][RING_PTR_W-1:0]       retire_pointer;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       retire_crossing;
  logic         [ QUADRANTS-1:0]                       late_valid;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       late_tag;
  logic         [ QUADRANTS-1:0]                       retire_request;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       retire_tag;
  logic         [ QUADRANTS-1:0]                       retire_done;
  index_response_t [QUADRANTS-1:0]                     retire_response;
  logic         [ QUADRANTS-1:0]                       lookup_request;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       lookup_tag;
  logic         [ QUADRANTS-1:0]                       lookup_done;
  index_response_t [QUADRANTS-1:0]                     lookup_response;
  logic         [ QUADRANTS-1:0]                       hold_valid;
  logic         [ QUADRANTS-1:0][     TAG_W-1:0]       hold_tag;
  logic         [ QUADRANTS-1:0]                       read_valid;
  logic         [ QUADRANTS-1:0][RING_ADDR_W-1:0]      read_address;
  logic         [ QUADRANTS-1:0]                       read_ready;
  logic         [ QUADRANTS-1:0]                       read_data_valid;
  hit_codeword_t [QUADRANTS-1:0]                       read_data;
  loss_range_t  [ QUADRANTS-1:0][LOSS_RANGES-1:0]      drop_ranges;
  logic         [ QUADRANTS-1:0]                       ring_low;

  // EVENT PATH
  logic         [ QUADRANTS-1:0]                       event_valid;
  event_word_t  [ QUADRANTS-1:0]                       event_word;
  logic         [ QUADRANTS-1:0]                       event_pop;
  trigger_head_t                                       head;
  logic                                                head_pop;
  logic                                                busy;

  fv_reset_sync u_reset_sync (
    .i_clk      (i_clk),
    .i_rst_n    (i_rst_n),
    .o_rst_n    (rst_n),
    .o_rst_tmr_n    (rst_tmr_n),
    .o_release_tmr_n(release_tmr_n)
  );

  // FAST COMMANDS AND TIME BASE
  fv_timing u_timing (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_rst_tmr_n      (rst_tmr_n),
    .i_release_tmr_n  (release_tmr_n),
    .i_bc_strobe      (i_bc_strobe),
    .i_command        (i_command),
    .i_config         (cfg),
    .i_hit_count_valid(hit_count_valid),
    .i_hit_count      (hit_count),
    .i_hit_count_tag  (hit_count_tag),
    .o_timebase       (timebase),
    .o_trigger_valid  (trigger_valid),
    .o_trigger        (trigger),
    .o_accepted       (accepted),
    .o_accepted_tag   (accepted_tag),
    .o_latency        (sampled_latency),
    .o_ec0            (ec0),
    .o_link_reset     (link_reset),
    .o_inject         (o_inject),
    .o_count_steps    (steps_timing)
  );

  // COLUMN READOUT
  fv_column_readout u_column_readout (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_rst_tmr_n      (rst_tmr_n),
    .i_release_tmr_n  (release_tmr_n),
    .i_timebase       (timebase),
    .i_config         (cfg),
    .i_fe_hit         (i_fe_hit),
    .i_fe_toa         (i_fe_toa),
    .i_fe_tot         (i_fe_tot),
    .i_fe_cal         (i_fe_cal),
    .o_column_valid   (column_valid),
    .o_column_hit     (column_hit),
    .i_column_ready   (column_ready),
    .o_column_late    (column_late),
    .o_hit_count_valid(hit_count_valid),
    .o_hit_count      (hit_count),
    .o_hit_count_tag  (hit_count_tag),
    .i_lost_clear     (lost_clear),
    .o_lost_count     (lost_count),
    .o_count_steps    (steps_column)
  );

  // QUADRANTS
  for (genvar quadrant = 0; quadrant < QUADRANTS; quadrant++) begin : g_quadrant
    localparam int FIRST = quadrant * COLUMNS_PER_QUADRANT;

    fv_quadrant_collector #(
      .QUADRANT(quadrant)
    ) u_collector (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_release_tmr_n  (release_tmr_n),
      .i_timebase       (timebase),
      .i_config         (cfg),
      .i_column_valid   (column_valid[FIRST+:COLUMNS_PER_QUADRANT]),
      .i_column_hit     (column_hit[FIRST+:COLUMNS_PER_QUADRANT]),
      .o_column_ready   (column_ready[FIRST+:COLUMNS_PER_QUADRANT]),
      .i_column_late    (column_late[FIRST+:COLUMNS_PER_QUADRANT]),
      .o_write_valid    (write_valid[quadrant]),
      .o_write_codeword (write_codeword[quadrant]),
      .i_write_pointer  (write_pointer[quadrant]),
      .o_late_valid     (late_valid[quadrant]),
      .o_late_tag       (late_tag[quadrant]),
      .i_retire_request (retire_request[quadrant]),
      .i_retire_tag     (retire_tag[quadrant]),
      .o_retire_done    (retire_done[quadrant]),
      .o_retire_response(retire_response[quadrant]),
      .i_lookup_request (lookup_request[quadrant]),
      .i_lookup_tag     (lookup_tag[quadrant]),
      .o_lookup_done    (lookup_done[quadrant]),
      .o_lookup_response(lookup_response[quadrant]),
      .o_count_steps    (steps_collector[quadrant])
    );

    fv_ring_manager #(
      .QUADRANT(quadrant)
    ) u_ring (
      .i_clk            (i_clk),
      .i_rst_n          (rst_n),
      .i_rst_tmr_n      (rst_tmr_n),
      .i_release_tmr_n  (release_tmr_n),
      .i_timebase       (timebase),
      .i_config         (cfg),
      .i_latency        (sampled_latency),
      .i_write_valid    (write_valid[quadrant]),
      .i_write_codeword (write_codeword[quadrant]),
      .o_write_pointer  (write_pointer[quadrant]),
      .o_retire_pointer (retire_pointer[quadrant]),
      .o_retire_crossing(retire_crossing[quadrant]),
      .o_retire_request (retire_request[quadrant]),
      .o_retire_tag     (retire_tag[quadrant]),
      .i_retire_done    (retire_done[quadrant]),
      .i_retire_response(retire_response[quadrant]),
      .i_hold_valid     (hold_valid[quadrant]),
      .i_hold_tag       (hold_tag[quadrant]),
      .i_guard_valid    (guard_valid),
      .i_guard_tag      (guard_tag),
      .i_read_valid     (read_valid[quadrant]),
      .i_read_address   (read_address[quadrant]),
      .o_read_ready     (read_ready[quadrant]),
      .o_read_data_valid(read_data_valid[quadrant]),
      .o_read_data      (read_data[quadrant]),
      .o_drop_ranges    (drop_ranges[quadrant]),
      .o_ring_low       (ring_low[quadrant]),
      .o_count_steps    (steps_ring[quadrant])
    );
  end

  // TRIGGER MATCHER
  fv_trigger_matcher u_matcher (
    .i_clk            (i_clk),
    .i_rst_n          (rst_n),
    .i_rst_tmr_n      (rst_tmr_n),
    .i_release_tmr_n  (release_tmr_n),
    .i_timebase       (timebase),
    .i_config         (cfg),
    .i_accepted       (accepted),
    .i_accepted_tag   (accepted_tag),
    .i_trigger_valid  (trigger_valid),
    .i_trigger        (trigger),
    .i_ec0            (ec0),
    .o_lookup_request (lookup_request),
    .o_lookup_tag     (lookup_tag),
    .i_lookup_done    (lookup_done),
    .i_lookup_response(lookup_response),
    .i_write_pointer  (write_pointer),
    .i_retire_pointer (retire_pointer),
    .i_retire_crossing(retire_crossing),
    .o_read_valid     (read_valid),
    .o_read_address   (read_address),
    .i_read_ready     (read_ready),
    .i_read_data_valid(read_data_valid),
    .i_read_data      (read_data),
    .i_drop_ranges    (drop_ranges),
    .i_late_valid     (late_valid),
    .i_late_tag       (late_tag),
    .i_ring_low       (ring_low),
    .o_hold_valid     (hold_valid),
    .o_hold_tag       (hold_tag),
    .o_guard_valid    (guard_valid),
    .o_guard_tag      (guard_tag),
    .o_event_valid    (event_valid),
    .o_event_word     (event_word),
    .i_event_pop      (event_pop),
    .o_head           (head),
    .i_head_pop       (head_pop),
    .o_busy           (busy),
    .o_count_steps    (steps_matcher)
  );

  // EVENT BUILDER AND FRAMER
  fv_event_builder u_builder (
    .i_clk           (i_clk),
    .i_rst_n         (rst_n),
    .i_rst_tmr_n     (rst_tmr_n),
    .i_release_tmr_n (release_tmr_n),
    .i_config        (cfg),
    .i_event_valid   (event_valid),
    .i_event_word    (event_word),
    .o_event_pop     (event_pop),
    .i_head          (head),
    .o_head_pop      (head_pop),
    .i_link_reset    (link_reset),
    .o_link_word     (o_link_word),
    .o_link_valid    (o_link_valid),
    .o_count_steps   (steps_builder)
  );

  // COUNTER STEPS
  count_steps_t [COUNT_SOURCES-1:0] step_sources;

  always_comb begin
    step_sources[0] = steps_timing;
    step_sources[1] = steps_column;
    step_sources[2] = steps_matcher;
    step_sources[3] = steps_builder;
    for (int quadrant = 0; quadrant < QUADRANTS; quadrant++) begin
      step_sources[4+quadrant] = steps_collector[quadrant];
      step_sources[4+QUADRANTS+quadrant] = steps_ring[quadrant];
    end
  end

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      steps_all[counter] = '0;
      for (int source = 0; source < COUNT_SOURCES; source++) begin
        steps_all[counter] = steps_all[counter] + COUNT_SUM_W'(step_sources[source][counter]);
      end
    end
  end

  // CONFIGURATION AND STATUS
  fv_config u_config (
    .i_clk        (i_clk),
    .i_rst_n      (rst_n),
    .i_rst_tmr_n  (rst_tmr_n),
    .i_timebase   (timebase),
    .i_i2c_address(i_i2c_address),
    .i_scl        (i_scl),
    .i_sda        (i_sda),
    .o_sda_oe     (o_sda_oe),
    .i_count_steps(steps_all),
    .i_lost_count (lost_count),
    .o_lost_clear (lost_clear),
    .i_busy       (busy),
    .o_config     (cfg)
  );

  assign o_busy = busy;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Link frames are followed on the words themselves, because the rate in force may change only
  // between frames. The rate of a slot is LINK_RATE while the link is between frames and the rate
  // of the frame otherwise, and the next slot comes one period of that rate later.
  typedef enum logic [2:0] {
    LINK_BETWEEN,
    LINK_HEADER,
    LINK_BODY,
    LINK_HIT,
    LINK_TRAILER
  } link_part_e;

  link_part_e              link_part_r;
  link_part_e              link_part_nxt;
  logic       [       1:0] words_left_r;  // words still to come in a header, hit or trailer
  logic       [       1:0] words_left_nxt;
  logic       [RATE_W-1:0] frame_rate_r;
  logic       [RATE_W-1:0] frame_rate;
  logic       [RATE_W-1:0] slot_rate;
  logic       [RATE_W-1:0] slot_rate_r;
  logic       [       2:0] word_gap_r;  // cycles since the last word, saturating
  logic       [       2:0] expected_gap_r;
  logic                    word_seen_r;
  logic                    reset_edge_r;  // the last edge sampled the internal reset

  function automatic logic [2:0] slot_period(input logic [RATE_W-1:0] rate);
    case (rate)
      RATE_320: return 3'd4;
      RATE_640: return 3'd2;
      default:  return 3'd1;
    endcase
  endfunction

  always_comb begin
    link_part_nxt  = link_part_r;
    words_left_nxt = words_left_r;
    if (o_link_valid) begin
      case (link_part_r)
        LINK_BETWEEN: begin
          if (o_link_word[15:12] == MARKER_HEADER) begin
            link_part_nxt  = LINK_HEADER;
            words_left_nxt = 2'd2;
          end
        end
        LINK_BODY: begin
          if (o_link_word[15]) begin
            link_part_nxt  = LINK_HIT;
            words_left_nxt = 2'd2;
          end else if (o_link_word[15:12] == MARKER_TRAILER) begin
            link_part_nxt  = LINK_TRAILER;
            words_left_nxt = 2'd2;
          end
        end
        default: begin
          words_left_nxt = words_left_r - 2'd1;
          if (words_left_r == 2'd1) begin
            link_part_nxt = (link_part_r == LINK_TRAILER) ? LINK_BETWEEN : LINK_BODY;
          end
        end
      endcase
    end
  end

  // A word shown now left in the slot before, which set the rate of the frame it belongs to.
  assign frame_rate = o_link_valid ? slot_rate_r : frame_rate_r;
  assign slot_rate  = (link_part_nxt == LINK_BETWEEN) ? cfg.rate : frame_rate;

  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      link_part_r    <= LINK_BETWEEN;
      words_left_r   <= '0;
      frame_rate_r   <= RATE_1280;
      slot_rate_r    <= RATE_1280;
      word_gap_r     <= '0;
      expected_gap_r <= '0;
      word_seen_r    <= 1'b0;
    end else begin
      link_part_r  <= link_reset ? LINK_BETWEEN : link_part_nxt;
      words_left_r <= words_left_nxt;
      frame_rate_r <= frame_rate;
      slot_rate_r  <= slot_rate;
      if (o_link_valid) begin
        word_gap_r     <= 3'd1;
        expected_gap_r <= slot_period(slot_rate_r);
        word_seen_r    <= 1'b1;
      end else if (word_gap_r != '1) begin
        word_gap_r <= word_gap_r + 3'd1;
      end
    end
  end

  a_link_slot_pacing :
  assert property (@(posedge i_clk) disable iff (!rst_n)
      word_seen_r |-> (o_link_valid == (word_gap_r == expected_gap_r)));

  always_ff @(posedge i_clk) begin
    reset_edge_r <= !rst_n;
  end

  // After a reset of one cycle the idle word of the reset edge is seen out of reset, outside a slot.
  a_link_word_in_slot :
  assert property (@(posedge i_clk) disable iff (!rst_n) $changed(
      o_link_word
  ) |-> o_link_valid || (reset_edge_r && (o_link_word == WORD_IDLE)));

  // Busy is registered in the trigger FIFO, and the ring's low flag is registered before it.
  logic                 triggers_high;
  logic [QUADRANTS-1:0] ring_short;
  logic                 ring_any_short;

  assign triggers_high = int'(u_matcher.u_fifo.occupancy) >= BUSY_OCCUPANCY;

  for (genvar quadrant = 0; quadrant < QUADRANTS; quadrant++) begin : g_ring_space
    assign ring_short[quadrant] = (RING_PTR_W'(RING_DEPTH) -
        (write_pointer[quadrant] - retire_pointer[quadrant])) < cfg.ring_busy_free;
  end

  assign ring_any_short = ring_short != '0;

  a_busy_on_triggers :
  assert property (@(posedge i_clk) disable iff (!rst_n) triggers_high |=> o_busy);

  a_busy_on_ring_space :
  assert property (@(posedge i_clk) disable iff (!rst_n) ring_any_short |-> ##2 o_busy);

  a_busy_with_reason :
  assert property (@(posedge i_clk) disable iff (!rst_n) o_busy |-> $past(
      triggers_high
  ) || $past(
      ring_any_short, 2
  ));

  // Outputs take their reset values at the first edge of the internal reset.
  a_outputs_quiet_in_reset :
  assert property (@(posedge i_clk) !rst_n |=> (!o_link_valid && (o_link_word == WORD_IDLE) &&
      (o_inject == '0) && !o_busy && !o_sda_oe));
`endif

endmodule
