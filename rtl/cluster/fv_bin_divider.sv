// Pipelined restoring divider of the bin numerator by the calibration code.
module fv_bin_divider
  import fv_pkg::*;
  import fv_cluster_pkg::*;
#(
    parameter  int BITS_PER_STAGE = 2,
    localparam int STAGES         = BIN_W / BITS_PER_STAGE
) (
    input  logic             i_clk,
    input  logic [CAL_W-1:0] i_code,
    output logic [BIN_W-1:0] o_bin    // STAGES cycles after i_code
);

  localparam int REMAINDER_W = CAL_W;
  localparam int POSITION_W = $clog2(BIN_W);
  localparam logic [BIN_W-1:0] NUMERATOR_LOW = BIN_W'(BIN_NUMERATOR);

  // The quotient bits above BIN_W are zero for every code of CAL_FLOOR or more, so the division
  // starts with the numerator bits above them as its remainder. Smaller codes give a value of no
  // use, and the corrector never takes it.
  localparam logic [REMAINDER_W-1:0] FIRST_REMAINDER = REMAINDER_W'(BIN_NUMERATOR >> BIN_W);

  // PARAMETER CHECKS
  localparam bit STAGES_FIT = (BITS_PER_STAGE inside {1, 2}) && (BIN_W % BITS_PER_STAGE == 0);

  if (!STAGES_FIT) begin : g_stage_error
    $fatal(1, "fv_bin_divider: BITS_PER_STAGE must be 1 or 2 and divide BIN_W");
  end

  if ((BIN_NUMERATOR >> BIN_W) >= CAL_FLOOR) begin : g_floor_error
    $fatal(1, "fv_bin_divider: the quotient of CAL_FLOOR does not fit BIN_W");
  end

  typedef struct packed {
    logic [CAL_W-1:0]       code;
    logic [REMAINDER_W-1:0] remainder;
    logic [BIN_W-1:0]       quotient;
  } partial_t;

  // One quotient bit: shift in the next numerator bit and subtract the code where it fits.
  function automatic partial_t divide_step(input partial_t partial,
                                           input logic [POSITION_W-1:0] position);
    logic     [  REMAINDER_W:0] shifted;
    logic     [REMAINDER_W+1:0] difference;
    partial_t                   result;
    result     = partial;
    shifted    = {partial.remainder, NUMERATOR_LOW[position]};
    difference = {1'b0, shifted} - {2'b00, partial.code};
    if (!difference[REMAINDER_W+1]) begin
      result.remainder          = difference[REMAINDER_W-1:0];
      result.quotient[position] = 1'b1;
    end else begin
      result.remainder = shifted[REMAINDER_W-1:0];
    end
    return result;
  endfunction

  partial_t stage_in [STAGES];
  partial_t stage_nxt[STAGES];
  partial_t stage_r  [STAGES];

  // STAGES
  for (genvar s = 0; s < STAGES; s++) begin : g_stage
    if (s == 0) begin : g_first
      assign stage_in[s] = '{code: i_code, remainder: FIRST_REMAINDER, quotient: '0};
    end else begin : g_next
      assign stage_in[s] = stage_r[s-1];
    end

    always_comb begin
      partial_t partial;
      partial = stage_in[s];
      for (int b = 0; b < BITS_PER_STAGE; b++) begin
        partial = divide_step(partial, POSITION_W'(BIN_W - 1 - s * BITS_PER_STAGE - b));
      end
      stage_nxt[s] = partial;
    end

    always_ff @(posedge i_clk) begin
      stage_r[s] <= stage_nxt[s];
    end
  end

  assign o_bin = stage_r[STAGES-1].quotient;

endmodule
