// Rough mode search of one CTU per slot, with the complexity for rate control.
module bly_search_stage
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_tools_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // Only some fields of the slot, the frame contexts and the row above are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t            seq_search_slot,
    input bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    input bly_above_t           nbr_search_above,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                 fetch_search_row_valid,
    input bly_ctu_row_t         fetch_search_row,

    input logic                  ctrl_mip_wr_prepare,
    input logic                  ctrl_mip_wr_valid,
    input logic [MIP_ADDR_W-1:0] ctrl_mip_wr_addr,
    input logic [          31:0] ctrl_mip_wr_data,
    input logic [      QP_W-1:0] rc_search_qp,

    output logic                                   search_decide_cand_valid,
    output logic             [     BLOCK_ID_W-1:0] search_decide_cand_block,
    output bly_cand_list_t                         search_decide_cand_list,
    output bly_chroma_mode_e [CANDS_PER_BLOCK-1:0] search_decide_cand_chroma,

    output logic                    search_rc_complexity_valid,
    output logic [COMPLEXITY_W-1:0] search_rc_complexity
);

  localparam int SEARCH_LANES = 4 * PLANE_LANES;
  localparam int ORIGINAL_WORDS = 6;  // four luma 8x8 regions, then Cb and Cr
  localparam int LUMA_WORDS = 4;
  localparam int RUN_READ_FIRST = ORIGINAL_WORDS;  // rows at 6 to 8, columns at 9 to 11
  localparam int RUN_LAND_FIRST = RUN_READ_FIRST + PLANE_READ_LATENCY;
  localparam int LEFT_ROWS = PLANE_ROWS;
  localparam int JOB_TAG_W = $bits(bly_search_job_t) + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t frame_ctx;
  bly_token_t token;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLOT_COUNT_W-1:0] count;
  logic slot_active;

  assign token = seq_search_slot.token;
  assign count = seq_search_slot.count;
  assign slot_active = seq_search_slot.busy;
  assign frame_ctx = ctrl_all_frame_ctx[token.ctx];

  // Counts are compared at the slot counter's width.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic at_count(input int value);
    return slot_active && count == SLOT_COUNT_W'(value);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // CTU COPY
  logic copy_read;
  bly_plane_addr_t copy_read_addr;
  bly_sample_t [SEARCH_LANES-1:0] copy_samples;
  logic left_read;
  logic [PLANE_ROW_W-1:0] left_row;
  bly_sample_t [1:0] left_word;

  bly_search_copy u_copy (
      .clk                   (clk),
      .rst_warn              (rst_warn),
      .fetch_search_row_valid(fetch_search_row_valid),
      .fetch_search_row      (fetch_search_row),
      .search_copy_read      (copy_read),
      .search_copy_read_entry(token.ctu_buf[0]),
      .search_copy_read_addr (copy_read_addr),
      .copy_search_samples   (copy_samples),
      .search_copy_left_read (left_read),
      .search_copy_left_entry(token.ctu_buf[0]),
      .search_copy_left_row  (left_row),
      .copy_search_left      (left_word)
  );

  // COPY READS
  // Counts 0 to 5 read the originals as 8x8 regions, and 6 to 11 the reference runs on rows and
  // columns 3, 7 and 11. Each run is the last of the four rows or columns of its read.
  logic [1:0] row_run;
  logic [1:0] column_run;

  assign copy_read = slot_active && count < SLOT_COUNT_W'(RUN_READ_FIRST + 2 * REF_RUNS);
  assign row_run = 2'(count - SLOT_COUNT_W'(RUN_READ_FIRST));
  assign column_run = 2'(count - SLOT_COUNT_W'(RUN_READ_FIRST + REF_RUNS));

  always_comb begin
    copy_read_addr = '{shape: PLANE_BEAT8, y: '0, x: '0};
    if (count < SLOT_COUNT_W'(LUMA_WORDS)) begin
      copy_read_addr.y = {1'b0, count[1], 3'd0};
      copy_read_addr.x = {count[0], 3'd0};
    end else if (count < SLOT_COUNT_W'(ORIGINAL_WORDS)) begin
      copy_read_addr.y = PLANE_ROW_W'(PLANE_CHROMA_ROW);
      copy_read_addr.x = {count[0], 3'd0};
    end else if (count < SLOT_COUNT_W'(RUN_READ_FIRST + REF_RUNS)) begin
      copy_read_addr.shape = PLANE_ROW;
      copy_read_addr.y = {1'b0, row_run, 2'b00};
    end else begin
      copy_read_addr.shape = PLANE_COLUMN;
      copy_read_addr.x = {column_run, 2'b00};
    end
  end

  // ORIGINALS
  logic original_valid;
  logic [SEARCH_WORD_W-1:0] original_word;
  logic [SLOT_COUNT_W-1:0] land_step;

  assign land_step = count - SLOT_COUNT_W'(PLANE_READ_LATENCY);
  assign original_valid = slot_active && count >= SLOT_COUNT_W'(PLANE_READ_LATENCY) &&
      land_step < SLOT_COUNT_W'(ORIGINAL_WORDS);
  assign original_word = SEARCH_WORD_W'(land_step);

  // REFERENCE RUNS AND LEFT COLUMNS
  bly_ref_runs_t run_rows;
  bly_ref_runs_t run_columns;
  bly_sample_t [CTU_SIZE-1:0] left_column;
  bly_sample_t [CTU_CHROMA_SIZE-1:0] left_cb;
  bly_sample_t [CTU_CHROMA_SIZE-1:0] left_cr;
  logic left_valid_q;
  logic [PLANE_ROW_W-1:0] left_row_q;

  always_ff @(posedge clk) begin
    for (int run = 0; run < REF_RUNS; run++) begin
      if (at_count(RUN_LAND_FIRST + run)) begin
        run_rows[run] <= copy_samples[3*CTU_SIZE+:CTU_SIZE];
      end
      if (at_count(RUN_LAND_FIRST + REF_RUNS + run)) begin
        run_columns[run] <= copy_samples[3*CTU_SIZE+:CTU_SIZE];
      end
    end
  end

  assign left_read = slot_active && count < SLOT_COUNT_W'(LEFT_ROWS);
  assign left_row  = PLANE_ROW_W'(count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_valid_q <= 1'b0;
    end else begin
      left_valid_q <= left_read;
    end
  end

  always_ff @(posedge clk) begin
    if (left_read) left_row_q <= left_row;
    if (left_valid_q) begin
      if (left_row_q < PLANE_ROW_W'(PLANE_CHROMA_ROW)) begin
        left_column[left_row_q[3:0]] <= left_word[0];
      end else begin
        left_cb[left_row_q[2:0]] <= left_word[0];
        left_cr[left_row_q[2:0]] <= left_word[1];
      end
    end
  end

  // Chroma blocks take the CTU's own 8x8 block, so only the row above and the left column count.
  function automatic bly_ref_t chroma_reference(input logic cr);
    bly_ref_t reference;
    reference = '0;
    reference.corner = cr ? nbr_search_above.cr[CTU_CHROMA_SIZE-1] :
        nbr_search_above.cb[CTU_CHROMA_SIZE-1];
    for (int index = 0; index < 2 * CTU_CHROMA_SIZE; index++) begin
      reference.above[index] = cr ? nbr_search_above.cr[CTU_CHROMA_SIZE+index] :
          nbr_search_above.cb[CTU_CHROMA_SIZE+index];
    end
    for (int index = 0; index < CTU_CHROMA_SIZE; index++) begin
      reference.left[index] = cr ? left_cr[index] : left_cb[index];
    end
    return reference;
  endfunction

  // PREDICTOR LANE
  logic [3:0] angle_read;
  logic [3:0][BLOCK_ID_W-1:0] angle_block;
  logic [3:0][SEARCH_ANGLE_W-1:0] angle;
  // The lane selects references on every request, so the valid flags are read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0] ref_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [3:0] ref_chroma;
  logic [3:0][BLOCK_ID_W-1:0] ref_block;
  bly_ref_t [3:0] references;
  logic lane_valid;
  logic lane_size8;
  bly_search_job_t lane_job;
  logic signed [3:0][15:0][RESID_W-1:0] lane_residual;

  always_comb begin
    for (int i = 0; i < 4; i++) begin
      references[i] = ref_chroma[i] ? chroma_reference(ref_block[i][0]) :
          run_reference(ref_block[i], run_rows, run_columns, left_column, nbr_search_above);
    end
  end

  bly_search_lane u_lane (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_warn                 (rst_warn),
      .stage_lane_slot          (seq_search_slot),
      .stage_lane_depth         (frame_ctx.depth),
      .stage_lane_original_valid(original_valid),
      .stage_lane_original_word (original_word),
      .stage_lane_original      (copy_samples),
      .lane_lists_angle_read    (angle_read),
      .lane_lists_angle_block   (angle_block),
      .lists_lane_angle         (angle),
      .lane_stage_ref_valid     (ref_valid),
      .lane_stage_ref_chroma    (ref_chroma),
      .lane_stage_ref_block     (ref_block),
      .stage_lane_ref           (references),
      .lane_satd_valid          (lane_valid),
      .lane_satd_size8          (lane_size8),
      .lane_satd_job            (lane_job),
      .lane_satd_residual       (lane_residual)
  );

  // COMPLEXITY JOBS
  // The four luma words pass through the Hadamard unit as they land, with a zero prediction. The
  // lane's first job reaches the unit long after them.
  logic complexity_valid;
  logic signed [3:0][15:0][RESID_W-1:0] complexity_residual;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      complexity_valid <= 1'b0;
    end else begin
      complexity_valid <= original_valid && original_word < SEARCH_WORD_W'(LUMA_WORDS);
    end
  end

  always_ff @(posedge clk) begin
    if (original_valid && original_word < SEARCH_WORD_W'(LUMA_WORDS)) begin
      for (int part = 0; part < 4; part++) begin
        for (int index = 0; index < 16; index++) begin
          complexity_residual[part][index] <= RESID_W'(copy_samples[16*part+index]);
        end
      end
    end
  end

  // HADAMARD UNIT
  logic satd_in_valid;
  logic [JOB_TAG_W-1:0] satd_in_tag;
  logic satd_valid;
  logic [JOB_TAG_W-1:0] satd_tag;
  logic [3:0][SATD_W-1:0] satd_sum;
  logic [3:0][SATD_W-1:0] satd_dc;
  logic satd_complexity;
  bly_search_job_t satd_job;

  assign satd_in_valid = lane_valid || complexity_valid;
  assign satd_in_tag = {complexity_valid, lane_job};

  bly_satd #(
      .TAG_W(JOB_TAG_W),
      .RESIDUAL_W(RESID_W),
      .SUM_W(SATD_W)
  ) u_satd (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_satd_valid   (satd_in_valid),
      .stage_satd_size8   (!complexity_valid && lane_size8),
      .stage_satd_tag     (satd_in_tag),
      .stage_satd_residual(complexity_valid ? complexity_residual : lane_residual),
      .satd_stage_valid   (satd_valid),
      .satd_stage_tag     (satd_tag),
      .satd_stage_sum     (satd_sum),
      .satd_stage_dc      (satd_dc)
  );

  assign satd_complexity = satd_tag[JOB_TAG_W-1];
  assign satd_job = satd_tag[JOB_TAG_W-2:0];

  // COMPLEXITY
  // The AC sums of the four quadrants of a word are normalized and added in one stage, and the
  // word total into the CTU total in the next.
  logic norm_valid;
  logic [COMPLEXITY_W-1:0] norm_ac;
  logic [COMPLEXITY_W-1:0] complexity_total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
    end else begin
      norm_valid <= satd_valid && satd_complexity;
    end
  end

  always_ff @(posedge clk) begin
    if (satd_valid && satd_complexity) begin
      logic [COMPLEXITY_W-1:0] ac_total;
      ac_total = '0;
      for (int part = 0; part < 4; part++) begin
        ac_total = ac_total + ((satd_sum[part] - satd_dc[part] + SATD_W'(1)) >> 1);
      end
      norm_ac <= ac_total;
    end
    if (at_count(0)) begin
      complexity_total <= '0;
    end else if (norm_valid) begin
      complexity_total <= complexity_total + norm_ac;
    end
  end

  assign search_rc_complexity_valid = at_count(SEARCH_COMPLEXITY_COUNT);
  assign search_rc_complexity = complexity_total;

  // MIP BOUNDARIES
  // From count 24 one block per cycle in the work order 20, 16 to 19, 0 to 15 is substituted, its
  // sides averaged two cycles later and loaded in the cycle after that, so block 20 loads at 27 and
  // block 15 at 47.
  localparam int MIP_GATHER_FIRST = NBR_READY_COUNT;
  localparam int MIP_START_COUNT = MIP_GATHER_FIRST + 3;

  logic mip_gather_valid;
  logic [BLOCK_ID_W-1:0] mip_gather_block;
  bly_pred_req_t mip_gather_req;
  logic [1:0][BLOCK_ID_W-1:0] mip_gather_block_pipe;
  logic mip_plain_valid;
  // Only the size of the geometry and the sides of the reference are used. The smoothed
  // reference and the request are not needed for MIP.
  /* verilator lint_off UNUSEDSIGNAL */
  bly_block_geom_t mip_gather_geometry;
  bly_ref_t mip_plain;
  bly_pred_req_t mip_plain_req;
  bly_ref_t mip_smoothed;
  /* verilator lint_on UNUSEDSIGNAL */

  assign mip_gather_valid = slot_active && count >= SLOT_COUNT_W'(MIP_GATHER_FIRST) &&
      count < SLOT_COUNT_W'(MIP_GATHER_FIRST + NUM_BLOCKS);
  assign mip_gather_block = order_block(WORK_ORDER_W'(count - SLOT_COUNT_W'(MIP_GATHER_FIRST)));
  assign mip_gather_geometry = block_geometry(mip_gather_block);

  always_comb begin
    mip_gather_req = '0;
    mip_gather_req.log2_size_m2 = mip_gather_geometry.log2_size_m2;
    mip_gather_req.mode.mip = 1'b1;
    mip_gather_req.depth = frame_ctx.depth;
  end

  always_ff @(posedge clk) begin
    if (mip_gather_valid) mip_gather_block_pipe[0] <= mip_gather_block;
    mip_gather_block_pipe[1] <= mip_gather_block_pipe[0];
  end

  bly_ref_gather u_mip_gather (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pred_gather_valid    (mip_gather_valid),
      .pred_gather_req      (mip_gather_req),
      .pred_gather_ref      (run_reference(
          mip_gather_block, run_rows, run_columns, left_column, nbr_search_above
      )),
      .pred_gather_avail    (luma_availability(mip_gather_block, token)),
      .gather_pred_valid    (mip_plain_valid),
      .gather_pred_req      (mip_plain_req),
      .gather_pred_ref      (mip_smoothed),
      .gather_pred_ref_plain(mip_plain)
  );

  // A 4x4 side averages pairs into two samples, an 8x8 side pairs into four and a 16x16 side
  // groups of four into four.
  function automatic bly_sample_t side_mean(input bly_sample_t [REF_SIDE-1:0] side,
                                            input logic wide, input int index);
    logic [SAMPLE_W+1:0] sum;
    if (wide) begin
      sum = (SAMPLE_W + 2)'(side[4*index]) + (SAMPLE_W + 2)'(side[4*index+1]) +
          (SAMPLE_W + 2)'(side[4*index+2]) + (SAMPLE_W + 2)'(side[4*index+3]) + (SAMPLE_W + 2)'(2);
      return bly_sample_t'(sum >> 2);
    end
    sum = (SAMPLE_W + 2)'(side[2*index]) + (SAMPLE_W + 2)'(side[2*index+1]) + (SAMPLE_W + 2)'(1);
    return bly_sample_t'(sum >> 1);
  endfunction

  logic mip_boundary_valid;
  logic [BLOCK_ID_W-1:0] mip_boundary_block;
  bly_sample_t [3:0] mip_boundary_top;
  bly_sample_t [3:0] mip_boundary_left;
  bly_sample_t [CTU_SIZE-1:0] mip_side_top;
  bly_sample_t [CTU_SIZE-1:0] mip_side_left;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mip_boundary_valid <= 1'b0;
    else mip_boundary_valid <= mip_plain_valid;
  end

  always_ff @(posedge clk) begin
    if (mip_plain_valid) begin
      mip_boundary_block <= mip_gather_block_pipe[1];
      for (int index = 0; index < 4; index++) begin
        mip_boundary_top[index] <= side_mean(
            mip_plain.above, mip_gather_block_pipe[1] == BLOCK_ID_W'(BLOCK_16X16), index
        );
        mip_boundary_left[index] <= side_mean(
            mip_plain.left, mip_gather_block_pipe[1] == BLOCK_ID_W'(BLOCK_16X16), index
        );
      end
      mip_side_top <= mip_plain.above[CTU_SIZE-1:0];
      mip_side_left <= mip_plain.left[CTU_SIZE-1:0];
    end
  end

  // MIP LANE
  logic mip_table_read;
  logic [MIP_ROW_ADDR_W-1:0] mip_table_row;
  logic [MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] mip_table_weights;
  // The pass runs at fixed counts, so its busy flag is read only by the checker.
  /* verilator lint_off UNUSEDSIGNAL */
  logic mip_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  logic mip_valid;
  logic [1:0] mip_size;
  logic [5:0] mip_output;
  logic [3:0] mip_matrix;
  bly_sample_t [31:0] mip_samples;

  bly_search_mip u_mip (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .search_mip_depth         (frame_ctx.depth),
      .search_mip_boundary_valid(mip_boundary_valid),
      .search_mip_block         (mip_boundary_block),
      .search_mip_top           (mip_boundary_top),
      .search_mip_left          (mip_boundary_left),
      .search_mip_start         (at_count(MIP_START_COUNT)),
      .mip_table_read           (mip_table_read),
      .mip_table_row            (mip_table_row),
      .table_mip_weights        (mip_table_weights),
      .busy                     (mip_busy),
      .mip_search_valid         (mip_valid),
      .mip_search_size          (mip_size),
      .mip_search_output        (mip_output),
      .mip_search_matrix        (mip_matrix),
      .mip_search_samples       (mip_samples)
  );

  logic mip_job_valid;
  logic mip_job_size8;
  bly_search_job_t mip_job;
  logic signed [3:0][15:0][RESID_W-1:0] mip_residual;

  bly_search_mip_cost u_mip_cost (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rst_warn                 (rst_warn),
      .stage_cost_slot          (seq_search_slot),
      .stage_cost_mip_en        (frame_ctx.mip_en),
      .stage_cost_original_valid(original_valid),
      .stage_cost_original_word (original_word),
      .stage_cost_original      (copy_samples),
      .stage_cost_boundary_valid(mip_boundary_valid),
      .stage_cost_boundary_block(mip_boundary_block),
      .stage_cost_boundary_top  (mip_side_top),
      .stage_cost_boundary_left (mip_side_left),
      .mip_cost_valid           (mip_valid),
      .mip_cost_size            (mip_size),
      .mip_cost_output          (mip_output),
      .mip_cost_matrix          (mip_matrix),
      .mip_cost_samples         (mip_samples),
      .cost_satd_valid          (mip_job_valid),
      .cost_satd_size8          (mip_job_size8),
      .cost_satd_job            (mip_job),
      .cost_satd_residual       (mip_residual)
  );

  // MIP HADAMARD UNIT
  // The DC sums serve only the complexity, which the predictor lane's unit measures.
  logic mip_satd_valid;
  bly_search_job_t mip_satd_job;
  logic [3:0][SATD_W-1:0] mip_satd_sum;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [3:0][SATD_W-1:0] mip_satd_dc;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_satd #(
      .TAG_W($bits(bly_search_job_t)),
      .RESIDUAL_W(RESID_W),
      .SUM_W(SATD_W)
  ) u_mip_satd (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_satd_valid   (mip_job_valid),
      .stage_satd_size8   (mip_job_size8),
      .stage_satd_tag     (mip_job),
      .stage_satd_residual(mip_residual),
      .satd_stage_valid   (mip_satd_valid),
      .satd_stage_tag     (mip_satd_job),
      .satd_stage_sum     (mip_satd_sum),
      .satd_stage_dc      (mip_satd_dc)
  );

  // CANDIDATE LISTS
  bly_search_lists u_lists (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .rst_warn              (rst_warn),
      .stage_lists_slot      (seq_search_slot),
      .stage_lists_qp        (rc_search_qp),
      .stage_lists_chroma_420(frame_ctx.chroma_420),
      .satd_lists_valid      ({mip_satd_valid, satd_valid && !satd_complexity}),
      .satd_lists_job        ({mip_satd_job, satd_job}),
      .satd_lists_sum        ({mip_satd_sum, satd_sum}),
      .lane_lists_angle_read (angle_read),
      .lane_lists_angle_block(angle_block),
      .lists_lane_angle      (angle),
      .lists_stage_valid     (search_decide_cand_valid),
      .lists_stage_block     (search_decide_cand_block),
      .lists_stage_list      (search_decide_cand_list),
      .lists_stage_chroma    (search_decide_cand_chroma)
  );

  // MIP TABLE COPY
  bly_mip_table u_mip_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_warn           (rst_warn),
      .ctrl_mip_wr_prepare(ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid  (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr   (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data   (ctrl_mip_wr_data),
      .pred_table_read    (mip_table_read),
      .pred_table_row     (mip_table_row),
      .table_pred_weights (mip_table_weights)
  );

endmodule
