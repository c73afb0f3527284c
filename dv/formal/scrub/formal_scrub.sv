// Proof wrapper for the scrubber of the coefficient table against I2C commits.
module formal_scrub
  import fv_pkg::*;
  import fv_cluster_pkg::*;
#(
    parameter int DEPTH = 8
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input logic                              i_read,
    input logic          [$clog2(DEPTH)-1:0] i_read_address,
    input coef_request_t                     i_request,
    input logic          [$clog2(DEPTH)-1:0] i_watch
);

  localparam int ADDRESS_W = $clog2(DEPTH);
  localparam logic [1:0] READ_NONE = 2'd0;  // read kinds as the table encodes them
  localparam logic [1:0] READ_SCRUB = 2'd3;

  logic           [COEF_DATA_W-1:0] read_data;
  logic                             read_error;
  coef_response_t                   response;
  logic                             count_single;
  logic                             count_double;
  logic                             mismatch;

  fv_coefficient_table #(
      .DEPTH(DEPTH)
  ) u_dut (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rst_tmr_n   ({TMR_COPIES{i_rst_n}}),
      .i_read        (i_read),
      .i_read_address(i_read_address),
      .o_read_data   (read_data),
      .o_read_error  (read_error),
      .i_request     (i_request),
      .o_response    (response),
      .o_count_single(count_single),
      .o_count_double(count_double),
      .o_mismatch    (mismatch)
  );

  // ENVIRONMENT
  // The SRAM returns free data. One address, chosen freely and then held, is watched.
  logic                 started_r = 1'b0;
  logic [ADDRESS_W-1:0] watch_r;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    watch_r   <= i_watch;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_watch == watch_r);
    end
  end

  // TAGS
  // Each register on the way from the SRAM to the write-back carries a tag: the word came from
  // the watched address, and that address has not been written through the clear or I2C since.
  typedef struct packed {
    logic watched;
    logic fresh;
  } tag_t;

  logic access_read;
  logic set_watched;
  logic repair_watched;
  tag_t output_tag_r;  // SRAM output register
  tag_t raw_tag_r;
  tag_t answer_tag_r;
  tag_t repair_tag_r;

  assign access_read = i_rst_n && u_dut.access_enable && !u_dut.access_write;
  assign set_watched = i_rst_n && u_dut.access_write && (u_dut.access_address == i_watch)
      && (u_dut.grant_clear || u_dut.grant_commit);
  assign repair_watched = i_rst_n && u_dut.grant_repair
      && (u_dut.control_r.repair_address == i_watch);

  function automatic tag_t age(input tag_t tag, input logic written);
    tag_t result;
    result = tag;
    if (written) begin
      result.fresh = 1'b0;
    end
    return result;
  endfunction

  always_ff @(posedge i_clk) begin
    if (access_read) begin
      output_tag_r <= '{watched: u_dut.access_address == i_watch, fresh: 1'b1};
    end else begin
      output_tag_r <= age(output_tag_r, set_watched);
    end

    if (u_dut.control_r.flight[1].kind != READ_NONE) begin
      raw_tag_r <= age(output_tag_r, set_watched);
    end else begin
      raw_tag_r <= age(raw_tag_r, set_watched);
    end

    // an address not cleared yet is answered with zeros, not from the SRAM
    if (u_dut.control_r.flight[2].kind != READ_NONE) begin
      answer_tag_r <= u_dut.control_r.flight[2].zero ? '0 : age(raw_tag_r, set_watched);
    end else begin
      answer_tag_r <= age(answer_tag_r, set_watched);
    end

    if (u_dut.repair_fill) begin
      repair_tag_r <= age(answer_tag_r, set_watched);
    end else begin
      repair_tag_r <= age(repair_tag_r, set_watched);
    end
  end

  // HELPER INVARIANTS
  // The clear runs alone after reset, and a scrub answer of the watched address that is not
  // marked overwritten is fresh.
  logic answer_watched;

  assign answer_watched = (u_dut.answer_kind == READ_SCRUB) && (u_dut.answer_address == i_watch);

  always_comb begin
    if (started_r && i_rst_n) begin
      if (u_dut.clearing) begin
        assert (!u_dut.control_r.repair_pending);
        for (int s = 1; s <= COEF_READ_LATENCY; s++) begin
          assert (u_dut.control_r.flight[s].kind != READ_SCRUB);
        end
      end
      if (answer_watched && !u_dut.answer_overwritten) begin
        assert (answer_tag_r.watched && answer_tag_r.fresh);
      end
      if (u_dut.control_r.repair_pending && (u_dut.control_r.repair_address == i_watch)) begin
        assert (repair_tag_r.watched && repair_tag_r.fresh);
      end
    end
  end

  // SCRUB PROPERTY
  // A write-back of the watched address carries a word read from it since its last write.
  always_comb begin
    if (started_r && repair_watched) begin
      assert (repair_tag_r.watched && repair_tag_r.fresh);
    end
  end

  // REACHED CASES
  logic commit_watched;
  logic scrub_watched_flight;

  assign commit_watched = i_rst_n && u_dut.grant_commit && (u_dut.access_address == i_watch);
  assign scrub_watched_flight = ((u_dut.control_r.flight[1].kind == READ_SCRUB)
      && (u_dut.control_r.flight[1].address == i_watch))
      || ((u_dut.control_r.flight[2].kind == READ_SCRUB)
      && (u_dut.control_r.flight[2].address == i_watch));

  always_comb begin
    if (started_r && i_rst_n) begin
      cover (repair_watched);
      cover (commit_watched && u_dut.control_r.repair_pending
             && (u_dut.control_r.repair_address == i_watch));
      cover (commit_watched && scrub_watched_flight);
      cover (commit_watched && answer_watched && u_dut.answer_corrected_r);
      cover (u_dut.rewind);
    end
  end

endmodule
