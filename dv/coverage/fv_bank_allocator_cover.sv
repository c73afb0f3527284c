// Bank states, their transitions and the loaders' choices in the clusterer's bank allocator.
module fv_bank_allocator_cover (
    input logic            i_clk,
    input logic            i_rst_n,
    input logic [2:0][2:0] i_state,             // bank_state_e of each bank
    input logic [2:0][2:0] i_state_next,
    input logic            i_ahead_load,        // the look-ahead loader starts a load
    input logic            i_ahead_skip,        // it steps over an entry it need not load
    input logic            i_ahead_cut,         // the reader's event cuts its load short
    input logic            i_ahead_beside_tap,  // it keeps a free bank while the tap wants one
    input logic            i_tap_evict,         // the tap takes a waiting bank
    input logic            i_reader_evict,      // the reader's event takes a waiting bank
    input logic            i_tap_gives_up       // 129th hit of the event on the tap
);

  // Codes of bank_state_e
  localparam logic [2:0] FREE = 3'd0;
  localparam logic [2:0] TAP_LOADING = 3'd1;
  localparam logic [2:0] TAP_LOADED = 3'd2;
  localparam logic [2:0] STORE_LOADING = 3'd3;
  localparam logic [2:0] STORE_LOADED = 3'd4;
  localparam logic [2:0] CLUSTERING = 3'd5;
  localparam int STATES = 6;

  // STATES AND MOVES OF ANY BANK
  logic [STATES-1:0]             seen;
  logic [STATES-1:0][STATES-1:0] move;

  always_comb begin
    seen = '0;
    move = '0;
    for (int b = 0; b < 3; b++) begin
      if (int'(i_state[b]) < STATES) begin
        seen[i_state[b]] = 1'b1;
        if ((i_state_next[b] != i_state[b]) && (int'(i_state_next[b]) < STATES)) begin
          move[i_state[b]][i_state_next[b]] = 1'b1;
        end
      end
    end
  end

  // STATES
  state_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seen[FREE]);
  state_tap_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seen[TAP_LOADING]);
  state_tap_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seen[TAP_LOADED]);
  state_store_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seen[STORE_LOADING]);
  state_store_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seen[STORE_LOADED]);
  state_clustering :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) seen[CLUSTERING]);

  // TRANSITIONS
  free_to_tap_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[FREE][TAP_LOADING]);
  free_to_store_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[FREE][STORE_LOADING]);
  tap_loading_to_tap_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[TAP_LOADING][TAP_LOADED]);
  tap_loading_to_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[TAP_LOADING][FREE]);
  tap_loaded_to_clustering :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[TAP_LOADED][CLUSTERING]);
  tap_loaded_to_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[TAP_LOADED][FREE]);
  tap_loaded_to_tap_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[TAP_LOADED][TAP_LOADING]);
  tap_loaded_to_store_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[TAP_LOADED][STORE_LOADING]);
  store_loading_to_store_loaded :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[STORE_LOADING][STORE_LOADED]);
  store_loaded_to_clustering :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[STORE_LOADED][CLUSTERING]);
  store_loaded_to_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[STORE_LOADED][FREE]);
  store_loaded_to_tap_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[STORE_LOADED][TAP_LOADING]);
  store_loaded_to_store_loading :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[STORE_LOADED][STORE_LOADING]);
  clustering_to_free :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) move[CLUSTERING][FREE]);

  // LOADERS
  ahead_load :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_load);
  ahead_skip :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_skip);
  ahead_cut_short :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_cut);
  ahead_beside_tap :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_ahead_beside_tap);
  tap_evicts_waiting_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tap_evict);
  reader_evicts_waiting_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_reader_evict);
  tap_gives_up_bank :
  cover property (@(posedge i_clk) disable iff (!i_rst_n) i_tap_gives_up);

endmodule
