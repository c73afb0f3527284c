// Walk coefficient table: SECDED words in one SRAM, cleared after reset and scrubbed.
module fv_coefficient_table
  import fv_pkg::*;
  import fv_cluster_pkg::*;
#(
    parameter  int DEPTH     = COEF_DEPTH,
    localparam int ADDRESS_W = $clog2(DEPTH)
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  logic           [ TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                             i_read,
    input  logic           [  ADDRESS_W-1:0] i_read_address,
    output logic           [COEF_DATA_W-1:0] o_read_data,
    output logic                             o_read_error,
    input  coef_request_t                    i_request,
    output coef_response_t                   o_response,
    output logic                             o_count_single,
    output logic                             o_count_double,
    output logic                             o_mismatch
);

  localparam int CLEAR_W = ADDRESS_W + 1;  // address and done bit
  localparam int CODEWORD_W = COEF_CODE_W + COEF_DATA_W;
  localparam int PAD_W = COEF_WORD_W - CODEWORD_W;

  typedef enum logic [1:0] {
    READ_NONE      = 2'd0,
    READ_CORRECTOR = 2'd1,
    READ_LOAD      = 2'd2,
    READ_SCRUB     = 2'd3
  } read_kind_e;

  // One read on its way from the port to the answer
  typedef struct packed {
    read_kind_e           kind;
    logic                 zero;         // not yet cleared, answered with zero coefficients
    logic                 overwritten;  // committed through I2C since the scrub read it
    logic [ADDRESS_W-1:0] address;
  } flight_t;

  typedef struct packed {
    logic [CLEAR_W-1:0]            clear;           // next word to clear
    logic [ADDRESS_W-1:0]          scrub;           // next word to scrub
    logic                          commit_pending;
    logic [ADDRESS_W-1:0]          commit_address;
    logic                          load_pending;
    logic [ADDRESS_W-1:0]          load_address;
    logic                          repair_pending;  // scrub write-back
    logic [ADDRESS_W-1:0]          repair_address;
    flight_t [COEF_READ_LATENCY:1] flight;
  } control_t;

  localparam control_t CONTROL_RESET = '0;

  control_t control_r;
  control_t control_nxt;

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

  // HELD WORDS
  // A commit is encoded as it arrives, so an upset in the held word is a single error in the
  // table that the scrubber repairs.
  logic [COEF_CODE_W-1:0] commit_code;
  logic [ CODEWORD_W-1:0] commit_word_r;
  logic [ CODEWORD_W-1:0] repair_word_r;

  fv_secded_enc #(
      .DATA_W(COEF_DATA_W)
  ) u_commit_code (
      .i_data(i_request.data),
      .o_code(commit_code)
  );

  // ANSWER REGISTERS
  logic       [ CODEWORD_W-1:0] raw_r;
  logic       [COEF_DATA_W-1:0] decoded;
  logic                         decoded_corrected;
  logic                         decoded_uncorrectable;
  logic       [COEF_DATA_W-1:0] answer_r;
  logic                         answer_corrected_r;
  logic                         answer_error_r;
  read_kind_e                   answer_kind;
  logic                         answer_overwritten;
  logic       [  ADDRESS_W-1:0] answer_address;

  assign answer_kind = control_r.flight[COEF_READ_LATENCY].kind;
  assign answer_overwritten = control_r.flight[COEF_READ_LATENCY].overwritten;
  assign answer_address = control_r.flight[COEF_READ_LATENCY].address;

  fv_secded_dec #(
      .DATA_W(COEF_DATA_W)
  ) u_check (
      .i_data         (raw_r[COEF_DATA_W-1:0]),
      .i_code         (raw_r[CODEWORD_W-1:COEF_DATA_W]),
      .o_data         (decoded),
      .o_corrected    (decoded_corrected),
      .o_uncorrectable(decoded_uncorrectable)
  );

  // SCRUB RESULT
  // A single error whose write-back slot is still taken sends the scrubber back to that word,
  // and the scrub reads behind it are dropped, to be read again.
  logic                   clearing;
  logic                   grant_clear;
  logic                   grant_commit;
  logic                   grant_load;
  logic                   grant_repair;
  logic                   grant_scrub;
  logic                   scrub_answer;
  logic                   repair_found;
  logic                   repair_fill;
  logic                   rewind;
  logic [COEF_CODE_W-1:0] repair_code;

  assign scrub_answer = (answer_kind == READ_SCRUB);
  assign repair_found = scrub_answer && answer_corrected_r && !answer_overwritten &&
      !(grant_commit && (control_r.commit_address == answer_address));
  assign repair_fill = repair_found && (!control_r.repair_pending || grant_repair);
  assign rewind = repair_found && !repair_fill;

  fv_secded_enc #(
      .DATA_W(COEF_DATA_W)
  ) u_repair_code (
      .i_data(answer_r),
      .o_code(repair_code)
  );

  // PORT ARBITER
  // The corrector's read takes the port in its own cycle. The other cycles go to the clear, the
  // commit, the load, the write-back and the scrub read, in this order. The port rests in reset.
  logic                         access_enable;
  logic                         access_write;
  logic       [  ADDRESS_W-1:0] access_address;
  logic       [COEF_WORD_W-1:0] access_wdata;
  read_kind_e                   access_kind;
  // the pad bits above the code are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [COEF_WORD_W-1:0] sram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  assign clearing = !control_r.clear[ADDRESS_W];
  assign grant_clear = !i_read && clearing;
  assign grant_commit = !i_read && !clearing && control_r.commit_pending;
  assign grant_load = !i_read && !clearing && !control_r.commit_pending && control_r.load_pending;
  assign grant_repair = !i_read && !clearing && !control_r.commit_pending &&
      !control_r.load_pending && control_r.repair_pending;
  assign grant_scrub = !i_read && !clearing && !control_r.commit_pending &&
      !control_r.load_pending && !control_r.repair_pending && !rewind;

  always_comb begin
    access_enable  = 1'b1;
    access_write   = 1'b0;
    access_address = i_read_address;
    access_wdata   = '0;
    access_kind    = READ_NONE;
    if (i_read) begin
      access_kind = READ_CORRECTOR;
    end else if (grant_clear) begin
      // the code of zero coefficients is zero
      access_write   = 1'b1;
      access_address = control_r.clear[ADDRESS_W-1:0];
    end else if (grant_commit) begin
      access_write   = 1'b1;
      access_address = control_r.commit_address;
      access_wdata   = {{PAD_W{1'b0}}, commit_word_r};
    end else if (grant_load) begin
      access_address = control_r.load_address;
      access_kind    = READ_LOAD;
    end else if (grant_repair) begin
      access_write   = 1'b1;
      access_address = control_r.repair_address;
      access_wdata   = {{PAD_W{1'b0}}, repair_word_r};
    end else if (grant_scrub) begin
      access_address = control_r.scrub;
      access_kind    = READ_SCRUB;
    end else begin
      access_enable = 1'b0;
    end
  end

  fv_sram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(COEF_WORD_W)
  ) u_sram (
      .i_clk    (i_clk),
      .i_enable (access_enable && i_rst_n),
      .i_write  (access_write),
      .i_address(access_address),
      .i_wdata  (access_wdata),
      .o_rdata  (sram_rdata)
  );

  // CONTROL
  // A new load makes the loads still on their way stale, so the response shows the latest one.
  function automatic flight_t advance(input flight_t flight, input logic commit,
                                      input logic [ADDRESS_W-1:0] commit_address,
                                      input logic drop_scrub, input logic drop_load);
    flight_t result;
    result = flight;
    if (commit && (flight.address == commit_address)) begin
      result.overwritten = 1'b1;
    end
    if ((drop_scrub && (flight.kind == READ_SCRUB)) || (drop_load && (flight.kind == READ_LOAD)))
    begin
      result.kind = READ_NONE;
    end
    return result;
  endfunction

  always_comb begin
    control_nxt = control_r;

    // clear and scrub pointers
    if (grant_clear) begin
      control_nxt.clear = control_r.clear + 1'b1;
    end
    if (rewind) begin
      control_nxt.scrub = answer_address;
    end else if (grant_scrub) begin
      control_nxt.scrub = control_r.scrub + 1'b1;
    end

    // held requests
    if (i_request.commit) begin
      control_nxt.commit_pending = 1'b1;
      control_nxt.commit_address = i_request.address[ADDRESS_W-1:0];
    end else if (grant_commit) begin
      control_nxt.commit_pending = 1'b0;
    end

    if (i_request.load) begin
      control_nxt.load_pending = 1'b1;
      control_nxt.load_address = i_request.address[ADDRESS_W-1:0];
    end else if (grant_load) begin
      control_nxt.load_pending = 1'b0;
    end

    // A commit of the word waiting for its write-back cancels the write-back.
    if (repair_fill) begin
      control_nxt.repair_pending = 1'b1;
      control_nxt.repair_address = answer_address;
    end else if (grant_repair || (grant_commit && (control_r.commit_address ==
                                                   control_r.repair_address))) begin
      control_nxt.repair_pending = 1'b0;
    end

    // reads on their way
    control_nxt.flight[1] = '{
        kind: access_kind,
        zero: clearing && (access_address >= control_r.clear[ADDRESS_W-1:0]),
        overwritten: 1'b0,
        address: access_address
    };
    if (i_request.load && (access_kind == READ_LOAD)) begin
      control_nxt.flight[1].kind = READ_NONE;
    end
    for (int s = 2; s <= COEF_READ_LATENCY; s++) begin
      control_nxt.flight[s] = advance(control_r.flight[s-1], grant_commit, control_r.commit_address,
                                      rewind, i_request.load);
    end
  end

  // DATA
  always_ff @(posedge i_clk) begin
    if (i_request.commit) begin
      commit_word_r <= {commit_code, i_request.data};
    end

    if (repair_fill) begin
      repair_word_r <= {repair_code, answer_r};
    end

    // SRAM output register
    if (control_r.flight[1].kind != READ_NONE) begin
      raw_r <= sram_rdata[CODEWORD_W-1:0];
    end

    if (control_r.flight[2].kind != READ_NONE) begin
      answer_r           <= control_r.flight[2].zero ? '0 : decoded;
      answer_corrected_r <= !control_r.flight[2].zero && decoded_corrected;
      answer_error_r     <= !control_r.flight[2].zero && decoded_uncorrectable;
    end
  end

  assign o_read_data  = answer_r;
  assign o_read_error = answer_error_r;

  // LOAD RESPONSE AND COUNTS
  coef_response_t response_r;
  logic           count_single_r;
  logic           count_double_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      response_r     <= '0;
      count_single_r <= 1'b0;
      count_double_r <= 1'b0;
    end else begin
      if (i_request.load) begin
        response_r.valid <= 1'b0;
      end else if (answer_kind == READ_LOAD) begin
        response_r <= '{valid: 1'b1, data: answer_r};
      end
      count_single_r <= grant_repair;
      count_double_r <= scrub_answer && answer_error_r;
    end
  end

  assign o_response     = response_r;
  assign o_count_single = count_single_r;
  assign o_count_double = count_double_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [31:0] cycle_r;  // since reset
  logic [31:0] visit_r[DEPTH];  // last clear or scrub answer of each word

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      cycle_r <= '0;
    end else begin
      cycle_r <= cycle_r + 1'b1;
    end
    if (grant_clear) begin
      visit_r[access_address] <= cycle_r;
    end else if (i_rst_n && scrub_answer && !rewind) begin
      visit_r[answer_address] <= cycle_r;
    end
  end

  a_one_access :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_read, grant_clear, grant_commit, grant_load, grant_repair, grant_scrub}
  ));

  a_reads_spaced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read |=> !i_read [* 2]);

  a_answer_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_read |-> ##COEF_READ_LATENCY (answer_kind == READ_CORRECTOR));

  a_answer_for_read :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (answer_kind == READ_CORRECTOR) |-> $past(
      i_read, COEF_READ_LATENCY
  ));

  a_clear_in_time :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) clearing |-> (cycle_r < CLEAR_CYCLES));

  // Requests that arrive during the clear wait for its end.
  a_commit_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_request.commit && !clearing) |=> ##[0:COEF_ACCESS_CYCLES-1] grant_commit);

  a_load_answered :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_request.load && !clearing) |=> ##[0:COEF_ACCESS_CYCLES-1] o_response.valid);

  a_commit_not_overrun :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_request.commit |-> (!control_r.commit_pending || grant_commit));

  a_request_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_read, i_request.commit, i_request.load}
  ));

  a_scrub_period :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !clearing |-> ((cycle_r - visit_r[control_r.scrub]) <= SCRUB_PERIOD));
`endif

endmodule
