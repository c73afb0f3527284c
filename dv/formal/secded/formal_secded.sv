// Proof wrapper for the SECDED pair on a clean codeword of a trigger FIFO entry.
module formal_secded
  import fv_pkg::*;
(
    input logic [TRIGGER_DATA_W-1:0] i_data
);

  localparam int CODE_W = secded_code_w(TRIGGER_DATA_W);

  logic [        CODE_W-1:0] code;
  logic [TRIGGER_DATA_W-1:0] decoded;
  logic                      corrected;
  logic                      uncorrectable;

  fv_secded_enc #(
      .DATA_W(TRIGGER_DATA_W)
  ) u_encode (
      .i_data(i_data),
      .o_code(code)
  );

  fv_secded_dec #(
      .DATA_W(TRIGGER_DATA_W)
  ) u_decode (
      .i_data         (i_data),
      .i_code         (code),
      .o_data         (decoded),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  // CLEAN CODEWORD
  always_comb begin
    assert (decoded == i_data);
    assert (!corrected);
    assert (!uncorrectable);
  end

endmodule
