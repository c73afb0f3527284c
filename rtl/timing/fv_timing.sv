// Fast-command decoder, time base, BCID and L1ID counters and trigger sources.
module fv_timing
  import fv_pkg::*;
  import fv_timing_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    input  logic         [ TMR_COPIES-1:0] i_rst_tmr_n,
    input  logic         [ TMR_COPIES-1:0] i_release_tmr_n,
    input  logic                           i_bc_strobe,
    input  logic         [  COMMAND_W-1:0] i_command,
    // The unit reads the trigger, calibration and orbit settings only.
    /* verilator lint_off UNUSEDSIGNAL */
    input  config_t                        i_config,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           i_hit_count_valid,
    input  logic         [HIT_COUNT_W-1:0] i_hit_count,
    input  logic         [      TAG_W-1:0] i_hit_count_tag,
    output timebase_t                      o_timebase,
    output logic                           o_trigger_valid,
    output trigger_t                       o_trigger,
    output logic                           o_accepted,
    output logic         [      TAG_W-1:0] o_accepted_tag,
    output logic         [  LATENCY_W-1:0] o_latency,          // sampled with the last command
    output logic                           o_ec0,
    output logic                           o_link_reset,
    output logic         [     PIXELS-1:0] o_inject,
    output count_steps_t                   o_count_steps
);

  localparam logic [COMMAND_W-1:0] IDLE_WORD = COMMAND_CODE[CMD_IDLE];
  localparam logic [TMR_COPIES-1:0] NO_RESET = '1;
  localparam int TMR_REGISTERS = 4 + CAL_SLOTS;

  logic [TMR_REGISTERS-1:0] mismatch;

  // OUT OF RESET
  logic                     run;

  fv_run_flag u_run_flag (
      .i_clk          (i_clk),
      .i_release_tmr_n(i_release_tmr_n),
      .o_run          (run)
  );

  // PHASE
  // The phase register is reset through its next value, because during reset it follows the
  // strobe. Out of reset a strobe always starts a crossing, so a strobe in a predicted phase-1
  // cycle gives one crossing of three cycles, and a missing strobe lets the phase run on.
  logic phase_r;
  logic phase_nxt;
  logic strobe_error;

  assign phase_nxt = run ? (!phase_r && !i_bc_strobe) : !i_bc_strobe;
  assign strobe_error = run && (i_bc_strobe != phase_r);

  fv_tmr_reg #(
      .WIDTH(1)
  ) u_phase (
      .i_clk     (i_clk),
      .i_rst_n   (NO_RESET),
      .i_d       (phase_nxt),
      .o_q       (phase_r),
      .o_mismatch(mismatch[0])
  );

  // TRIPLICATED STATE
  count_state_t                   count_r;
  count_state_t                   count_nxt;
  command_state_t                 command_r;
  command_state_t                 command_nxt;
  cal_slot_t      [CAL_SLOTS-1:0] slot_r;
  cal_slot_t      [CAL_SLOTS-1:0] slot_nxt;

  // Tag, crossings and BCID count the crossings entered since reset. They are reset through
  // their next value, so the edge that ends reset already counts a phase 0 it enters.
  fv_tmr_reg #(
      .WIDTH($bits(count_state_t))
  ) u_count (
      .i_clk     (i_clk),
      .i_rst_n   (NO_RESET),
      .i_d       (count_nxt),
      .o_q       (count_r),
      .o_mismatch(mismatch[1])
  );

  fv_tmr_reg #(
      .WIDTH($bits(command_state_t))
  ) u_command (
      .i_clk     (i_clk),
      .i_rst_n   (i_rst_tmr_n),
      .i_d       (command_nxt),
      .o_q       (command_r),
      .o_mismatch(mismatch[2])
  );

  for (genvar k = 0; k < CAL_SLOTS; k++) begin : g_slot
    fv_tmr_reg #(
        .WIDTH($bits(cal_slot_t))
    ) u_slot (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_tmr_n),
        .i_d       (slot_nxt[k]),
        .o_q       (slot_r[k]),
        .o_mismatch(mismatch[4+k])
    );
  end

  // COMMAND SAMPLE
  // The settings are captured with the word, so a register write acts on commands sampled
  // after it.
  command_sample_t sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sample_r <= '{word: IDLE_WORD, default: '0};
    end else if (phase_r) begin
      sample_r.word <= i_command;
      sample_r.source <= i_config.source;
      sample_r.latency <= i_config.latency;
      sample_r.cal_delay <= i_config.cal_delay;
    end
  end

  // DECODE
  command_e command;
  logic     command_valid;
  logic     command_corrected;
  logic     decode;
  logic     active;

  fv_command_decode u_decode (
      .i_word     (sample_r.word),
      .o_command  (command),
      .o_valid    (command_valid),
      .o_corrected(command_corrected)
  );

  assign decode = command_r.decode;
  assign active = decode && command_valid;

  logic is_l1a;
  logic is_bc0;
  logic is_ec0;
  logic is_cal;
  logic is_link_reset;
  logic is_reserved;

  assign is_l1a = active && (command == CMD_L1A || command == CMD_L1A_BC0);
  assign is_bc0 = active && (command == CMD_BC0 || command == CMD_L1A_BC0 || command == CMD_BC0_EC0);
  assign is_ec0 = active && (command == CMD_EC0 || command == CMD_BC0_EC0);
  assign is_cal = active && command == CMD_CAL;
  assign is_link_reset = active && command == CMD_LINK_RESET;
  assign is_reserved = active && command >= CMD_RESERVED_8;

  logic source_external;
  logic source_self;
  logic source_calibration;

  assign source_external = sample_r.source == SOURCE_EXTERNAL;
  assign source_self = sample_r.source == SOURCE_SELF;
  assign source_calibration = sample_r.source == SOURCE_CALIBRATION;

  // BCID
  logic [BCID_W-1:0] bcid_now;
  logic [BCID_W-1:0] bcid_following;
  logic [  BCID_W:0] bcid_next_raw;
  logic              orbit_end;
  logic              off_orbit;

  // After a lowering of orbit_length below the count, the count wraps at the next crossing.
  assign bcid_now = is_bc0 ? '0 : count_r.bcid;
  assign bcid_next_raw = {1'b0, bcid_now} + 1'b1;
  assign orbit_end = bcid_next_raw == {1'b0, i_config.orbit_length};
  assign bcid_following = bcid_next_raw >= {1'b0, i_config.orbit_length} ? '0 : bcid_now + 1'b1;
  assign off_orbit = is_bc0 && command_r.bc0_seen && !command_r.orbit_ended;

  // TIME BASE
  always_comb begin
    if (!run) begin
      count_nxt.tag = TAG_W'(phase_nxt);
      count_nxt.crossings = CROSSINGS_W'(phase_nxt);
      count_nxt.bcid = BCID_W'(phase_nxt);
    end else begin
      count_nxt.tag = count_r.tag + TAG_W'(phase_nxt);
      count_nxt.crossings = count_r.crossings;
      if (phase_nxt && count_r.crossings != CROSSINGS_W'(TAG_MODULUS)) begin
        count_nxt.crossings = count_r.crossings + 1'b1;
      end
      count_nxt.bcid = phase_nxt ? bcid_following : bcid_now;
    end
  end

  assign o_timebase.phase0 = phase_r;
  assign o_timebase.tag = count_r.tag;
  assign o_timebase.crossings = count_r.crossings;

  // CALIBRATION SLOTS
  logic [   CAL_SLOTS-1:0] slot_valid;
  logic [   CAL_SLOTS-1:0] slot_due;
  logic [   CAL_SLOTS-1:0] slot_first;
  logic [   CAL_SLOTS-1:0] slot_free;
  logic [   CAL_SLOTS-1:0] slot_pick;
  logic [COUNT_STEP_W-1:0] due_count;
  logic                    cal_due;
  logic                    cal_schedule;
  logic                    cal_refused;
  logic [       TAG_W-1:0] cal_crossing;
  logic [   LATENCY_W-1:0] cal_latency;

  // Of two L1As due in one crossing, the one of the earlier CAL is taken and the other ignored.
  // A slot whose L1A falls due is free for a CAL of the same crossing.
  for (genvar k = 0; k < CAL_SLOTS; k++) begin : g_due
    assign slot_valid[k] = slot_r[k].valid;
    assign slot_due[k]   = decode && slot_r[k].valid && (slot_r[k].due == count_r.tag);
    assign slot_free[k]  = !slot_r[k].valid || slot_due[k];
    assign slot_first[k] = slot_due[k] && !(|(slot_due & slot_r[k].ahead));
  end

  assign slot_pick = slot_free & (~slot_free + 1'b1);
  assign cal_due = |slot_due;
  assign cal_schedule = is_cal && source_calibration;
  assign cal_refused = cal_schedule && !(|slot_free);
  assign cal_crossing = count_r.tag + 1'b1 + TAG_W'(sample_r.cal_delay);

  always_comb begin
    due_count = '0;
    for (int k = 0; k < CAL_SLOTS; k++) begin
      due_count = due_count + COUNT_STEP_W'(slot_due[k]);
    end
  end

  // LATENCY of the CAL
  always_comb begin
    cal_latency = '0;
    for (int k = 0; k < CAL_SLOTS; k++) begin
      cal_latency = cal_latency | (slot_first[k] ? slot_r[k].latency : '0);
    end
  end

  // A slot leaving clears its bit in the others, so a CAL that takes its place later counts as
  // the later one.
  for (genvar k = 0; k < CAL_SLOTS; k++) begin : g_slot_next
    always_comb begin
      slot_nxt[k] = slot_r[k];
      slot_nxt[k].ahead = slot_r[k].ahead & ~slot_due;
      if (slot_due[k]) begin
        slot_nxt[k].valid = 1'b0;
      end
      if (cal_schedule && slot_pick[k]) begin
        slot_nxt[k].valid = 1'b1;
        slot_nxt[k].due = cal_crossing;
        slot_nxt[k].latency = sample_r.latency;
        slot_nxt[k].ahead = slot_valid & ~slot_due;
      end
    end
  end

  // SELF-TRIGGER
  // A count that reaches the threshold waits for the next decode cycle. A second one arriving
  // before that is counted as ignored.
  logic [TAG_W-1:0] self_tag_r;
  logic             self_hit;
  logic             self_held;
  logic             self_lost;

  assign self_hit = i_hit_count_valid && (i_config.source == SOURCE_SELF) &&
      (i_hit_count >= i_config.self_threshold);
  assign self_held = command_r.self_pending && !decode;
  assign self_lost = self_hit && self_held;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      self_tag_r <= '0;
    end else if (self_hit && !self_held) begin
      self_tag_r <= i_hit_count_tag;
    end
  end

  // ACCEPTANCE
  logic                    take_external;
  logic                    take_self;
  logic                    take_cal;
  logic                    accept;
  logic [COUNT_STEP_W-1:0] ignored;

  assign take_external = is_l1a && source_external;
  assign take_self = decode && command_r.self_pending && source_self;
  assign take_cal = cal_due && source_calibration;
  assign accept = take_external || take_self || take_cal;

  assign ignored = COUNT_STEP_W'(is_l1a && !source_external) +
      COUNT_STEP_W'(decode && command_r.self_pending && !source_self) + COUNT_STEP_W'(self_lost) +
      COUNT_STEP_W'(cal_refused) + due_count - COUNT_STEP_W'(take_cal);

  always_comb begin
    command_nxt.decode = phase_r;
    command_nxt.l1id   = command_r.l1id;
    if (is_ec0) begin
      command_nxt.l1id = '0;
    end else if (accept) begin
      command_nxt.l1id = command_r.l1id + 1'b1;
    end
    command_nxt.bc0_seen = command_r.bc0_seen || is_bc0;
    command_nxt.orbit_ended = phase_nxt ? orbit_end : command_r.orbit_ended;
    command_nxt.inject_armed = !phase_nxt && (command_r.inject_armed || is_cal);
    command_nxt.self_pending = self_held || self_hit;
  end

  // TRIGGER
  command_pulse_t pulse;
  trigger_stage_t candidate;
  command_pulse_t pulse_out;

  assign pulse.trigger = accept;
  assign pulse.ec0 = is_ec0;
  assign pulse.link_reset = is_link_reset;

  // A calibration trigger keeps the LATENCY of its CAL.
  logic [LATENCY_W-1:0] trigger_latency;

  assign trigger_latency = take_cal ? cal_latency : sample_r.latency;

  always_comb begin
    candidate.l1id = command_r.l1id;
    candidate.bcid_now = bcid_now;
    candidate.orbit_length = i_config.orbit_length;
    if (take_self) begin
      candidate.trigger_type = TRIGGER_SELF;
      candidate.tag = self_tag_r;
      candidate.remainder = count_r.tag - self_tag_r;
    end else begin
      candidate.trigger_type = take_cal ? TRIGGER_CALIBRATION : TRIGGER_EXTERNAL;
      candidate.tag = count_r.tag - TAG_W'(trigger_latency);
      candidate.remainder = TAG_W'(trigger_latency);
    end
  end

  fv_trigger_bcid u_trigger_bcid (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_rst_tmr_n   (i_rst_tmr_n),
      .i_pulse       (pulse),
      .i_stage       (candidate),
      .o_pulse       (pulse_out),
      .o_trigger     (o_trigger),
      .o_accepted    (o_accepted),
      .o_accepted_tag(o_accepted_tag),
      .o_mismatch    (mismatch[3])
  );

  assign o_trigger_valid = pulse_out.trigger;
  assign o_latency = sample_r.latency;
  assign o_ec0 = pulse_out.ec0;
  assign o_link_reset = pulse_out.link_reset;

  // INJECTION
  logic [PIXELS-1:0] inject_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      inject_r <= '0;
    end else if (phase_nxt) begin
      inject_r <= (command_r.inject_armed || is_cal) ? i_config.inject_enable : '0;
    end
  end

  assign o_inject = inject_r;

  // COUNT STEPS
  count_steps_t steps_nxt;
  count_steps_t steps_r;

  always_comb begin
    steps_nxt = '0;
    steps_nxt[COUNT_STROBE_ERROR] = COUNT_STEP_W'(strobe_error);
    steps_nxt[COUNT_COMMAND_CORRECTED] = COUNT_STEP_W'(decode && command_corrected);
    steps_nxt[COUNT_COMMAND_ERROR] = COUNT_STEP_W'(decode && !command_valid);
    steps_nxt[COUNT_COMMAND_RESERVED] = COUNT_STEP_W'(is_reserved);
    steps_nxt[COUNT_BC0_OFF_ORBIT] = COUNT_STEP_W'(off_orbit);
    steps_nxt[COUNT_IGNORED_L1A] = ignored;
    steps_nxt[COUNT_TMR_TIMING] = COUNT_STEP_W'(|mismatch);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      steps_r <= '0;
    end else begin
      steps_r <= steps_nxt;
    end
  end

  assign o_count_steps = steps_r;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_phase_alternates :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_timebase.phase0 |=> !o_timebase.phase0);

  // A phase 0 in the last reset cycle is not decoded. The disable term reads the reset after the
  // edge, which has risen by then, so the antecedent takes the sampled reset.
  a_decode_follows_phase0 :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      (i_rst_n && o_timebase.phase0) |=> decode);

  a_tag_holds :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !o_timebase.phase0 |-> $stable(
      o_timebase.tag
  ));

  a_tag_advances :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && o_timebase.phase0 |-> o_timebase.tag == $past(
      o_timebase.tag
  ) + 1'b1);

  a_one_source :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {take_external, take_self, take_cal}
  ));

  a_accept_in_decode :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) accept |-> decode);

  a_trigger_spacing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_trigger_valid |=> !o_trigger_valid);

  a_orbit_in_range :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_config.orbit_length >= ORBIT_W'(ORBIT_MIN));

  a_one_first_cal :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) cal_due |-> $onehot(slot_first));

  a_source_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_config.source != SOURCE_W'(3));
`endif

endmodule
