// Header BCID of a trigger, (BCID_now - age(T)) mod orbit_length, by pipelined subtraction.
module fv_trigger_bcid
  import fv_pkg::*;
  import fv_timing_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic           [TMR_COPIES-1:0] i_rst_tmr_n,
    input  command_pulse_t                  i_pulse,
    input  trigger_stage_t                  i_stage,
    output command_pulse_t                  o_pulse,
    output trigger_t                        o_trigger,
    output logic                            o_accepted,      // a cycle after the decode cycle
    output logic           [     TAG_W-1:0] o_accepted_tag,
    output logic                            o_mismatch
);

  localparam int DIVISOR_W = ORBIT_W + QUOTIENT_W;
  localparam int PULSE_STAGES = REDUCE_STAGES + 2;  // input, reductions, output

  // Subtract orbit_length * 2^shift when it fits. The age is below 1,024 and the orbit at least
  // 16 crossings, so shifts QUOTIENT_W-1 down to 0 leave the remainder.
  function automatic logic [TAG_W-1:0] reduce(
      input logic [TAG_W-1:0] remainder, input logic [ORBIT_W-1:0] orbit_length, input int shift);
    logic [DIVISOR_W-1:0] divisor;
    logic [    TAG_W-1:0] reduced;
    divisor = DIVISOR_W'(orbit_length) << shift;
    if (DIVISOR_W'(remainder) >= divisor) begin
      reduced = remainder - divisor[TAG_W-1:0];
    end else begin
      reduced = remainder;
    end
    return reduced;
  endfunction

  // PULSES
  command_pulse_t [PULSE_STAGES-1:0] pulse_r;
  command_pulse_t [PULSE_STAGES-1:0] pulse_nxt;
  logic           [PULSE_STAGES-1:0] mismatch;

  for (genvar s = 0; s < PULSE_STAGES; s++) begin : g_pulse
    if (s == 0) begin : g_first
      assign pulse_nxt[s] = i_pulse;
    end else begin : g_next
      assign pulse_nxt[s] = pulse_r[s-1];
    end

    fv_tmr_reg #(
        .WIDTH($bits(command_pulse_t))
    ) u_pulse (
        .i_clk     (i_clk),
        .i_rst_n   (i_rst_tmr_n),
        .i_d       (pulse_nxt[s]),
        .o_q       (pulse_r[s]),
        .o_mismatch(mismatch[s])
    );
  end

  assign o_pulse = pulse_r[PULSE_STAGES-1];
  assign o_mismatch = |mismatch;

  // REDUCTION
  trigger_stage_t [REDUCE_STAGES:0] stage_r;
  trigger_stage_t [REDUCE_STAGES:0] stage_nxt;

  assign stage_nxt[0] = i_stage;

  for (genvar s = 1; s <= REDUCE_STAGES; s++) begin : g_reduce
    always_comb begin
      stage_nxt[s] = stage_r[s-1];
      for (int step = 0; step < REDUCE_STEPS_PER_STAGE; step++) begin
        stage_nxt[s].remainder = reduce(
          stage_nxt[s].remainder,
          stage_r[s-1].orbit_length,
          QUOTIENT_W - 1 - (s - 1) * REDUCE_STEPS_PER_STAGE - step
        );
      end
    end
  end

  for (genvar s = 0; s <= REDUCE_STAGES; s++) begin : g_stage
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        stage_r[s] <= '0;
      end else if (pulse_nxt[s].trigger) begin
        stage_r[s] <= stage_nxt[s];
      end
    end
  end

  // FINAL SUBTRACTION
  trigger_stage_t               last_stage;
  logic           [ORBIT_W-1:0] remainder;
  logic           [ BCID_W-1:0] bcid;
  trigger_t                     trigger_r;

  assign last_stage = stage_r[REDUCE_STAGES];
  assign remainder  = ORBIT_W'(last_stage.remainder);

  always_comb begin
    if (last_stage.bcid_now >= remainder) begin
      bcid = last_stage.bcid_now - remainder;
    end else begin
      bcid = last_stage.bcid_now + last_stage.orbit_length - remainder;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      trigger_r <= '0;
    end else if (pulse_r[REDUCE_STAGES].trigger) begin
      trigger_r.trigger_type <= last_stage.trigger_type;
      trigger_r.tag <= last_stage.tag;
      trigger_r.l1id <= last_stage.l1id;
      trigger_r.bcid <= bcid;
    end
  end

  assign o_trigger = trigger_r;

  // FIRST STAGE
  // The matcher takes the trigger from the first stage, four cycles before the trigger leaves.
  assign o_accepted = pulse_r[0].trigger;
  assign o_accepted_tag = stage_r[0].tag;

  // ASSERTIONS
`ifndef SYNTHESIS
  a_remainder_reduced :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pulse_r[REDUCE_STAGES].trigger |-> remainder < last_stage.orbit_length);

  a_orbit_minimum :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_pulse.trigger |-> i_stage.orbit_length >= ORBIT_W'(ORBIT_MIN));
`endif

endmodule
