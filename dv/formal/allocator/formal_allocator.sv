// Proof wrapper for the bank allocator with an event list and a reader around it.
module formal_allocator
  import fv_pkg::*;
  import fv_cluster_pkg::*;
#(
    parameter int BANKS       = 2,
    parameter bit COVER_BOUND = 1'b1  // the bound case lies beyond the depth with three banks
) (
    input logic                  i_clk,
    input logic                  i_rst_n,
    input logic                  i_tap_valid,
    input item_kind_e            i_tap_kind,
    input corrected_hit_t        i_tap_hit,
    input logic                  i_tap_singles,
    input logic                  i_claim_go,
    input logic                  i_free_go,
    input logic                  i_pop_go,
    input logic                  i_read_ready,
    input logic                  i_uncorrectable,
    input store_data_t           i_response_data
);

  localparam int ENTRIES = 2;
  localparam int QUEUE_DEPTH = 4;
  localparam int LIST_DEPTH = 4;
  localparam int LIST_ADDR_W = $clog2(LIST_DEPTH);
  localparam int LATENCY = STORE_READ_LATENCY;
  localparam int WAIT_W = 8;

  // Codes of the allocator's loaded and loading bank states, which the proof cannot name across
  // the hierarchy
  localparam logic [2:0] BANK_TAP_LOADED = 3'd2;
  localparam logic [2:0] BANK_STORE_LOADING = 3'd3;
  localparam logic [2:0] BANK_STORE_LOADED = 3'd4;

  // READER SIDE
  logic                                   claim;
  logic            [  STORE_ADDR_W-1:0]   claim_start;
  logic            [   CAM_COUNT_W-1:0]   claim_hits;
  logic                                   grant;
  logic            [    CAM_BANK_W-1:0]   grant_bank;
  logic                                   grant_error;
  logic                                   position_valid;
  logic            [  STORE_ADDR_W-1:0]   position;
  logic            [     BANKS-1:0]   free;
  logic            [     BANKS-1:0]   start;
  logic                                   reader_idle;
  logic                                   head_valid;

  // STORE SIDE
  logic                                   read_valid;
  logic            [  STORE_ADDR_W-1:0]   read_address;
  logic                                   read_taken;
  logic                                   response_valid;
  store_response_t                        response;
  logic                                   abort;
  logic                                   busy;

  // BANK SIDE
  logic            [     BANKS-1:0]   insert;
  corrected_hit_t  [     BANKS-1:0]   insert_hit;
  logic            [     BANKS-1:0]   bank_start;
  logic            [     BANKS-1:0]   bank_clear;
  logic                                   mismatch;

  fv_bank_allocator #(
      .BANKS      (BANKS),
      .ENTRIES    (ENTRIES),
      .QUEUE_DEPTH(QUEUE_DEPTH)
  ) u_dut (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_rst_tmr_n     ({TMR_COPIES{i_rst_n}}),
      .i_tap_valid     (i_tap_valid),
      .i_tap_kind      (i_tap_kind),
      .i_tap_hit       (i_tap_hit),
      .i_tap_singles   (i_tap_singles),
      .i_claim         (claim),
      .i_claim_start   (claim_start),
      .i_claim_hits    (claim_hits),
      .o_grant         (grant),
      .o_grant_bank    (grant_bank),
      .o_grant_error   (grant_error),
      .i_position_valid(position_valid),
      .i_position      (position),
      .i_free          (free),
      .i_start         (start),
      .i_reader_idle   (reader_idle),
      .i_head_valid    (head_valid),
      .o_read_valid    (read_valid),
      .o_read_address  (read_address),
      .i_read_taken    (read_taken),
      .i_response_valid(response_valid),
      .i_response      (response),
      .o_abort         (abort),
      .o_busy          (busy),
      .o_insert        (insert),
      .o_insert_hit    (insert_hit),
      .o_start         (bank_start),
      .o_clear         (bank_clear),
      .o_mismatch      (mismatch)
  );

  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  // TAP
  // Items are framed by start and end or discard. The store admits an event only while its list
  // has room, and a discarded event gives its words back.
  logic                    open_r;
  logic                    singles_r;
  logic [STORE_ADDR_W-1:0] write_address_r;
  logic [STORE_ADDR_W-1:0] event_start_r;
  logic [ CAM_COUNT_W-1:0] hits_r;  // saturates one above the bank size
  logic                    list_full;

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
    if (i_tap_valid) begin
      if (i_tap_kind == ITEM_START) begin
        assume (!open_r && !list_full);
      end else begin
        assume (open_r);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      open_r          <= 1'b0;
      singles_r       <= 1'b0;
      write_address_r <= '0;
      event_start_r   <= '0;
      hits_r          <= '0;
    end else if (i_tap_valid) begin
      write_address_r <= write_address_r + 1'b1;
      case (i_tap_kind)
        ITEM_START: begin
          open_r        <= 1'b1;
          singles_r     <= i_tap_singles;
          event_start_r <= write_address_r;
          hits_r        <= '0;
        end
        ITEM_HIT: begin
          if (hits_r <= CAM_COUNT_W'(ENTRIES)) begin
            hits_r <= hits_r + 1'b1;
          end
        end
        ITEM_END: begin
          open_r <= 1'b0;
        end
        default: begin
          open_r          <= 1'b0;
          write_address_r <= event_start_r;
        end
      endcase
    end
  end

  // EVENT LIST
  // Committed events in order, each with the address after its end word
  typedef struct packed {
    logic [STORE_ADDR_W-1:0] start;
    logic [STORE_ADDR_W-1:0] finish;
    logic [CAM_COUNT_W-1:0]  hits;
    logic                    cluster;  // claims a bank, else takes the single-hit path
  } entry_t;

  entry_t                   list_r      [LIST_DEPTH];
  logic   [LIST_ADDR_W:0]   list_write_r;
  logic   [LIST_ADDR_W:0]   list_read_r;
  entry_t                   head;
  logic                     commit;
  logic                     pop;

  assign commit = i_tap_valid && (i_tap_kind == ITEM_END);
  assign head = list_r[list_read_r[LIST_ADDR_W-1:0]];
  assign head_valid = (list_write_r != list_read_r);
  assign list_full = (list_write_r[LIST_ADDR_W-1:0] == list_read_r[LIST_ADDR_W-1:0])
      && (list_write_r[LIST_ADDR_W] != list_read_r[LIST_ADDR_W]);

  always_ff @(posedge i_clk) begin
    if (commit) begin
      list_r[list_write_r[LIST_ADDR_W-1:0]] <= '{
          start: event_start_r,
          finish: write_address_r + 1'b1,
          hits: hits_r,
          cluster: !singles_r && (hits_r != '0) && (hits_r <= CAM_COUNT_W'(ENTRIES))
      };
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      list_write_r <= '0;
      list_read_r  <= '0;
    end else begin
      list_write_r <= list_write_r + (LIST_ADDR_W + 1)'(commit);
      list_read_r  <= list_read_r + (LIST_ADDR_W + 1)'(pop);
    end
  end

  // READER
  // The reader takes the events in list order. A cluster event is claimed when the reader
  // chooses, and the claim is held until the grant, which starts the bank. The bank is freed and
  // the event popped when the reader chooses. A single-hit event is popped without a claim.
  logic                    claiming_r;
  logic                    holding_r;
  logic [  CAM_BANK_W-1:0] held_bank_r;
  logic                    seen_r;
  logic [STORE_ADDR_W-1:0] last_finish_r;

  assign claim = head_valid && head.cluster && !holding_r && (claiming_r || i_claim_go);
  assign claim_start = head.start;
  assign claim_hits = head.hits;
  assign pop = head_valid && (head.cluster ? (holding_r && i_free_go) : i_pop_go);

  always_comb begin
    start = '0;
    free  = '0;
    if (claim && grant) begin
      start[grant_bank] = 1'b1;
    end
    if (pop && head.cluster) begin
      free[held_bank_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      claiming_r    <= 1'b0;
      holding_r     <= 1'b0;
      held_bank_r   <= '0;
      seen_r        <= 1'b0;
      last_finish_r <= '0;
    end else begin
      claiming_r <= claim && !grant;
      if (claim && grant) begin
        holding_r   <= 1'b1;
        held_bank_r <= grant_bank;
      end
      if (pop) begin
        holding_r     <= 1'b0;
        last_finish_r <= head.finish;
      end
      if (head_valid) begin
        seen_r <= 1'b1;
      end
    end
  end

  // Events before the head, or before the end of the last event once the list is empty, are
  // behind the reader.
  assign position_valid = seen_r;
  assign position = head_valid ? head.start : last_finish_r;
  assign reader_idle = !head_valid && !holding_r;

  // STORE READS
  // A read waits for the port at will and is answered a fixed latency after it is taken. An
  // aborted load drops the answers to its reads in flight.
  logic [LATENCY-1:0] route_r;

  assign read_taken = read_valid && i_read_ready;
  assign response_valid = route_r[LATENCY-1];
  assign response = '{data: i_response_data, corrected: 1'b0, uncorrectable: i_uncorrectable};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || abort) begin
      route_r <= '0;
    end else begin
      route_r <= {route_r[LATENCY-2:0], read_taken};
    end
  end

  // CLAIM WAIT
  // Cycles in which a load's read waits for the port are not counted.
  logic [WAIT_W-1:0] wait_r;
  logic [WAIT_W-1:0] grant_bound;

  assign grant_bound = WAIT_W'(claim_hits) + WAIT_W'(LATENCY + 2);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !claim || grant) begin
      wait_r <= '0;
    end else if (!(read_valid && !i_read_ready)) begin
      wait_r <= wait_r + 1'b1;
    end
  end

  // BANK PROPERTIES
  logic [BANKS-1:0] holds;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      holds[b] = u_dut.bank_r[b].state inside {BANK_TAP_LOADED, BANK_STORE_LOADING,
                                               BANK_STORE_LOADED};
    end
  end

  always_comb begin
    if (started_r && i_rst_n) begin
      for (int a = 0; a < BANKS; a++) begin
        for (int b = a + 1; b < BANKS; b++) begin
          assert (!(holds[a] && holds[b] && (u_dut.bank_r[a].tag == u_dut.bank_r[b].tag)
                    && (u_dut.bank_r[a].hits == u_dut.bank_r[b].hits)));
        end
      end
      assert (!claim || (wait_r < grant_bound));
    end
  end

  // REACHED CASES
  always_comb begin
    if (started_r && i_rst_n) begin
      cover (holds == '1);
      cover ((holds == '1) && u_dut.rewind);
    end
  end

  if (COVER_BOUND) begin : g_cover_bound
    always_comb begin
      if (started_r && i_rst_n) begin
        cover (claim && grant && (wait_r == grant_bound - 1'b1));
      end
    end
  end

endmodule
