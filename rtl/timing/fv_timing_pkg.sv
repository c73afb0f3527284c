// Local types of the fast-command and timing unit.
package fv_timing_pkg;

  import fv_pkg::*;

  localparam int CAL_SLOTS = 4;  // calibration L1As waiting for their crossing
  localparam int ORBIT_MIN = 16;
  localparam int QUOTIENT_W = TAG_W - $clog2(ORBIT_MIN);  // bits of age / orbit_length
  localparam int REDUCE_STEPS_PER_STAGE = 2;
  localparam int REDUCE_STAGES = QUOTIENT_W / REDUCE_STEPS_PER_STAGE;

  // Time base and counters
  typedef struct packed {
    logic [TAG_W-1:0]       tag;
    logic [CROSSINGS_W-1:0] crossings;
    logic [BCID_W-1:0]      bcid;       // BCID of the current crossing before its own BC0
  } count_state_t;

  typedef struct packed {
    logic              decode;        // the cycle after phase 0, when the command acts
    logic [L1ID_W-1:0] l1id;
    logic              bc0_seen;
    logic              orbit_ended;   // the previous crossing had BCID orbit_length - 1
    logic              inject_armed;  // CAL decoded, inject from the next phase 0
    logic              self_pending;  // self-trigger waiting for the decode cycle
  } command_state_t;

  typedef struct packed {
    logic                 valid;
    logic [TAG_W-1:0]     due;      // crossing of the internal L1A
    logic [LATENCY_W-1:0] latency;  // LATENCY sampled with the CAL
    logic [CAL_SLOTS-1:0] ahead;    // waiting slots whose CAL came earlier
  } cal_slot_t;

  // Command word and the settings it is decoded with, captured in phase 0
  typedef struct packed {
    logic [COMMAND_W-1:0]   word;
    logic [SOURCE_W-1:0]    source;
    logic [LATENCY_W-1:0]   latency;
    logic [CAL_DELAY_W-1:0] cal_delay;
  } command_sample_t;

  // Pulses that travel with the trigger numbering
  typedef struct packed {
    logic trigger;
    logic ec0;
    logic link_reset;
  } command_pulse_t;

  // Trigger on its way through the BCID reduction
  typedef struct packed {
    logic [1:0]         trigger_type;
    logic [TAG_W-1:0]   tag;
    logic [L1ID_W-1:0]  l1id;
    logic [BCID_W-1:0]  bcid_now;
    logic [ORBIT_W-1:0] orbit_length;
    logic [TAG_W-1:0]   remainder;     // age(T), reduced modulo orbit_length step by step
  } trigger_stage_t;

endpackage
