// Local types of the ring-buffer manager.
package fv_ring_pkg;

  import fv_pkg::*;

  localparam int RING_PAD_W = RING_WORD_W - HIT_CODEWORD_W;

  // Retire request towards the collector index slot
  typedef struct packed {
    logic             request;
    logic [TAG_W-1:0] tag;
  } retire_request_t;

  // Index response as registered on arrival
  typedef struct packed {
    logic                  valid;
    logic                  error;
    logic                  unwritten;
    logic [RING_PTR_W-1:0] pointer;
    logic [TAG_W-1:0]      tag;        // crossing that was requested
    logic                  newer;      // the crossing lies after the retire crossing
  } retire_response_t;

  typedef struct packed {
    logic             started;  // a response has moved the retire state since reset
    logic [TAG_W-1:0] tag;
  } retire_crossing_t;

  // Engine read pipeline
  typedef struct packed {
    logic accepted;   // SRAM read issued in the last cycle
    logic bank;
    logic returning;  // output register loaded in the last cycle
  } read_stage_t;

endpackage
