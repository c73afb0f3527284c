module secded_bench #(
    parameter int DATA_W = 47,
    parameter int WORDS = 0,  // 0 runs every data word
    parameter longint unsigned SEED = 1
);

  localparam int CODE_W = fv_pkg::secded_code_w(DATA_W);
  localparam int CHECKS = CODE_W - 1;
  localparam int POSITIONS = DATA_W + CHECKS;
  localparam int BITS = DATA_W + CODE_W;

  logic [DATA_W-1:0] data;
  logic [CODE_W-1:0] code;
  logic [DATA_W-1:0] bad_data;
  logic [CODE_W-1:0] bad_code;
  logic [DATA_W-1:0] corrected_data;
  logic corrected;
  logic uncorrectable;

  int passed;
  int failed;
  longint unsigned state;

  fv_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data(data),
      .o_code(code)
  );

  fv_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_data         (bad_data),
      .i_code         (bad_code),
      .o_data         (corrected_data),
      .o_corrected    (corrected),
      .o_uncorrectable(uncorrectable)
  );

  // xorshift64, the same sequence in every simulator
  function automatic longint unsigned next_random(inout longint unsigned s);
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    return s;
  endfunction

  // Reference code built from the Hamming word bit by bit.
  function automatic logic [CODE_W-1:0] reference_code(input logic [DATA_W-1:0] value);
    logic [POSITIONS:0] word;
    logic [CODE_W-1:0] result;
    int next;
    word = '0;
    next = 0;
    for (int p = 1; p <= POSITIONS; p++) begin
      if ((p & (p - 1)) != 0) begin
        word[p] = value[next];
        next++;
      end
    end
    result = '0;
    for (int j = 0; j < CHECKS; j++) begin
      for (int p = 1; p <= POSITIONS; p++) begin
        if (((p >> j) & 1) == 1) result[j] ^= word[p];
      end
    end
    result[CHECKS] = (^value) ^ (^result[CHECKS-1:0]);
    return result;
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL DATA_W=%0d %s", DATA_W, what);
    end
  endfunction

  // one data word against clean, single and double errors
  task automatic check_word(input logic [DATA_W-1:0] value);
    logic [BITS-1:0] stored;
    data = value;
    #1;
    check(code == reference_code(value), $sformatf("code of %h: %h", value, code));
    stored = {code, value};

    {bad_code, bad_data} = stored;
    #1;
    check(corrected_data == value && !corrected && !uncorrectable, $sformatf("clean %h", value));

    for (int a = 0; a < BITS; a++) begin
      {bad_code, bad_data} = stored ^ (BITS'(1) << a);
      #1;
      check(corrected_data == value && corrected && !uncorrectable, $sformatf(
            "single %h bit %0d", value, a));
      for (int b = a + 1; b < BITS; b++) begin
        {bad_code, bad_data} = stored ^ (BITS'(1) << a) ^ (BITS'(1) << b);
        #1;
        check(uncorrectable && !corrected, $sformatf("double %h bits %0d %0d", value, a, b));
      end
    end
  endtask

  task automatic run();
    logic [127:0] wide;
    passed = 0;
    failed = 0;
    state  = SEED;
    if (WORDS == 0) begin
      for (int value = 0; value < (1 << DATA_W); value++) begin
        check_word(DATA_W'(value));
      end
    end else begin
      check_word('0);
      check_word('1);
      for (int w = 0; w < WORDS; w++) begin
        wide[63:0]   = next_random(state);
        wide[127:64] = next_random(state);
        check_word(wide[DATA_W-1:0]);
      end
    end
    $display("secded DATA_W=%0d CODE_W=%0d: %0d checks passed, %0d failed", DATA_W, CODE_W, passed,
             failed);
  endtask

endmodule

module tb_secded;

  secded_bench #(
      .DATA_W(11),
      .WORDS (0),
      .SEED  (64'h1)
  ) u_index ();

  secded_bench #(
      .DATA_W(47),
      .WORDS (300),
      .SEED  (64'h2545F4914F6CDD1D)
  ) u_hit ();

  secded_bench #(
      .DATA_W(48),
      .WORDS (300),
      .SEED  (64'h9E3779B97F4A7C15)
  ) u_event ();

  secded_bench #(
      .DATA_W(64),
      .WORDS (300),
      .SEED  (64'hD1B54A32D192ED03)
  ) u_trigger ();

  int passed;
  int failed;

  initial begin
    u_index.run();
    u_hit.run();
    u_event.run();
    u_trigger.run();

    passed = 0;
    failed = 0;
    if (u_index.failed == 0) passed++;
    else failed++;
    if (u_hit.failed == 0) passed++;
    else failed++;
    if (u_event.failed == 0) passed++;
    else failed++;
    if (u_trigger.failed == 0) passed++;
    else failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
