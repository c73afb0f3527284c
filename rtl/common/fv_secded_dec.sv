// Extended Hamming decoder: corrects one bit, detects two.
module fv_secded_dec #(
    parameter  int DATA_W = 47,
    localparam int CODE_W = fv_pkg::secded_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    input  logic [CODE_W-1:0] i_code,
    output logic [DATA_W-1:0] o_data,
    output logic              o_corrected,
    output logic              o_uncorrectable
);

  localparam int CHECKS = CODE_W - 1;
  localparam int POSITIONS = DATA_W + CHECKS;

  // Position of data bit `index` in the Hamming word, skipping the powers of two.
  function automatic int data_position(input int index);
    int position;
    int placed;
    position = 0;
    placed   = -1;
    while (placed < index) begin
      position++;
      if ((position & (position - 1)) != 0) begin
        placed++;
      end
    end
    return position;
  endfunction

  // Data bits covered by check `check`.
  function automatic logic [DATA_W-1:0] check_mask(input int check);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int i = 0; i < DATA_W; i++) begin
      mask[i] = ((data_position(i) >> check) & 1) != 0;
    end
    return mask;
  endfunction

  logic [CHECKS-1:0] syndrome;
  logic              parity_error;
  logic              syndrome_valid;
  logic [DATA_W-1:0] flip;

  // SYNDROME
  for (genvar j = 0; j < CHECKS; j++) begin : g_syndrome
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign syndrome[j] = (^(i_data & MASK)) ^ i_code[j];
  end

  assign parity_error = (^i_data) ^ (^i_code);

  // Every syndrome names a position when the word fills the check range.
  if (POSITIONS < (1 << CHECKS) - 1) begin : g_partial_range
    assign syndrome_valid = (syndrome <= CHECKS'(POSITIONS));
  end else begin : g_full_range
    assign syndrome_valid = 1'b1;
  end

  // CORRECTION
  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    localparam logic [CHECKS-1:0] POSITION = CHECKS'(data_position(i));
    assign flip[i] = parity_error && (syndrome == POSITION);
  end

  assign o_data = i_data ^ flip;

  // A syndrome past the last position with odd parity is three or more flips.
  assign o_corrected = parity_error && syndrome_valid;
  assign o_uncorrectable = (!parity_error && (syndrome != '0)) || (parity_error && !syndrome_valid);

endmodule
