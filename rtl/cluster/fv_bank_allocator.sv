// Bank allocation of the clusterer: tap loading, look-ahead loading from the store and bank tags.
module fv_bank_allocator
  import fv_cluster_pkg::*;
#(
    parameter int BANKS       = CAM_BANKS,
    parameter int ENTRIES     = CAM_ENTRIES,
    parameter int QUEUE_DEPTH = BOUNDARY_DEPTH
) (
    input  logic                                     i_clk,
    // The voted reset is read by the assertions only.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                     i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic            [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    // store tap
    input  logic                                     i_tap_valid,
    input  item_kind_e                               i_tap_kind,
    input  corrected_hit_t                           i_tap_hit,
    input  logic                                     i_tap_singles,
    // reader
    input  logic                                     i_claim,
    input  logic            [      STORE_ADDR_W-1:0] i_claim_start,
    input  logic            [       CAM_COUNT_W-1:0] i_claim_hits,
    output logic                                     o_grant,
    output logic            [        CAM_BANK_W-1:0] o_grant_bank,
    output logic                                     o_grant_error,
    input  logic                                     i_position_valid,
    input  logic            [      STORE_ADDR_W-1:0] i_position,
    input  logic            [             BANKS-1:0] i_free,
    input  logic            [             BANKS-1:0] i_start,
    input  logic                                     i_reader_idle,
    input  logic                                     i_head_valid,
    // store reads of the look-ahead loader
    output logic                                     o_read_valid,
    output logic            [      STORE_ADDR_W-1:0] o_read_address,
    input  logic                                     i_read_taken,
    input  logic                                     i_response_valid,
    // A corrected word needs no action here, the store counts it.
    // verilator lint_off UNUSEDSIGNAL
    input  store_response_t                          i_response,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                     o_abort,
    output logic                                     o_busy,
    // bank commands, one cycle after the decision
    output logic            [             BANKS-1:0] o_insert,
    output corrected_hit_t  [             BANKS-1:0] o_insert_hit,
    output logic            [             BANKS-1:0] o_start,
    output logic            [             BANKS-1:0] o_clear,
    output logic                                     o_mismatch
);

  localparam int EVICT_HITS = 16;  // the tap takes a waiting bank only from an event this small
  localparam int QUEUE_ADDR_W = $clog2(QUEUE_DEPTH);
  localparam int QUEUE_PTR_W = QUEUE_ADDR_W + 1;

  typedef enum logic [2:0] {
    BANK_FREE          = 3'd0,
    BANK_TAP_LOADING   = 3'd1,
    BANK_TAP_LOADED    = 3'd2,
    BANK_STORE_LOADING = 3'd3,
    BANK_STORE_LOADED  = 3'd4,
    BANK_CLUSTERING    = 3'd5
  } bank_state_e;

  typedef struct packed {
    bank_state_e             state;
    logic [STORE_ADDR_W-1:0] tag;    // address of the event's start word
    logic [CAM_COUNT_W-1:0]  hits;   // hit words the bank stands for
    logic                    error;  // an uncorrectable hit word was left out
  } bank_t;

  typedef struct packed {
    logic                    open;           // an admitted event is on the tap
    logic                    cluster;        // the open event is in cluster mode
    logic                    has_bank;
    logic [CAM_BANK_W-1:0]   bank;
    logic [CAM_COUNT_W-1:0]  hits;           // hits of the open event, up to ENTRIES
    logic                    overfull;
    logic [STORE_ADDR_W-1:0] write_address;  // follows the store's write pointer
    logic [STORE_ADDR_W-1:0] event_start;
  } tap_t;

  typedef struct packed {
    logic                    busy;
    logic [CAM_BANK_W-1:0]   bank;
    logic [STORE_ADDR_W-1:0] address;         // next read
    logic [CAM_COUNT_W-1:0]  reads_left;
    logic [CAM_COUNT_W-1:0]  responses_left;
  } fetch_t;

  typedef struct packed {
    tap_t                   tap;
    fetch_t                 fetch;
    logic [    BANKS-1:0]   insert;
    logic [    BANKS-1:0]   start;
    logic [    BANKS-1:0]   clear;
    logic [QUEUE_PTR_W-1:0] queue_write;
    logic [QUEUE_PTR_W-1:0] queue_read;
    logic [QUEUE_PTR_W-1:0] queue_scan;   // next entry for the look-ahead loader
  } control_t;

  // One entry per committed event, in commit order
  typedef struct packed {
    logic [STORE_ADDR_W-1:0] start;
    logic [CAM_COUNT_W-1:0]  hits;
    logic                    skip;   // single-hit mode, overfull or no hits
  } queue_entry_t;

  typedef struct packed {
    logic                  valid;
    logic [CAM_BANK_W-1:0] bank;
  } pick_t;

  // Scanned entry, registered with the pointer it was read at
  typedef struct packed {
    logic                    valid;
    logic [QUEUE_PTR_W-1:0]  pointer;
    logic [STORE_ADDR_W-1:0] start;
    logic [CAM_COUNT_W-1:0]  hits;
    logic                    unusable;  // an upset may leave a hit count that no bank can take
  } ahead_t;

  // Bank order and reader distance, worked out from each cycle's state for the next cycle
  typedef struct packed {
    logic [    BANKS-1:0]                behind;  // tag behind the reader
    logic [    BANKS-1:0][    BANKS-1:0] order;   // [a][b]: bank a is evicted ahead of bank b
  } view_t;

  localparam tap_t TAP_RESET = '{
      open: 1'b0,
      cluster: 1'b0,
      has_bank: 1'b0,
      bank: '0,
      hits: '0,
      overfull: 1'b0,
      write_address: '0,
      event_start: '0
  };

  localparam fetch_t FETCH_RESET = '{
      busy: 1'b0,
      bank: '0,
      address: '0,
      reads_left: '0,
      responses_left: '0
  };

  localparam control_t CONTROL_RESET = '{
      tap: TAP_RESET,
      fetch: FETCH_RESET,
      insert: '0,
      start: '0,
      clear: '0,
      queue_write: '0,
      queue_read: '0,
      queue_scan: '0
  };

  localparam bank_t BANK_RESET = '{state: BANK_FREE, tag: '0, hits: '0, error: 1'b0};

  control_t                 control_r;
  control_t                 control_nxt;
  view_t                    view_r;
  ahead_t   [          1:0] ahead_r;  // entries at the scan pointer and the one after
  ahead_t   [          1:0] ahead_nxt;
  logic                     ahead_mismatch;
  view_t                    view_nxt;
  logic                     view_mismatch;
  bank_t    [    BANKS-1:0] bank_r;
  bank_t    [    BANKS-1:0] bank_nxt;
  logic                     control_mismatch;
  logic     [    BANKS-1:0] bank_mismatch;
  tap_t                     tap;
  fetch_t                   fetch;

  assign tap   = control_r.tap;
  assign fetch = control_r.fetch;

  // Lowest bank of a set
  function automatic pick_t pick_lowest(input logic [BANKS-1:0] set);
    pick_t pick;
    pick = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (set[b]) begin
        pick = '{valid: 1'b1, bank: CAM_BANK_W'(b)};
      end
    end
    return pick;
  endfunction

  // Evict the bank of the set that goes ahead of every other member
  function automatic pick_t pick_victim(input logic [BANKS-1:0] set,
                                        input logic [BANKS-1:0][BANKS-1:0] order);
    pick_t pick;
    pick = '0;
    for (int b = BANKS - 1; b >= 0; b--) begin
      if (set[b] && ((~set | order[b]) == '1)) begin
        pick = '{valid: 1'b1, bank: CAM_BANK_W'(b)};
      end
    end
    return pick;
  endfunction

  // A start address is behind the reader when it lies outside [position, write address). With
  // every word in use the span reads 0, and then every event counts as ahead.
  function automatic logic behind_reader(input logic [STORE_ADDR_W-1:0] address,
                                         input logic [STORE_ADDR_W-1:0] position,
                                         input logic [STORE_ADDR_W-1:0] write_address);
    logic [STORE_ADDR_W-1:0] span;
    logic [STORE_ADDR_W-1:0] distance;
    span = write_address - position;
    distance = address - position;
    return (span != '0) && (distance >= span);
  endfunction

  // LOOK-AHEAD QUEUE
  queue_entry_t                    queue_new;
  // Only the start of the head entry is read.
  // verilator lint_off UNUSEDSIGNAL
  queue_entry_t                    queue_head;
  // verilator lint_on UNUSEDSIGNAL
  queue_entry_t [             1:0] queue_scanned;
  logic                            queue_push;
  logic                            queue_pop;
  logic                            queue_empty;
  logic                            queue_full;
  logic                            scan_valid;
  logic         [ QUEUE_PTR_W-1:0] scan_next;
  logic                            scan_ready;  // a registered entry is the one at the scan pointer
  logic                            scan_held;
  logic         [STORE_ADDR_W-1:0] scan_start;
  logic         [ CAM_COUNT_W-1:0] scan_hits;

  assign queue_empty = (control_r.queue_write == control_r.queue_read);
  assign queue_full = (control_r.queue_write[QUEUE_ADDR_W-1:0]
      == control_r.queue_read[QUEUE_ADDR_W-1:0])
      && (control_r.queue_write[QUEUE_ADDR_W] != control_r.queue_read[QUEUE_ADDR_W]);
  assign scan_valid = (control_r.queue_scan != control_r.queue_write);
  assign scan_next = control_r.queue_scan + 1'b1;

  fv_ram_flop #(
      .DEPTH      (QUEUE_DEPTH),
      .WIDTH      ($bits(queue_entry_t)),
      .READ_PORTS (3),
      .WRITE_PORTS(1)
  ) u_queue (
      .i_clk(i_clk),
      .i_write(queue_push),
      .i_write_address(control_r.queue_write[QUEUE_ADDR_W-1:0]),
      .i_wdata(queue_new),
      .i_read_address({
        scan_next[QUEUE_ADDR_W-1:0],
        control_r.queue_scan[QUEUE_ADDR_W-1:0],
        control_r.queue_read[QUEUE_ADDR_W-1:0]
      }),
      .o_rdata({queue_scanned, queue_head})
  );

  // SCAN STAGE
  // The entries at the scan pointer and the one after are read into registers and decided on in
  // the next cycle, so the queue read stays off the bank decision. The scan still steps once per
  // cycle, and a rewind costs one cycle.
  // An entry past the write pointer may never have been written since power-up. Its fields are
  // zeroed, so that the three copies of u_ahead load a known value and the mismatch flag stays
  // known. Nothing reads the fields of an entry that is not valid.
  always_comb begin
    ahead_nxt[0].valid = scan_valid;
    ahead_nxt[1].valid = scan_valid && (scan_next != control_r.queue_write);
    for (int k = 0; k < 2; k++) begin
      ahead_nxt[k].pointer = (k == 0) ? control_r.queue_scan : scan_next;
      ahead_nxt[k].start = '0;
      ahead_nxt[k].hits = '0;
      ahead_nxt[k].unusable = 1'b0;
      if (ahead_nxt[k].valid) begin
        ahead_nxt[k].start = queue_scanned[k].start;
        ahead_nxt[k].hits = queue_scanned[k].hits;
        ahead_nxt[k].unusable = queue_scanned[k].skip || (queue_scanned[k].hits == '0)
            || (queue_scanned[k].hits > CAM_COUNT_W'(ENTRIES));
      end
    end
  end

  fv_tmr_reg #(
      .WIDTH($bits(ahead_nxt))
  ) u_ahead (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (ahead_nxt),
      .o_q       (ahead_r),
      .o_mismatch(ahead_mismatch)
  );

  // Both entries are judged before the one at the pointer is chosen.
  logic [1:0] ahead_held;  // skipped whatever the reader's position
  logic [1:0] ahead_skip;
  logic       scan_select;  // the pointer has stepped onto the second entry
  logic       scan_skip;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      logic [    BANKS-1:0] holds;  // a bank holds or loads the entry's event
      for (int b = 0; b < BANKS; b++) begin
        holds[b] = (bank_r[b].state != BANK_FREE) && (bank_r[b].state != BANK_TAP_LOADING)
            && (bank_r[b].tag == ahead_r[k].start) && (bank_r[b].hits == ahead_r[k].hits);
      end
      ahead_held[k] = ahead_r[k].unusable || (holds != '0);
      ahead_skip[k] = ahead_held[k] ||
          (i_position_valid && behind_reader(ahead_r[k].start, i_position, tap.write_address));
    end
  end

  assign scan_select = (ahead_r[0].pointer != control_r.queue_scan);
  assign scan_ready = (ahead_r[0].valid && !scan_select)
      || (ahead_r[1].valid && (ahead_r[1].pointer == control_r.queue_scan));
  assign scan_skip = scan_select ? ahead_skip[1] : ahead_skip[0];
  assign scan_held = scan_select ? ahead_held[1] : ahead_held[0];
  assign scan_start = scan_select ? ahead_r[1].start : ahead_r[0].start;
  assign scan_hits = scan_select ? ahead_r[1].hits : ahead_r[0].hits;

  // VIEW
  // Victims go by fewest hits, then by the newest event, which the reader needs last, then by the
  // lower bank. A tap-loading bank is ranked by the tap's count, which it keeps at the end item.
  // A waiting bank has kept its tag and count since the cycle before, so the view of that cycle
  // holds for it, except that a move of the reader shows one cycle late.
  always_comb begin
    logic [    BANKS-1:0][ CAM_COUNT_W-1:0] rank_hits;
    logic [    BANKS-1:0][STORE_ADDR_W-1:0] age;
    for (int b = 0; b < BANKS; b++) begin
      rank_hits[b] = (bank_r[b].state == BANK_TAP_LOADING) ? tap.hits : bank_r[b].hits;
      age[b] = tap.write_address - bank_r[b].tag;
      view_nxt.behind[b] = i_position_valid &&
          behind_reader(bank_r[b].tag, i_position, tap.write_address);
    end
    for (int a = 0; a < BANKS; a++) begin
      for (int b = 0; b < BANKS; b++) begin
        if (a == b) begin
          view_nxt.order[a][b] = 1'b1;
        end else if (rank_hits[a] != rank_hits[b]) begin
          view_nxt.order[a][b] = (rank_hits[a] < rank_hits[b]);
        end else if (age[a] != age[b]) begin
          view_nxt.order[a][b] = (age[a] < age[b]);
        end else begin
          view_nxt.order[a][b] = (a < b);
        end
      end
    end
  end

  fv_tmr_reg #(
      .WIDTH($bits(view_t))
  ) u_view (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (view_nxt),
      .o_q       (view_r),
      .o_mismatch(view_mismatch)
  );

  // BANK SETS
  logic  [    BANKS-1:0] free;
  logic  [    BANKS-1:0] waiting;  // loaded, not yet clustering
  logic  [    BANKS-1:0] stale;  // waiting for an event the reader has passed
  logic  [    BANKS-1:0] available;  // free, or freed as stale in this cycle
  logic  [    BANKS-1:0] match;  // holds the reader's event
  logic  [    BANKS-1:0] pending;  // is loading the reader's event
  logic                  demand;
  logic                  head_stale;
  logic                  flush;
  pick_t                 grant;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      logic same_event;
      free[b] = (bank_r[b].state == BANK_FREE);
      waiting[b] = (bank_r[b].state == BANK_TAP_LOADED) || (bank_r[b].state == BANK_STORE_LOADED);
      stale[b] = waiting[b] && view_r.behind[b];
      available[b] = free[b] || stale[b];
      same_event = (bank_r[b].tag == i_claim_start) && (bank_r[b].hits == i_claim_hits);
      match[b] = waiting[b] && same_event;
      pending[b] = ((bank_r[b].state == BANK_TAP_LOADING) && (bank_r[b].tag == i_claim_start))
          || ((bank_r[b].state == BANK_STORE_LOADING) && same_event);
    end
  end

  assign grant = pick_lowest(i_claim ? match : '0);
  assign demand = i_claim && (match == '0) && (pending == '0);
  assign head_stale = i_position_valid && behind_reader(
      queue_head.start, i_position, tap.write_address
  );

  // With the list empty and the reader idle the store may take back the words of a lost entry,
  // so the queue is emptied and no load starts in that cycle.
  assign flush = i_reader_idle && !i_head_valid && !fetch.busy;

  assign o_grant = grant.valid;
  assign o_grant_bank = grant.bank;
  // A spare bank number reads as an error, so it can only flag the event.
  logic [(1 << CAM_BANK_W)-1:0] error_slots;

  always_comb begin
    error_slots = '1;
    for (int b = 0; b < BANKS; b++) begin
      error_slots[b] = bank_r[b].error;
    end
  end

  assign o_grant_error = error_slots[grant.bank];

  // LOADERS
  logic           [    BANKS-1:0] insert;
  logic           [    BANKS-1:0] clear;
  logic           [    BANKS-1:0] from_tap;
  logic                           abort;
  logic                           tap_lost;  // the tap's bank goes to the reader's event
  logic                           rewind;  // a committed event lost its bank
  logic                           scan_step;
  // verilator lint_off UNUSEDSIGNAL
  logic                           fetch_found;  // read by an assertion
  // verilator lint_on UNUSEDSIGNAL
  pick_t                          fetch_pick;
  pick_t                          fetch_victim;
  pick_t                          tap_pick;
  pick_t                          tap_victim;
  logic           [    BANKS-1:0] fetch_taken;
  logic           [    BANKS-1:0] demand_taken;  // bank taken for the reader's event
  logic           [    BANKS-1:0] tap_candidates;
  logic                           ahead_wants;  // the look-ahead loader may take a free bank
  logic           [    BANKS-1:0] ahead_reserved;
  corrected_hit_t                 response_hit;

  assign response_hit = i_response.data.body[$bits(corrected_hit_t)-1:0];

  // DEMAND TARGET
  // The reader's event goes first: a look-ahead load is cut short and its bank reused, or a
  // free bank is taken, or a waiting bank of a later event, or else the tap's bank.
  pick_t demand_target;
  logic  demand_rewind;

  always_comb begin
    fetch_pick = pick_lowest(available);
    fetch_victim = pick_victim(waiting & ~stale, view_r.order);
    demand_target = '0;
    demand_rewind = 1'b0;
    abort = 1'b0;
    tap_lost = 1'b0;
    demand_taken = '0;
    if (demand) begin
      if (fetch.busy) begin
        demand_target = '{valid: 1'b1, bank: fetch.bank};
        abort = 1'b1;
        demand_rewind = 1'b1;
      end else if (fetch_pick.valid) begin
        demand_target = fetch_pick;
      end else if (fetch_victim.valid) begin
        demand_target = fetch_victim;
        demand_rewind = 1'b1;
      end else if (tap.has_bank) begin
        demand_target = '{valid: 1'b1, bank: tap.bank};
        tap_lost = 1'b1;
      end
      if (demand_target.valid) begin
        demand_taken[demand_target.bank] = 1'b1;
      end
    end
  end

  // TAP PICK
  // The look-ahead loader keeps the lowest free bank from the tap before its entry is known to be
  // ahead of the reader. This keeps the behind test off the tap's pick, and the tap takes the
  // next free bank even in a cycle where the entry is then skipped.
  assign ahead_wants = !demand && !fetch.busy && !flush && scan_ready && !scan_held;

  always_comb begin
    tap_candidates = waiting & ~stale & ~demand_taken;
    if (grant.valid) begin
      tap_candidates[grant.bank] = 1'b0;
    end
    for (int b = 0; b < BANKS; b++) begin
      if (bank_r[b].hits > CAM_COUNT_W'(EVICT_HITS)) begin
        tap_candidates[b] = 1'b0;
      end
    end
    ahead_reserved = '0;
    if (ahead_wants && fetch_pick.valid) begin
      ahead_reserved[fetch_pick.bank] = 1'b1;
    end
    tap_pick   = pick_lowest(available & ~demand_taken & ~ahead_reserved);
    tap_victim = pick_victim(tap_candidates, view_r.order);
  end

  always_comb begin
    tap_t tap_nxt;
    fetch_t fetch_nxt;
    pick_t target;
    logic [CAM_BANK_W-1:0] tap_bank;

    tap_nxt    = tap;
    fetch_nxt  = fetch;
    bank_nxt   = bank_r;
    insert     = '0;
    clear      = '0;
    from_tap   = '0;
    scan_step  = 1'b0;
    queue_push = 1'b0;
    target     = '0;
    tap_bank   = '0;

    // stale banks
    for (int b = 0; b < BANKS; b++) begin
      if (stale[b]) begin
        bank_nxt[b].state = BANK_FREE;
        clear[b] = 1'b1;
      end
    end

    // FETCH TARGET
    rewind = demand_rewind;
    if (demand) begin
      target = demand_target;
      if (target.valid) begin
        fetch_nxt = '{
            busy: 1'b1,
            bank: target.bank,
            address: i_claim_start + 1'b1,
            reads_left: i_claim_hits,
            responses_left: i_claim_hits
        };
        bank_nxt[target.bank] = '{
            state: BANK_STORE_LOADING,
            tag: i_claim_start,
            hits: i_claim_hits,
            error: 1'b0
        };
        clear[target.bank] = 1'b1;
      end
    end else if (!fetch.busy && !flush && scan_ready) begin
      if (scan_skip) begin
        scan_step = 1'b1;
      end else if (fetch_pick.valid) begin
        target = fetch_pick;
        scan_step = 1'b1;
        fetch_nxt = '{
            busy: 1'b1,
            bank: fetch_pick.bank,
            address: scan_start + 1'b1,
            reads_left: scan_hits,
            responses_left: scan_hits
        };
        bank_nxt[fetch_pick.bank] = '{
            state: BANK_STORE_LOADING,
            tag: scan_start,
            hits: scan_hits,
            error: 1'b0
        };
        clear[fetch_pick.bank] = 1'b1;
      end
    end
    fetch_taken = '0;
    if (target.valid) begin
      fetch_taken[target.bank] = 1'b1;
    end
    fetch_found = (fetch_taken != '0);

    // FETCH READS AND RESPONSES
    if (fetch.busy && !abort) begin
      if (i_read_taken) begin
        fetch_nxt.address = fetch.address + 1'b1;
        fetch_nxt.reads_left = fetch.reads_left - 1'b1;
      end
      if (i_response_valid) begin
        if (i_response.uncorrectable) begin
          bank_nxt[fetch.bank].error = 1'b1;
        end else begin
          insert[fetch.bank] = 1'b1;
        end
        fetch_nxt.responses_left = fetch.responses_left - 1'b1;
        if (fetch.responses_left == CAM_COUNT_W'(1)) begin
          bank_nxt[fetch.bank].state = BANK_STORE_LOADED;
          fetch_nxt.busy = 1'b0;
        end
      end
    end

    // TAP
    if (i_tap_valid) begin
      case (i_tap_kind)
        ITEM_START: begin
          // an open event here is a store fault, and its bank is given back
          if (tap.open && tap.has_bank && !tap_lost) begin
            bank_nxt[tap.bank].state = BANK_FREE;
            clear[tap.bank] = 1'b1;
          end
          tap_nxt.open = 1'b1;
          tap_nxt.cluster = !i_tap_singles;
          tap_nxt.has_bank = 1'b0;
          tap_nxt.hits = '0;
          tap_nxt.overfull = 1'b0;
          tap_nxt.event_start = tap.write_address;
          tap_nxt.write_address = tap.write_address + 1'b1;
        end

        ITEM_HIT: begin
          tap_nxt.write_address = tap.write_address + 1'b1;
          if (tap.open && tap.cluster) begin
            if (tap.hits == CAM_COUNT_W'(ENTRIES)) begin
              tap_nxt.overfull = 1'b1;
              tap_nxt.has_bank = 1'b0;
              if (tap.has_bank && !tap_lost) begin
                bank_nxt[tap.bank].state = BANK_FREE;
                clear[tap.bank] = 1'b1;
              end
            end else begin
              tap_nxt.hits = tap.hits + 1'b1;
              if (tap.has_bank && !tap_lost) begin
                insert[tap.bank]   = 1'b1;
                from_tap[tap.bank] = 1'b1;
              end else if ((tap.hits == '0) && (tap_pick.valid || tap_victim.valid)) begin
                tap_bank = tap_pick.valid ? tap_pick.bank : tap_victim.bank;
                rewind = rewind || !tap_pick.valid;
                tap_nxt.has_bank = 1'b1;
                tap_nxt.bank = tap_bank;
                bank_nxt[tap_bank] = '{
                    state: BANK_TAP_LOADING,
                    tag: tap.event_start,
                    hits: '0,
                    error: 1'b0
                };
                clear[tap_bank] = 1'b1;
                insert[tap_bank] = 1'b1;
                from_tap[tap_bank] = 1'b1;
              end
            end
          end
        end

        ITEM_END: begin
          tap_nxt.write_address = tap.write_address + 1'b1;
          tap_nxt.open = 1'b0;
          tap_nxt.has_bank = 1'b0;
          if (tap.has_bank && !tap_lost) begin
            bank_nxt[tap.bank].state = BANK_TAP_LOADED;
            bank_nxt[tap.bank].hits  = tap.hits;
          end
          queue_push = tap.open && !queue_full;
        end

        default: begin
          tap_nxt.write_address = tap.event_start;
          tap_nxt.open = 1'b0;
          tap_nxt.has_bank = 1'b0;
          if (tap.open && tap.has_bank && !tap_lost) begin
            bank_nxt[tap.bank].state = BANK_FREE;
            clear[tap.bank] = 1'b1;
          end
        end
      endcase
    end
    if (tap_lost) begin
      tap_nxt.has_bank = 1'b0;
    end

    // READER
    for (int b = 0; b < BANKS; b++) begin
      if (i_free[b]) begin
        bank_nxt[b].state = BANK_FREE;
        clear[b] = 1'b1;
      end
    end
    if (grant.valid) begin
      bank_nxt[grant.bank].state = BANK_CLUSTERING;
      clear[grant.bank] = 1'b0;
    end

    control_nxt.tap   = tap_nxt;
    control_nxt.fetch = fetch_nxt;
  end

  always_comb begin
    queue_new = '{
        start: tap.event_start,
        hits: tap.hits,
        skip: !tap.cluster || tap.overfull || (tap.hits == '0)
    };
  end

  // QUEUE POINTERS
  // Entries the reader has passed leave from the head, one per cycle. The scan never falls
  // behind the head, and goes back to it whenever a committed event loses its bank.
  assign queue_pop = !queue_empty && head_stale;

  always_comb begin
    logic [QUEUE_PTR_W-1:0] read_nxt;
    logic [QUEUE_PTR_W-1:0] scan_nxt;
    logic [QUEUE_PTR_W-1:0] write_nxt;

    write_nxt = control_r.queue_write + QUEUE_PTR_W'(queue_push);
    read_nxt  = control_r.queue_read + QUEUE_PTR_W'(queue_pop);
    scan_nxt  = control_r.queue_scan + QUEUE_PTR_W'(scan_step);
    if (flush) begin
      read_nxt = control_r.queue_write;
      scan_nxt = control_r.queue_write;
    end else if (rewind || (queue_pop && (control_r.queue_scan == control_r.queue_read))) begin
      scan_nxt = read_nxt;
    end

    control_nxt.queue_write = write_nxt;
    control_nxt.queue_read  = read_nxt;
    control_nxt.queue_scan  = scan_nxt;
    control_nxt.insert      = insert;
    control_nxt.start       = i_start;
    control_nxt.clear       = clear;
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

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    fv_tmr_reg #(
        .WIDTH      ($bits(bank_t)),
        .RESET_VALUE(BANK_RESET)
    ) u_state (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_tmr_n),
        .i_d       (bank_nxt[b]),
        .o_q       (bank_r[b]),
        .o_mismatch(bank_mismatch[b])
    );
  end

  // BANK INPUT REGISTERS
  corrected_hit_t [    BANKS-1:0] insert_hit_r;

  always_ff @(posedge i_clk) begin
    for (int b = 0; b < BANKS; b++) begin
      if (from_tap[b]) begin
        insert_hit_r[b] <= i_tap_hit;
      end else if (insert[b]) begin
        insert_hit_r[b] <= response_hit;
      end
    end
  end

  // OUTPUTS
  assign o_read_valid = fetch.busy && (fetch.reads_left != '0);
  assign o_read_address = fetch.address;
  assign o_abort = abort;
  assign o_busy = fetch.busy;
  assign o_insert = control_r.insert;
  assign o_insert_hit = insert_hit_r;
  assign o_start = control_r.start;
  assign o_clear = control_r.clear;
  assign o_mismatch = control_mismatch || view_mismatch || ahead_mismatch || (bank_mismatch != '0);

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [    BANKS-1:0] tap_loading;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      tap_loading[b] = (bank_r[b].state == BANK_TAP_LOADING);
    end
  end

  // One bank per event: a loaded or loading bank never shares its event with another one
  for (genvar a = 0; a < BANKS; a++) begin : g_pair_check
    for (genvar b = a + 1; b < BANKS; b++) begin : g_other
      a_one_bank_per_event :
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
          !((bank_r[a].state inside {BANK_TAP_LOADED, BANK_STORE_LOADING, BANK_STORE_LOADED})
            && (bank_r[b].state inside {BANK_TAP_LOADED, BANK_STORE_LOADING, BANK_STORE_LOADED})
            && (bank_r[a].tag == bank_r[b].tag) && (bank_r[a].hits == bank_r[b].hits)));
    end
  end

  for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
    a_state_legal :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_r[b].state inside {BANK_FREE, BANK_TAP_LOADING, BANK_TAP_LOADED, BANK_STORE_LOADING,
                                BANK_STORE_LOADED, BANK_CLUSTERING});

    a_start_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_start[b] |-> ((bank_r[b].state == BANK_CLUSTERING)
                        || (grant.valid && (grant.bank == CAM_BANK_W'(b)))));

    a_free_claimed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        i_free[b] |-> (bank_r[b].state == BANK_CLUSTERING));

    a_start_alone :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        control_r.start[b] |-> (!control_r.insert[b] && !control_r.clear[b]));

    a_hits_in_range :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        bank_r[b].hits <= CAM_COUNT_W'(ENTRIES));
  end

  a_tap_bank_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      tap.has_bank |-> (bank_r[tap.bank].state == BANK_TAP_LOADING));

  a_fetch_bank_loading :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch.busy |-> (bank_r[fetch.bank].state == BANK_STORE_LOADING));

  a_one_tap_bank :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(tap_loading));

  a_demand_served :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) demand |-> fetch_found);

  a_responses_follow_reads :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      fetch.busy |-> (fetch.responses_left >= fetch.reads_left));

  a_no_stray_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_response_valid |-> fetch.busy);

  a_tap_framed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tap_valid && (i_tap_kind != ITEM_START)) |-> tap.open);

  a_tap_start_closed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_tap_valid && (i_tap_kind == ITEM_START)) |-> !tap.open);

  a_inputs_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown(
      {i_tap_valid, i_claim, i_free, i_start, i_read_taken, i_response_valid, i_head_valid}
  ));
`endif

endmodule
