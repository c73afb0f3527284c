module tb_tmr_reg;

  localparam int WIDTH = 8;
  localparam logic [WIDTH-1:0] RESET_VALUE = 8'hA5;
  localparam int COPIES = fv_pkg::TMR_COPIES;

  logic clk = 1'b0;
  logic [COPIES-1:0] rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;
  logic mismatch;

  int passed = 0;
  int failed = 0;
  logic [WIDTH-1:0] expected;

  // counter around the register
  assign d = q + WIDTH'(1);

  fv_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_d       (d),
      .o_q       (q),
      .o_mismatch(mismatch)
  );

  always #5 clk = ~clk;

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t %s: q=%h expected=%h mismatch=%b copies=%h %h %h", $time, what, q,
               expected, mismatch, dut.copy_r[0], dut.copy_r[1], dut.copy_r[2]);
    end
  endfunction

  // The register has counted one more on every edge out of reset.
  task automatic step();
    @(posedge clk);
    expected = (rst_n == '0) ? RESET_VALUE : expected + WIDTH'(1);
    #1;
  endtask

  initial begin
    rst_n = '0;
    expected = RESET_VALUE;
    repeat (3) step();
    check(q == RESET_VALUE && !mismatch, "reset value");

    // count
    rst_n = '1;
    repeat (5) step();
    check(q == expected && !mismatch, "counting");

    // upset in each copy, every bit
    // An upset lands at most every other cycle, as the register assertion expects.
    for (int copy = 0; copy < COPIES; copy++) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        @(negedge clk);
        dut.copy_r[copy][bit_index] = ~dut.copy_r[copy][bit_index];
        #1;
        check(q == expected && mismatch, $sformatf("outvoted copy %0d bit %0d", copy, bit_index));
        step();
        check(q == expected && !mismatch && dut.copy_r[copy] == expected, $sformatf(
              "repaired copy %0d bit %0d", copy, bit_index));
        step();
      end
    end

    // whole copy overwritten
    for (int copy = 0; copy < COPIES; copy++) begin
      @(negedge clk);
      dut.copy_r[copy] = ~dut.copy_r[copy];
      #1;
      check(q == expected && mismatch, $sformatf("outvoted word of copy %0d", copy));
      step();
      check(q == expected && !mismatch, $sformatf("repaired word of copy %0d", copy));
      step();
    end

    // one copy held in reset
    for (int copy = 0; copy < COPIES; copy++) begin
      @(negedge clk);
      rst_n = '1;
      rst_n[copy] = 1'b0;
      step();
      check(q == expected && mismatch && dut.copy_r[copy] == RESET_VALUE, $sformatf(
            "single reset copy %0d", copy));
      step();
      check(q == expected && mismatch, $sformatf("single reset held copy %0d", copy));
      @(negedge clk);
      rst_n = '1;
      step();
      check(q == expected && !mismatch, $sformatf("single reset released copy %0d", copy));
    end

    // full reset in mid-count
    @(negedge clk);
    rst_n = '0;
    step();
    check(q == RESET_VALUE && !mismatch, "full reset");
    @(negedge clk);
    rst_n = '1;
    step();
    check(q == RESET_VALUE + WIDTH'(1) && !mismatch, "count after reset");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
