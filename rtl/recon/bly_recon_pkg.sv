// Schedule, TU records and beat layout of the reconstruct stage.
package bly_recon_pkg;

  import bly_pkg::*;

  // SCHEDULE
  localparam int LUMA_START_COUNT = NBR_READY_COUNT;
  localparam int BLOCK4_CYCLES = 20;
  localparam int LOOP4_CYCLES = 20;  // 4x4 loop issue to rebuilt block, both cycles counted
  localparam int LOOP4_PREP_CYCLES = 3;  // preparation ahead of the issue
  localparam int LOOP4_LEVEL_CYCLE = 15;  // levels of the block, counted from its issue
  localparam int ENGINE_ISSUE_DELAY = 4;  // luma TU engine issue after its window opens
  localparam int CB_ISSUE_COUNT = NBR_READY_COUNT;
  localparam int CHROMA_TU_CYCLES = 60;
  localparam int CR_ISSUE_COUNT = CB_ISSUE_COUNT + CHROMA_TU_CYCLES;
  localparam int CHROMA_DONE_COUNT = CR_ISSUE_COUNT + CHROMA_TU_CYCLES;

  // With dependent quantization the TU trellis needs longer windows. An 8x8 TU issues as its
  // window opens, the 16x16 TU and the Cb TU four cycles later than without, and the Cr TU
  // enters the chroma engine while the Cb TU is still in its inverse transform.
  localparam int DQ_ISSUE_DELAY_8 = 0;
  localparam int DQ_ISSUE_DELAY_16 = 8;
  localparam int DQ_CB_ISSUE_COUNT = 28;
  localparam int DQ_CHROMA_DONE_COUNT = 164;
  localparam int FALLBACK_COUNT = 32;
  localparam int FALLBACK_READ_ROWS = PLANE_ROWS;  // one copy row per count from 0

  // PREDICTION PARKS
  localparam int LUMA_PARK_BEATS = 16;
  localparam int CHROMA_PARK_BEATS = 4;

  // BEATS
  // A TU moves through the transform units in beats of 16 samples in raster order, so a beat holds
  // four rows of a 4x4 TU, two rows of an 8x8 TU or one row of a 16x16 TU.
  localparam int BEAT_SAMPLES = 16;
  localparam int BEAT_INDEX_W = 4;
  localparam int BLOCK4_INDEX_W = 4;
  localparam int BLOCK4_SIZE = 4;
  localparam int BLOCK4_SAMPLES = BLOCK4_SIZE * BLOCK4_SIZE;
  localparam int LOOP4_REFS = 2 * BLOCK4_SIZE;  // near and far run of one side

  // BOUNDARY CORNERS
  // Bottom-right samples of the 4x4 units that a later block can take as its above-left corner.
  localparam int CORNER_GRID = CTU_SIZE / BLOCK4_SIZE - 1;

  typedef logic [BEAT_INDEX_W-1:0] beat_index_t;
  typedef bly_sample_t [BEAT_SAMPLES-1:0] beat_samples_t;

  // one TU of a lane, as issued
  typedef struct packed {
    bly_comp_e        comp;
    logic [3:0]       x0;
    logic [3:0]       y0;
    logic [1:0]       log2_size_m2;
    bly_luma_mode_t   luma_mode;
    bly_chroma_mode_e chroma_mode;
    bly_mts_t         mts;
  } bly_recon_tu_t;

  // raw references of one TU before substitution, with availability per sample
  typedef struct packed {
    bly_sample_t                  corner;
    logic                         corner_available;
    bly_sample_t [2*CTU_SIZE-1:0] above;
    logic [2*CTU_SIZE-1:0]        above_available;
    bly_sample_t [2*CTU_SIZE-1:0] left;
    logic [2*CTU_SIZE-1:0]        left_available;
  } bly_recon_refs_t;

  // TU TRELLIS
  localparam int TU_STEPS_W = 17;  // whole steps, capped at 65536
  localparam int TU_STEPS_CAP = 65536;
  localparam int GROUP_PATH_STATES = 7;  // inner pair boundaries of a coefficient group
  localparam int GROUP_COST_W = 38;  // 16 positions

  // Values of a TU that every group of its trellis uses.
  typedef struct packed {
    logic [14:0]           quant_scale;
    logic [6:0]            level_scale;
    logic [4:0]            steps_shift;
    logic [3:0]            right_shift;
    logic [2:0]            left_shift;
    logic [7:0]            rounding;       // 2^(r - 1) - 1
    logic [TU_STEPS_W-1:0] clip_multiple;  // first multiple whose value is clipped
    logic                  square_shift;   // K of 2
    logic                  chroma;
  } bly_recon_trellis_scale_t;

  // What the path needs of one position to give its level.
  typedef struct packed {
    logic                  negative;
    logic [2:0]            even_wins;  // by state group
    logic [TU_STEPS_W-1:0] steps;
  } bly_recon_pick_t;

  // Cheapest path over a group from one start state to one end state.
  typedef struct packed {
    logic [GROUP_COST_W-1:0]           cost;
    logic [GROUP_PATH_STATES-1:0][1:0] path;  // [i] is the state before step 2i + 2
  } bly_recon_group_entry_t;

  function automatic int unsigned tu_size(input logic [1:0] log2_size_m2);
    return 4 << log2_size_m2;
  endfunction

  function automatic beat_index_t last_beat(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      2'd1: return beat_index_t'(3);
      2'd2: return beat_index_t'(15);
      default: return beat_index_t'(0);
    endcase
  endfunction

  // Row of a TU that lane `lane` of beat `beat` carries.
  function automatic logic [3:0] beat_row(input logic [1:0] log2_size_m2, input beat_index_t beat,
                                          input int lane);
    case (log2_size_m2)
      2'd1: return 4'(2 * beat + lane / 8);
      2'd2: return 4'(beat);
      default: return 4'(lane / 4);
    endcase
  endfunction

  function automatic logic [3:0] beat_column(input logic [1:0] log2_size_m2, input int lane);
    case (log2_size_m2)
      2'd1: return 4'(lane % 8);
      2'd2: return 4'(lane);
      default: return 4'(lane % 4);
    endcase
  endfunction

  // Z-order index of the 4x4 block in column block_x and row block_y of a CTU.
  function automatic logic [BLOCK4_INDEX_W-1:0] block4_z(input logic [1:0] block_x,
                                                         input logic [1:0] block_y);
    return {block_y[1], block_x[1], block_y[0], block_x[0]};
  endfunction

  function automatic bly_sample_t depth_max(input bly_depth_e depth);
    case (depth)
      DEPTH_10: return bly_sample_t'(1023);
      DEPTH_12: return bly_sample_t'(4095);
      default:  return bly_sample_t'(255);
    endcase
  endfunction

  // 4X4 LOOP PREDICTION
  // The line holds p(-1, 7) up to p(-1, 0), the corner and p(0, -1) up to p(7, -1).
  localparam int LOOP4_LINE = 4 * BLOCK4_SIZE + 1;
  localparam int LOOP4_LINE_W = 5;
  localparam int LOOP4_CORNER = 2 * BLOCK4_SIZE;
  localparam int LOOP4_RUNS = 5;  // below-left, left, corner, above, above-right
  localparam int LOOP4_MIP_INPUTS = 4;
  localparam int LOOP4_WEIGHT_W = 11;  // folded first weight, -445 to 575
  localparam int LOOP4_OFFSET_W = 21;  // 32 - w 2^(bd - 1)
  localparam int LOOP4_FRACTION_W = 5;

  typedef enum logic [1:0] {
    LOOP4_DC      = 2'd0,
    LOOP4_PLANAR  = 2'd1,
    LOOP4_ANGULAR = 2'd2,
    LOOP4_MIP     = 2'd3
  } bly_loop4_kind_e;

  typedef logic [LOOP4_LINE_W-1:0] loop4_index_t;

  typedef struct packed {
    bly_loop4_kind_e kind;
    logic vertical;
    logic edge_filter;  // modes 10 and 26
    logic transpose;
    loop4_index_t [BLOCK4_SAMPLES-1:0] first;
    loop4_index_t [BLOCK4_SAMPLES-1:0] second;
    logic [BLOCK4_SAMPLES-1:0][LOOP4_FRACTION_W-1:0] fraction;
    logic signed [BLOCK4_SAMPLES-1:0][LOOP4_MIP_INPUTS-1:0][LOOP4_WEIGHT_W-1:0] weight;
    logic signed [BLOCK4_SAMPLES-1:0][LOOP4_OFFSET_W-1:0] offset;
  } bly_loop4_prep_t;

endpackage
