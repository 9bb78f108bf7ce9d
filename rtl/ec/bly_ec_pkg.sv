// Constants and records shared inside the entropy coder.
package bly_ec_pkg;

  import bly_pkg::*;

  // CODING CONSTANTS
  localparam int T_BITS = 8;  // bits the slice termination can add
  localparam int CODER_OVERHEAD = 8;
  localparam int MAX_GROUPS = C_MAX - CODER_OVERHEAD;
  localparam int FALLBACK_COST_420 = 60;
  localparam int FALLBACK_COST_400 = 42;
  localparam int FALLBACK_OFFSET_BITS = 9;
  localparam int QP_PRED_START = 32;
  localparam int RANGE_W = 9;
  localparam int RANGE_START = 510;
  localparam int STATE_MAX = 127;

  // RESERVE OF THE CONTEXT-CODED BIN LIMIT
  localparam int RESERVE_LUMA4 = 11;
  localparam int RESERVE_LUMA8 = 17;
  localparam int RESERVE_LUMA16 = 33;
  localparam int RESERVE_CHROMA = 13;
  localparam int GROUP_RESERVE_LUMA8 = 2;
  localparam int GROUP_RESERVE_LUMA16 = 14;
  localparam int GROUP_RESERVE_CHROMA = 2;

  // CTU GEOMETRY
  localparam int WINDOW_SIZE = 5;  // a 4x4 group and its template row and column
  localparam int GROUPS_LUMA = 16;
  localparam int GROUPS_CHROMA = 4;
  localparam int BLOCKS = 16;
  localparam int GROUP_POSITIONS = 16;

  // WIDTHS
  localparam int GROUP_COUNT_W = 10;
  localparam int CTX_COUNT_W = 10;
  localparam int WORD_RECORDS = 4;  // group records per bin buffer word
  localparam int WORD_RECORDS_W = $clog2(WORD_RECORDS);
  localparam int BIN_BUF_HALF_WORDS = 128;
  localparam int BIN_BUF_DEPTH = 2 * BIN_BUF_HALF_WORDS;
  localparam int BIN_BUF_ADDR_W = $clog2(BIN_BUF_DEPTH);
  localparam int BIN_GROUP_W = $bits(bly_bin_group_t);
  localparam int BIN_WORD_W = WORD_RECORDS * BIN_GROUP_W;
  localparam int UNIT_CTX_BINS = 8;
  localparam int RECORD_QUEUE_DEPTH = 16;
  localparam int UNIT_BYPASS_BINS = 16;
  localparam int BOUND_SUM_W = 18;  // context-bin bounds in sixteenths of a bit
  localparam int MARGIN_W = BITS_W + 2;
  localparam int CODE_WORD_ADDR_W = 12;
  localparam int CODE_PAYLOAD_BYTES_W = 16;
  localparam int SHIFT_W = 5;  // shifts of one coder cycle, at most 24
  localparam int MAX_CYCLE_BITS = 24;

  localparam int CODE_W = 40;  // longest bypass code
  localparam int CODE_LENGTH_W = 6;
  localparam int BYPASS_ACC_W = 128;

  // binarizer output of one cycle: context-coded bins, or bypass bins, in bin order
  typedef struct packed {
    logic [3:0]                             ctx_count;
    logic [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] ctx_id;
    logic [UNIT_CTX_BINS-1:0]               ctx_bin;       // bin 0 in bit 0
    logic [4:0]                             bypass_count;
    logic [UNIT_BYPASS_BINS-1:0]            bypass_bins;   // first bin in the MSB
  } ec_unit_t;

  // group records of one bin buffer word, the earliest one in the low bits
  typedef bly_bin_group_t [WORD_RECORDS-1:0] ec_group_word_t;

  localparam int RESERVE_W = 10;

  // one coded group, prepared in a single cycle; positions are numbered in coding order
  typedef struct packed {
    logic middle;  // neither the last group nor group 0
    logic coded;
    logic flag_mode;
    logic [4:0] positions;
    logic [GROUP_POSITIONS-1:0][2:0] bin_count;
    logic [GROUP_POSITIONS-1:0][3:0][CTX_ID_W-1:0] bin_ctx;
    logic [GROUP_POSITIONS-1:0][3:0] bin_value;
    logic [GROUP_POSITIONS-1:0] has_code;
    logic [GROUP_POSITIONS-1:0][15:0] code_value;
    logic [GROUP_POSITIONS-1:0][2:0] code_rice;
    logic [15:0] sign_bits;
    logic [4:0] sign_count;
    logic [1:0] state_out;
    logic [CTX_ID_W-1:0] flag_ctx;
    logic [GROUP_POSITIONS-1:0][6:0] offset;  // of each position's bins in the list
    logic [6:0] ctx_total;
  } ec_group_prep_t;

  // handoff from the reconstruct slot to the code slot
  typedef struct packed {
    logic                     half;
    logic [GROUP_COUNT_W-1:0] groups;
  } ec_handoff_t;

  // state to LPS index and MPS
  function automatic logic [5:0] lps_index(input logic [CTX_STATE_W-1:0] state);
    return state[CTX_STATE_W-1] ? 6'(~state[5:0]) : state[5:0];
  endfunction

  function automatic logic state_mps(input logic [CTX_STATE_W-1:0] state);
    return state[CTX_STATE_W-1];
  endfunction

endpackage
