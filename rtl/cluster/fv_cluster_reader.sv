// Event reader of the clusterer: store reads ahead of the output and the frame sequence.
module fv_cluster_reader
  import fv_cluster_pkg::*;
#(
    parameter int ENTRIES = CAM_ENTRIES  // per bank
) (
    input  logic                                          i_clk,
    input  logic                                          i_rst_n,
    input  logic            [fv_pkg::TMR_COPIES-1:0]      i_rst_tmr_n,
    // event list
    input  logic                                          i_head_valid,
    input  boundary_head_t                                i_head,
    output logic                                          o_head_pop,
    // store reads
    output logic                                          o_read_valid,
    output logic            [      STORE_ADDR_W-1:0]      o_read_address,
    input  logic                                          i_read_ready,
    input  logic                                          i_response_valid,
    input  store_response_t                               i_response,
    output logic                                          o_release,
    output logic            [       STORE_PTR_W-1:0]      o_release_words,
    output logic                                          o_idle,
    // banks
    output logic                                          o_claim,
    output logic            [      STORE_ADDR_W-1:0]      o_claim_start,
    output logic            [       CAM_COUNT_W-1:0]      o_claim_hits,
    input  logic                                          i_grant,
    input  logic            [        CAM_BANK_W-1:0]      i_grant_bank,
    input  logic                                          i_grant_error,
    output logic                                          o_position_valid,
    output logic            [      STORE_ADDR_W-1:0]      o_position,
    output logic            [         CAM_BANKS-1:0]      o_free,
    output logic            [         CAM_BANKS-1:0]      o_start,
    output logic            [        TIME_CUT_W-1:0]      o_time_cut,
    input  logic            [         CAM_BANKS-1:0]      i_record_valid,
    input  record_t         [         CAM_BANKS-1:0]      i_record,
    input  logic            [         CAM_BANKS-1:0][3:0] i_record_parity,
    output logic            [         CAM_BANKS-1:0]      o_record_ready,
    input  logic            [         CAM_BANKS-1:0]      i_done,
    input  logic            [         CAM_BANKS-1:0]      i_claim_error,
    // output items
    output logic                                          o_push,
    output out_item_t                                     o_push_item,
    input  logic                                          i_push_ready,
    // statistics
    output logic                                          o_count_overfull,
    output logic            [                   3:0]      o_count_cam_parity,
    output logic                                          o_count_claim_error,
    output logic                                          o_mismatch
);

  import fv_pkg::L1ID_W;
  import fv_pkg::LINK_W;

  localparam int RESPONSE_DEPTH = 8;  // covers the read latency and the response register
  localparam int RESPONSE_ADDR_W = 3;
  localparam int RESPONSE_PTR_W = RESPONSE_ADDR_W + 1;
  localparam int JOB_DEPTH = 4;
  localparam int JOB_ADDR_W = 2;
  localparam int JOB_PTR_W = JOB_ADDR_W + 1;
  localparam int SINGLE_WORDS_MAX = ENTRIES + 2;

  typedef enum logic [1:0] {
    JOB_EVENT = 2'd0,
    JOB_RUN   = 2'd1,
    JOB_LOST  = 2'd2
  } job_kind_e;

  typedef struct packed {
    job_kind_e              kind;
    logic                   cluster;   // clustered in a bank, otherwise sent as single hits
    logic                   overfull;
    logic [CAM_COUNT_W-1:0] hits;      // of a cluster event, worked out ahead of its claim
    boundary_t              entry;
  } job_t;

  typedef enum logic [1:0] {
    ISSUE_IDLE = 2'd0,
    ISSUE_READ = 2'd1,
    ISSUE_WAIT = 2'd2   // the popped head is still shown
  } issue_state_e;

  typedef enum logic [3:0] {
    FRAME_IDLE         = 4'd0,
    FRAME_RUN_HEADER   = 4'd1,
    FRAME_RUN_TRAILER  = 4'd2,
    FRAME_LOST_HEADER  = 4'd3,
    FRAME_LOST_TRAILER = 4'd4,
    FRAME_HEADER       = 4'd5,
    FRAME_SINGLES      = 4'd6,
    FRAME_CLAIM        = 4'd7,
    FRAME_CLUSTER      = 4'd8,
    FRAME_TRAILER      = 4'd9
  } frame_state_e;

  typedef struct packed {
    issue_state_e              state;
    logic [STORE_ADDR_W-1:0]   address;         // next read
    logic [STORE_ADDR_W-1:0]   end_address;
    logic [STORE_PTR_W-1:0]    reads_left;      // including the next read
    logic                      skip_hits;       // the next read is the start word of a bank event
    logic [RESPONSE_PTR_W-1:0] credits;         // reads outstanding or held
    logic [RESPONSE_PTR_W-1:0] response_write;
    logic [JOB_PTR_W-1:0]      job_write;
  } issue_t;

  typedef struct packed {
    frame_state_e              state;
    logic [RESPONSE_PTR_W-1:0] response_read;
    logic [JOB_PTR_W-1:0]      job_read;
    logic [STORE_PTR_W-1:0]    hits_left;
    logic                      claimed;         // the event's bank is granted and started
    logic [CAM_BANK_W-1:0]     bank;
    logic [L1ID_W-1:0]         l1id;
    logic [RUN_COUNT_W-1:0]    frames_left;
    logic                      second_part;     // run frames from L1ID 0 on
    logic                      position_valid;
    logic [STORE_ADDR_W-1:0]   position;        // events before this address need no bank
  } frame_t;

  localparam issue_t ISSUE_RESET = '{
      state: ISSUE_IDLE,
      address: '0,
      end_address: '0,
      reads_left: '0,
      skip_hits: 1'b0,
      credits: '0,
      response_write: '0,
      job_write: '0
  };

  localparam frame_t FRAME_RESET = '{
      state: FRAME_IDLE,
      response_read: '0,
      job_read: '0,
      hits_left: '0,
      claimed: 1'b0,
      bank: '0,
      l1id: '0,
      frames_left: '0,
      second_part: 1'b0,
      position_valid: 1'b0,
      position: '0
  };

  issue_t          issue_r;
  issue_t          issue_nxt;
  frame_t          frame_r;
  frame_t          frame_nxt;
  logic            issue_mismatch;
  logic            frame_mismatch;
  logic            response_pop;
  logic            job_pop;

  // ISSUER
  // Entries are read as a whole and each part takes the fields it needs.
  // verilator lint_off UNUSEDSIGNAL
  event_boundary_t head_event;
  // verilator lint_on UNUSEDSIGNAL
  job_t            job_new;
  logic            job_push;
  logic            job_full;
  logic            job_empty;
  logic            read_taken;

  assign head_event = i_head.entry.body.event_entry;
  assign job_full = (issue_r.job_write[JOB_ADDR_W-1:0] == frame_r.job_read[JOB_ADDR_W-1:0])
      && (issue_r.job_write[JOB_ADDR_W] != frame_r.job_read[JOB_ADDR_W]);
  assign job_empty = (issue_r.job_write == frame_r.job_read);

  assign o_read_valid = (issue_r.state == ISSUE_READ)
      && (issue_r.credits < RESPONSE_PTR_W'(RESPONSE_DEPTH));
  assign o_read_address = issue_r.address;
  assign read_taken = o_read_valid && i_read_ready;

  // job of the head entry
  always_comb begin
    job_new.overfull = (head_event.words > STORE_PTR_W'(SINGLE_WORDS_MAX));
    job_new.cluster = !head_event.singles && !job_new.overfull
        && (head_event.words > STORE_PTR_W'(2));
    job_new.hits = CAM_COUNT_W'(head_event.words - STORE_PTR_W'(2));
    job_new.entry = i_head.entry;
    if (i_head.uncorrectable) begin
      job_new.kind = JOB_LOST;
    end else if (i_head.entry.run) begin
      job_new.kind = JOB_RUN;
    end else begin
      job_new.kind = JOB_EVENT;
    end
  end

  // read stream
  // A bank event needs only its start and end words, the hits reach the bank elsewhere.
  always_comb begin
    issue_nxt  = issue_r;
    o_head_pop = 1'b0;
    job_push   = 1'b0;

    case (issue_r.state)
      ISSUE_IDLE: begin
        if (i_head_valid && !job_full) begin
          job_push   = 1'b1;
          o_head_pop = 1'b1;
          if (i_head.uncorrectable || i_head.entry.run) begin
            issue_nxt.state = ISSUE_WAIT;
          end else begin
            issue_nxt.state = ISSUE_READ;
            issue_nxt.address = head_event.start;
            issue_nxt.end_address = head_event.start + STORE_ADDR_W'(head_event.words - 1'b1);
            issue_nxt.skip_hits = job_new.cluster;
            issue_nxt.reads_left = job_new.cluster ? STORE_PTR_W'(2) : head_event.words;
          end
        end
      end

      ISSUE_READ: begin
        if (read_taken) begin
          issue_nxt.reads_left = issue_r.reads_left - 1'b1;
          issue_nxt.skip_hits = 1'b0;
          issue_nxt.address = issue_r.skip_hits ? issue_r.end_address : issue_r.address + 1'b1;
          if (issue_r.reads_left == STORE_PTR_W'(1)) begin
            issue_nxt.state = ISSUE_IDLE;
          end
        end
      end

      default: begin
        issue_nxt.state = ISSUE_IDLE;
      end
    endcase

    if (job_push) begin
      issue_nxt.job_write = issue_r.job_write + 1'b1;
    end
    if (i_response_valid) begin
      issue_nxt.response_write = issue_r.response_write + 1'b1;
    end
    issue_nxt.credits = issue_r.credits + RESPONSE_PTR_W'(read_taken)
        - RESPONSE_PTR_W'(response_pop);
  end

  fv_tmr_reg #(
      .WIDTH      ($bits(issue_t)),
      .RESET_VALUE(ISSUE_RESET)
  ) u_issue (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (issue_nxt),
      .o_q       (issue_r),
      .o_mismatch(issue_mismatch)
  );

  // JOB FIFO
  job_t job;

  fv_ram_flop #(
      .DEPTH      (JOB_DEPTH),
      .WIDTH      ($bits(job_t)),
      .READ_PORTS (1),
      .WRITE_PORTS(1)
  ) u_jobs (
      .i_clk          (i_clk),
      .i_write        (job_push),
      .i_write_address(issue_r.job_write[JOB_ADDR_W-1:0]),
      .i_wdata        (job_new),
      .i_read_address (frame_r.job_read[JOB_ADDR_W-1:0]),
      .o_rdata        (job)
  );

  // RESPONSE FIFO
  // A corrected word needs no action here, the store counts it.
  // verilator lint_off UNUSEDSIGNAL
  store_response_t                      response;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 response_valid;
  logic            [RESPONSE_PTR_W-1:0] response_level;

  fv_ram_flop #(
      .DEPTH      (RESPONSE_DEPTH),
      .WIDTH      ($bits(store_response_t)),
      .READ_PORTS (1),
      .WRITE_PORTS(1)
  ) u_responses (
      .i_clk          (i_clk),
      .i_write        (i_response_valid),
      .i_write_address(issue_r.response_write[RESPONSE_ADDR_W-1:0]),
      .i_wdata        (i_response),
      .i_read_address (frame_r.response_read[RESPONSE_ADDR_W-1:0]),
      .o_rdata        (response)
  );

  assign response_level = issue_r.response_write - frame_r.response_read;
  assign response_valid = (response_level != '0);

  // WORD FIELDS
  header_t         response_header;
  corrected_hit_t  response_hit;
  // verilator lint_off UNUSEDSIGNAL
  store_end_t      response_end;  // the hit count is checked by the receiver
  run_boundary_t   job_run;
  event_boundary_t job_event;
  // verilator lint_on UNUSEDSIGNAL

  assign response_header = response.data.body[$bits(header_t)-1:0];
  assign response_hit = response.data.body[$bits(corrected_hit_t)-1:0];
  assign response_end = response.data.body[$bits(store_end_t)-1:0];
  assign job_run = job.entry.body.run_entry;
  assign job_event = job.entry.body.event_entry;

  // RECORDS
  record_t single_record;
  record_t bank_record;
  logic    bank_record_valid;
  logic    bank_parity_error;
  logic    bank_done;
  logic    bank_claim_error;

  always_comb begin
    single_record         = '0;
    single_record.marker  = 1'b1;
    single_record.column  = response_hit.column;
    single_record.row     = response_hit.row;
    single_record.offset  = response_hit.offset;
    single_record.time_ps = response_hit.time_ps;
    single_record.tot_sum = TOT_SUM_W'(response_hit.tot);
    single_record.quality = response_hit.flags.cal_fallback || response_hit.flags.coef_error;
  end

  // The bank number has a spare code. It selects no record and ends the event with a claim
  // error, so a bad number can neither hang the reader nor pass unflagged.
  localparam int BANK_SLOTS = 1 << CAM_BANK_W;

  logic    [BANK_SLOTS-1:0]      record_valid_slots;
  record_t [BANK_SLOTS-1:0]      record_slots;
  logic    [BANK_SLOTS-1:0][3:0] record_parity_slots;
  logic    [BANK_SLOTS-1:0]      done_slots;
  logic    [BANK_SLOTS-1:0]      claim_error_slots;

  always_comb begin
    record_valid_slots = '0;
    record_slots = '0;
    record_parity_slots = '0;
    done_slots = '1;
    claim_error_slots = '1;
    for (int b = 0; b < CAM_BANKS; b++) begin
      record_valid_slots[b] = i_record_valid[b];
      record_slots[b] = i_record[b];
      record_parity_slots[b] = i_record_parity[b];
      done_slots[b] = i_done[b];
      claim_error_slots[b] = i_claim_error[b];
    end
  end

  assign bank_record_valid = record_valid_slots[frame_r.bank];
  assign bank_parity_error = (record_parity_slots[frame_r.bank] != '0);
  assign bank_done = done_slots[frame_r.bank];
  assign bank_claim_error = claim_error_slots[frame_r.bank];

  always_comb begin
    bank_record = record_slots[frame_r.bank];
    bank_record.quality = bank_record.quality || bank_parity_error;
  end

  // FRAME ITEMS
  logic    [LINK_W-1:0] event_status;
  logic    [LINK_W-1:0] run_status;
  header_t              run_header;
  logic                 internal_r;  // status bit 15 of the frame in progress
  logic                 done_error;  // claim error of a trailer sent with the done flag

  always_comb begin
    event_status = '0;
    event_status[ROC_STATUS_W-1:0] = response_end.roc_status;
    event_status[FLAG_INPUT_ERROR] = response_end.input_error;
    event_status[FLAG_TRUNCATED] = response_end.truncated;
    event_status[FLAG_OVERFULL] = job.overfull;
    event_status[FLAG_DROPPED] = job_event.run_overflow;
    event_status[FLAG_INTERNAL] = internal_r || response.uncorrectable || done_error;
    run_status = '0;
    run_status[ROC_STATUS_W-1:0] = job_run.roc_status;
    run_status[FLAG_DROPPED] = 1'b1;
    run_header = '0;
    run_header.l1id = frame_r.l1id;
  end

  assign done_error = (frame_r.state == FRAME_CLUSTER) && bank_claim_error;

  function automatic out_item_t header_item(input header_t header);
    out_item_t item;
    item = '0;
    item.kind = OUT_HEADER;
    item.payload.header.header = header;
    return item;
  endfunction

  function automatic out_item_t trailer_item(input logic [LINK_W-1:0] status);
    out_item_t item;
    item = '0;
    item.kind = OUT_TRAILER;
    item.payload.trailer.status = status;
    return item;
  endfunction

  function automatic out_item_t record_item(input record_t record);
    out_item_t item;
    item.kind = OUT_RECORD;
    item.payload.record = record;
    return item;
  endfunction

  // FRAME SEQUENCE
  // A bank event claims its bank from the first cycle on, so clustering overlaps the header.
  // A started bank leaves its idle loop state only after the start has arrived, which is at
  // least one cycle after the claim, so the done flag read in FRAME_CLUSTER is never an old one.
  logic                    frame_error;
  logic                    frame_begin;
  logic                    claim_now;
  logic                    claimed_now;
  logic [STORE_ADDR_W-1:0] event_end;

  assign event_end = job_event.start + STORE_ADDR_W'(job_event.words);

  // bank claim of the event at the job head
  assign claim_now = (job.kind == JOB_EVENT) && job.cluster && !job_empty && !frame_r.claimed
      && ((frame_r.state == FRAME_IDLE) || (frame_r.state == FRAME_HEADER)
          || (frame_r.state == FRAME_CLAIM));
  assign claimed_now = frame_r.claimed || (claim_now && i_grant);

  always_comb begin
    frame_nxt           = frame_r;
    response_pop        = 1'b0;
    job_pop             = 1'b0;
    frame_error         = 1'b0;
    frame_begin         = 1'b0;
    o_push              = 1'b0;
    o_push_item         = header_item('0);
    o_start             = '0;
    o_free              = '0;
    o_record_ready      = '0;
    o_release           = 1'b0;
    o_count_overfull    = 1'b0;
    o_count_cam_parity  = '0;
    o_count_claim_error = 1'b0;

    if (claim_now && i_grant) begin
      frame_nxt.claimed = 1'b1;
      frame_nxt.bank = i_grant_bank;
      o_start[i_grant_bank] = 1'b1;
      frame_error = i_grant_error;
    end

    case (frame_r.state)
      FRAME_IDLE: begin
        if (!job_empty) begin
          frame_begin = 1'b1;
          frame_nxt.hits_left = job_event.words - STORE_PTR_W'(2);
          frame_nxt.l1id = job_run.first_l1id;
          frame_nxt.frames_left = job_run.count;
          frame_nxt.second_part = 1'b0;
          if (job.kind == JOB_LOST) begin
            frame_nxt.state = FRAME_LOST_HEADER;
          end else if (job.kind == JOB_EVENT) begin
            frame_nxt.state = FRAME_HEADER;
            frame_nxt.position_valid = 1'b1;
            frame_nxt.position = job.cluster ? job_event.start : event_end;
          end else if (job_run.count != '0) begin
            frame_nxt.state = FRAME_RUN_HEADER;
          end else if (job_run.second_count != '0) begin
            frame_nxt.l1id = '0;
            frame_nxt.frames_left = job_run.second_count;
            frame_nxt.second_part = 1'b1;
            frame_nxt.state = FRAME_RUN_HEADER;
          end else begin
            job_pop = 1'b1;
          end
        end
      end

      FRAME_RUN_HEADER: begin
        if (i_push_ready) begin
          o_push = 1'b1;
          o_push_item = header_item(run_header);
          frame_nxt.state = FRAME_RUN_TRAILER;
        end
      end

      FRAME_RUN_TRAILER: begin
        if (i_push_ready) begin
          o_push = 1'b1;
          o_push_item = trailer_item(run_status);
          frame_nxt.state = FRAME_RUN_HEADER;
          frame_nxt.l1id = frame_r.l1id + 1'b1;
          frame_nxt.frames_left = frame_r.frames_left - 1'b1;
          if (frame_r.frames_left == RUN_COUNT_W'(1)) begin
            if (!frame_r.second_part && (job_run.second_count != '0)) begin
              frame_nxt.l1id = '0;
              frame_nxt.frames_left = job_run.second_count;
              frame_nxt.second_part = 1'b1;
            end else begin
              job_pop = 1'b1;
              frame_nxt.state = FRAME_IDLE;
            end
          end
        end
      end

      FRAME_LOST_HEADER: begin
        if (i_push_ready) begin
          o_push = 1'b1;
          o_push_item = header_item('0);
          frame_nxt.state = FRAME_LOST_TRAILER;
        end
      end

      FRAME_LOST_TRAILER: begin
        if (i_push_ready) begin
          o_push = 1'b1;
          o_push_item = trailer_item(LINK_W'(1) << FLAG_INTERNAL);
          job_pop = 1'b1;
          frame_nxt.state = FRAME_IDLE;
        end
      end

      FRAME_HEADER: begin
        if (i_push_ready && response_valid) begin
          o_push = 1'b1;
          o_push_item = header_item(response_header);
          response_pop = 1'b1;
          frame_error = frame_error || response.uncorrectable;
          if (job.cluster) begin
            frame_nxt.state = claimed_now ? FRAME_CLUSTER : FRAME_CLAIM;
          end else begin
            frame_nxt.state = (frame_r.hits_left == '0) ? FRAME_TRAILER : FRAME_SINGLES;
          end
        end
      end

      FRAME_SINGLES: begin
        if (i_push_ready && response_valid) begin
          o_push = !response.uncorrectable;
          o_push_item = record_item(single_record);
          response_pop = 1'b1;
          frame_error = response.uncorrectable;
          frame_nxt.hits_left = frame_r.hits_left - 1'b1;
          if (frame_r.hits_left == STORE_PTR_W'(1)) begin
            frame_nxt.state = FRAME_TRAILER;
          end
        end
      end

      FRAME_CLAIM: begin
        if (claimed_now) begin
          frame_nxt.state = FRAME_CLUSTER;
        end
      end

      // The trailer leaves with the done flag when the end word is there.
      FRAME_CLUSTER: begin
        o_record_ready[frame_r.bank] = i_push_ready;
        if (i_push_ready && bank_record_valid) begin
          o_push = 1'b1;
          o_push_item = record_item(bank_record);
          o_count_cam_parity = record_parity_slots[frame_r.bank];
          frame_error = bank_parity_error;
        end else if (bank_done) begin
          o_free[frame_r.bank] = 1'b1;
          o_count_claim_error = bank_claim_error;
          frame_error = bank_claim_error;
          frame_nxt.claimed = 1'b0;
          frame_nxt.position = event_end;
          frame_nxt.state = FRAME_TRAILER;
          if (i_push_ready && response_valid) begin
            o_push = 1'b1;
            o_push_item = trailer_item(event_status);
            response_pop = 1'b1;
            job_pop = 1'b1;
            o_release = 1'b1;
            o_count_overfull = job.overfull;
            frame_nxt.state = FRAME_IDLE;
          end
        end
      end

      FRAME_TRAILER: begin
        if (i_push_ready && response_valid) begin
          o_push = 1'b1;
          o_push_item = trailer_item(event_status);
          response_pop = 1'b1;
          job_pop = 1'b1;
          o_release = 1'b1;
          o_count_overfull = job.overfull;
          frame_nxt.state = FRAME_IDLE;
        end
      end

      default: begin
        frame_nxt.state = FRAME_IDLE;
      end
    endcase

    if (response_pop) begin
      frame_nxt.response_read = frame_r.response_read + 1'b1;
    end
    if (job_pop) begin
      frame_nxt.job_read = frame_r.job_read + 1'b1;
    end
  end

  fv_tmr_reg #(
      .WIDTH      ($bits(frame_t)),
      .RESET_VALUE(FRAME_RESET)
  ) u_frame (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (frame_nxt),
      .o_q       (frame_r),
      .o_mismatch(frame_mismatch)
  );

  assign o_claim = claim_now;
  assign o_claim_start = job_event.start;
  assign o_claim_hits = job.hits;
  assign o_position_valid = frame_r.position_valid;
  assign o_position = frame_r.position;
  assign o_time_cut = job_event.time_cut;
  assign o_release_words = job_event.words;
  assign o_idle = (issue_r.state == ISSUE_IDLE) && job_empty && (frame_r.state == FRAME_IDLE)
      && (issue_r.credits == '0);
  assign o_mismatch = issue_mismatch || frame_mismatch;

  // FRAME ERROR FLAG
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      internal_r <= 1'b0;
    end else if (frame_begin) begin
      internal_r <= frame_error;
    end else if (frame_error) begin
      internal_r <= 1'b1;
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  a_response_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_response_valid |-> (response_level < RESPONSE_PTR_W'(RESPONSE_DEPTH)));

  a_credits_bounded :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      issue_r.credits <= RESPONSE_PTR_W'(RESPONSE_DEPTH));

  a_responses_within_credits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response_level <= issue_r.credits);

  a_no_response_pop_when_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) response_pop |-> response_valid);

  a_no_job_push_when_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) job_push |-> !job_full);

  a_read_held_until_taken :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_read_valid && !i_read_ready) |=> (o_read_valid && $stable(
      o_read_address
  )));

  a_pop_valid_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_head_pop |-> i_head_valid);

  a_event_words :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (o_head_pop && !i_head.uncorrectable && !i_head.entry.run)
      |-> (head_event.words >= STORE_PTR_W'(2)));

  a_claim_hits :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_claim |-> ((o_claim_hits != '0) && (o_claim_hits <= CAM_COUNT_W'(ENTRIES))));

  a_push_has_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_push |-> i_push_ready);

  a_one_bank_action :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      o_start
  ) && $onehot0(
      o_free
  ) && ((o_start & o_free) == '0));

  a_cluster_claimed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (frame_r.state == FRAME_CLUSTER) |-> frame_r.claimed);

  a_states_legal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (issue_r.state != 2'd3) && (frame_r.state <= FRAME_TRAILER));
`endif

endmodule
