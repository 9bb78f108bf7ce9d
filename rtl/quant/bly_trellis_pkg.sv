// Records, widths and state rules of the dependent-quantization trellis.
package bly_trellis_pkg;

  import bly_pkg::*;

  // STATES
  localparam int TRELLIS_STATES = 4;
  localparam int STATE_W = 2;
  localparam int TRELLIS_SLOTS = 2;  // TUs interleaved in one step

  // WIDTHS
  localparam int MAGNITUDE_W = COEF_W;  // |C| up to 32768
  localparam int STEPS_W = 17;  // whole steps, capped at 2 x 32767 + 2
  localparam int TRELLIS_LEVEL_W = LEVEL_W - 1;
  localparam int TRELLIS_LEVEL_MAX = (1 << TRELLIS_LEVEL_W) - 1;
  localparam int RHO0_W = 10;  // sixteenths of a bit, at most 4 x 138 + 16
  localparam int RATE_TERM_W = 29;  // (lambda x rho0) << K- >> 12 stays below 2^28.2
  localparam int REMAINDER_UNIT_W = 23;  // (lambda << K-) >> 8
  localparam int REMAINDER_BINS_W = 6;
  localparam int DISTORTION_W = 33;  // (a - t)^2 << K+ below 2^32
  localparam int BRANCH_W = 34;  // one position, below 2^32.2
  localparam int PAIR_BRANCH_W = 35;  // two positions
  localparam int METRIC_W = 42;  // 256 positions, below 2^40.2
  localparam int CHOICE_W = 2;
  localparam int PAIR_INDEX_W = 7;  // 128 pairs in a 16x16 TU
  localparam int GROUP_PAIRS = 8;  // a coefficient group of 16 positions
  localparam int GROUP_POSITIONS = 2 * GROUP_PAIRS;
  localparam int GROUP_INDEX_W = 4;  // 16 groups in a 16x16 TU
  localparam int STEP_LATENCY = 14;
  localparam int TRELLIS_LAMBDA_W = 29;
  localparam int LAMBDA_FRAC_BITS = 8;

  // RATE TABLES
  // States 0 and 1 share their contexts, so three state groups are enough: {0, 1}, 2 and 3.
  localparam int STATE_GROUPS = 3;
  localparam int TRELLIS_CLASSES = 3;
  localparam int LEVEL_KINDS = 6;  // 0, 1, 2, 3, then 4 or more by parity
  localparam int RATE_TABLES = 4;

  typedef enum logic [1:0] {
    TABLE_LUMA4   = 2'd0,
    TABLE_LUMA8   = 2'd1,
    TABLE_LUMA16  = 2'd2,
    TABLE_CHROMA8 = 2'd3
  } bly_trellis_table_e;

  // rho0 in sixteenths of a bit, straight from the snapshot
  typedef logic [TRELLIS_CLASSES-1:0][STATE_GROUPS-1:0][LEVEL_KINDS-1:0][RHO0_W-1:0] bly_rho0_t;

  // lambda-weighted rate terms of one component at one TU size
  typedef struct packed {
    logic [REMAINDER_UNIT_W-1:0] remainder_unit;
    logic [TRELLIS_CLASSES-1:0][STATE_GROUPS-1:0][LEVEL_KINDS-1:0][RATE_TERM_W-1:0] term;
  } bly_trellis_rates_t;

  typedef bly_trellis_rates_t [RATE_TABLES-1:0] bly_trellis_rate_set_t;

  // PAIR RECORDS
  // A TU as the trellis sees it. The table must match the size and component.
  typedef struct packed {
    logic [1:0]         log2_size_m2;
    logic [QP_W-1:0]    qp;
    bly_depth_e         depth;
    bly_trellis_table_e table_index;
  } bly_trellis_tu_t;

  // Best branch into one end state of a pair. The candidate index is 0 for level 0, 1 for the
  // base level of the state's quantizer and 2 for base + 1.
  typedef struct packed {
    logic [STATE_W-1:0]  from;
    logic [CHOICE_W-1:0] high_choice;  // position 2j + 1, coded first
    logic [CHOICE_W-1:0] low_choice;  // position 2j
  } bly_trellis_choice_t;

  typedef struct packed {
    logic [STEPS_W-1:0]                        high_steps;
    logic [STEPS_W-1:0]                        low_steps;
    bly_trellis_choice_t [TRELLIS_STATES-1:0] choice;
  } bly_trellis_decision_t;

  localparam int DECISION_W = $bits(bly_trellis_decision_t);

  typedef logic [TRELLIS_STATES-1:0][METRIC_W-1:0] bly_trellis_metrics_t;

  // BIN COST
  function automatic logic [7:0] trellis_bin_cost(input logic [CTX_STATE_W-1:0] state,
                                                  input logic bin);
    logic mps;
    logic [5:0] lps_index;
    mps = state >= CTX_STATE_W'(64);
    lps_index = mps ? 6'(7'd127 - state) : 6'(state);
    return bly_ec_tables_pkg::BOUND16[lps_index][bin!=mps];
  endfunction

  // STATE RULES
  function automatic logic [STATE_W-1:0] next_state(input logic [STATE_W-1:0] state,
                                                    input logic parity);
    case ({state, parity})
      3'b000:  return 2'd0;
      3'b001:  return 2'd2;
      3'b010:  return 2'd2;
      3'b011:  return 2'd0;
      3'b100:  return 2'd1;
      3'b101:  return 2'd3;
      3'b110:  return 2'd3;
      default: return 2'd1;
    endcase
  endfunction

  // Parity of the level that leads from one state to another, when one does.
  function automatic logic step_parity(input logic [STATE_W-1:0] from,
                                       input logic [STATE_W-1:0] to);
    return next_state(from, 1'b1) == to;
  endfunction

  // Every end state of a pair is reached from every start state through exactly one middle
  // state: {0, 1} lead to {0, 2} and {2, 3} lead to {1, 3}.
  function automatic logic [STATE_W-1:0] middle_state(input logic [STATE_W-1:0] from,
                                                      input logic [STATE_W-1:0] to);
    logic [STATE_W-1:0] even_state;
    logic [STATE_W-1:0] odd_state;
    even_state = next_state(from, 1'b0);
    odd_state  = next_state(from, 1'b1);
    if (next_state(even_state, 1'b0) == to || next_state(even_state, 1'b1) == to) return even_state;
    return odd_state;
  endfunction

  function automatic logic [1:0] state_group(input logic [STATE_W-1:0] state);
    return state[1] ? {1'b0, state[0]} + 2'd1 : 2'd0;
  endfunction

  // Level of a candidate index in a state, from the whole steps of its position.
  function automatic logic [TRELLIS_LEVEL_W-1:0] choice_level(input logic [STEPS_W-1:0] steps,
                                                             input logic [STATE_W-1:0] state,
                                                             input logic [CHOICE_W-1:0] choice);
    logic [STEPS_W-1:0] base;
    logic [STEPS_W-1:0] level;
    base  = state >= 2'd2 ? (steps + STEPS_W'(1)) >> 1 : steps >> 1;
    level = base + STEPS_W'(choice) - STEPS_W'(1);
    if (choice == '0) return '0;
    if (level > STEPS_W'(TRELLIS_LEVEL_MAX)) return TRELLIS_LEVEL_W'(TRELLIS_LEVEL_MAX);
    return TRELLIS_LEVEL_W'(level);
  endfunction

  function automatic logic [2:0] level_kind(input logic [TRELLIS_LEVEL_W-1:0] level);
    if (level >= TRELLIS_LEVEL_W'(4)) return level[0] ? 3'd5 : 3'd4;
    return 3'(level);
  endfunction

  // Bins of the remainder (l - 4) >> 1 at Rice parameter 0, for a level of 4 or more.
  function automatic logic [REMAINDER_BINS_W-1:0] level_remainder_bins(
      input logic [TRELLIS_LEVEL_W-1:0] level);
    logic [TRELLIS_LEVEL_W-1:0] value;
    logic [TRELLIS_LEVEL_W-1:0] shifted;
    logic [3:0] top;
    value = (level - TRELLIS_LEVEL_W'(4)) >> 1;
    if (level < TRELLIS_LEVEL_W'(4)) return '0;
    if (value < TRELLIS_LEVEL_W'(4)) return REMAINDER_BINS_W'(value) + REMAINDER_BINS_W'(1);
    shifted = value - TRELLIS_LEVEL_W'(2);
    top = '0;
    for (int bit_index = 0; bit_index < TRELLIS_LEVEL_W; bit_index++) begin
      if (shifted[bit_index]) top = 4'(bit_index);
    end
    return REMAINDER_BINS_W'(4) + REMAINDER_BINS_W'({top, 1'b0});
  endfunction

  // K = 2 (bit depth + log2 size - 15), split into its positive and negative parts.
  function automatic logic [1:0] distortion_shift(input bly_depth_e depth,
                                                  input logic [1:0] log2_size_m2);
    int k;
    k = 2 * (int'(depth == DEPTH_12 ? 12 : depth == DEPTH_10 ? 10 : 8) + int'(log2_size_m2) + 2 - 15);
    return k > 0 ? 2'(k) : 2'd0;
  endfunction

  function automatic logic [3:0] rate_shift(input bly_depth_e depth,
                                            input logic [1:0] log2_size_m2);
    int k;
    k = 2 * (int'(depth == DEPTH_12 ? 12 : depth == DEPTH_10 ? 10 : 8) + int'(log2_size_m2) + 2 - 15);
    return k < 0 ? 4'(-k) : 4'd0;
  endfunction

endpackage
