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

  logic [CHECKS-1:0] syndrome;
  logic              parity_error;
  logic              syndrome_valid;
  logic [DATA_W-1:0] flip;

  // SYNDROME
  // The decoder forms its own overall parity over the received word, so the encoder's is unread.
  // verilator lint_off UNUSEDSIGNAL
  logic [CODE_W-1:0] expected;
  // verilator lint_on UNUSEDSIGNAL

  fv_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encode (
      .i_data(i_data),
      .o_code(expected)
  );

  assign syndrome = expected[CHECKS-1:0] ^ i_code[CHECKS-1:0];

  assign parity_error = (^i_data) ^ (^i_code);

  // Every syndrome names a position when the word fills the check range.
  if (POSITIONS < (1 << CHECKS) - 1) begin : g_partial_range
    assign syndrome_valid = (syndrome <= CHECKS'(POSITIONS));
  end else begin : g_full_range
    assign syndrome_valid = 1'b1;
  end

  // CORRECTION
  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    localparam logic [CHECKS-1:0] POSITION = CHECKS'(fv_pkg::secded_data_position(i));
    assign flip[i] = parity_error && (syndrome == POSITION);
  end

  assign o_data = i_data ^ flip;

  // A syndrome past the last position with odd parity is three or more flips.
  assign o_corrected = parity_error && syndrome_valid;
  assign o_uncorrectable = (!parity_error && (syndrome != '0)) || (parity_error && !syndrome_valid);

endmodule
