// Clusterer: CAM banks loaded from the store tap, the event reader and the output FIFO.
module fv_clusterer
  import fv_cluster_pkg::*;
(
    input  logic                                     i_clk,
    input  logic                                     i_rst_n,
    input  logic            [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    // store tap
    input  logic                                     i_tap_valid,
    input  item_kind_e                               i_tap_kind,
    input  corrected_hit_t                                     i_tap_hit,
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

  localparam int QUEUE_DEPTH = BOUNDARY_DEPTH;
  localparam int QUEUE_ADDR_W = BOUNDARY_PTR_W - 1;
  localparam int QUEUE_PTR_W = BOUNDARY_PTR_W;

  typedef enum logic [1:0] {
    OWNER_FREE   = 2'd0,
    OWNER_TAP    = 2'd1,  // loading from the tap, or loaded and waiting for the reader
    OWNER_READER = 2'd2
  } owner_e;

  // One entry per committed event, in commit order
  typedef struct packed {
    logic [STORE_ADDR_W-1:0] start;     // address of the start word
    logic                    loaded;
    logic [CAM_BANK_W-1:0]   bank;
    logic                    overfull;  // more than CAM_ENTRIES hits
  } queue_entry_t;

  typedef struct packed {
    logic                    open;           // an admitted event is on the tap
    logic                    cluster;        // the open event is in cluster mode
    logic                    has_bank;
    logic [CAM_BANK_W-1:0]   bank;
    logic [CAM_COUNT_W-1:0]  hits;           // hits of the open event, up to CAM_ENTRIES
    logic                    overfull;
    logic [STORE_ADDR_W-1:0] write_address;  // follows the store's write pointer
    logic [STORE_ADDR_W-1:0] event_start;
  } loader_t;

  typedef struct packed {
    loader_t                loader;
    owner_e [CAM_BANKS-1:0] owner;
    logic [CAM_BANKS-1:0]   insert;
    logic [CAM_BANKS-1:0]   start;
    logic [CAM_BANKS-1:0]   clear;
    logic [QUEUE_PTR_W-1:0] queue_write;
    logic [QUEUE_PTR_W-1:0] queue_read;
  } control_t;

  localparam loader_t LOADER_RESET = '{
      open: 1'b0,
      cluster: 1'b0,
      has_bank: 1'b0,
      bank: '0,
      hits: '0,
      overfull: 1'b0,
      write_address: '0,
      event_start: '0
  };

  localparam control_t CONTROL_RESET = '{
      loader: LOADER_RESET,
      owner: {CAM_BANKS{OWNER_FREE}},
      insert: '0,
      start: '0,
      clear: '0,
      queue_write: '0,
      queue_read: '0
  };

  control_t                           control_r;
  control_t                           control_nxt;
  loader_t                            loader;
  loader_t                            loader_nxt;
  logic                               control_mismatch;
  logic                               reader_mismatch;
  logic                               fifo_mismatch;
  logic         [ CAM_BANKS-1:0]      bank_mismatch;

  // reader side
  logic                               queue_valid;
  queue_entry_t                       queue_head;
  logic                               queue_pop;
  logic                               claim;
  logic                               grant;
  logic         [CAM_BANK_W-1:0]      grant_bank;
  logic         [ CAM_BANKS-1:0]      reader_free;
  logic         [ CAM_BANKS-1:0]      reader_insert;
  corrected_hit_t                               reader_hit;
  logic         [ CAM_BANKS-1:0]      reader_start;
  logic         [TIME_CUT_W-1:0]      reader_time_cut;
  logic         [ CAM_BANKS-1:0]      record_valid;
  record_t      [ CAM_BANKS-1:0]      record;
  logic         [ CAM_BANKS-1:0][3:0] record_parity;
  logic         [ CAM_BANKS-1:0]      record_ready;
  logic         [ CAM_BANKS-1:0]      bank_done;
  logic         [ CAM_BANKS-1:0]      claim_error;
  logic                               push;
  out_item_t                          push_item;
  logic                               fifo_full;
  // verilator lint_off UNUSEDSIGNAL
  logic                               fifo_empty;
  // verilator lint_on UNUSEDSIGNAL

  // BANK CHOICE
  // The tap may hold at most CAM_BANKS - 1 banks. A reader that needs a bank holds none itself,
  // so it always finds one once the events ahead of it have left their banks.
  logic         [ CAM_BANKS-1:0]      bank_free;
  logic         [  CAM_BANK_W:0]      tap_banks;
  logic                               tap_choice_valid;
  logic         [CAM_BANK_W-1:0]      tap_choice;
  logic                               tap_allocate;
  logic         [CAM_BANK_W-1:0]      reader_choice;

  always_comb begin
    tap_banks = '0;
    tap_choice_valid = 1'b0;
    tap_choice = '0;
    for (int b = 0; b < CAM_BANKS; b++) begin
      bank_free[b] = (control_r.owner[b] == OWNER_FREE);
      tap_banks = tap_banks + (CAM_BANK_W + 1)'(control_r.owner[b] == OWNER_TAP);
    end
    for (int b = CAM_BANKS - 1; b >= 0; b--) begin
      if (bank_free[b]) begin
        tap_choice_valid = 1'b1;
        tap_choice = CAM_BANK_W'(b);
      end
    end
  end

  // the reader takes a free bank that the tap does not take in the same cycle
  always_comb begin
    grant = 1'b0;
    reader_choice = '0;
    for (int b = CAM_BANKS - 1; b >= 0; b--) begin
      if (bank_free[b] && !(tap_allocate && (tap_choice == CAM_BANK_W'(b)))) begin
        grant = claim;
        reader_choice = CAM_BANK_W'(b);
      end
    end
  end

  assign grant_bank = reader_choice;

  // TAP LOADER
  logic         [CAM_BANKS-1:0] tap_free;
  logic         [CAM_BANKS-1:0] tap_insert;
  logic                         queue_push;
  queue_entry_t                 queue_new;
  logic                         queue_full;
  logic                         queue_empty;

  assign loader = control_r.loader;
  assign queue_empty = (control_r.queue_write == control_r.queue_read);
  assign queue_full = (control_r.queue_write[QUEUE_ADDR_W-1:0]
      == control_r.queue_read[QUEUE_ADDR_W-1:0])
      && (control_r.queue_write[QUEUE_ADDR_W] != control_r.queue_read[QUEUE_ADDR_W]);

  always_comb begin
    loader_nxt = loader;
    tap_free = '0;
    tap_insert = '0;
    tap_allocate = 1'b0;
    queue_push = 1'b0;
    queue_new = '{
        start: loader.event_start,
        loaded: loader.has_bank,
        bank: loader.bank,
        overfull: loader.overfull
    };

    if (i_tap_valid) begin
      case (i_tap_kind)
        ITEM_START: begin
          // an open event here is a store fault, and its bank is given back
          if (loader.open && loader.has_bank) begin
            tap_free[loader.bank] = 1'b1;
          end
          loader_nxt.open = 1'b1;
          loader_nxt.cluster = !i_tap_settings.singles;
          loader_nxt.has_bank = 1'b0;
          loader_nxt.hits = '0;
          loader_nxt.overfull = 1'b0;
          loader_nxt.event_start = loader.write_address;
          loader_nxt.write_address = loader.write_address + 1'b1;
        end

        ITEM_HIT: begin
          loader_nxt.write_address = loader.write_address + 1'b1;
          if (loader.open && loader.cluster) begin
            if (loader.hits == CAM_COUNT_W'(CAM_ENTRIES)) begin
              loader_nxt.overfull = 1'b1;
              loader_nxt.has_bank = 1'b0;
              if (loader.has_bank) begin
                tap_free[loader.bank] = 1'b1;
              end
            end else begin
              loader_nxt.hits = loader.hits + 1'b1;
              if (loader.has_bank) begin
                tap_insert[loader.bank] = 1'b1;
              end else if ((loader.hits == '0) && tap_choice_valid
                           && (tap_banks < (CAM_BANK_W + 1)'(CAM_BANKS - 1))) begin
                tap_allocate = 1'b1;
                tap_insert[tap_choice] = 1'b1;
                loader_nxt.has_bank = 1'b1;
                loader_nxt.bank = tap_choice;
              end
            end
          end
        end

        ITEM_END: begin
          loader_nxt.write_address = loader.write_address + 1'b1;
          loader_nxt.open = 1'b0;
          loader_nxt.has_bank = 1'b0;
          queue_push = loader.open && !queue_full;
        end

        default: begin
          loader_nxt.write_address = loader.event_start;
          loader_nxt.open = 1'b0;
          loader_nxt.has_bank = 1'b0;
          if (loader.open && loader.has_bank) begin
            tap_free[loader.bank] = 1'b1;
          end
        end
      endcase
    end
  end

  // BANK OWNERS AND BANK COMMANDS
  always_comb begin
    control_nxt = control_r;
    control_nxt.loader = loader_nxt;

    // bank owners
    for (int b = 0; b < CAM_BANKS; b++) begin
      if (tap_allocate && (tap_choice == CAM_BANK_W'(b))) begin
        control_nxt.owner[b] = OWNER_TAP;
      end
      if ((grant && (reader_choice == CAM_BANK_W'(b))) || reader_start[b]) begin
        control_nxt.owner[b] = OWNER_READER;
      end
      if (tap_free[b] || reader_free[b]) begin
        control_nxt.owner[b] = OWNER_FREE;
      end
    end

    // Inserts, starts and clears reach the banks one cycle late, in the order they were made.
    control_nxt.insert = tap_insert | reader_insert;
    control_nxt.start  = reader_start;
    control_nxt.clear  = tap_free | reader_free;

    if (queue_push) begin
      control_nxt.queue_write = control_r.queue_write + 1'b1;
    end
    if (queue_pop) begin
      control_nxt.queue_read = control_r.queue_read + 1'b1;
    end
  end

  fv_tmr_reg #(
      .WIDTH      ($bits(control_t)),
      .RESET_VALUE(CONTROL_RESET)
  ) u_control (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (control_nxt),
      .o_q       (control_r),
      .o_mismatch(control_mismatch)
  );

  // BANK INPUT REGISTERS
  corrected_hit_t [ CAM_BANKS-1:0] insert_hit_r;
  logic [TIME_CUT_W-1:0] time_cut_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < CAM_BANKS; b++) begin
      if (tap_insert[b]) begin
        insert_hit_r[b] <= i_tap_hit;
      end else if (reader_insert[b]) begin
        insert_hit_r[b] <= reader_hit;
      end
    end
    if (reader_start != '0) begin
      time_cut_r <= reader_time_cut;
    end
  end

  // LOADED-BANK QUEUE
  fv_ram_flop #(
      .DEPTH      (QUEUE_DEPTH),
      .WIDTH      ($bits(queue_entry_t)),
      .READ_PORTS (1),
      .WRITE_PORTS(1)
  ) u_queue (
      .i_clk          (i_clk),
      .i_write        (queue_push),
      .i_write_address(control_r.queue_write[QUEUE_ADDR_W-1:0]),
      .i_wdata        (queue_new),
      .i_read_address (control_r.queue_read[QUEUE_ADDR_W-1:0]),
      .o_rdata        (queue_head)
  );

  assign queue_valid = !queue_empty;

  // CAM BANKS
  for (genvar b = 0; b < CAM_BANKS; b++) begin : g_bank
    // The load count is visible in the bank itself, the reader works from its own counts.
    // verilator lint_off UNUSEDSIGNAL
    logic [CAM_COUNT_W-1:0] count;
    // verilator lint_on UNUSEDSIGNAL

    fv_cam_bank u_bank (
        .i_clk          (i_clk),
        .i_rst_n        (i_rst_n),
        .i_rst_tmr_n    (i_rst_tmr_n),
        .i_clear        (control_r.clear[b]),
        .i_insert       (control_r.insert[b]),
        .i_hit          (insert_hit_r[b]),
        .o_count        (count),
        .i_start        (control_r.start[b]),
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
  fv_cluster_reader u_reader (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_rst_tmr_n        (i_rst_tmr_n),
      .i_head_valid       (i_head_valid),
      .i_head             (i_head),
      .o_head_pop         (o_head_pop),
      .i_queue_valid      (queue_valid),
      .i_queue_start      (queue_head.start),
      .i_queue_loaded     (queue_head.loaded),
      .i_queue_bank       (queue_head.bank),
      .i_queue_overfull   (queue_head.overfull),
      .o_queue_pop        (queue_pop),
      .o_read_valid       (o_read_valid),
      .o_read_address     (o_read_address),
      .i_read_ready       (i_read_ready),
      .i_response_valid   (i_response_valid),
      .i_response         (i_response),
      .o_release          (o_release),
      .o_release_words    (o_release_words),
      .o_idle             (o_idle),
      .o_claim            (claim),
      .i_grant            (grant),
      .i_grant_bank       (grant_bank),
      .o_free             (reader_free),
      .o_insert           (reader_insert),
      .o_insert_hit       (reader_hit),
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

  assign o_mismatch = control_mismatch || reader_mismatch || fifo_mismatch || (bank_mismatch != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  for (genvar b = 0; b < CAM_BANKS; b++) begin : g_bank_check
    a_bank_one_action :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        {control_r.insert[b], control_r.start[b], control_r.clear[b]}
    ));

    a_reader_insert_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (reader_insert[b] || reader_start[b]) |-> (control_r.owner[b] != OWNER_FREE));

    a_free_owned :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (tap_free[b] || reader_free[b]) |-> (control_r.owner[b] != OWNER_FREE));

    a_owner_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        control_r.owner[b] inside {OWNER_FREE, OWNER_TAP, OWNER_READER});
  end

  a_tap_one_free_bank_left :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tap_banks <= (CAM_BANK_W + 1)'(CAM_BANKS - 1));

  a_queue_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tap_valid && (i_tap_kind == ITEM_END)) |-> !queue_full);

  a_tap_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tap_valid && (i_tap_kind != ITEM_START)) |-> control_r.loader.open);

  a_tap_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tap_valid && (i_tap_kind == ITEM_START)) |-> !control_r.loader.open);

  a_claim_granted_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(grant && tap_allocate && (reader_choice == tap_choice)));

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_tap_valid, i_read_ready, i_response_valid, i_head_valid, i_out_ready}
  ));
`endif

endmodule
