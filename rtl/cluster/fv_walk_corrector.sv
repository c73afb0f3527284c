// Time-walk corrector: bin width, times in ps and the walk polynomial of every hit.
module fv_walk_corrector
  import fv_pkg::*;
  import fv_cluster_pkg::*;
(
    input  logic                              i_clk,
    // voted reset, read by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                              i_rst_n,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [ TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                              i_item_valid,
    input  raw_item_t                         i_item,
    // the event settings come with ITEM_START
    /* verilator lint_off UNUSEDSIGNAL */
    input  cluster_config_t                   i_config,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                              o_coef_read,
    output logic            [COEF_ADDR_W-1:0] o_coef_address,
    input  logic            [COEF_DATA_W-1:0] i_coef_data,
    input  logic                              i_coef_error,
    output logic                              o_item_valid,
    output item_t                             o_item,
    output logic                              o_mismatch
);

  // PIPELINE STAGES
  // Stage n holds what an item entered n cycles ago.
  localparam int DIVIDER_BITS = 2;
  localparam int DIVIDER_LATENCY = BIN_W / DIVIDER_BITS;
  localparam int STAGE_ENTRY = 1;
  localparam int STAGE_BIN = STAGE_ENTRY + DIVIDER_LATENCY;  // quotient
  localparam int STAGE_SCALED = STAGE_BIN + 1;  // toa * B, tot * B
  localparam int STAGE_TIMES = STAGE_SCALED + 1;  // a, u and the coefficient word
  localparam int STAGE_SQUARE = STAGE_TIMES + 1;  // c2 * u
  localparam int STAGE_INNER = STAGE_SQUARE + 1;  // c1 + (c2 * u >> 16)
  localparam int STAGE_LINEAR = STAGE_INNER + 1;  // inner * u
  localparam int LATENCY = STAGE_LINEAR + 1;  // corrected item
  localparam int STAGE_READ = STAGE_TIMES - COEF_READ_LATENCY;

  // ARITHMETIC WIDTHS
  // Every intermediate holds its full range, so nothing wraps before the final saturation.
  localparam int TOA_PRODUCT_W = TOA_W + BIN_W;
  localparam int TOT_PRODUCT_W = TOT_W + BIN_W;
  localparam int SQUARE_W = COEF_W + PS_W;  // |c2 * u| < 2^31
  localparam int INNER_W = COEF_W + 1;
  localparam int LINEAR_W = INNER_W + PS_W;
  localparam int WALK_W = LINEAR_W - C1_SHIFT + 1;  // w, and also a - w
  localparam int ARRIVAL_W = TOA_PRODUCT_W - BIN_SHIFT;
  localparam int LENGTH_W = TOT_PRODUCT_W - (BIN_SHIFT - 1);  // tot * 2 * B >> 8

  if (STAGE_READ < STAGE_ENTRY) begin : g_read_stage_error
    $fatal(1, "fv_walk_corrector: the coefficient read would precede the entry stage");
  end

  typedef struct packed {
    logic       valid;
    item_kind_e kind;
    logic       correct;  // correction enabled for the item's event
  } stage_t;

  typedef struct packed {
    logic                         correct;  // from the last ITEM_START
    stage_t [LATENCY:STAGE_ENTRY] stage;
  } control_t;

  localparam control_t CONTROL_RESET = '{correct: MODE_RESET[MODE_CORRECT], stage: '0};

  control_t control_r;
  control_t control_nxt;

  // CONTROL PIPELINE
  always_comb begin
    control_nxt = control_r;
    if (i_item_valid && (i_item.kind == ITEM_START)) begin
      control_nxt.correct = i_item.payload.start.settings.correct;
    end

    control_nxt.stage[STAGE_ENTRY] = '{valid: 1'b0, kind: ITEM_START, correct: 1'b0};
    if (i_item_valid) begin
      control_nxt.stage[STAGE_ENTRY] = '{
          valid: 1'b1,
          kind: i_item.kind,
          correct: control_r.correct
      };
    end

    for (int s = STAGE_ENTRY + 1; s <= LATENCY; s++) begin
      control_nxt.stage[s] = control_r.stage[s-1];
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

  // ITEM DELAY LINE
  raw_payload_t payload_r[STAGE_ENTRY:STAGE_LINEAR];

  always_ff @(posedge i_clk) begin
    payload_r[STAGE_ENTRY] <= i_item.payload;
    for (int s = STAGE_ENTRY + 1; s <= STAGE_LINEAR; s++) begin
      payload_r[s] <= payload_r[s-1];
    end
  end

  // CALIBRATION RANGE
  // The configuration unit never sets CAL_MIN below CAL_FLOOR, and the floor is applied here as
  // well so that no code the divider cannot serve is ever taken as in range.
  logic [CAL_W-1:0] entry_cal;
  logic [CAL_W-1:0] cal_min;
  logic             in_range;
  logic             in_range_r   [STAGE_ENTRY:STAGE_LINEAR];
  logic [BIN_W-1:0] bin_default_r[   STAGE_ENTRY:STAGE_BIN];

  assign entry_cal = i_item.payload.hit.hit.cal;
  assign cal_min   = (i_config.cal_min < CAL_W'(CAL_FLOOR)) ? CAL_W'(CAL_FLOOR) : i_config.cal_min;
  assign in_range  = (entry_cal >= cal_min) && (entry_cal <= i_config.cal_max);

  always_ff @(posedge i_clk) begin
    in_range_r[STAGE_ENTRY]    <= in_range;
    bin_default_r[STAGE_ENTRY] <= i_config.bin_default;
    for (int s = STAGE_ENTRY + 1; s <= STAGE_LINEAR; s++) begin
      in_range_r[s] <= in_range_r[s-1];
    end
    for (int s = STAGE_ENTRY + 1; s <= STAGE_BIN; s++) begin
      bin_default_r[s] <= bin_default_r[s-1];
    end
  end

  // BIN WIDTH
  logic [BIN_W-1:0] quotient;

  fv_bin_divider #(
      .BITS_PER_STAGE(DIVIDER_BITS)
  ) u_divider (
      .i_clk (i_clk),
      .i_code(payload_r[STAGE_ENTRY].hit.hit.cal),
      .o_bin (quotient)
  );

  // SCALING PRODUCTS
  logic [        TOA_W-1:0] bin_toa;
  logic [        TOT_W-1:0] bin_tot;
  logic [        BIN_W-1:0] bin;
  // the bits below the shifts are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TOA_PRODUCT_W-1:0] toa_product_r;
  logic [TOT_PRODUCT_W-1:0] tot_product_r;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bin_toa = payload_r[STAGE_BIN].hit.hit.toa;
  assign bin_tot = payload_r[STAGE_BIN].hit.hit.tot;
  assign bin = in_range_r[STAGE_BIN] ? quotient : bin_default_r[STAGE_BIN];

  always_ff @(posedge i_clk) begin
    toa_product_r <= TOA_PRODUCT_W'(bin_toa) * TOA_PRODUCT_W'(bin);
    tot_product_r <= TOT_PRODUCT_W'(bin_tot) * TOT_PRODUCT_W'(bin);
  end

  // TIMES IN PS
  logic [ARRIVAL_W-1:0] arrival;
  logic [ LENGTH_W-1:0] length;
  logic [     PS_W-1:0] arrival_ps;
  logic [     PS_W-1:0] length_ps;
  logic [     PS_W-1:0] arrival_r  [STAGE_TIMES:STAGE_LINEAR];
  logic [     PS_W-1:0] length_r   [ STAGE_TIMES:STAGE_INNER];

  assign arrival = toa_product_r[TOA_PRODUCT_W-1:BIN_SHIFT];
  assign length = tot_product_r[TOT_PRODUCT_W-1:BIN_SHIFT-1];
  assign arrival_ps = (arrival > ARRIVAL_W'({PS_W{1'b1}})) ? '1 : arrival[PS_W-1:0];
  assign length_ps = (length > LENGTH_W'({PS_W{1'b1}})) ? '1 : length[PS_W-1:0];

  always_ff @(posedge i_clk) begin
    arrival_r[STAGE_TIMES] <= arrival_ps;
    length_r[STAGE_TIMES]  <= length_ps;
    for (int s = STAGE_TIMES + 1; s <= STAGE_LINEAR; s++) begin
      arrival_r[s] <= arrival_r[s-1];
    end
    for (int s = STAGE_TIMES + 1; s <= STAGE_INNER; s++) begin
      length_r[s] <= length_r[s-1];
    end
  end

  // COEFFICIENT READ
  // The read leaves from a register so that the word arrives with a and u.
  stage_t read_stage;

  assign read_stage = control_r.stage[STAGE_READ];
  assign o_coef_read = read_stage.valid && (read_stage.kind == ITEM_HIT) && read_stage.correct;
  assign o_coef_address = {payload_r[STAGE_READ].hit.hit.column, payload_r[STAGE_READ].hit.hit.row};

  // SQUARE TERM
  stage_t                     times_stage;
  logic                       word_arrives;
  logic signed [  COEF_W-1:0] c2;
  logic signed [SQUARE_W-1:0] square_r;
  logic signed [  COEF_W-1:0] c1_r;
  logic signed [  COEF_W-1:0] c0_r         [STAGE_SQUARE:STAGE_LINEAR];
  logic                       coef_error_r [STAGE_SQUARE:STAGE_LINEAR];

  assign times_stage = control_r.stage[STAGE_TIMES];
  assign word_arrives = times_stage.valid && (times_stage.kind == ITEM_HIT) && times_stage.correct;
  assign c2 = i_coef_data[3*COEF_W-1:2*COEF_W];

  always_ff @(posedge i_clk) begin
    square_r                   <= SQUARE_W'(c2) * SQUARE_W'($signed({1'b0, length_r[STAGE_TIMES]}));
    c1_r                       <= i_coef_data[2*COEF_W-1:COEF_W];
    c0_r[STAGE_SQUARE]         <= i_coef_data[COEF_W-1:0];
    coef_error_r[STAGE_SQUARE] <= word_arrives && i_coef_error;
    for (int s = STAGE_SQUARE + 1; s <= STAGE_LINEAR; s++) begin
      c0_r[s]         <= c0_r[s-1];
      coef_error_r[s] <= coef_error_r[s-1];
    end
  end

  // LINEAR TERM
  logic signed [ INNER_W-1:0] inner_r;
  logic signed [LINEAR_W-1:0] linear_r;

  always_ff @(posedge i_clk) begin
    inner_r  <= INNER_W'(c1_r) + INNER_W'(square_r >>> C2_SHIFT);
    linear_r <= LINEAR_W'(inner_r) * LINEAR_W'($signed({1'b0, length_r[STAGE_INNER]}));
  end

  // CORRECTED TIME
  item_kind_e               linear_kind;
  logic                     linear_correct;
  // toa and cal are spent by now
  /* verilator lint_off UNUSEDSIGNAL */
  raw_hit_t                 linear_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     use_walk;
  logic signed [WALK_W-1:0] walk;
  logic signed [WALK_W-1:0] difference;
  logic signed [TIME_W-1:0] time_ps;
  hit_item_t                hit_out;
  payload_t                 payload_out;
  payload_t                 payload_out_r;

  assign linear_kind = control_r.stage[STAGE_LINEAR].kind;
  assign linear_correct = control_r.stage[STAGE_LINEAR].correct;
  assign linear_hit = payload_r[STAGE_LINEAR].hit.hit;
  assign use_walk = linear_correct && !coef_error_r[STAGE_LINEAR];

  always_comb begin
    walk = '0;
    if (use_walk) begin
      walk = WALK_W'(c0_r[STAGE_LINEAR]) + WALK_W'(linear_r >>> C1_SHIFT);
    end
    difference = WALK_W'($signed({1'b0, arrival_r[STAGE_LINEAR]})) - walk;

    // saturate to the time range
    time_ps = difference[TIME_W-1:0];
    if (difference[WALK_W-1:TIME_W-1] != {(WALK_W - TIME_W + 1) {difference[WALK_W-1]}}) begin
      time_ps = difference[WALK_W-1] ? {1'b1, {(TIME_W - 1) {1'b0}}} : {1'b0, {(TIME_W - 1) {1'b1}}};
    end
  end

  always_comb begin
    hit_out                        = '0;
    hit_out.hit.column             = linear_hit.column;
    hit_out.hit.row                = linear_hit.row;
    hit_out.hit.offset             = linear_hit.offset;
    hit_out.hit.time_ps            = time_ps;
    hit_out.hit.tot                = linear_hit.tot;
    hit_out.hit.flags.cal_fallback = !in_range_r[STAGE_LINEAR];
    hit_out.hit.flags.coef_error   = coef_error_r[STAGE_LINEAR];

    // start and end payloads have the same layout on both sides
    payload_out                    = payload_t'(payload_r[STAGE_LINEAR]);
    if (linear_kind == ITEM_HIT) begin
      payload_out.hit = hit_out;
    end
  end

  always_ff @(posedge i_clk) begin
    payload_out_r <= payload_out;
  end

  // OUTPUT
  assign o_item_valid = control_r.stage[LATENCY].valid;
  assign o_item = '{kind: control_r.stage[LATENCY].kind, payload: payload_out_r};

  // ASSERTIONS
`ifndef SYNTHESIS
  logic hit_in;
  logic [LATENCY-1:0] sent_r;  // items in the pipeline, independent of the control copies
  item_kind_e sent_kind_r[LATENCY];
  logic [STAGE_READ-1:0] read_due_r;

  assign hit_in = i_item_valid && (i_item.kind == ITEM_HIT);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r     <= '0;
      read_due_r <= '0;
    end else begin
      sent_r     <= {sent_r[LATENCY-2:0], i_item_valid};
      read_due_r <= {read_due_r[STAGE_READ-2:0], hit_in && control_r.correct};
    end
    sent_kind_r[0] <= i_item.kind;
    for (int s = 1; s < LATENCY; s++) begin
      sent_kind_r[s] <= sent_kind_r[s-1];
    end
  end

  a_hits_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) hit_in |=> !hit_in [* 2]);

  a_item_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(i_item_valid));

  a_fixed_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_item_valid == sent_r[LATENCY-1]);

  a_kind_kept :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_item_valid |-> (o_item.kind == sent_kind_r[LATENCY-1]));

  a_read_for_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coef_read == read_due_r[STAGE_READ-1]);

  a_word_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) word_arrives |-> !$isunknown(
      {i_coef_data, i_coef_error}
  ));
`endif

endmodule
