// Extended Hamming encoder: check bits and overall parity for one data word.
module fv_secded_enc #(
    parameter  int DATA_W = 47,
    localparam int CODE_W = fv_pkg::secded_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    output logic [CODE_W-1:0] o_code
);

  localparam int CHECKS = CODE_W - 1;

  // Data bits covered by check `check`.
  function automatic logic [DATA_W-1:0] check_mask(input int check);
    logic [DATA_W-1:0] mask;
    mask = '0;
    for (int i = 0; i < DATA_W; i++) begin
      mask[i] = ((fv_pkg::secded_data_position(i) >> check) & 1) != 0;
    end
    return mask;
  endfunction

  logic [CHECKS-1:0] checks;

  // HAMMING CHECKS
  for (genvar j = 0; j < CHECKS; j++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign checks[j] = ^(i_data & MASK);
  end

  // OVERALL PARITY
  assign o_code = {(^i_data) ^ (^checks), checks};

endmodule
