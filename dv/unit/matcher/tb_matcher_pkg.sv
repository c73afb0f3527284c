package tb_matcher_pkg;

  import fv_pkg::*;

  localparam int D = READOUT_DELAY;
  localparam int TAGS = TAG_MODULUS;

  // SECDED CODE
  // Written from the definition: data bits sit at the Hamming positions that are not powers of
  // two, check bit j is the parity of the positions with bit j set, and the top bit is the
  // parity of everything.
  function automatic int check_bits(input int data_w);
    int checks;
    checks = 0;
    while ((1 << checks) < data_w + checks + 1) begin
      checks++;
    end
    return checks;
  endfunction

  function automatic logic [7:0] secded_code(input logic [63:0] data, input int data_w);
    int         position;
    int         checks;
    logic [6:0] syndrome;
    logic       parity;
    position = 0;
    syndrome = '0;
    parity   = 1'b0;
    checks   = check_bits(data_w);
    for (int i = 0; i < data_w; i++) begin
      position++;
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      if (data[i]) begin
        syndrome ^= position[6:0];
        parity ^= 1'b1;
      end
    end
    parity ^= ^syndrome;
    return 8'((int'(parity) << checks) | int'(syndrome));
  endfunction

  function automatic hit_codeword_t encode_hit(input hit_t hit);
    hit_codeword_t word;
    word.hit  = hit;
    word.code = HIT_CODE_W'(secded_code(64'(hit), HIT_W));
    return word;
  endfunction

  function automatic logic [EVENT_CODE_W-1:0] event_code(input event_data_t data);
    return EVENT_CODE_W'(secded_code(64'(data), EVENT_DATA_W));
  endfunction

  // Nonnegative remainder
  function automatic int modulo(input int value, input int base);
    int result;
    result = value % base;
    return (result < 0) ? result + base : result;
  endfunction

  // Lint does not follow class members through handles, and the model classes live here.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off UNDRIVEN */
  /* verilator lint_off DECLFILENAME */

  // HIT MODES OF AN EXPECTED QUADRANT RESULT
  typedef enum int {
    HITS_EXACT,        // every stored in-window hit, in address order
    HITS_PREFIX,       // search aborted: a leading part of the exact list
    HITS_FROM_RETIRE,  // start clamped: in-window hits from the given address on
    HITS_NONE,
    HITS_ANY           // entry fields lost: only the count is checked
  } hit_mode_e;

  // A written ring word and what the model knows about it.
  class stored_hit;
    int   address;  // writes since reset
    int   tag;  // absolute crossing of the hit
    int   crossing;  // absolute write crossing
    hit_t hit;
    int   upset;  // bits flipped in the stored word: 0, 1 or 2
    int   delivered;  // times it reached an event FIFO
  endclass

  typedef stored_hit stored_hit_list[$];

  // One trigger as sent, with what each quadrant should report.
  class trigger_record;
    int index;
    int tag;  // absolute crossing T
    int l1id;
    int bcid;
    int trigger_type;
    int window_before;
    int window_after;
    int late_bound;
    int slot;
    int accept_cycle;
    bit placed;  // in the FIFO, not in a record
    // per quadrant
    hit_mode_e mode[QUADRANTS];
    int retire_from[QUADRANTS];
    logic [5:0] status[QUADRANTS];
    logic [5:0] status_mask[QUADRANTS];  // bits compared exactly
    bit late_free[QUADRANTS];  // late may be over-covered
    bit marker_seen[QUADRANTS];
    // head
    int head_expired;  // 0, 1, or -1 for either
    bit head_entry_error;
    int valid_cycle;  // first cycle seen at the head
    int closed_cycle;

    function new();
      for (int q = 0; q < QUADRANTS; q++) begin
        mode[q]        = HITS_EXACT;
        retire_from[q] = 0;
        status[q]      = '0;
        status_mask[q] = '1;
        late_free[q]   = 1'b0;
        marker_seen[q] = 1'b0;
      end
      head_expired     = 0;
      head_entry_error = 1'b0;
      valid_cycle      = -1;
      closed_cycle     = -1;
    endfunction

    function int close_age();
      return window_after + D + late_bound + 1;
    endfunction
  endclass

  // One trigger FIFO entry in order, a trigger or an overflow record.
  class entry_record;
    bit            overflow;
    int            slot;
    trigger_record trigger;
    int            first;
    int            count;
    int            count_ec0;
    bit            ec0_overflow;
    int            trigger_type;
  endclass

endpackage
