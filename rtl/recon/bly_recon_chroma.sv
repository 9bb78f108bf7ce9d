// Chroma lane of reconstruct: one 8x8 TU per component on fixed issue counts.
module bly_recon_chroma
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
(
    input  logic                                                         clk,
    input  logic                                                         rst_n,
    input  logic                                                         rst_warn,
    input  logic                                                         top_chroma_busy,
    input  logic                                   [   SLOT_COUNT_W-1:0] top_chroma_count,
    input  bly_token_t                                                   top_chroma_token,
    input  bly_depth_e                                                   top_chroma_depth,
    input  logic                                                         top_chroma_420,
    input  logic                                                         top_chroma_dq_en,
    input  bly_trellis_pkg::bly_trellis_rate_set_t                       top_chroma_rates,
    input  bly_decision_t                                                decide_recon_decision,
    input  bly_above_t                                                   nbr_recon_above,
    input  bly_sample_t                            [CTU_CHROMA_SIZE-1:0] top_chroma_left_cb,
    input  bly_sample_t                            [CTU_CHROMA_SIZE-1:0] top_chroma_left_cr,
    input  logic                                                         top_chroma_rows_ready,
    output logic                                                         chroma_top_read,
    output bly_plane_addr_t                                              chroma_top_addr,
    input  beat_samples_t                                                top_chroma_original,
    output logic                                                         chroma_top_level_valid,
    output bly_level_row_t                                               chroma_top_level_row,
    output logic                                                         chroma_top_tu_valid,
    output bly_tu_desc_t                                                 chroma_top_tu,
    output bly_sample_t                            [CTU_CHROMA_SIZE-1:0] chroma_top_bottom_cb,
    output bly_sample_t                            [CTU_CHROMA_SIZE-1:0] chroma_top_bottom_cr,
    output bly_sample_t                            [CTU_CHROMA_SIZE-1:0] chroma_top_right_cb,
    output bly_sample_t                            [CTU_CHROMA_SIZE-1:0] chroma_top_right_cr,
    output logic                                                         chroma_check_issue,
    output logic                                                         chroma_check_engine_busy,
    output logic                                                         chroma_check_trellis_busy,
    output logic                                                         chroma_check_rows_pending,
    output logic                                                         chroma_check_stall,
    output logic                                                         chroma_check_overflow
);

  // ISSUE
  // DM follows the luma CU that covers sample (8, 8), which is 4x4 block 12 in z-order.
  localparam int DM_BLOCK = 12;

  logic          issue;
  logic          issue_cb;
  logic          issue_cr;
  bly_recon_tu_t next_tu;

  assign issue_cb = top_chroma_dq_en ? (top_chroma_count == SLOT_COUNT_W'(DQ_CB_ISSUE_COUNT))
                                     : (top_chroma_count == SLOT_COUNT_W'(CB_ISSUE_COUNT));
  assign issue_cr = (top_chroma_count == SLOT_COUNT_W'(CR_ISSUE_COUNT));
  assign issue = top_chroma_busy && top_chroma_420 && (issue_cb || issue_cr);

  always_comb begin
    next_tu = '0;
    next_tu.comp = issue_cr ? COMP_CR : COMP_CB;
    next_tu.log2_size_m2 = SIZE_8;
    next_tu.luma_mode    = decide_recon_decision.split16 ? decide_recon_decision.luma_mode[DM_BLOCK]
                                                         : decide_recon_decision.luma_mode[0];
    next_tu.chroma_mode = decide_recon_decision.chroma_mode;
  end

  // RAW REFERENCES
  bly_sample_t    [3*CTU_CHROMA_SIZE-1:0] above_row;
  bly_sample_t    [  CTU_CHROMA_SIZE-1:0] left_column;
  bly_ref_t                               next_ref;
  bly_ref_avail_t                         next_avail;

  assign above_row   = issue_cr ? nbr_recon_above.cr : nbr_recon_above.cb;
  assign left_column = issue_cr ? top_chroma_left_cr : top_chroma_left_cb;

  always_comb begin
    logic [REF_SIDE-1:0] above_ok;
    logic [REF_SIDE-1:0] left_ok;
    next_ref   = '0;
    next_avail = '0;
    above_ok   = '0;
    left_ok    = '0;
    for (int i = 0; i < 2 * CTU_CHROMA_SIZE; i++) begin
      next_ref.above[i] = above_row[CTU_CHROMA_SIZE+i];
      above_ok[i] = top_chroma_token.above_available &&
          ((i < CTU_CHROMA_SIZE) || !top_chroma_token.last_col);
    end
    for (int i = 0; i < CTU_CHROMA_SIZE; i++) begin
      next_ref.left[i] = left_column[i];
      left_ok[i]       = top_chroma_token.left_available;
    end
    next_ref.corner   = above_row[CTU_CHROMA_SIZE-1];
    next_avail.corner = top_chroma_token.above_available && top_chroma_token.left_available;
    for (int unit = 0; unit < REF_UNITS; unit++) begin
      next_avail.above[unit] = above_ok[unit*REF_UNIT];
      next_avail.left[unit]  = left_ok[unit*REF_UNIT];
    end
  end

  // TU ENGINE
  bly_recon_tu_t                                 current_tu;
  logic                                          recon_valid;
  beat_index_t                                   recon_beat;
  beat_samples_t                                 recon_samples;
  logic                                          level_valid;
  logic                                          level_last;
  beat_index_t                                   level_beat;
  bly_recon_tu_t                                 level_tu;
  logic signed   [BEAT_SAMPLES-1:0][LEVEL_W-1:0] level;
  logic                                          table_read;  // never, chroma has no MIP
  logic          [bly_xform_pkg::MIP_ROW_ADDR_W-1:0] table_row;

  bly_recon_engine #(
      .PARK_BEATS   (CHROMA_PARK_BEATS),
      .TUS_IN_FLIGHT(2)
  ) u_engine (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .rst_warn                (rst_warn),
      .lane_engine_issue       (issue),
      .lane_engine_tu          (next_tu),
      .lane_engine_ref         (next_ref),
      .lane_engine_avail       (next_avail),
      .lane_engine_qp          (top_chroma_token.qp),
      .lane_engine_depth       (top_chroma_depth),
      .lane_engine_dq_en       (top_chroma_dq_en),
      .engine_lane_busy        (chroma_check_engine_busy),
      .lane_engine_rates       (top_chroma_rates),
      .engine_lane_trellis_busy(chroma_check_trellis_busy),
      .engine_lane_read        (chroma_top_read),
      .engine_lane_addr        (chroma_top_addr),
      .lane_engine_original    (top_chroma_original),
      .engine_lane_table_read   (table_read),
      .engine_lane_table_row    (table_row),
      .lane_engine_table_weights('0),
      .engine_lane_recon_valid (recon_valid),
      .engine_lane_recon_tu    (current_tu),
      .engine_lane_recon_beat  (recon_beat),
      .engine_lane_recon       (recon_samples),
      .engine_lane_level_valid (level_valid),
      .engine_lane_level_last  (level_last),
      .engine_lane_level_beat  (level_beat),
      .engine_lane_level_tu    (level_tu),
      .engine_lane_level       (level),
      .engine_lane_stall       (chroma_check_stall)
  );

  // BOUNDARY REGISTERS
  // Only the commit reads them, for the next CTU's left column and the line store.
  logic                                rebuilt_valid;
  bly_recon_tu_t                       rebuilt_tu;
  beat_index_t                         rebuilt_beat;
  beat_samples_t                       rebuilt_samples;
  bly_sample_t   [CTU_CHROMA_SIZE-1:0] bottom_cb;
  bly_sample_t   [CTU_CHROMA_SIZE-1:0] bottom_cr;
  bly_sample_t   [CTU_CHROMA_SIZE-1:0] right_cb;
  bly_sample_t   [CTU_CHROMA_SIZE-1:0] right_cr;

  assign rebuilt_valid        = recon_valid;
  assign rebuilt_tu           = current_tu;
  assign rebuilt_beat         = recon_beat;
  assign rebuilt_samples      = recon_samples;
  assign chroma_top_bottom_cb = bottom_cb;
  assign chroma_top_bottom_cr = bottom_cr;
  assign chroma_top_right_cb  = right_cb;
  assign chroma_top_right_cr  = right_cr;

  always_ff @(posedge clk) begin
    if (rebuilt_valid && rebuilt_tu.comp != COMP_CR) begin
      if (rebuilt_beat[1:0] == 2'd3) bottom_cb <= rebuilt_samples[BEAT_SAMPLES-1:CTU_CHROMA_SIZE];
      right_cb[{rebuilt_beat[1:0], 1'b0}] <= rebuilt_samples[CTU_CHROMA_SIZE-1];
      right_cb[{rebuilt_beat[1:0], 1'b1}] <= rebuilt_samples[BEAT_SAMPLES-1];
    end
    if (rebuilt_valid && rebuilt_tu.comp == COMP_CR) begin
      if (rebuilt_beat[1:0] == 2'd3) bottom_cr <= rebuilt_samples[BEAT_SAMPLES-1:CTU_CHROMA_SIZE];
      right_cr[{rebuilt_beat[1:0], 1'b0}] <= rebuilt_samples[CTU_CHROMA_SIZE-1];
      right_cr[{rebuilt_beat[1:0], 1'b1}] <= rebuilt_samples[BEAT_SAMPLES-1];
    end
  end

  // LEVEL ROWS
  bly_recon_level_rows #(
      .DEPTH(8)
  ) u_rows (
      .clk              (clk),
      .rst_n            (rst_n),
      .lane_rows_valid  (level_valid),
      .lane_rows_last   (level_last),
      .lane_rows_tu     (level_tu),
      .lane_rows_beat   (level_beat),
      .lane_rows_level  (level),
      .top_rows_ready   (top_chroma_rows_ready),
      .rows_top_valid   (chroma_top_level_valid),
      .rows_top_row     (chroma_top_level_row),
      .rows_top_tu_valid(chroma_top_tu_valid),
      .rows_top_tu      (chroma_top_tu),
      .rows_overflow    (chroma_check_overflow)
  );

  assign chroma_check_issue        = issue;
  assign chroma_check_rows_pending = chroma_top_level_valid;

  // Only some fields of the shared records are read here.
  logic unused;
  assign unused = ^{top_chroma_token, decide_recon_decision, nbr_recon_above, recon_beat, table_read,
                    table_row, rebuilt_beat, rebuilt_tu};

endmodule
