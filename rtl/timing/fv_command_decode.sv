// Nearest-codeword decoder of the 8-bit fast-command word.
module fv_command_decode
  import fv_pkg::*;
(
    input  logic     [COMMAND_W-1:0] i_word,
    output command_e                 o_command,
    output logic                     o_valid,     // within one bit of a codeword
    output logic                     o_corrected  // exactly one bit from a codeword
);

  // DISTANCES
  logic [COMMAND_CODES-1:0] exact;
  logic [COMMAND_CODES-1:0] near;

  always_comb begin
    for (int k = 0; k < COMMAND_CODES; k++) begin
      logic [COMMAND_W-1:0] difference;
      difference = i_word ^ COMMAND_CODE[k];
      exact[k] = difference == '0;
      near[k] = $countones(difference) == 1;
    end
  end

  // ENCODE
  // The codewords are four bits apart, so at most one of them lies within one bit of the word
  // and an OR of the matching indices is enough.
  logic [$bits(command_e)-1:0] code;

  always_comb begin
    code = '0;
    for (int k = 0; k < COMMAND_CODES; k++) begin
      if (exact[k] || near[k]) begin
        code = code | $bits(command_e)'(k);
      end
    end
  end

  assign o_command = command_e'(code);
  assign o_valid = |(exact | near);
  assign o_corrected = |near;

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    for (int a = 0; a < COMMAND_CODES; a++) begin
      for (int b = a + 1; b < COMMAND_CODES; b++) begin
        if ($countones(COMMAND_CODE[a] ^ COMMAND_CODE[b]) < 4) begin
          $error("fv_command_decode: codewords %0d and %0d are closer than four bits", a, b);
        end
      end
    end
  end
`endif

endmodule
