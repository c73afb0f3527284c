// Clusterer: CAM banks with their allocator, the event reader and the output FIFO.
module fv_clusterer
  import fv_cluster_pkg::*;
#(
    parameter int ENTRIES = CAM_ENTRIES  // per bank
) (
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic            [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    // store tap
    input  logic                                     i_tap_valid,
    input  item_kind_e                               i_tap_kind,
    input  corrected_hit_t                           i_tap_hit,
    // Only the mode of a START is used, the time cut comes back with the event-list entry.
    // verilator lint_off UNUSEDSIGNAL
    input  settings_t                                i_tap_settings,
    // verilator lint_on UNUSEDSIGNAL
    // store reads
    output logic                                     o_read_valid,
    output logic            [      STORE_ADDR_W-1:0] o_read_address,
    input  logic                                     i_read_ready,
    input  logic                                     i_response_valid,
    input  store_response_t                          i_response,
    // event list
    input  logic                                     i_head_valid,
    input  boundary_head_t                           i_head,
    output logic                                     o_head_pop,
    output logic                                     o_release,
    output logic            [       STORE_PTR_W-1:0] o_release_words,
    output logic                                     o_idle,
    // framer
    output logic                                     o_out_valid,
    output out_item_t                                o_out_item,
    input  logic                                     i_out_ready,
    // statistics
    output logic                                     o_count_overfull,
    output logic            [                   3:0] o_count_cam_parity,
    output logic                                     o_count_claim_error,
    output logic                                     o_mismatch
);

  localparam int LATENCY = STORE_READ_LATENCY;

  // Owner of each store read in flight, the oldest at the top
  typedef struct packed {
    logic [LATENCY-1:0] reader;
    logic [LATENCY-1:0] fetch;
  } route_t;

  route_t                                 route_r;
  route_t                                 route_nxt;
  logic                                   route_mismatch;
  logic                                   allocator_mismatch;
  logic                                   reader_mismatch;
  logic                                   fifo_mismatch;
  logic           [   CAM_BANKS-1:0]      bank_mismatch;

  // reader
  logic                                   reader_read_valid;
  logic           [STORE_ADDR_W-1:0]      reader_read_address;
  logic                                   reader_read_taken;
  logic                                   reader_response_valid;
  logic                                   reader_idle;
  logic                                   claim;
  logic           [STORE_ADDR_W-1:0]      claim_start;
  logic           [ CAM_COUNT_W-1:0]      claim_hits;
  logic                                   grant;
  logic           [  CAM_BANK_W-1:0]      grant_bank;
  logic                                   grant_error;
  logic                                   position_valid;
  logic           [STORE_ADDR_W-1:0]      position;
  logic           [   CAM_BANKS-1:0]      reader_free;
  logic           [   CAM_BANKS-1:0]      reader_start;
  logic           [  TIME_CUT_W-1:0]      reader_time_cut;

  // allocator
  logic                                   fetch_read_valid;
  logic           [STORE_ADDR_W-1:0]      fetch_read_address;
  logic                                   fetch_read_taken;
  logic                                   fetch_response_valid;
  logic                                   fetch_abort;
  logic                                   fetch_busy;

  // banks
  logic           [   CAM_BANKS-1:0]      bank_insert;
  corrected_hit_t [   CAM_BANKS-1:0]      bank_hit;
  logic           [   CAM_BANKS-1:0]      bank_start;
  logic           [   CAM_BANKS-1:0]      bank_clear;
  logic           [   CAM_BANKS-1:0]      record_valid;
  record_t        [   CAM_BANKS-1:0]      record;
  logic           [   CAM_BANKS-1:0][3:0] record_parity;
  logic           [   CAM_BANKS-1:0]      record_ready;
  logic           [   CAM_BANKS-1:0]      bank_done;
  logic           [   CAM_BANKS-1:0]      claim_error;

  // output
  logic                                   push;
  out_item_t                              push_item;
  logic                                   fifo_full;
  // verilator lint_off UNUSEDSIGNAL
  logic                                   fifo_empty;
  // verilator lint_on UNUSEDSIGNAL

  // STORE READ PORT
  // The reader goes first, its reads are paced by the output. The loader takes the other cycles.
  assign o_read_valid = reader_read_valid || fetch_read_valid;
  assign o_read_address = reader_read_valid ? reader_read_address : fetch_read_address;
  assign reader_read_taken = reader_read_valid && i_read_ready;
  assign fetch_read_taken = fetch_read_valid && !reader_read_valid && i_read_ready;

  // An aborted load drops the responses of its reads in flight.
  always_comb begin
    route_nxt.reader = {route_r.reader[LATENCY-2:0], reader_read_taken};
    route_nxt.fetch  = {route_r.fetch[LATENCY-2:0], fetch_read_taken};
    if (fetch_abort) begin
      route_nxt.fetch = '0;
    end
  end

  fv_tmr_reg #(
      .WIDTH($bits(route_t))
  ) u_route (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (route_nxt),
      .o_q       (route_r),
      .o_mismatch(route_mismatch)
  );

  assign reader_response_valid = i_response_valid && route_r.reader[LATENCY-1];
  assign fetch_response_valid  = i_response_valid && route_r.fetch[LATENCY-1];

  // BANK ALLOCATOR
  fv_bank_allocator #(
      .ENTRIES(ENTRIES)
  ) u_allocator (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rst_tmr_n     (i_rst_tmr_n),
      .i_tap_valid     (i_tap_valid),
      .i_tap_kind      (i_tap_kind),
      .i_tap_hit       (i_tap_hit),
      .i_tap_singles   (i_tap_settings.singles),
      .i_claim         (claim),
      .i_claim_start   (claim_start),
      .i_claim_hits    (claim_hits),
      .o_grant         (grant),
      .o_grant_bank    (grant_bank),
      .o_grant_error   (grant_error),
      .i_position_valid(position_valid),
      .i_position      (position),
      .i_free          (reader_free),
      .i_start         (reader_start),
      .i_reader_idle   (reader_idle),
      .i_head_valid    (i_head_valid),
      .o_read_valid    (fetch_read_valid),
      .o_read_address  (fetch_read_address),
      .i_read_taken    (fetch_read_taken),
      .i_response_valid(fetch_response_valid),
      .i_response      (i_response),
      .o_abort         (fetch_abort),
      .o_busy          (fetch_busy),
      .o_insert        (bank_insert),
      .o_insert_hit    (bank_hit),
      .o_start         (bank_start),
      .o_clear         (bank_clear),
      .o_mismatch      (allocator_mismatch)
  );

  // The time cut goes with the start, one cycle late like every bank command.
  logic [TIME_CUT_W-1:0] time_cut_r;

  always_ff @(posedge i_clk) begin
    if (reader_start != '0) begin
      time_cut_r <= reader_time_cut;
    end
  end

  // CAM BANKS
  for (genvar b = 0; b < CAM_BANKS; b++) begin : g_bank
    // The allocator keeps its own hit counts.
    // verilator lint_off UNUSEDSIGNAL
    logic [CAM_COUNT_W-1:0] count;
    // verilator lint_on UNUSEDSIGNAL

    fv_cam_bank #(
        .ENTRIES(ENTRIES)
    ) u_bank (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_rst_tmr_n    (i_rst_tmr_n),
        .i_clear        (bank_clear[b]),
        .i_insert       (bank_insert[b]),
        .i_hit          (bank_hit[b]),
        .o_count        (count),
        .i_start        (bank_start[b]),
        .i_time_cut     (time_cut_r),
        .o_record_valid (record_valid[b]),
        .o_record       (record[b]),
        .o_record_parity(record_parity[b]),
        .i_record_ready (record_ready[b]),
        .o_done         (bank_done[b]),
        .o_claim_error  (claim_error[b]),
        .o_mismatch     (bank_mismatch[b])
    );
  end

  // READER
  fv_cluster_reader #(
      .ENTRIES(ENTRIES)
  ) u_reader (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rst_tmr_n        (i_rst_tmr_n),
      .i_head_valid       (i_head_valid),
      .i_head             (i_head),
      .o_head_pop         (o_head_pop),
      .o_read_valid       (reader_read_valid),
      .o_read_address     (reader_read_address),
      .i_read_ready       (i_read_ready),
      .i_response_valid   (reader_response_valid),
      .i_response         (i_response),
      .o_release          (o_release),
      .o_release_words    (o_release_words),
      .o_idle             (reader_idle),
      .o_claim            (claim),
      .o_claim_start      (claim_start),
      .o_claim_hits       (claim_hits),
      .i_grant            (grant),
      .i_grant_bank       (grant_bank),
      .i_grant_error      (grant_error),
      .o_position_valid   (position_valid),
      .o_position         (position),
      .o_free             (reader_free),
      .o_start            (reader_start),
      .o_time_cut         (reader_time_cut),
      .i_record_valid     (record_valid),
      .i_record           (record),
      .i_record_parity    (record_parity),
      .o_record_ready     (record_ready),
      .i_done             (bank_done),
      .i_claim_error      (claim_error),
      .o_push             (push),
      .o_push_item        (push_item),
      .i_push_ready       (!fifo_full),
      .o_count_overfull   (o_count_overfull),
      .o_count_cam_parity (o_count_cam_parity),
      .o_count_claim_error(o_count_claim_error),
      .o_mismatch         (reader_mismatch)
  );

  // The store takes back the words of a lost entry only when no load reads them.
  assign o_idle = reader_idle && !fetch_busy;

  // OUTPUT FIFO
  fv_output_fifo u_output (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_rst_tmr_n(i_rst_tmr_n),
      .i_push     (push),
      .i_item     (push_item),
      .o_full     (fifo_full),
      .o_empty    (fifo_empty),
      .o_valid    (o_out_valid),
      .o_item     (o_out_item),
      .i_ready    (i_out_ready),
      .o_mismatch (fifo_mismatch)
  );

  assign o_mismatch = route_mismatch || allocator_mismatch || reader_mismatch || fifo_mismatch
      || (bank_mismatch != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_response_routed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (route_r.reader[LATENCY-1] || route_r.fetch[LATENCY-1]) |-> i_response_valid);

  a_one_owner :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (route_r.reader & route_r.fetch) == '0);

  a_read_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_read_valid && !i_read_ready) |=> o_read_valid);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_tap_valid, i_read_ready, i_response_valid, i_head_valid, i_out_ready}
  ));
`endif

endmodule
