// SECDED encoder and decoder for proofs without upsets: the code is constant and the decoder
// passes the data through unflagged. The secded proof shows the real pair behaves so on every
// clean codeword.
module fv_secded_enc #(
    parameter  int DATA_W = 47,
    localparam int CODE_W = fv_pkg::secded_code_w(DATA_W)
) (
    // The code does not depend on the data here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [DATA_W-1:0] i_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [CODE_W-1:0] o_code
);

  assign o_code = '0;

endmodule

module fv_secded_dec #(
    parameter  int DATA_W = 47,
    localparam int CODE_W = fv_pkg::secded_code_w(DATA_W)
) (
    input  logic [DATA_W-1:0] i_data,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [CODE_W-1:0] i_code,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [DATA_W-1:0] o_data,
    output logic              o_corrected,
    output logic              o_uncorrectable
);

  assign o_data = i_data;
  assign o_corrected = 1'b0;
  assign o_uncorrectable = 1'b0;

endmodule
