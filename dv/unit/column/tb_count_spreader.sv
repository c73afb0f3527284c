module tb_count_spreader;

  localparam int IN_W = fv_column_pkg::READOUT_COUNT_W;
  localparam int STEP_W = fv_pkg::COUNT_STEP_W;
  localparam longint EVENTS_MAX = (1 << IN_W) - 1;
  localparam longint STEP_MAX = (1 << STEP_W) - 1;
  localparam longint COUNTER_MAX = 65535;  // every status counter saturates at 16 bits

  logic                         clk = 1'b0;
  logic                         rst_n;
  logic            [  IN_W-1:0] events;
  logic            [STEP_W-1:0] step;

  int                           passed = 0;
  int                           failed = 0;
  longint unsigned              state = 64'h2545_F491_4F6C_DD1D;

  // REFERENCE
  // The counter is a 16-bit saturating counter fed by the steps, as the status counters are. It
  // must read the events offered since reset, or its full value if they were more. Until more
  // events are pending than the counter holds, each step must be exactly what is pending, up to
  // the largest step.
  longint                       offered;
  longint                       released;
  longint                       counter;
  bit                           exact;

  fv_count_spreader #(
      .IN_W(IN_W)
  ) dut (
      .i_clk   (clk),
      .i_rst_n (rst_n),
      .i_events(events),
      .o_step  (step)
  );

  always #5 clk = ~clk;

  function automatic longint unsigned next_random();
    state ^= state << 13;
    state ^= state >> 7;
    state ^= state << 17;
    return state;
  endfunction

  function automatic void check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0t %s: step=%0d offered=%0d released=%0d counter=%0d", $time, what, step,
               offered, released, counter);
    end
  endfunction

  function automatic longint min_of(input longint a, input longint b);
    return (a < b) ? a : b;
  endfunction

  // One cycle: the step shown before the edge is counted, and the events are offered at the edge.
  task automatic cycle(input longint count);
    longint pending;
    pending = offered - released;
    if (longint'(step) > pending) begin
      check(1'b0, "step beyond the pending events");
    end else if (exact && (longint'(step) != min_of(pending, STEP_MAX))) begin
      check(1'b0, "step below the pending events");
    end
    released += longint'(step);
    counter = min_of(counter + longint'(step), COUNTER_MAX);
    events  = IN_W'(count);
    offered += count;
    if (offered - released > COUNTER_MAX) begin
      exact = 1'b0;
    end
    @(posedge clk);
    #1;
  endtask

  // Offers as much as fits until exactly the counter's range is pending.
  task automatic fill_to_top();
    while (offered - released < COUNTER_MAX) begin
      cycle(min_of(EVENTS_MAX, COUNTER_MAX - (offered - released - longint'(step))));
    end
  endtask

  task automatic drain();
    int idle;
    idle = 0;
    while (step != '0) begin
      cycle(0);
      idle++;
      if (longint'(idle) > COUNTER_MAX) begin
        check(1'b0, "backlog never drained");
        return;
      end
    end
    cycle(0);
  endtask

  task automatic restart();
    @(negedge clk);
    rst_n  = 1'b0;
    events = '0;
    @(posedge clk);
    #1;
    rst_n    = 1'b1;
    offered  = 0;
    released = 0;
    counter  = 0;
    exact    = 1'b1;
    check(step == '0, "no step out of reset");
  endtask

  // Drained, the counter reads the offered events, or its full value if they were more.
  task automatic check_counter(input string what);
    check(counter == min_of(offered, COUNTER_MAX), what);
  endtask

  initial begin
    rst_n    = 1'b0;
    events   = '0;
    offered  = 0;
    released = 0;
    counter  = 0;
    exact    = 1'b1;
    repeat (3) @(posedge clk);
    #1;

    // SINGLE EVENTS AND BURSTS
    restart();
    cycle(1);
    check(step == STEP_W'(1), "single event after the edge");
    drain();
    check_counter("single event");

    restart();
    cycle(STEP_MAX + 1);
    check(step == STEP_W'(STEP_MAX), "first step of a burst");
    cycle(0);
    check(step == STEP_W'(1), "rest of a burst");
    drain();
    check_counter("burst of 16");

    restart();
    for (int i = 0; i < 50; i++) begin
      cycle(EVENTS_MAX);
    end
    drain();
    check(released == offered, "every event of 50 full cycles released");
    check_counter("50 full cycles");

    // SATURATION
    // Full input for 200 cycles offers far more events than the counter holds.
    restart();
    for (int i = 0; i < 200; i++) begin
      cycle(EVENTS_MAX);
    end
    check(offered > COUNTER_MAX, "offered beyond the counter");
    drain();
    check_counter("saturated by full input");
    check(released >= COUNTER_MAX, "released the counter's range");

    // exactly the counter's range pending, then one event more
    restart();
    fill_to_top();
    check(exact, "counter's range pending without loss");
    drain();
    check(released == offered, "every event of a full backlog released");
    check_counter("full backlog");

    restart();
    fill_to_top();
    cycle(STEP_MAX + 1);
    check(step == STEP_W'(STEP_MAX), "full step after one event too many");
    drain();
    check_counter("one event beyond a full backlog");

    // saturated, then held there by further input
    restart();
    for (int i = 0; i < 300; i++) begin
      cycle(EVENTS_MAX);
    end
    for (int i = 0; i < 1000; i++) begin
      cycle(STEP_MAX + 1);
    end
    drain();
    check_counter("held at saturation");

    // reset while saturated
    restart();
    for (int i = 0; i < 200; i++) begin
      cycle(EVENTS_MAX);
    end
    restart();
    cycle(0);
    check(step == '0, "reset clears a saturated backlog");
    cycle(3);
    check(step == STEP_W'(3), "count after reset");
    drain();
    check_counter("count after reset");

    // RANDOM TRAFFIC
    // Quiet stretches with rare bursts, then stretches dense enough to saturate.
    for (int round = 0; round < 8; round++) begin
      restart();
      for (int i = 0; i < 3000; i++) begin
        longint count;
        if (round % 2 == 0) begin
          count = (next_random() % 100 < 5) ? longint'(next_random() % (EVENTS_MAX + 1)) : 0;
        end else begin
          count = longint'(next_random() % (EVENTS_MAX + 1));
        end
        cycle(count);
      end
      drain();
      check_counter($sformatf("random round %0d", round));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
