// Records shared by the units of the full tool set in search and decide.
package bly_tools_pkg;

  import bly_pkg::*;

  // WIDTHS
  localparam int MTS_PAIRS = 5;
  localparam int GROUP_SAMPLES = 16;  // one 4x4 coefficient group
  localparam int TU_ID_W = 7;  // 63 luma and 6 chroma TUs of a CTU
  localparam int SEARCH_LAMBDA_W = 21;  // LS up to 344 << 12
  localparam int MTS_SUM_W = COEF_W + 8;  // 256 magnitudes of up to 2^15
  localparam int MTS_COST_W = MTS_SUM_W + 1;

  // LATENCIES
  // Counts from the last residual beat of a TU to its first group. bly_mts_former adds the beats of
  // the TU, which its transpose stores take in, to a row pass, a column pass, the group store write
  // and the output register.
  localparam int MTS_FORMER_LEAD = 11;
  localparam int MTS_FORMER4_LATENCY = 5;

  function automatic int mts_former_latency(input logic [1:0] log2_size_m2);
    return MTS_FORMER_LEAD + (1 << (2 * int'(log2_size_m2)));
  endfunction

  typedef logic signed [GROUP_SAMPLES-1:0][COEF_W-1:0] bly_coef_group_t;

  // one coefficient group of every MTS pair, pair 0 at index 0
  typedef bly_coef_group_t [MTS_PAIRS-1:0] bly_pair_group_t;

  typedef struct packed {
    logic [TU_ID_W-1:0] id;
    logic [1:0]         log2_size_m2;  // 0, 1, 2 for 4, 8, 16
    bly_depth_e         depth;
    logic               chroma;
    logic               mts_en;
  } bly_mts_tu_t;

  // levels of one group after the trellis, scan position 16g at index 0
  typedef struct packed {
    logic [GROUP_SAMPLES-1:0][LEVEL_W-2:0] magnitude;
    logic [GROUP_SAMPLES-1:0]              sign;
    logic [GROUP_SAMPLES-1:0][1:0]         state;
  } bly_level_group_t;

  // one level RAM word, the scalar levels and coefficient signs of a group
  typedef struct packed {
    logic [GROUP_SAMPLES-1:0]              sign;
    logic [GROUP_SAMPLES-1:0][LEVEL_W-2:0] magnitude;
  } bly_level_word_t;

  // SEARCH JOBS
  localparam int SEARCH_TABLE_COUNTS = 256;  // the lane's tables end before count 256
  localparam int SEARCH_TABLE_COUNT_W = 8;
  localparam int SEARCH_WORD_W = 3;  // original store word, 4 and 5 for Cb and Cr
  localparam int SEARCH_ANGLE_W = 6;

  typedef enum logic [1:0] {
    SEARCH_LEVEL_16     = 2'd0,
    SEARCH_LEVEL_8      = 2'd1,
    SEARCH_LEVEL_4      = 2'd2,
    SEARCH_LEVEL_CHROMA = 2'd3
  } bly_search_level_e;

  // One Hadamard job. A 4x4 job covers blocks block + 0 to block + 3, each with its own mode, and
  // the other levels use index 0 only. Part is the quadrant of a 16x16 job and the component of a
  // chroma job (0 for Cb).
  typedef struct packed {
    bly_search_level_e          level;
    logic [BLOCK_ID_W-1:0]      block;
    bly_luma_mode_t [3:0]       mode;
    logic [3:0]                 empty;
    logic [1:0]                 part;
    logic [1:0]                 predictor;
  } bly_search_job_t;

endpackage
