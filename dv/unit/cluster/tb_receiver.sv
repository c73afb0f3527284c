// The driver works at the falling edge and uses blocking assignments.
/* verilator lint_off BLKSEQ */
module tb_receiver;

  import fv_pkg::*;
  import fv_cluster_pkg::*;

  localparam int HALF_PERIOD = 5;
  localparam int SETTLE_CYCLES = 6;  // a word's counts show within this many cycles
  localparam longint CYCLE_LIMIT = 100_000;

  // Words as classified at an item start
  localparam logic [LINK_W-1:0] UNKNOWN = 16'h7123;
  localparam logic [LINK_W-1:0] HIT_0 = 16'h8123;
  localparam logic [LINK_W-1:0] TRAILER_0 = 16'h2003;
  localparam logic [LINK_W-1:0] HEADER_0 = 16'h1005;

  // DUT
  logic                  clk = 1'b0;
  logic                  rst_n;
  logic [TMR_COPIES-1:0] rst_tmr_n;
  logic [    LINK_W-1:0] link_word;
  logic                  link_valid;
  logic                  item_valid;
  raw_item_t             item;
  logic                  count_frames_in;
  logic                  count_input_error;
  logic                  count_discarded;
  logic                  count_word_error;
  logic                  mismatch;

  always #(HALF_PERIOD) clk = ~clk;

  fv_cluster_receiver dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_rst_tmr_n        (rst_tmr_n),
      .i_run              (rst_n),
      .i_link_word        (link_word),
      .i_link_valid       (link_valid),
      .i_settings         ('0),
      .o_item_valid       (item_valid),
      .o_item             (item),
      .o_count_frames_in  (count_frames_in),
      .o_count_input_error(count_input_error),
      .o_count_discarded  (count_discarded),
      .o_count_word_error (count_word_error),
      .o_mismatch         (mismatch)
  );

  // MONITOR
  int items = 0;
  int frames_in = 0;
  int input_errors = 0;
  int discarded = 0;
  int word_errors = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      items += int'(item_valid);
      frames_in += int'(count_frames_in);
      input_errors += int'(count_input_error);
      discarded += int'(count_discarded);
      word_errors += int'(count_word_error);
    end
  end

  // CHECKS
  int    passed = 0;
  int    failed = 0;
  string test_name = "reset";

  task automatic expect_counts(input int want_items, input int want_frames_in,
                               input int want_discarded, input int want_word_errors,
                               input int want_input_errors = 0);
    repeat (SETTLE_CYCLES) @(negedge clk);
    if ((items == want_items) && (frames_in == want_frames_in) && (discarded == want_discarded)
        && (word_errors == want_word_errors) && (input_errors == want_input_errors)
        && !mismatch) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %s: items %0d, frames in %0d, discarded %0d, word errors %0d, input errors %0d, want %0d, %0d, %0d, %0d, %0d",
               test_name, items, frames_in, discarded, word_errors, input_errors, want_items,
               want_frames_in, want_discarded, want_word_errors, want_input_errors);
    end
  endtask

  // CRC-16, polynomial 0x1021, most significant bit first
  function automatic logic [15:0] crc_step(input logic [15:0] crc, input logic [15:0] word);
    logic [15:0] result;
    result = crc;
    for (int b = 15; b >= 0; b--) begin
      logic feedback;
      feedback = result[15] ^ word[b];
      result = {result[14:0], 1'b0} ^ (feedback ? 16'h1021 : 16'h0000);
    end
    return result;
  endfunction

  // STIMULUS
  task automatic send(input logic [LINK_W-1:0] word);
    link_word  = word;
    link_valid = 1'b1;
    @(negedge clk);
    link_valid = 1'b0;
    link_word  = WORD_IDLE;
  endtask

  task automatic apply_reset();
    rst_n = 1'b0;
    rst_tmr_n = '0;
    link_valid = 1'b0;
    link_word = WORD_IDLE;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    rst_tmr_n = '1;
    items = 0;
    frames_in = 0;
    input_errors = 0;
    discarded = 0;
    word_errors = 0;
    @(negedge clk);
  endtask

  // TESTS
  // After reset the receiver is disarmed, so no word counts until an idle or sync word.
  task automatic test_disarmed();
    test_name = "disarmed after reset";
    apply_reset();
    send(UNKNOWN);
    send(HIT_0);
    send(TRAILER_0);
    send(WORD_FILL);
    send(HEADER_0);
    expect_counts(0, 0, 0, 0);
  endtask

  // Each word that is neither idle, sync nor header steps the word-error counter once and
  // disarms the receiver, so the same word again does not count.
  task automatic test_word_errors();
    logic [LINK_W-1:0] words[4] = '{UNKNOWN, HIT_0, TRAILER_0, WORD_FILL};
    logic [LINK_W-1:0] arming[2] = '{WORD_IDLE, WORD_SYNC};
    int errors;
    test_name = "word errors outside a frame";
    apply_reset();
    errors = 0;
    foreach (words[w]) begin
      foreach (arming[a]) begin
        send(arming[a]);
        send(words[w]);
        send(words[w]);
        errors++;
        expect_counts(0, 0, 0, errors);
      end
    end
  endtask

  // An armed header opens a frame, and a sync word at the next item start cuts it.
  task automatic test_header_after_error();
    test_name = "header after a word error";
    apply_reset();
    send(WORD_IDLE);
    send(UNKNOWN);
    send(HEADER_0);
    expect_counts(0, 0, 0, 1);
    send(WORD_SYNC);
    send(HEADER_0);
    send(16'h0000);
    send(16'h0000);
    send(WORD_SYNC);
    expect_counts(2, 1, 1, 1);
  endtask

  // A frame with a good CRC is complete when its trailer counts the hits received. One of more
  // than 4,095 hits cannot match any 12-bit trailer count, so it is kept with the input-error flag.
  task automatic test_frame(input int hits, input int trailer_count);
    logic [LINK_W-1:0] words[$];
    logic [15:0] crc;
    test_name = $sformatf("frame of %0d hits, trailer count %0d, good CRC", hits, trailer_count);
    apply_reset();
    send(WORD_IDLE);
    words = '{HEADER_0, 16'h0120, 16'h0000};
    for (int h = 0; h < hits; h++) begin
      words.push_back(HIT_0);
      words.push_back(16'(h));
      words.push_back(16'h0000);
    end
    words.push_back((TRAILER_0 & 16'hF000) | 16'(trailer_count));
    words.push_back(16'h0000);
    crc = 16'hFFFF;
    foreach (words[w]) crc = crc_step(crc, words[w]);
    words.push_back(crc);
    foreach (words[w]) send(words[w]);
    send(WORD_IDLE);
    expect_counts(hits + 2, 1, 0, 0, int'(trailer_count != hits));
  endtask

  initial begin
    test_disarmed();
    test_word_errors();
    test_header_after_error();
    test_frame(3, 3);
    test_frame(4100, 4);
    test_frame(4096, 4095);

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_receiver failed");
    $display("PASS tb_receiver");
    $finish;
  end

  // WATCHDOG
  initial begin
    for (longint cycle = 0; cycle < CYCLE_LIMIT; cycle++) @(posedge clk);
    $display("watchdog: no end after %0d cycles in %s", CYCLE_LIMIT, test_name);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog");
  end

endmodule
