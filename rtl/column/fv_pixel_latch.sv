// One pixel: mask, one-hit latch and lost-hit counter.
module fv_pixel_latch (
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  logic                                   i_sample,
    input  logic                                   i_mask,
    input  logic                                   i_fe_hit,
    input  logic [              fv_pkg::TDC_W-1:0] i_fe_tdc,
    input  logic                                   i_late_check,
    input  logic [            fv_pkg::STAMP_W-1:0] i_late_age,
    input  logic                                   i_read,
    input  logic                                   i_lost_clear,
    output logic                                   o_request,
    output logic [              fv_pkg::TDC_W-1:0] o_tdc,
    output logic [            fv_pkg::STAMP_W-1:0] o_age,
    output logic                                   o_late,
    output logic                                   o_lost,
    output logic [fv_column_pkg::LOST_COUNT_W-1:0] o_lost_count
);

  import fv_pkg::*;
  import fv_column_pkg::*;

  logic                    valid_r;
  logic                    valid_nxt;
  logic [       TDC_W-1:0] tdc_r;
  logic [     STAMP_W-1:0] age_r;  // age in the current or next strobe cycle
  logic [LOST_COUNT_W-1:0] lost_count_r;
  logic [LOST_COUNT_W-1:0] lost_count_nxt;
  logic                    late;
  logic                    free;
  logic                    capture;

  // LATCH
  // A held hit at or past the late age is discarded. Comparing ages rather than one tag also
  // catches the crossings passed over when the late bound is lowered. The latch counts the age
  // itself, stepping it at the end of each strobe cycle, so that the check does not wait for the
  // new tag.
  assign late    = i_late_check && valid_r && (age_r >= i_late_age);
  assign free    = !valid_r || i_read || late;
  assign capture = i_sample && i_fe_hit && !i_mask;
  assign o_lost  = capture && !free;

  // A latch read or found late in the strobe cycle takes that cycle's hit.
  always_comb begin
    valid_nxt = valid_r;
    if (i_read || late) begin
      valid_nxt = 1'b0;
    end
    if (capture) begin
      valid_nxt = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (capture && free) begin
      tdc_r <= i_fe_tdc;
      age_r <= STAMP_W'(1);
    end else if (i_late_check) begin
      age_r <= age_r + STAMP_W'(1);
    end
  end

  assign o_request = valid_r && !late;
  assign o_tdc     = tdc_r;
  assign o_age     = age_r;
  assign o_late    = late;

  // LOST-HIT COUNTER
  // A clear in the cycle of a loss wins, as for every statistics counter.
  always_comb begin
    lost_count_nxt = lost_count_r;
    if (i_lost_clear) begin
      lost_count_nxt = '0;
    end else if (o_lost && (lost_count_r != '1)) begin
      lost_count_nxt = lost_count_r + LOST_COUNT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lost_count_r <= '0;
    end else begin
      lost_count_r <= lost_count_nxt;
    end
  end

  assign o_lost_count = lost_count_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_held_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |-> o_request);

  a_late_age_above_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_late_check |-> (i_late_age > STAMP_W'(READOUT_DELAY)));

  a_held_age_not_wrapped :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) valid_r |-> (age_r != '0));

  a_sample_only_with_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_sample |-> i_late_check);
`endif

endmodule
