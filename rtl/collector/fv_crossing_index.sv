// Per-crossing index of ring write pointers with its phase-1 read slot.
module fv_crossing_index (
    input  logic                                             i_clk,
    // The state takes the per-copy resets, and only the assertions read the voted one.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                                             i_rst_n,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                    [fv_pkg::TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic                                             i_run,
    input  fv_pkg::timebase_t                                i_timebase,
    input  logic                    [fv_pkg::RING_PTR_W-1:0] i_write_pointer,
    input  logic                                             i_retire_request,
    input  logic                    [     fv_pkg::TAG_W-1:0] i_retire_tag,
    output logic                                             o_retire_done,
    output fv_pkg::index_response_t                          o_retire_response,
    input  logic                                             i_lookup_request,
    input  logic                    [     fv_pkg::TAG_W-1:0] i_lookup_tag,
    output logic                                             o_lookup_done,
    output fv_pkg::index_response_t                          o_lookup_response,
    output logic                                             o_corrected,
    output logic                                             o_uncorrectable,
    output logic                                             o_mismatch
);

  import fv_pkg::*;

  localparam int STAGES = 3;  // slot to response: macro access, output register, decode

  // One stage of a read in flight.
  typedef struct packed {
    logic valid;
    logic retire;
  } read_stage_t;

  logic                               slot;
  logic                               retire_busy;
  logic                               lookup_busy;
  logic                               retire_ready;
  logic                               lookup_ready;
  logic                               grant_retire;
  logic                               grant_lookup;
  logic            [       TAG_W-1:0] read_tag;
  logic            [       TAG_W-1:0] read_age;
  logic            [INDEX_CODE_W-1:0] write_code;

  logic                               sram_enable;
  logic                               sram_write;
  logic            [       TAG_W-1:0] sram_address;
  index_word_t                        sram_wdata;
  index_word_t                        sram_rdata;

  read_stage_t     [      STAGES-1:0] stage_r;
  read_stage_t     [      STAGES-1:0] stage_nxt;

  logic            [             1:0] unwritten_r;
  index_word_t                        rdata_r;
  logic            [  RING_PTR_W-1:0] decoded_pointer;
  logic                               decoded_corrected;
  logic                               decoded_uncorrectable;
  index_response_t                    response_r;

  // WRITE IN PHASE 0
  fv_secded_enc #(
      .DATA_W(RING_PTR_W)
  ) u_encode (
      .i_data(i_write_pointer),
      .o_code(write_code)
  );

  // SLOT ARBITRATION IN PHASE 1
  // A requester is not served again while its last read is in flight, because it holds the
  // request until the response comes back. A lookup goes first, but the read it starts keeps it
  // busy through the next slot, which then goes to a waiting retirement.
  always_comb begin
    retire_busy = 1'b0;
    lookup_busy = 1'b0;
    for (int stage = 0; stage < STAGES; stage++) begin
      retire_busy = retire_busy || (stage_r[stage].valid && stage_r[stage].retire);
      lookup_busy = lookup_busy || (stage_r[stage].valid && !stage_r[stage].retire);
    end
  end

  assign slot = !i_timebase.phase0 && i_run;
  assign retire_ready = i_retire_request && !retire_busy;
  assign lookup_ready = i_lookup_request && !lookup_busy;
  assign grant_retire = slot && retire_ready && !lookup_ready;
  assign grant_lookup = slot && lookup_ready;
  assign read_tag = grant_retire ? i_retire_tag : i_lookup_tag;

  // INDEX MACRO
  assign sram_enable = (i_timebase.phase0 && i_run) || grant_retire || grant_lookup;
  assign sram_write = i_timebase.phase0;
  assign sram_address = i_timebase.phase0 ? i_timebase.tag : read_tag;
  assign sram_wdata = '{pointer: i_write_pointer, code: write_code};

  fv_sram_sp #(
      .DEPTH(INDEX_DEPTH),
      .WIDTH(INDEX_WORD_W)
  ) u_index (
      .i_clk    (i_clk),
      .i_enable (sram_enable),
      .i_write  (sram_write),
      .i_address(sram_address),
      .i_wdata  (sram_wdata),
      .o_rdata  (sram_rdata)
  );

  // READ PIPELINE
  assign stage_nxt[0] = '{valid: grant_retire || grant_lookup, retire: grant_retire};
  for (genvar stage = 1; stage < STAGES; stage++) begin : g_stage
    assign stage_nxt[stage] = stage_r[stage-1];
  end

  fv_tmr_reg #(
      .WIDTH($bits(stage_r))
  ) u_slot_state (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (stage_nxt),
      .o_q       (stage_r),
      .o_mismatch(o_mismatch)
  );

  // An entry is unwritten when it is older than the crossings seen since reset.
  assign read_age = tag_age(i_timebase.tag, read_tag);

  always_ff @(posedge i_clk) begin
    unwritten_r <= {unwritten_r[0], {1'b0, read_age} >= i_timebase.crossings};
    if (stage_r[0].valid) begin
      rdata_r <= sram_rdata;
    end
  end

  fv_secded_dec #(
      .DATA_W(RING_PTR_W)
  ) u_decode (
      .i_data         (rdata_r.pointer),
      .i_code         (rdata_r.code),
      .o_data         (decoded_pointer),
      .o_corrected    (decoded_corrected),
      .o_uncorrectable(decoded_uncorrectable)
  );

  always_ff @(posedge i_clk) begin
    if (stage_r[1].valid) begin
      response_r <= '{
          pointer: decoded_pointer,
          corrected: decoded_corrected,
          error: decoded_uncorrectable,
          unwritten: unwritten_r[1]
      };
    end
  end

  // RESPONSE
  assign o_retire_done = stage_r[STAGES-1].valid && stage_r[STAGES-1].retire;
  assign o_lookup_done = stage_r[STAGES-1].valid && !stage_r[STAGES-1].retire;
  assign o_retire_response = response_r;
  assign o_lookup_response = response_r;

  // Entries never written hold old contents, so their check bits count nothing.
  assign o_corrected = stage_r[STAGES-1].valid && response_r.corrected && !response_r.unwritten;
  assign o_uncorrectable = stage_r[STAGES-1].valid && response_r.error && !response_r.unwritten;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_read_not_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (sram_enable && !sram_write) |-> !i_timebase.phase0);

  // The phase runs on through reset, and the disable term reads the reset after the edge, which
  // has already risen for an attempt from the last reset cycle. The antecedent therefore takes
  // the sampled reset too, which is high exactly when the run flag is.
  a_write_in_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && i_timebase.phase0) |-> (sram_enable && sram_write));

  a_one_read_per_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(grant_retire && grant_lookup));

  // With slots two cycles apart, a retirement passed over in one slot is served in the next, so
  // it waits at most one crossing for the slot.
  logic retire_passed_over;
  assign retire_passed_over = slot && retire_ready && !grant_retire;

  a_retire_served_next_slot :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      retire_passed_over ##1 !slot ##1 slot |-> grant_retire);

  a_one_response :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_retire_done && o_lookup_done));

  a_retire_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_retire_done |=> !o_retire_done);

  a_lookup_done_pulse :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_lookup_done |=> !o_lookup_done);

  a_retire_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_retire_request && !o_retire_done) |=> (i_retire_request && $stable(
      i_retire_tag
  )));

  a_lookup_request_held :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_lookup_request && !o_lookup_done) |=> (i_lookup_request && $stable(
      i_lookup_tag
  )));
`endif

endmodule
