module reset_sync_bench #(
    parameter int STAGES = 2,
    parameter longint unsigned SEED = 1
) (
    input logic i_clk
);

  localparam int COPIES = fv_pkg::TMR_COPIES;
  localparam int HISTORY = 8;

  logic                               pin_n;
  logic                               rst_n;
  logic            [ COPIES-1:0]      rst_tmr_n;
  logic            [ COPIES-1:0]      release_tmr_n;
  logic                               run_flag;
  logic            [        3:0]      data;
  logic            [        3:0]      data_q;

  // pin level in the cycles before the latest edge, newest first
  logic            [HISTORY-1:0]      pin_history;
  logic            [HISTORY-1:0][3:0] data_history;

  int                                 passed;
  int                                 failed;
  longint unsigned                    state;

  fv_reset_sync #(
      .STAGES(STAGES)
  ) dut (
      .i_clk      (i_clk),
      .i_rst_n    (pin_n),
      .o_rst_n    (rst_n),
      .o_rst_tmr_n    (rst_tmr_n),
      .o_release_tmr_n(release_tmr_n)
  );

  fv_run_flag u_run_flag (
      .i_clk          (i_clk),
      .i_release_tmr_n(release_tmr_n),
      .o_run          (run_flag)
  );

  fv_sync #(
      .WIDTH      (4),
      .STAGES     (STAGES),
      .RESET_VALUE(4'h9)
  ) u_sync (
      .i_clk  (i_clk),
      .i_rst_n(rst_n),
      .i_d    (data),
      .o_q    (data_q)
  );

  function automatic longint unsigned next_random(inout longint unsigned s);
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    return s;
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 10) $display("FAIL STAGES=%0d %0t %s", STAGES, $time, what);
    end
  endfunction

  task automatic run();
    logic [63:0] draw;
    logic expected_rst_n;
    logic [3:0] expected_q;
    int known_cycles;
    passed = 0;
    failed = 0;
    state = SEED;
    pin_n = 1'b0;
    data = '0;
    pin_history = '0;
    known_cycles = 0;
    expected_q = 4'h9;

    for (int cycle = 0; cycle < 4000; cycle++) begin
      @(negedge i_clk);
      draw  = next_random(state);
      // long stretches of each level, with single-cycle pulses now and then
      pin_n = draw[5:0] == 0 ? ~pin_n : (draw[12:8] == 0 ? ~pin_history[0] : pin_history[0]);
      if (cycle < 4) pin_n = 1'b0;
      data = draw[19:16];

      @(posedge i_clk);
      #1;
      pin_history  = {pin_history[HISTORY-2:0], pin_n};
      data_history = {data_history[HISTORY-2:0], data};
      known_cycles++;

      // the internal reset follows the pin STAGES cycles later
      if (known_cycles >= STAGES) begin
        expected_rst_n = pin_history[STAGES-1];
        check(rst_n === expected_rst_n && rst_tmr_n === {COPIES{expected_rst_n}}, $sformatf(
              "reset %b expected %b", rst_n, expected_rst_n));
        check(run_flag === expected_rst_n, $sformatf("run flag %b with reset %b", run_flag,
              expected_rst_n));
      end

      // the data synchronizer shows its reset value until STAGES edges after the internal reset
      if (known_cycles >= 2 * STAGES) begin
        expected_q = 4'h9;
        if (pin_history[2*STAGES-1:STAGES] == '1) expected_q = data_history[STAGES-1];
        check(data_q === expected_q, $sformatf("sync %h expected %h", data_q, expected_q));
      end
    end

    // an upset in one chain never reaches the voted reset
    @(negedge i_clk);
    pin_n = 1'b1;
    repeat (STAGES + 1) @(negedge i_clk);
    for (int copy = 0; copy < COPIES; copy++) begin
      dut.chain_r[copy][0] = 1'b0;
      for (int cycle = 0; cycle <= STAGES; cycle++) begin
        @(posedge i_clk);
        #1;
        check(rst_n === 1'b1, $sformatf("upset in chain %0d reached the voted reset", copy));
        check(run_flag === 1'b1, $sformatf("upset in chain %0d reached the run flag", copy));
      end
      check(rst_tmr_n === '1, $sformatf("chain %0d flushed", copy));
      @(negedge i_clk);
    end

    $display("reset sync STAGES=%0d: %0d checks passed, %0d failed", STAGES, passed, failed);
  endtask

endmodule

module tb_reset_sync;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  reset_sync_bench #(
      .STAGES(2),
      .SEED  (64'h4F1BBCDCBFA53E0A)
  ) u_two (
      .i_clk(clk)
  );

  reset_sync_bench #(
      .STAGES(3),
      .SEED  (64'h2F8A1B3C5D7E9F01)
  ) u_three (
      .i_clk(clk)
  );

  int passed = 0;
  int failed = 0;

  initial begin
    fork
      u_two.run();
      u_three.run();
    join
    if (u_two.failed == 0) passed++;
    else failed++;
    if (u_three.failed == 0) passed++;
    else failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
