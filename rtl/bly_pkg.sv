// Shared parameters, records and enumerations of the encoder.
package bly_pkg;

  // SLOT AND PIPELINE
  localparam int SLOT_CYCLES = 448;
  localparam int SLOT_COUNT_W = 9;
  localparam int COMMIT_COUNT = 432;  // reconstruct count of the commit decision
  localparam int C_MAX = 440;  // coder cycles per CTU, fixed overhead included
  localparam int CTX_BIN_LIMIT = 768;
  localparam int NUM_STAGES = 5;
  localparam int CTU_BUF_ENTRIES = 4;

  typedef enum logic [2:0] {
    STAGE_FETCH  = 3'd0,
    STAGE_SEARCH = 3'd1,
    STAGE_DECIDE = 3'd2,
    STAGE_RECON  = 3'd3,
    STAGE_CODE   = 3'd4
  } bly_stage_e;

  // PICTURE GEOMETRY
  localparam int CTU_SIZE = 16;
  localparam int CTU_CHROMA_SIZE = 8;
  localparam int CTU_LUMA_SAMPLES = CTU_SIZE * CTU_SIZE;
  localparam int CTU_CHROMA_SAMPLES = CTU_CHROMA_SIZE * CTU_CHROMA_SIZE;
  localparam int MAX_WIDTH_LIMIT = 3840;
  localparam int MIN_WIDTH = 64;
  localparam int MAX_HEIGHT = 2160;
  localparam int PIXEL_W = 12;  // pixel coordinate
  localparam int CTU_COL_W = 8;
  localparam int CTU_ROW_W = 8;
  localparam int SAMPLE_W = 12;
  localparam int IN_LANE_W = 16;

  typedef enum logic [1:0] {
    DEPTH_8  = 2'd0,
    DEPTH_10 = 2'd1,
    DEPTH_12 = 2'd2
  } bly_depth_e;

  typedef enum logic [1:0] {
    COMP_Y  = 2'd0,
    COMP_CB = 2'd1,
    COMP_CR = 2'd2
  } bly_comp_e;

  // TIMING
  localparam int D_READY = 16;
  localparam int T_FLUSH = 64;
  localparam int R_MIN = 5;
  localparam int NBR_READY_COUNT = 24;  // line store data valid from this count of a slot
  localparam int SEARCH_COMPLEXITY_COUNT = 16;  // complexity to rate control
  localparam int RC_SAMPLE_COUNT = 18;  // spend, plan, expected bits and delta registered
  localparam int RC_DEVIATION_COUNT = 19;
  localparam int RC_QP_COUNT = 20;  // QP of the CTU registered
  localparam int SEARCH_LAMBDA_COUNT = 21;  // search reads the QP
  localparam int CODE_BITS_LAST_COUNT = 437;  // latest code count of the bit report
  localparam int OFFSET_W = 20;
  localparam int HEADER_BEATS = 4;
  localparam int SLICE_BEAT_W = 64;
  localparam int BPP16_W = 6;
  localparam int BPP16_MIN = 16;
  localparam int BPP16_MAX = 48;
  localparam int SLOT_BEATS_W = 13;  // up to 4 + 2,880 beats at 3840 and 3 bpp
  localparam int TIME_W = 64;
  localparam int FRAME_NUMBER_W = 32;

  // QUANTIZATION AND CODING
  localparam int QP_W = 7;
  localparam int QP_MAX_8BIT = 51;  // QP' range is 0 .. 51 + 6 x (bit depth - 8)
  localparam int COEF_W = 16;
  localparam int LEVEL_W = 16;
  localparam int COST_W = 32;
  localparam int SATD_W = 24;
  localparam int COMPLEXITY_W = 24;
  localparam int NUM_CONTEXTS = 128;
  localparam int CTX_ID_W = 7;
  localparam int CTX_STATE_W = 7;
  localparam int BITS_W = 18;  // bit counts up to a slice budget
  localparam int FALLBACK_OFFSETS = 6;
  localparam int FALLBACK_OFFSET_W = 10;

  // MIP TABLE
  localparam int MIP_TABLE_BYTES = 5120;
  localparam int MIP_ADDR_W = 11;

  // BLOCK LEVELS OF A CTU
  // Blocks are numbered 0..15 for the 4x4 level in z-order, 16..19 for the 8x8 level and 20 for
  // the 16x16 block.
  localparam int NUM_BLOCKS = 21;
  localparam int BLOCK_ID_W = 5;
  localparam int CANDS_PER_BLOCK = 3;

  // CTU descriptor carried from stage to stage
  typedef struct packed {
    logic                 ctx;              // frame context index
    logic [CTU_ROW_W-1:0] row;
    logic [CTU_COL_W-1:0] col;
    logic [QP_W-1:0]      qp;               // QP', written at the search to decide handoff
    logic [1:0]           ctu_buf;          // CTU buffer entry
    logic                 first_col;
    logic                 last_col;
    logic                 first_row;
    logic                 last_row;
    logic                 above_available;
    logic                 left_available;
  } bly_token_t;

  // per-stage slot as driven by the sequencer
  typedef struct packed {
    logic                    start;  // count 0 of a slot with a token
    logic                    busy;
    logic [SLOT_COUNT_W-1:0] count;
    bly_token_t              token;
  } bly_slot_t;

  // configuration latched at start of frame
  typedef struct packed {
    logic [PIXEL_W-1:0]        width;
    logic [PIXEL_W-1:0]        height;
    logic [CTU_COL_W-1:0]      ctu_cols;
    logic [CTU_ROW_W-1:0]      ctu_rows;
    bly_depth_e                depth;
    logic                      chroma_420;
    logic [BPP16_W-1:0]        bpp16;
    logic [OFFSET_W-1:0]       slot_offset;
    logic                      mip_en;
    logic                      mts_en;
    logic                      dq_en;
    logic                      inter_row_en;
    logic [QP_W-1:0]           base_qp;
    logic [FRAME_NUMBER_W-1:0] frame_number;
    logic [TIME_W-1:0]         capture_time;
  } bly_frame_ctx_t;

  // SAMPLES
  typedef logic [SAMPLE_W-1:0] bly_sample_t;

  // one CTU buffer entry: original samples and the original column to the left
  typedef struct packed {
    bly_sample_t [CTU_LUMA_SAMPLES-1:0]   luma;       // raster order, index y x 16 + x
    bly_sample_t [CTU_CHROMA_SAMPLES-1:0] cb;
    bly_sample_t [CTU_CHROMA_SAMPLES-1:0] cr;
    bly_sample_t [CTU_SIZE-1:0]           left_luma;
    bly_sample_t [CTU_CHROMA_SIZE-1:0]    left_cb;
    bly_sample_t [CTU_CHROMA_SIZE-1:0]    left_cr;
  } bly_ctu_samples_t;

  // PLANE READS AND WRITES
  // A plane holds 16 columns and PLANE_ROWS rows: luma rows 0 to 15, then chroma rows 0 to 7 with
  // Cb in columns 0 to 7 and Cr in columns 8 to 15.
  localparam int PLANE_LANES = 16;
  localparam int PLANE_ROWS = 24;
  localparam int PLANE_ROW_W = 5;
  localparam int PLANE_CHROMA_ROW = 16;
  localparam int PLANE_READ_LATENCY = 2;

  typedef enum logic [1:0] {
    PLANE_ROW    = 2'd0,  // lane l at (x + l, y)
    PLANE_COLUMN = 2'd1,  // lane l at (x, y + l)
    PLANE_BLOCK4 = 2'd2,  // lane l at (x + l mod 4, y + l div 4), x and y multiples of 4
    PLANE_BEAT8  = 2'd3   // lane l at (x + l mod 8, y + l div 8), x a multiple of 8, y even
  } bly_plane_shape_e;

  typedef struct packed {
    bly_plane_shape_e       shape;
    logic [PLANE_ROW_W-1:0] y;
    logic [3:0]             x;
  } bly_plane_addr_t;

  // one row of a CTU buffer entry as fetch writes it
  typedef struct packed {
    logic [1:0]                 entry;
    logic [PLANE_ROW_W-1:0]     row;   // plane row
    bly_sample_t [CTU_SIZE-1:0] samples;
    bly_sample_t [1:0]          left;  // luma row: left[0]; chroma row: Cb in left[0], Cr in left[1]
  } bly_ctu_row_t;

  // reconstructed row above a CTU as the line store delivers it: one CTU to the left, the
  // CTU's own columns and one CTU to the right, so index 15 is the above-left sample
  typedef struct packed {
    bly_sample_t [3*CTU_SIZE-1:0]        luma;
    bly_sample_t [3*CTU_CHROMA_SIZE-1:0] cb;
    bly_sample_t [3*CTU_CHROMA_SIZE-1:0] cr;
  } bly_above_t;

  // bottom row of a reconstructed CTU, written to the line store
  typedef struct packed {
    bly_sample_t [CTU_SIZE-1:0]        luma;
    bly_sample_t [CTU_CHROMA_SIZE-1:0] cb;
    bly_sample_t [CTU_CHROMA_SIZE-1:0] cr;
  } bly_bottom_t;

  // MODES
  // Luma mode: mip = 0 gives planar (0), DC (1) or angular 2..34 in index; mip = 1 gives the
  // matrix index and transpose.
  typedef struct packed {
    logic       mip;
    logic       transpose;
    logic [5:0] index;
  } bly_luma_mode_t;

  localparam logic [5:0] MODE_PLANAR = 6'd0;
  localparam logic [5:0] MODE_DC = 6'd1;

  typedef enum logic [2:0] {
    CHROMA_PLANAR = 3'd0,
    CHROMA_DC     = 3'd1,
    CHROMA_HOR    = 3'd2,
    CHROMA_VER    = 3'd3,
    CHROMA_DM     = 3'd4
  } bly_chroma_mode_e;

  // MTS pair index: 0 is DCT-II in both directions
  typedef logic [2:0] bly_mts_t;

  // CANDIDATE BUFFER
  typedef struct packed {
    bly_luma_mode_t    mode;
    logic [COST_W-1:0] cost;
  } bly_cand_t;

  // Search writes one block's list per cycle, block b at count CAND_WRITE_COUNT + b, with the
  // chroma list repeated on every write.
  localparam int CAND_WRITE_COUNT = 424;

  typedef bly_cand_t [CANDS_PER_BLOCK-1:0] bly_cand_list_t;

  typedef struct packed {
    bly_cand_t [NUM_BLOCKS-1:0][CANDS_PER_BLOCK-1:0] luma;
    bly_chroma_mode_e [CANDS_PER_BLOCK-1:0]          chroma;
    logic [COMPLEXITY_W-1:0]                         complexity;
  } bly_cand_set_t;

  // DECISION BUFFER
  // A CU's mode and MTS pair sit at the z-order index of its first 4x4 block.
  typedef struct packed {
    logic                          split16;      // four 8x8 quadrants
    logic [3:0]                    split8;       // quadrant in four 4x4 CUs
    bly_luma_mode_t [CTU_SIZE-1:0] luma_mode;
    bly_mts_t [CTU_SIZE-1:0]       mts;
    bly_chroma_mode_e              chroma_mode;
    logic [QP_W-1:0]               qp;
  } bly_decision_t;

  // COEFFICIENT BUFFER
  // Levels are written one TU row at a time into planes that mirror the sample planes, so
  // level (u, v) of a TU at (x0, y0) is stored at (x0 + u, y0 + v).
  typedef struct packed {
    bly_comp_e                        comp;
    logic [3:0]                       y;
    logic [3:0]                       x0;
    logic [1:0]                       log2_size_m2;  // 0, 1, 2 for 4, 8, 16
    logic [CTU_SIZE-1:0][LEVEL_W-1:0] level;         // lane u holds column x0 + u
  } bly_level_row_t;

  typedef struct packed {
    bly_comp_e  comp;
    logic [3:0] x0;
    logic [3:0] y0;
    logic [1:0] log2_size_m2;
    bly_mts_t   mts;
  } bly_tu_desc_t;

  // fallback coding of a CTU: one quantized DC offset per 8x8 block, luma in z-order, then Cb, Cr
  typedef struct packed {
    logic [FALLBACK_OFFSETS-1:0][FALLBACK_OFFSET_W-1:0] offset;
  } bly_fallback_t;

  // BIN BUFFER
  // One record per coder cycle: up to two context-coded bins, then up to eight bypass bins.
  typedef struct packed {
    logic [1:0]               ctx_count;
    logic [1:0]               ctx_bin;       // bin 0 in bit 0
    logic [1:0][CTX_ID_W-1:0] ctx_id;
    logic [3:0]               bypass_count;
    logic [7:0]               bypass_bins;   // first bin in bit 7
  } bly_bin_group_t;

  // per-CTU result of the commit
  typedef struct packed {
    logic              fallback;
    logic [BITS_W-1:0] bound;         // U of the CTU as coded
    logic [9:0]        ctx_bins;
    logic [9:0]        coder_cycles;
  } bly_commit_t;

  typedef logic [NUM_CONTEXTS-1:0][CTX_STATE_W-1:0] bly_ctx_states_t;

  // EVENTS COUNTED BY THE REGISTER FILE
  typedef struct packed {
    logic line_short;
    logic line_long;
    logic beat_without_sof;
    logic frame_short;
    logic frame_long_line;
    logic row_late;
    logic overrun;
    logic config_error;
    logic no_free_context;
    logic ctu_fallback;
    logic slice_sent;
    logic slice_cut;
    logic slice_dropped;
    logic last_beat_stall;
    logic frame_done;
  } bly_events_t;

endpackage
