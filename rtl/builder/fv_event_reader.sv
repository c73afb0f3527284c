// Reads one event from the quadrant FIFOs in order, checks each word and the end-marker slots.
module fv_event_reader (
    input  logic                                             i_clk,
    input  logic                                             i_rst_n,
    input  logic                [    fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    // event control from the framer
    input  logic                                             i_start,
    input  logic                [fv_pkg::TRIGGER_SLOT_W-1:0] i_slot,
    input  logic                                             i_drain,
    input  logic                                             i_release,
    // quadrant FIFOs
    input  logic                [     fv_pkg::QUADRANTS-1:0] i_empty,
    input  fv_pkg::event_word_t [     fv_pkg::QUADRANTS-1:0] i_head,
    output logic                [     fv_pkg::QUADRANTS-1:0] o_pop,
    // hit held for the framer, as an event codeword
    output logic                                             o_hit_valid,
    output fv_pkg::event_word_t                              o_hit,
    input  logic                                             i_hit_take,
    // event result
    output logic                                             o_done,
    output logic                [        fv_pkg::LINK_W-1:0] o_status,
    // counter steps
    output logic                                             o_corrected,
    output logic                                             o_uncorrectable,
    output logic                                             o_slot_mismatch,
    output logic                                             o_mismatch
);

  import fv_pkg::*;

  typedef enum logic [1:0] {
    READER_IDLE = 2'd0,
    READER_READ = 2'd1,
    READER_DONE = 2'd2
  } reader_state_e;

  typedef struct packed {
    reader_state_e             state;
    logic [QUADRANT_W-1:0]     quadrant;
    logic [TRIGGER_SLOT_W-1:0] slot;
    logic                      drain;      // discard hits of an abandoned frame
    logic                      hit_valid;
  } control_t;

  localparam control_t CONTROL_RESET = '{
      state: READER_IDLE,
      quadrant: '0,
      slot: '0,
      drain: 1'b0,
      hit_valid: 1'b0
  };

  control_t                         control_r;
  control_t                         control_nxt;
  logic                             present;
  event_word_t                      hit_r  /* verilator public_flat_rw */;
  logic        [  EVENT_CODE_W-1:0] hit_code;
  logic        [        LINK_W-1:0] status_r;
  logic        [        LINK_W-1:0] status_nxt;

  event_data_t [     QUADRANTS-1:0] head_data;
  logic        [     QUADRANTS-1:0] head_corrected;
  logic        [     QUADRANTS-1:0] head_uncorrectable;
  event_data_t                      data;
  logic                             corrected;
  logic                             uncorrectable;
  // The quadrant hit count and reserved bits of a marker are not checked here.
  /* verilator lint_off UNUSEDSIGNAL */
  end_marker_t                      marker;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [TRIGGER_SLOT_W-1:0] slot_offset;
  logic                             hit_space;
  logic                             consume;
  logic                             load_hit;
  logic                             end_quadrant;
  logic                             marker_flagged;

  // CHECK
  // Every FIFO head has its own decoder, which starts at the head register. Only the results wait
  // for the voted quadrant select, which keeps the pop decision within the cycle.
  for (genvar q = 0; q < QUADRANTS; q++) begin : g_check
    fv_secded_dec #(
        .DATA_W(EVENT_DATA_W)
    ) u_check (
        .i_data         (i_head[q].data),
        .i_code         (i_head[q].code),
        .o_data         (head_data[q]),
        .o_corrected    (head_corrected[q]),
        .o_uncorrectable(head_uncorrectable[q])
    );
  end

  // OLDEST ENTRY OF THE QUADRANT
  // An entry leaves its FIFO only when the decision below consumes it, so an end marker of a
  // later trigger can stay in place.
  assign data           = head_data[control_r.quadrant];
  assign corrected      = head_corrected[control_r.quadrant];
  assign uncorrectable  = head_uncorrectable[control_r.quadrant];
  assign present        = (control_r.state == READER_READ) && !i_empty[control_r.quadrant];

  assign marker         = end_marker_t'(data.payload);
  // Slots count modulo 32, so an offset in the upper half is taken as an older marker.
  assign slot_offset    = marker.slot - control_r.slot;
  assign marker_flagged = |marker.status;
  assign hit_space      = !control_r.hit_valid || i_hit_take;

  // DECIDE
  always_comb begin
    consume         = 1'b0;
    load_hit        = 1'b0;
    end_quadrant    = 1'b0;
    o_slot_mismatch = 1'b0;
    if (present) begin
      if (uncorrectable) begin
        consume = 1'b1;
      end else if (!data.marker) begin
        consume  = control_r.drain || hit_space;
        load_hit = !control_r.drain && hit_space;
      end else if (slot_offset == '0) begin
        consume      = 1'b1;
        end_quadrant = 1'b1;
      end else if (slot_offset[TRIGGER_SLOT_W-1]) begin
        // older marker, left behind by an earlier trigger
        consume         = 1'b1;
        o_slot_mismatch = 1'b1;
      end else begin
        // newer marker stays for its own trigger
        end_quadrant    = 1'b1;
        o_slot_mismatch = 1'b1;
      end
    end
  end

  assign o_corrected = consume && corrected && !uncorrectable;
  assign o_uncorrectable = consume && uncorrectable;

  for (genvar q = 0; q < QUADRANTS; q++) begin : g_pop
    assign o_pop[q] = consume && (control_r.quadrant == QUADRANT_W'(q));
  end

  // STATUS
  always_comb begin
    status_nxt = status_r;
    if (i_start) begin
      status_nxt = '0;
    end
    if (o_uncorrectable) begin
      status_nxt[STATUS_HIT_ERROR] = 1'b1;
    end
    if (o_slot_mismatch) begin
      status_nxt[STATUS_SLOT_MISMATCH] = 1'b1;
    end
    if (end_quadrant && !o_slot_mismatch) begin
      status_nxt[STATUS_DROPPED] = status_r[STATUS_DROPPED] | marker.status.dropped;
      status_nxt[STATUS_LATE] = status_r[STATUS_LATE] | marker.status.late;
      status_nxt[STATUS_EXPIRED] = status_r[STATUS_EXPIRED] | marker.status.expired;
      status_nxt[STATUS_INDEX_ERROR] = status_r[STATUS_INDEX_ERROR] | marker.status.index_error;
      status_nxt[STATUS_HIT_ERROR] = status_r[STATUS_HIT_ERROR] | marker.status.hit_error;
      status_nxt[STATUS_ENTRY_ERROR] = status_r[STATUS_ENTRY_ERROR] | marker.status.entry_error;
      status_nxt[STATUS_QUADRANT_LSB+int'(control_r.quadrant)] =
          status_r[STATUS_QUADRANT_LSB+int'(control_r.quadrant)] | marker_flagged;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r <= '0;
    end else begin
      status_r <= status_nxt;
    end
  end

  assign o_status = status_r;

  // HIT REGISTER
  // The hit is held as a new codeword of the corrected word. Holding the FIFO word as read would
  // let an error already corrected here add up with an upset in the hold.
  fv_secded_enc #(
      .DATA_W(EVENT_DATA_W)
  ) u_hit_code (
      .i_data(data),
      .o_code(hit_code)
  );

  always_ff @(posedge i_clk) begin
    if (load_hit) begin
      hit_r.data <= data;
      hit_r.code <= hit_code;
    end
  end

  assign o_hit = hit_r;
  assign o_hit_valid = control_r.hit_valid;

  // CONTROL
  always_comb begin
    control_nxt = control_r;

    if (load_hit) begin
      control_nxt.hit_valid = 1'b1;
    end else if (i_hit_take) begin
      control_nxt.hit_valid = 1'b0;
    end

    // An unused state code can only come from upsets in two copies; finish the event.
    if (!(control_r.state inside {READER_IDLE, READER_READ, READER_DONE})) begin
      control_nxt.state = READER_DONE;
    end

    if (end_quadrant) begin
      if (control_r.quadrant == QUADRANT_W'(QUADRANTS - 1)) begin
        control_nxt.state = READER_DONE;
      end else begin
        control_nxt.quadrant = control_r.quadrant + 1'b1;
      end
    end

    // abandoned frame
    if (i_drain) begin
      control_nxt.drain     = 1'b1;
      control_nxt.hit_valid = 1'b0;
    end

    if (i_release) begin
      control_nxt.state = READER_IDLE;
      control_nxt.drain = 1'b0;
    end

    if (i_start) begin
      control_nxt = CONTROL_RESET;
      control_nxt.state = READER_READ;
      control_nxt.slot = i_slot;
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
      .o_mismatch(o_mismatch)
  );

  assign o_done = (control_r.state == READER_DONE);

  // ASSERTIONS
`ifndef SYNTHESIS
  a_start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start |-> (control_r.state == READER_IDLE));

  a_take_held_hit :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_hit_take |-> control_r.hit_valid);

  a_one_pop :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_pop));

  a_state_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      control_r.state inside {READER_IDLE, READER_READ, READER_DONE});

  a_no_hit_while_draining :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) control_r.drain |-> !load_hit);
`endif

endmodule
