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
  // Stage n holds what an item entered n cycles ago. Every product is split over the two halves of
  // its unsigned operand, and the halves are added in the next stage.
  localparam int DIVIDER_BITS = 2;
  localparam int DIVIDER_LATENCY = BIN_W / DIVIDER_BITS;
  localparam int STAGE_ENTRY = 1;
  localparam int STAGE_BIN = STAGE_ENTRY + DIVIDER_LATENCY;  // quotient
  localparam int STAGE_SCALED = STAGE_BIN + 1;  // toa * B, tot * B in halves
  localparam int STAGE_TIMES = STAGE_SCALED + 1;  // a, u and the coefficient word
  localparam int STAGE_SQUARE = STAGE_TIMES + 1;  // c2 * u in halves
  localparam int STAGE_INNER = STAGE_SQUARE + 1;  // c1 + (c2 * u >> 16)
  localparam int STAGE_LINEAR = STAGE_INNER + 1;  // inner * u in halves
  localparam int STAGE_WALK = STAGE_LINEAR + 1;  // w
  localparam int LATENCY = STAGE_WALK + 1;  // corrected item
  localparam int STAGE_READ = STAGE_TIMES - 1 - COEF_READ_LATENCY;  // word registered at STAGE_TIMES

  // ARITHMETIC WIDTHS
  // Every intermediate holds its full range, so nothing wraps before the final saturation.
  localparam int BIN_HALF_W = BIN_W / 2;
  localparam int PS_HALF_W = PS_W / 2;
  localparam int TOA_PART_W = TOA_W + BIN_HALF_W;
  localparam int TOT_PART_W = TOT_W + BIN_HALF_W;
  localparam int TOA_PRODUCT_W = TOA_W + BIN_W;
  localparam int TOT_PRODUCT_W = TOT_W + BIN_W;
  localparam int SQUARE_PART_W = COEF_W + PS_HALF_W;  // signed by unsigned half
  localparam int INNER_SUM_W = COEF_W + C2_SHIFT + 1;  // c1 * 2^16 + c2 * u
  localparam int INNER_W = INNER_SUM_W - C2_SHIFT;
  localparam int LINEAR_PART_W = INNER_W + PS_HALF_W;
  localparam int LINEAR_W = INNER_W + PS_W;
  localparam int WALK_SUM_W = LINEAR_W + 1;  // c0 * 2^12 + inner * u
  localparam int WALK_W = WALK_SUM_W - C1_SHIFT;  // w, and also a - w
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
  raw_payload_t payload_r[STAGE_ENTRY:STAGE_WALK];

  always_ff @(posedge i_clk) begin
    payload_r[STAGE_ENTRY] <= i_item.payload;
    for (int s = STAGE_ENTRY + 1; s <= STAGE_WALK; s++) begin
      payload_r[s] <= payload_r[s-1];
    end
  end

  // CALIBRATION RANGE
  // The configuration unit never sets CAL_MIN below CAL_FLOOR, and the floor is applied here as
  // well so that no code the divider cannot serve is ever taken as in range.
  logic [CAL_W-1:0] entry_cal;
  logic [CAL_W-1:0] cal_min;
  logic             in_range;
  logic             in_range_r   [STAGE_ENTRY:STAGE_WALK];
  logic [BIN_W-1:0] bin_default_r[ STAGE_ENTRY:STAGE_BIN];

  assign entry_cal = i_item.payload.hit.hit.cal;
  assign cal_min   = (i_config.cal_min < CAL_W'(CAL_FLOOR)) ? CAL_W'(CAL_FLOOR) : i_config.cal_min;
  assign in_range  = (entry_cal >= cal_min) && (entry_cal <= i_config.cal_max);

  always_ff @(posedge i_clk) begin
    in_range_r[STAGE_ENTRY]    <= in_range;
    bin_default_r[STAGE_ENTRY] <= i_config.bin_default;
    for (int s = STAGE_ENTRY + 1; s <= STAGE_WALK; s++) begin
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
  logic [     TOA_W-1:0] bin_toa;
  logic [     TOT_W-1:0] bin_tot;
  logic [     BIN_W-1:0] bin;
  logic [BIN_HALF_W-1:0] bin_low;
  logic [BIN_HALF_W-1:0] bin_high;
  logic [TOA_PART_W-1:0] toa_low_r;
  logic [TOA_PART_W-1:0] toa_high_r;
  logic [TOT_PART_W-1:0] tot_low_r;
  logic [TOT_PART_W-1:0] tot_high_r;

  assign bin_toa = payload_r[STAGE_BIN].hit.hit.toa;
  assign bin_tot = payload_r[STAGE_BIN].hit.hit.tot;
  assign bin = in_range_r[STAGE_BIN] ? quotient : bin_default_r[STAGE_BIN];
  assign bin_low = bin[BIN_HALF_W-1:0];
  assign bin_high = bin[BIN_W-1:BIN_HALF_W];

  always_ff @(posedge i_clk) begin
    toa_low_r  <= TOA_PART_W'(bin_toa) * TOA_PART_W'(bin_low);
    toa_high_r <= TOA_PART_W'(bin_toa) * TOA_PART_W'(bin_high);
    tot_low_r  <= TOT_PART_W'(bin_tot) * TOT_PART_W'(bin_low);
    tot_high_r <= TOT_PART_W'(bin_tot) * TOT_PART_W'(bin_high);
  end

  // TIMES IN PS
  // the bits below the shifts are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [TOA_PRODUCT_W-1:0] toa_product;
  logic [TOT_PRODUCT_W-1:0] tot_product;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [    ARRIVAL_W-1:0] arrival;
  logic [     LENGTH_W-1:0] length;
  logic [         PS_W-1:0] arrival_ps;
  logic [         PS_W-1:0] length_ps;
  logic [         PS_W-1:0] arrival_r   [ STAGE_TIMES:STAGE_WALK];
  logic [         PS_W-1:0] length_r    [STAGE_TIMES:STAGE_INNER];

  assign toa_product = TOA_PRODUCT_W'(toa_low_r) + (TOA_PRODUCT_W'(toa_high_r) << BIN_HALF_W);
  assign tot_product = TOT_PRODUCT_W'(tot_low_r) + (TOT_PRODUCT_W'(tot_high_r) << BIN_HALF_W);
  assign arrival = toa_product[TOA_PRODUCT_W-1:BIN_SHIFT];
  assign length = tot_product[TOT_PRODUCT_W-1:BIN_SHIFT-1];
  assign arrival_ps = (arrival > ARRIVAL_W'({PS_W{1'b1}})) ? '1 : arrival[PS_W-1:0];
  assign length_ps = (length > LENGTH_W'({PS_W{1'b1}})) ? '1 : length[PS_W-1:0];

  always_ff @(posedge i_clk) begin
    arrival_r[STAGE_TIMES] <= arrival_ps;
    length_r[STAGE_TIMES]  <= length_ps;
    for (int s = STAGE_TIMES + 1; s <= STAGE_WALK; s++) begin
      arrival_r[s] <= arrival_r[s-1];
    end
    for (int s = STAGE_TIMES + 1; s <= STAGE_INNER; s++) begin
      length_r[s] <= length_r[s-1];
    end
  end

  // COEFFICIENT READ
  // The read leaves from a register, and the word is registered as it arrives, with a and u.
  stage_t read_stage;

  assign read_stage = control_r.stage[STAGE_READ];
  assign o_coef_read = read_stage.valid && (read_stage.kind == ITEM_HIT) && read_stage.correct;
  assign o_coef_address = {payload_r[STAGE_READ].hit.hit.column, payload_r[STAGE_READ].hit.hit.row};

  // COEFFICIENT WORD
  stage_t                   word_stage;
  logic                     word_arrives;
  logic signed [COEF_W-1:0] c2_r;
  logic signed [COEF_W-1:0] c1_r         [STAGE_TIMES:STAGE_SQUARE];
  logic signed [COEF_W-1:0] c0_r         [STAGE_TIMES:STAGE_LINEAR];
  logic                     coef_error_r [  STAGE_TIMES:STAGE_WALK];

  assign word_stage   = control_r.stage[STAGE_TIMES-1];
  assign word_arrives = word_stage.valid && (word_stage.kind == ITEM_HIT) && word_stage.correct;

  always_ff @(posedge i_clk) begin
    c2_r                      <= i_coef_data[3*COEF_W-1:2*COEF_W];
    c1_r[STAGE_TIMES]         <= i_coef_data[2*COEF_W-1:COEF_W];
    c0_r[STAGE_TIMES]         <= i_coef_data[COEF_W-1:0];
    coef_error_r[STAGE_TIMES] <= word_arrives && i_coef_error;
    c1_r[STAGE_SQUARE]        <= c1_r[STAGE_TIMES];
    for (int s = STAGE_TIMES + 1; s <= STAGE_LINEAR; s++) begin
      c0_r[s] <= c0_r[s-1];
    end
    for (int s = STAGE_TIMES + 1; s <= STAGE_WALK; s++) begin
      coef_error_r[s] <= coef_error_r[s-1];
    end
  end

  // SQUARE TERM
  logic        [    PS_HALF_W-1:0] square_u_low;
  logic        [    PS_HALF_W-1:0] square_u_high;
  logic signed [SQUARE_PART_W-1:0] square_low_r;
  logic signed [SQUARE_PART_W-1:0] square_high_r;

  assign square_u_low  = length_r[STAGE_TIMES][PS_HALF_W-1:0];
  assign square_u_high = length_r[STAGE_TIMES][PS_W-1:PS_HALF_W];

  always_ff @(posedge i_clk) begin
    square_low_r  <= SQUARE_PART_W'(c2_r) * SQUARE_PART_W'($signed({1'b0, square_u_low}));
    square_high_r <= SQUARE_PART_W'(c2_r) * SQUARE_PART_W'($signed({1'b0, square_u_high}));
  end

  // INNER TERM
  // c1 goes in above the shift, so that one carry chain gives c1 + floor(c2 * u / 2^16).
  logic signed [INNER_SUM_W-1:0] inner_sum;
  logic signed [    INNER_W-1:0] inner_r;

  assign inner_sum = (INNER_SUM_W'(c1_r[STAGE_SQUARE]) <<< C2_SHIFT) +
      INNER_SUM_W'(square_low_r) + (INNER_SUM_W'(square_high_r) <<< PS_HALF_W);

  always_ff @(posedge i_clk) begin
    inner_r <= INNER_W'(inner_sum >>> C2_SHIFT);
  end

  // LINEAR TERM
  logic        [    PS_HALF_W-1:0] linear_u_low;
  logic        [    PS_HALF_W-1:0] linear_u_high;
  logic signed [LINEAR_PART_W-1:0] linear_low_r;
  logic signed [LINEAR_PART_W-1:0] linear_high_r;

  assign linear_u_low  = length_r[STAGE_INNER][PS_HALF_W-1:0];
  assign linear_u_high = length_r[STAGE_INNER][PS_W-1:PS_HALF_W];

  always_ff @(posedge i_clk) begin
    linear_low_r  <= LINEAR_PART_W'(inner_r) * LINEAR_PART_W'($signed({1'b0, linear_u_low}));
    linear_high_r <= LINEAR_PART_W'(inner_r) * LINEAR_PART_W'($signed({1'b0, linear_u_high}));
  end

  // WALK
  // c0 goes in above the shift in the same way.
  logic                         use_walk;
  logic signed [WALK_SUM_W-1:0] walk_sum;
  logic signed [    WALK_W-1:0] walk;
  logic signed [    WALK_W-1:0] walk_r;

  assign use_walk = control_r.stage[STAGE_LINEAR].correct && !coef_error_r[STAGE_LINEAR];
  assign walk_sum = (WALK_SUM_W'(c0_r[STAGE_LINEAR]) <<< C1_SHIFT) +
      WALK_SUM_W'(linear_low_r) + (WALK_SUM_W'(linear_high_r) <<< PS_HALF_W);
  assign walk = use_walk ? WALK_W'(walk_sum >>> C1_SHIFT) : '0;

  always_ff @(posedge i_clk) begin
    walk_r <= walk;
  end

  // CORRECTED TIME
  item_kind_e               walk_kind;
  // toa and cal are spent by now
  /* verilator lint_off UNUSEDSIGNAL */
  raw_hit_t                 walk_hit;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [WALK_W-1:0] difference;
  logic signed [TIME_W-1:0] time_ps;
  hit_item_t                hit_out;
  payload_t                 payload_out;
  payload_t                 payload_out_r;

  assign walk_kind = control_r.stage[STAGE_WALK].kind;
  assign walk_hit  = payload_r[STAGE_WALK].hit.hit;

  always_comb begin
    difference = WALK_W'($signed({1'b0, arrival_r[STAGE_WALK]})) - walk_r;

    // saturate to the time range
    time_ps = difference[TIME_W-1:0];
    if (difference[WALK_W-1:TIME_W-1] != {(WALK_W - TIME_W + 1) {difference[WALK_W-1]}}) begin
      time_ps = difference[WALK_W-1] ? {1'b1, {(TIME_W - 1) {1'b0}}} : {1'b0, {(TIME_W - 1) {1'b1}}};
    end
  end

  always_comb begin
    hit_out                        = '0;
    hit_out.hit.column             = walk_hit.column;
    hit_out.hit.row                = walk_hit.row;
    hit_out.hit.offset             = walk_hit.offset;
    hit_out.hit.time_ps            = time_ps;
    hit_out.hit.tot                = walk_hit.tot;
    hit_out.hit.flags.cal_fallback = !in_range_r[STAGE_WALK];
    hit_out.hit.flags.coef_error   = coef_error_r[STAGE_WALK];

    // start and end payloads have the same layout on both sides
    payload_out                    = payload_t'(payload_r[STAGE_WALK]);
    if (walk_kind == ITEM_HIT) begin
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
