// Release order of the event list against the committed events, bound into every event store.
module fv_event_store_sva
  import fv_cluster_pkg::*;
#(
    parameter int LIST_DEPTH = BOUNDARY_DEPTH
) (
    input logic                                i_clk,
    input logic                                i_rst_n,
    input logic                                o_tap_valid,
    input item_kind_e                          o_tap_kind,
    input logic                                place_run,
    input run_boundary_t                       run_entry,
    input logic                                o_head_valid,
    input boundary_head_t                      o_head,
    input logic                                i_head_pop,
    input logic           [BOUNDARY_PTR_W-1:0] free_entries
);

  default clocking @(posedge i_clk);
  endclocking

  default disable iff (!i_rst_n);

  // POINTERS FROM THE TAP
  logic [STORE_PTR_W-1:0] open_r;
  logic [STORE_PTR_W-1:0] committed_r;
  logic                   tap_end;
  logic                   tap_discard;
  logic                   tap_word;

  assign tap_end = o_tap_valid && (o_tap_kind == ITEM_END);
  assign tap_discard = o_tap_valid && (o_tap_kind == ITEM_DISCARD);
  assign tap_word = o_tap_valid && !tap_discard;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r      <= '0;
      committed_r <= '0;
    end else if (tap_discard) begin
      open_r <= committed_r;
    end else if (tap_end) begin
      open_r      <= open_r + 1'b1;
      committed_r <= open_r + 1'b1;
    end else if (tap_word) begin
      open_r <= open_r + 1'b1;
    end
  end

  // REFERENCE LIST
  // Committed events and placed runs in the order they came, each leaving at one pop.
  boundary_t queue      [$];
  boundary_t queue_head;
  int        queue_size;
  boundary_t committed;
  logic      pop;

  assign pop = i_head_pop && o_head_valid;

  always_comb begin
    committed = '0;
    committed.body.event_entry.start = committed_r[STORE_ADDR_W-1:0];
    committed.body.event_entry.words = open_r - committed_r + 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue.delete();
    end else begin
      if (pop && (queue.size() != 0)) begin
        void'(queue.pop_front());
      end
      if (tap_end) begin
        queue.push_back(committed);
      end else if (place_run) begin
        queue.push_back('{run: 1'b1, body: run_entry});
      end
    end
  end

  always_comb begin
    queue_size = queue.size();
    queue_head = (queue_size != 0) ? queue[0] : '0;
  end

  // RELEASE PROPERTIES
  // An entry lost to an uncorrectable error still takes its place, so only its fields go unchecked.
  logic head_matches;

  always_comb begin
    if (queue_head.run) begin
      head_matches = o_head.entry.run && (o_head.entry.body.run_entry == queue_head.body.run_entry);
    end else begin
      head_matches = !o_head.entry.run
          && (o_head.entry.body.event_entry.start == queue_head.body.event_entry.start)
          && (o_head.entry.body.event_entry.words == queue_head.body.event_entry.words);
    end
  end

  p_head_was_committed :
  assert property (o_head_valid |-> (queue_size != 0));

  p_head_in_commit_order :
  assert property ((o_head_valid && !o_head.uncorrectable) |-> head_matches);

  p_entries_listed :
  assert property (int'(free_entries) == LIST_DEPTH - queue_size);

endmodule

bind fv_event_store fv_event_store_sva #(
    .LIST_DEPTH(LIST_DEPTH)
) u_event_store_sva (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_tap_valid (o_tap_valid),
    .o_tap_kind  (o_tap_kind),
    .place_run   (place_run),
    .run_entry   (run_entry),
    .o_head_valid(o_head_valid),
    .o_head      (o_head),
    .i_head_pop  (i_head_pop),
    .free_entries(free_entries)
);
