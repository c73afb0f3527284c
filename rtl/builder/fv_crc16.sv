// CRC-16 step over one 16-bit link word, most significant bit first.
module fv_crc16 (
    input  logic [fv_pkg::LINK_W-1:0] i_word,
    input  logic [              15:0] i_crc,
    output logic [              15:0] o_crc
);

  import fv_pkg::*;

  // Unrolled shift register, one stage per word bit
  always_comb begin
    logic [15:0] crc;
    logic        feedback;
    crc = i_crc;
    for (int bit_index = LINK_W - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[15] ^ i_word[bit_index];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'h0000);
    end
    o_crc = crc;
  end

endmodule
