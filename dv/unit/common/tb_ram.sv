module sram_bench #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 64,
    parameter int OPERATIONS = 20000,
    parameter longint unsigned SEED = 1
) (
    input logic i_clk
);

  localparam int ADDR_W = $clog2(DEPTH);

  logic                         enable;
  logic                         write;
  logic            [ADDR_W-1:0] address;
  logic            [ WIDTH-1:0] wdata;
  logic            [ WIDTH-1:0] rdata;

  logic            [ WIDTH-1:0] reference      [DEPTH];
  bit                           written        [DEPTH];
  logic            [ WIDTH-1:0] expected;
  bit                           expected_known;

  int                           passed;
  int                           failed;
  longint unsigned              state;

  fv_sram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) dut (
      .i_clk    (i_clk),
      .i_enable (enable),
      .i_write  (write),
      .i_address(address),
      .i_wdata  (wdata),
      .o_rdata  (rdata)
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
      if (failed <= 10) $display("FAIL sram %0dx%0d %0t %s", DEPTH, WIDTH, $time, what);
    end
  endfunction

  task automatic run();
    logic [127:0] wide;
    passed = 0;
    failed = 0;
    state = SEED;
    enable = 1'b0;
    write = 1'b0;
    address = '0;
    wdata = '0;
    expected_known = 1'b0;
    foreach (written[i]) written[i] = 1'b0;

    for (int operation = 0; operation < OPERATIONS; operation++) begin
      @(negedge i_clk);
      // output holds the last read, whatever happened since
      if (expected_known) begin
        check(rdata == expected, $sformatf("read data %h expected %h", rdata, expected));
      end

      wide[63:0] = next_random(state);
      wide[127:64] = next_random(state);
      enable = wide[0] | wide[1];
      write = wide[2];
      // a narrow address window makes read-after-write common
      address = wide[3] ? ADDR_W'(wide[20:8] % 8) : ADDR_W'(wide[40:24] % DEPTH);
      wdata = WIDTH'(next_random(state));

      @(posedge i_clk);
      if (enable && write) begin
        reference[address] = wdata;
        written[address]   = 1'b1;
      end else if (enable && written[address]) begin
        expected = reference[address];
        expected_known = 1'b1;
      end else if (enable) begin
        expected_known = 1'b0;
      end
    end

    // public array seen by upset injection
    @(negedge i_clk);
    enable  = 1'b1;
    write   = 1'b1;
    address = ADDR_W'(3);
    wdata   = '0;
    @(negedge i_clk);
    dut.u_model.memory[3][WIDTH-1] = 1'b1;
    write = 1'b0;
    @(negedge i_clk);
    enable = 1'b0;
    check(rdata == {1'b1, {(WIDTH - 1) {1'b0}}}, "upset through the public array");

    $display("sram %0dx%0d: %0d checks passed, %0d failed", DEPTH, WIDTH, passed, failed);
  endtask

endmodule

module tb_ram;

  localparam int FLOP_DEPTH = 24;
  localparam int FLOP_WIDTH = 55;
  localparam int FLOP_ADDR_W = $clog2(FLOP_DEPTH);
  localparam int WRITE_PORTS = 2;
  localparam int READ_PORTS = 3;

  logic clk = 1'b0;
  always #5 clk = ~clk;

  sram_bench #(
      .DEPTH(512),
      .WIDTH(64),
      .SEED (64'h5DEECE66D)
  ) u_ring_bank (
      .i_clk(clk)
  );

  sram_bench #(
      .DEPTH(1024),
      .WIDTH(16),
      .SEED (64'hB5026F5AA96619E9)
  ) u_index_bank (
      .i_clk(clk)
  );

  // FLOP ARRAY
  logic [WRITE_PORTS-1:0] write;
  logic [WRITE_PORTS-1:0][FLOP_ADDR_W-1:0] write_address;
  logic [WRITE_PORTS-1:0][FLOP_WIDTH-1:0] wdata;
  logic [READ_PORTS-1:0][FLOP_ADDR_W-1:0] read_address;
  logic [READ_PORTS-1:0][FLOP_WIDTH-1:0] rdata;

  logic [FLOP_WIDTH-1:0] reference[FLOP_DEPTH];
  bit written[FLOP_DEPTH];
  int flop_passed = 0;
  int flop_failed = 0;
  longint unsigned state;

  fv_ram_flop #(
      .DEPTH      (FLOP_DEPTH),
      .WIDTH      (FLOP_WIDTH),
      .READ_PORTS (READ_PORTS),
      .WRITE_PORTS(WRITE_PORTS)
  ) u_flop (
      .i_clk          (clk),
      .i_write        (write),
      .i_write_address(write_address),
      .i_wdata        (wdata),
      .i_read_address (read_address),
      .o_rdata        (rdata)
  );

  function automatic longint unsigned next_random(inout longint unsigned s);
    s ^= s << 13;
    s ^= s >> 7;
    s ^= s << 17;
    return s;
  endfunction

  function automatic void flop_check(input bit condition, input string what);
    if (condition) begin
      flop_passed++;
    end else begin
      flop_failed++;
      if (flop_failed <= 10) $display("FAIL flop %0t %s", $time, what);
    end
  endfunction

  task automatic run_flop();
    logic [63:0] draw;
    state = 64'h123456789ABCDEF;
    write = '0;
    write_address = '0;
    wdata = '0;
    read_address = '0;
    foreach (written[i]) written[i] = 1'b0;

    for (int operation = 0; operation < 20000; operation++) begin
      @(negedge clk);
      for (int port = 0; port < WRITE_PORTS; port++) begin
        draw = next_random(state);
        write[port] = draw[0];
        // both ports often pick one address
        write_address[port] = draw[1] ? FLOP_ADDR_W'(5) : FLOP_ADDR_W'(draw[31:8] % FLOP_DEPTH);
        wdata[port] = FLOP_WIDTH'(next_random(state) ^ (draw << 9));
      end
      for (int port = 0; port < READ_PORTS; port++) begin
        draw = next_random(state);
        read_address[port] = FLOP_ADDR_W'(draw[31:8] % FLOP_DEPTH);
      end

      // combinational read of the contents before this edge
      #1;
      for (int port = 0; port < READ_PORTS; port++) begin
        if (written[read_address[port]]) begin
          flop_check(rdata[port] == reference[read_address[port]], $sformatf(
                     "port %0d address %0d", port, read_address[port]));
        end
      end

      @(posedge clk);
      for (int port = 0; port < WRITE_PORTS; port++) begin
        if (write[port]) begin
          reference[write_address[port]] = wdata[port];
          written[write_address[port]]   = 1'b1;
        end
      end
    end
    @(negedge clk);
    write = '0;

    // public array seen by upset injection
    read_address[0] = FLOP_ADDR_W'(5);
    u_flop.memory[5] = ~reference[5];
    #1;
    flop_check(rdata[0] == ~reference[5], "upset through the public array");
    $display("flop %0dx%0d: %0d checks passed, %0d failed", FLOP_DEPTH, FLOP_WIDTH, flop_passed,
             flop_failed);
  endtask

  int passed = 0;
  int failed = 0;

  initial begin
    fork
      u_ring_bank.run();
      u_index_bank.run();
      run_flop();
    join
    if (u_ring_bank.failed == 0) passed++;
    else failed++;
    if (u_index_bank.failed == 0) passed++;
    else failed++;
    if (flop_failed == 0) passed++;
    else failed++;
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
