// Ring read data check, window filter and event word encoding of one quadrant engine.
module fv_hit_filter
  import fv_pkg::*;
(
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_data_valid,
    input  hit_codeword_t             i_data,
    input  logic          [TAG_W-1:0] i_window_low,     // T - before
    input  logic          [TAG_W-1:0] i_window_span,    // before + after
    input  logic                      i_marker_valid,
    input  end_marker_t               i_marker,
    output logic                      o_resolved,       // one read's word leaves the check stage
    output logic                      o_kept,
    output logic                      o_corrected,
    output logic                      o_uncorrectable,
    output logic                      o_event_valid,
    output event_word_t               o_event_word
);

  // READ DATA REGISTER
  logic          data_valid_r;
  hit_codeword_t data_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      data_valid_r <= 1'b0;
    end else begin
      data_valid_r <= i_data_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    data_r <= i_data;
  end

  // CHECK AND FILTER
  hit_t hit;
  logic corrected;
  logic uncorrectable;
  logic in_window;

  fv_secded_dec #(
      .DATA_W(HIT_W)
  ) u_decode (
      .i_data         (data_r.hit),
      .i_code         (data_r.code),
      .o_data         (hit),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  assign in_window = (hit.tag - i_window_low) <= i_window_span;

  assign o_resolved = data_valid_r;
  assign o_kept = data_valid_r && !uncorrectable && in_window;
  assign o_corrected = data_valid_r && corrected;
  assign o_uncorrectable = data_valid_r && uncorrectable;

  // EVENT WORD
  event_data_t                    event_data;
  logic        [EVENT_CODE_W-1:0] event_code;
  logic                           event_valid_r;
  event_word_t                    event_word_r;

  always_comb begin
    if (i_marker_valid) begin
      event_data = '{marker: 1'b1, payload: i_marker};
    end else begin
      event_data = '{marker: 1'b0, payload: hit};
    end
  end

  fv_secded_enc #(
      .DATA_W(EVENT_DATA_W)
  ) u_encode (
      .i_data(event_data),
      .o_code(event_code)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      event_valid_r <= 1'b0;
    end else begin
      event_valid_r <= o_kept || i_marker_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    event_word_r <= '{data: event_data, code: event_code};
  end

  assign o_event_valid = event_valid_r;
  assign o_event_word  = event_word_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_marker_not_with_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_marker_valid |-> !data_valid_r);

  a_read_data_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_data_valid));
`endif

endmodule
