// One column of pixels with its rotating token, bus register and per-crossing tallies.
module fv_column (
    input logic i_clk,
    input logic i_rst_n,
    input logic [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input logic i_sample,
    input logic [fv_pkg::STAMP_W-1:0] i_stamp,
    input logic i_late_check,
    input logic [fv_pkg::STAMP_W-1:0] i_late_age,
    input logic [fv_pkg::ROWS-1:0] i_mask,
    input logic [fv_pkg::ROWS-1:0] i_fe_hit,
    input logic [fv_pkg::ROWS-1:0][fv_pkg::TDC_W-1:0] i_fe_tdc,
    input logic i_lost_clear,
    output logic o_valid,
    output fv_pkg::column_hit_t o_hit,
    input logic i_ready,
    output logic o_late,
    output logic [fv_column_pkg::COLUMN_COUNT_W-1:0] o_flag_count,
    output logic [fv_column_pkg::COLUMN_COUNT_W-1:0] o_late_count,
    output logic [fv_column_pkg::COLUMN_COUNT_W-1:0] o_lost_count_step,
    output logic [fv_pkg::ROWS-1:0][fv_column_pkg::LOST_COUNT_W-1:0] o_lost_count,
    output logic o_mismatch
);

  import fv_pkg::*;
  import fv_column_pkg::*;

  localparam int CONTROL_W = ROW_W + 1;

  logic [          ROWS-1:0]              request;
  logic [          ROWS-1:0]              pixel_late;
  logic [          ROWS-1:0][  TDC_W-1:0] pixel_tdc;
  logic [          ROWS-1:0][STAMP_W-1:0] pixel_age;
  logic [          ROWS-1:0]              flags;

  logic [          ROWS-1:0]              ahead;
  logic [        2*ROWS-1:0]              first_request;
  logic [          ROWS-1:0]              grant;
  logic [         ROW_W-1:0]              grant_row;
  logic [       STAMP_W-1:0]              grant_age;
  logic                                   read;

  logic [         ROW_W-1:0]              token_r;
  logic [         ROW_W-1:0]              token_nxt;
  logic                                   bus_valid_r;
  logic                                   bus_valid_nxt;
  logic [         ROW_W-1:0]              bus_row_r;
  logic [         TDC_W-1:0]              bus_tdc_r;
  logic [         TDC_W-1:0]              grant_tdc;
  logic [       STAMP_W-1:0]              bus_age_r;
  logic [       STAMP_W-1:0]              bus_age_nxt;
  logic                                   bus_late;
  logic                                   bus_free;
  logic                                   transfer;

  logic                                   late_r;
  logic [COLUMN_COUNT_W-1:0]              flag_count_r;
  logic [COLUMN_COUNT_W-1:0]              late_count_r;
  logic [COLUMN_COUNT_W-1:0]              lost_count_r;
  logic                                   lost_read_r;

  // Only the assertions read the lost flags, because the tally is formed from the requests.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [          ROWS-1:0]              pixel_lost;
  /* verilator lint_on UNUSEDSIGNAL */

  // Isolates the lowest set bit. The OR of the lower bits is built in doubling spans, because
  // synthesis turns the usual x & -x into a carry chain as long as the vector.
  function automatic logic [2*ROWS-1:0] lowest_set(input logic [2*ROWS-1:0] bits);
    logic [2*ROWS-1:0] below;
    below = bits << 1;
    for (int span = 1; span < 2 * ROWS; span = span * 2) begin
      below = below | (below << span);
    end
    return bits & ~below;
  endfunction

  // PIXELS
  for (genvar row = 0; row < ROWS; row++) begin : g_pixel
    fv_pixel_latch u_latch (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_sample    (i_sample),
        .i_mask      (i_mask[row]),
        .i_fe_hit    (i_fe_hit[row]),
        .i_fe_tdc    (i_fe_tdc[row]),
        .i_late_check(i_late_check),
        .i_late_age  (i_late_age),
        .i_read      (grant[row]),
        .i_lost_clear(i_lost_clear),
        .o_request   (request[row]),
        .o_tdc       (pixel_tdc[row]),
        .o_age       (pixel_age[row]),
        .o_late      (pixel_late[row]),
        .o_lost      (pixel_lost[row]),
        .o_lost_count(o_lost_count[row])
    );
  end

  // BUS REGISTER STATE
  // A bus hit that turns late in a strobe cycle is withdrawn before the FIFO can take it. The bus
  // keeps the age rather than the stamp, and the stamp is formed from the current tag at the
  // output, where it stays the same while the hit waits. Outside the strobe cycle the age runs one
  // ahead.
  assign bus_late    = i_late_check && bus_valid_r && (bus_age_r >= i_late_age);
  assign o_valid     = bus_valid_r && !bus_late;
  assign o_hit.row   = bus_row_r;
  assign o_hit.tdc   = bus_tdc_r;
  assign o_hit.stamp = i_stamp - bus_age_r + STAMP_W'(!i_late_check);
  assign transfer    = o_valid && i_ready;
  assign bus_free    = !bus_valid_r || transfer || bus_late;

  // TOKEN ARBITER
  // Rows at or after the token go first, so the row after the last one served starts the search.
  // One search runs over the requests ahead of the token followed by all requests, which needs
  // no wide select on the late-arriving requests.
  always_comb begin
    ahead = '0;
    for (int row = 0; row < ROWS; row++) begin
      ahead[row] = (ROW_W'(row) >= token_r);
    end
  end

  assign first_request = lowest_set({request, request & ahead});
  assign read          = bus_free && (request != '0);
  assign grant         = bus_free ? (first_request[ROWS-1:0] | first_request[2*ROWS-1:ROWS]) : '0;

  always_comb begin
    grant_row = '0;
    for (int row = 0; row < ROWS; row++) begin
      if (grant[row]) begin
        grant_row = grant_row | ROW_W'(row);
      end
    end
  end

  assign token_nxt = read ? grant_row + ROW_W'(1) : token_r;

  // BUS REGISTER
  always_comb begin
    grant_tdc = '0;
    grant_age = '0;
    for (int row = 0; row < ROWS; row++) begin
      if (grant[row]) begin
        grant_tdc = grant_tdc | pixel_tdc[row];
        grant_age = grant_age | pixel_age[row];
      end
    end
  end

  assign bus_valid_nxt = read || (bus_valid_r && !transfer && !bus_late);

  // The age steps on at the end of a strobe cycle, as in the latches.
  always_comb begin
    bus_age_nxt = read ? grant_age : bus_age_r;
    if (i_late_check) begin
      bus_age_nxt = bus_age_nxt + STAMP_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read) begin
      bus_row_r <= grant_row;
      bus_tdc_r <= grant_tdc;
    end
  end

  always_ff @(posedge i_clk) begin
    bus_age_r <= bus_age_nxt;
  end

  fv_tmr_reg #(
      .WIDTH(CONTROL_W)
  ) u_control (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       ({token_nxt, bus_valid_nxt}),
      .o_q       ({token_r, bus_valid_r}),
      .o_mismatch(o_mismatch)
  );

  // TALLIES
  assign flags = i_sample ? (i_fe_hit & ~i_mask) : '0;

  // A new hit is lost on every requesting row but the one read, so the count of flagged requests
  // is taken without waiting for the grant, and the read row is taken off after the register.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      late_r       <= 1'b0;
      flag_count_r <= '0;
      late_count_r <= '0;
      lost_count_r <= '0;
      lost_read_r  <= 1'b0;
    end else begin
      late_r       <= (pixel_late != '0) || bus_late;
      flag_count_r <= COLUMN_COUNT_W'($countones(flags));
      late_count_r <= COLUMN_COUNT_W'($countones({pixel_late, bus_late}));
      lost_count_r <= COLUMN_COUNT_W'($countones(flags & request));
      lost_read_r  <= (flags & grant) != '0;
    end
  end

  assign o_late            = late_r;
  assign o_flag_count      = flag_count_r;
  assign o_late_count      = late_count_r;
  assign o_lost_count_step = lost_count_r - COLUMN_COUNT_W'(lost_read_r);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [ROWS-1:0][ROW_W:0] reads_waited_r;

  // reads of the column while each row waits
  always_ff @(posedge i_clk) begin
    for (int row = 0; row < ROWS; row++) begin
      if (!i_rst_n) begin
        reads_waited_r[row] <= '0;
      end else if (!request[row] || grant[row]) begin
        reads_waited_r[row] <= '0;
      end else if (read) begin
        reads_waited_r[row] <= reads_waited_r[row] + (ROW_W + 1)'(1);
      end
    end
  end

  for (genvar row = 0; row < ROWS; row++) begin : g_wait_check
    a_token_wait_bound :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(reads_waited_r[row]) < ROWS);
  end

  a_grant_onehot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant));

  a_grant_requesting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (grant & ~request) == '0);

  a_bus_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (bus_valid_r && $stable(
      o_hit
  )));

  a_bus_withdrawn_only_late :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_valid && !i_ready) |=> (o_valid || bus_late));

  a_lost_tally_matches :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (flags & request & ~grant) == pixel_lost);

  a_lost_read_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lost_read_r |-> (lost_count_r != '0));

  a_late_pulse_after_check :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_late |-> $past(i_late_check));
`endif

endmodule
