// Rough mode search of one CTU per slot, with the complexity for rate control.
module bly_search_stage
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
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
  localparam int COMPLEXITY_JOBS = 4;
  localparam int SATD_JOBS = 12;
  localparam int SATD_ISSUE_COUNT = 200;
  localparam int JOB_READ_COUNT = SATD_ISSUE_COUNT - PLANE_READ_LATENCY;
  localparam int JOB_W = 4;
  localparam int SAMPLE_DIFF_W = RESID_W;
  localparam int SEARCH_SAMPLES_PER_CYCLE = LANES;
  localparam int REQUEST_DELAY = 4;  // above row read to prediction request
  localparam int GATHER_COUNT = NBR_READY_COUNT - REQUEST_DELAY - 1;  // first issue one later
  localparam int CAND_READ_COUNT = CAND_WRITE_COUNT - 3;
  localparam int WAIT_W = 4;

  typedef enum logic [1:0] {
    LEVEL_16 = 2'd0,
    LEVEL_8  = 2'd1,
    LEVEL_4  = 2'd2
  } level_e;

  /* verilator lint_off UNUSEDSIGNAL */
  bly_frame_ctx_t frame_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  bly_token_t token;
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

  function automatic logic in_counts(input int first, input int number);
    return slot_active && count >= SLOT_COUNT_W'(first) && count < SLOT_COUNT_W'(first + number);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // SEARCH WEIGHT OF THE DC MODE
  logic [SEARCH_LAMBDA_W-1:0] frame_search_lambda;
  logic [SEARCH_LAMBDA_W-1:0] search_lambda_s0;
  logic [COST_W-1:0] dc_bits_cost;

  assign frame_search_lambda = search_lambda(rc_search_qp);

  always_ff @(posedge clk) begin
    if (at_count(SEARCH_LAMBDA_COUNT)) begin
      search_lambda_s0 <= frame_search_lambda;
    end
    if (at_count(SEARCH_LAMBDA_COUNT + 1)) begin
      dc_bits_cost <= COST_W'((search_lambda_s0 * SEARCH_LAMBDA_W'(MODE_BITS_DC)) >>
          SEARCH_LAMBDA_SHIFT);
    end
  end

  // CTU COPY
  logic copy_read;
  bly_plane_addr_t copy_read_addr;
  bly_sample_t [SEARCH_LANES-1:0] copy_samples;
  logic left_read;
  logic [PLANE_ROW_W-1:0] left_row;
  /* verilator lint_off UNUSEDSIGNAL */
  bly_sample_t [1:0] left_word;
  /* verilator lint_on UNUSEDSIGNAL */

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

  // LEFT COLUMN
  // The luma column left of the CTU is loaded once, one row per cycle from count 0.
  bly_sample_t [CTU_SIZE-1:0] left_column;
  logic left_valid_q;
  logic [3:0] left_row_q;

  assign left_read = slot_active && count < SLOT_COUNT_W'(CTU_SIZE);
  assign left_row  = PLANE_ROW_W'(count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_valid_q <= 1'b0;
    end else begin
      left_valid_q <= left_read;
    end
  end

  always_ff @(posedge clk) begin
    if (left_read) left_row_q <= left_row[3:0];
    if (left_valid_q) left_column[left_row_q] <= left_word[0];
  end

  // REFERENCE GATHER
  // Each block reads the row above it and the column left of it from the copy, in two cycles, so
  // requests are at least two cycles apart. Block geometry picks the samples at the request.
  logic gather_active;
  logic [WORK_ORDER_W-1:0] gather_order;
  logic [WAIT_W-1:0] gather_wait;
  logic gather_issue;
  logic [3:0] gather_valid_pipe;  // row read, column read, row data, column data
  logic [3:0][BLOCK_ID_W-1:0] gather_block_pipe;
  logic [3:0] issue_y0;
  logic [1:0] issue_size;
  logic [3:0] column_x0;

  assign gather_issue = gather_active && gather_wait == '0;
  assign issue_y0 = block_geometry(order_block(gather_order)).y0;
  assign issue_size = block_geometry(order_block(gather_order)).log2_size_m2;
  assign column_x0 = block_geometry(gather_block_pipe[0]).x0;

  // Cycles between a block's issue and the next one, less one.
  function automatic logic [WAIT_W-1:0] request_wait(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      SIZE_4:  return WAIT_W'(1);
      SIZE_8:  return WAIT_W'(3);
      default: return WAIT_W'(CTU_SIZE - 1);
    endcase
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_active <= 1'b0;
      gather_order  <= '0;
      gather_wait   <= '0;
    end else if (at_count(GATHER_COUNT)) begin
      gather_active <= 1'b1;
      gather_order  <= '0;
      gather_wait   <= '0;
    end else if (gather_issue) begin
      gather_active <= gather_order != WORK_ORDER_W'(NUM_BLOCKS - 1);
      gather_order  <= gather_order + 1'b1;
      gather_wait   <= request_wait(issue_size);
    end else if (gather_wait != '0) begin
      gather_wait <= gather_wait - 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gather_valid_pipe <= '0;
    end else begin
      gather_valid_pipe <= {gather_valid_pipe[2:0], gather_issue};
    end
  end

  always_ff @(posedge clk) begin
    if (gather_issue) gather_block_pipe[0] <= order_block(gather_order);
    for (int stage = 1; stage < 4; stage++) begin
      if (gather_valid_pipe[stage-1]) gather_block_pipe[stage] <= gather_block_pipe[stage-1];
    end
  end

  // The row above a block is row 3 of the strip above it, and the column left of it is the last of
  // the four columns read.
  bly_sample_t [CTU_SIZE-1:0] row_above;
  bly_sample_t [CTU_SIZE-1:0] column_left;

  always_ff @(posedge clk) begin
    if (gather_valid_pipe[1]) row_above <= copy_samples[3*CTU_SIZE+:CTU_SIZE];
    if (gather_valid_pipe[2]) column_left <= copy_samples[3*CTU_SIZE+:CTU_SIZE];
  end

  function automatic bly_ref_t block_reference(
      input logic [BLOCK_ID_W-1:0] block, input bly_sample_t [CTU_SIZE-1:0] row,
      input bly_sample_t [CTU_SIZE-1:0] column, input bly_sample_t [CTU_SIZE-1:0] left,
      input bly_sample_t [3*CTU_SIZE-1:0] above);
    bly_ref_t reference;
    bly_block_geom_t geometry;
    logic [1:0] unit_x;
    logic [1:0] unit_y;
    int size;
    geometry = block_geometry(block);
    unit_x = geometry.x0[3:2];
    unit_y = geometry.y0[3:2];
    size = 4 << geometry.log2_size_m2;
    reference = '0;
    for (int x = 0; x < 4; x++) begin
      for (int y = 0; y < 4; y++) begin
        if (unit_x == 2'(x) && unit_y == 2'(y)) begin
          if (y == 0) reference.corner = above[CTU_SIZE+4*x-1];
          else if (x == 0) reference.corner = left[4*y-1];
          else reference.corner = row[4*x-1];
          for (int index = 0; index < REF_SIDE; index++) begin
            if (index < 2 * size) begin
              if (y == 0) begin
                if (4 * x + index < 2 * CTU_SIZE)
                  reference.above[index] = above[CTU_SIZE+4*x+index];
              end else if (4 * x + index < CTU_SIZE) begin
                reference.above[index] = row[4*x+index];
              end
              if (4 * y + index < CTU_SIZE) begin
                reference.left[index] = (x == 0) ? left[4*y+index] : column[4*y+index];
              end
            end
          end
        end
      end
    end
    return reference;
  endfunction

  // Copy reads: originals for the jobs, otherwise the gather's row and column.
  logic job_read;
  logic job_read_complexity;
  logic [JOB_W-1:0] job_read_index;

  always_comb begin
    job_read = 1'b0;
    job_read_complexity = 1'b0;
    job_read_index = '0;
    if (slot_active && count < SLOT_COUNT_W'(COMPLEXITY_JOBS)) begin
      job_read = 1'b1;
      job_read_complexity = 1'b1;
      job_read_index = JOB_W'(count);
    end else if (in_counts(JOB_READ_COUNT, SATD_JOBS)) begin
      job_read = 1'b1;
      job_read_index = JOB_W'(count - SLOT_COUNT_W'(JOB_READ_COUNT));
    end
  end

  always_comb begin
    copy_read = 1'b0;
    copy_read_addr = '{
        shape: PLANE_BEAT8,
        y: {1'b0, job_read_index[1], 3'd0},
        x: {job_read_index[0], 3'd0}
    };
    if (job_read) begin
      copy_read = 1'b1;
    end else if (gather_issue) begin
      copy_read = issue_y0 != '0;
      copy_read_addr = '{shape: PLANE_ROW, y: PLANE_ROW_W'(issue_y0 - 4'd4), x: 4'd0};
    end else if (gather_valid_pipe[0]) begin
      copy_read = column_x0 != '0;
      copy_read_addr = '{shape: PLANE_COLUMN, y: '0, x: column_x0 - 4'd4};
    end
  end

  // PREDICTOR
  logic pred_request;
  logic [BLOCK_ID_W-1:0] pred_block;
  logic pred_valid;
  logic pred_last;
  bly_sample_t [SEARCH_SAMPLES_PER_CYCLE-1:0] pred_samples;
  // The schedule spaces requests by their beat count, so ready is only checked. The search runs
  // DC only, so the predictor gets no MIP table copy yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic pred_ready;
  logic [MIP_ROW_ADDR_W-1:0] pred_table_row;
  logic pred_table_read;
  logic pred_first;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pred_request = gather_valid_pipe[3];
  assign pred_block   = gather_block_pipe[3];

  bly_block_pred #(
      .SAMPLES_PER_CYCLE(SEARCH_SAMPLES_PER_CYCLE)
  ) u_block_pred (
      .clk(clk),
      .rst_n(rst_n),
      .stage_pred_valid(pred_request),
      .stage_pred_block(pred_block),
      .stage_pred_mode(LUMA_DC),
      .stage_pred_depth(frame_ctx.depth),
      .stage_pred_token(token),
      .stage_pred_ref(block_reference(
          pred_block, row_above, column_left, left_column, nbr_search_above.luma
      )),
      .pred_stage_ready(pred_ready),
      .pred_table_read(pred_table_read),
      .pred_table_row(pred_table_row),
      .table_pred_weights('0),
      .pred_stage_valid(pred_valid),
      .pred_stage_first(pred_first),
      .pred_stage_last(pred_last),
      .pred_stage_samples(pred_samples)
  );

  // PREDICTION STORE
  // Beats come back in the work order and are written into the plane of their level at their
  // place in the CTU, so a job reads an 8x8 block of one level in one access.
  logic [BEAT_INDEX_W-1:0] pred_beat;
  logic [BLOCK_ID_W:0] blocks_predicted;
  level_e pred_level;
  bly_plane_addr_t pred_write_addr;
  bly_sample_t [SEARCH_LANES-1:0] store_samples;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_beat        <= '0;
      blocks_predicted <= '0;
    end else if (at_count(0)) begin
      pred_beat        <= '0;
      blocks_predicted <= '0;
    end else if (pred_valid) begin
      pred_beat <= pred_beat + 1'b1;
      if (pred_last) blocks_predicted <= blocks_predicted + 1'b1;
    end
  end

  always_comb begin
    logic [3:0] beat;
    beat = pred_beat[3:0];
    case (pred_beat[5:4])
      2'd0: begin
        pred_level = LEVEL_16;
        pred_write_addr = '{shape: PLANE_ROW, y: PLANE_ROW_W'(beat), x: 4'd0};
      end
      2'd1: begin
        pred_level = LEVEL_8;
        pred_write_addr = '{
            shape: PLANE_BEAT8,
            y: {1'b0, beat[3], beat[1:0], 1'b0},
            x: {beat[2], 3'd0}
        };
      end
      default: begin
        pred_level = LEVEL_4;
        pred_write_addr = '{
            shape: PLANE_BLOCK4,
            y: {1'b0, beat[3], beat[1], 2'd0},
            x: {beat[2], beat[0], 2'd0}
        };
      end
    endcase
  end

  bly_wide_plane_ram #(
      .WIDTH (SAMPLE_W),
      .PLANES(3),
      .ROWS  (CTU_SIZE)
  ) u_pred_store (
      .clk         (clk),
      .rst_warn    (rst_warn),
      .write_enable(pred_valid),
      .write_plane (2'(pred_level)),
      .write_addr  (pred_write_addr),
      .write_data  (pred_samples),
      .read_enable (job_read && !job_read_complexity),
      .read_plane  (job_read_index[3:2]),
      .read_addr   (copy_read_addr),
      .read_data   (store_samples)
  );

  // HADAMARD JOBS
  // Counts 0..3 read the originals for the complexity, then twelve jobs from JOB_READ_COUNT cover
  // the quadrants of the 16x16, 8x8 and 4x4 levels. Both reads land two cycles later.
  logic [1:0] job_valid_pipe;
  logic [1:0] job_complexity_pipe;
  logic [1:0][JOB_W-1:0] job_index_pipe;
  logic job_valid;
  logic job_complexity;
  logic [JOB_W-1:0] job_index;
  level_e job_level;
  logic signed [3:0][15:0][SAMPLE_DIFF_W-1:0] job_residual;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_valid_pipe <= '0;
    end else begin
      job_valid_pipe <= {job_valid_pipe[0], job_read};
    end
  end

  always_ff @(posedge clk) begin
    if (job_read) begin
      job_complexity_pipe[0] <= job_read_complexity;
      job_index_pipe[0]      <= job_read_index;
    end
    if (job_valid_pipe[0]) begin
      job_complexity_pipe[1] <= job_complexity_pipe[0];
      job_index_pipe[1]      <= job_index_pipe[0];
    end
  end

  assign job_valid = job_valid_pipe[1];
  assign job_complexity = job_complexity_pipe[1];
  assign job_index = job_index_pipe[1];
  assign job_level = level_e'(job_index[3:2]);

  always_comb begin
    for (int part = 0; part < 4; part++) begin
      for (int index = 0; index < 16; index++) begin
        bly_sample_t original;
        bly_sample_t prediction;
        original = copy_samples[16*part+index];
        prediction = job_complexity ? '0 : store_samples[16*part+index];
        job_residual[part][index] = $signed({1'b0, original}) - $signed({1'b0, prediction});
      end
    end
  end

  logic satd_valid;
  logic [JOB_W:0] satd_tag;
  logic [3:0][SATD_W-1:0] satd_sum;
  logic [3:0][SATD_W-1:0] satd_dc;

  bly_satd #(
      .TAG_W(JOB_W + 1),
      .RESIDUAL_W(SAMPLE_DIFF_W),
      .SUM_W(SATD_W)
  ) u_satd (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_satd_valid   (job_valid),
      .stage_satd_size8   (!job_complexity && job_level != LEVEL_4),
      .stage_satd_tag     ({job_complexity, job_index}),
      .stage_satd_residual(job_residual),
      .satd_stage_valid   (satd_valid),
      .satd_stage_tag     (satd_tag),
      .satd_stage_sum     (satd_sum),
      .satd_stage_dc      (satd_dc)
  );

  // SATD NORMALIZATION
  // The four quadrant sums are added in their own stage because the total is 26 bits wide.
  localparam int TOTAL_W = SATD_W + 2;

  logic norm_valid;
  logic [JOB_W:0] norm_tag;
  logic [TOTAL_W-1:0] norm_satd8;
  logic [3:0][SATD_W-1:0] norm_satd4;
  logic [COMPLEXITY_W-1:0] norm_ac;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      norm_valid <= 1'b0;
    end else begin
      norm_valid <= satd_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (satd_valid) begin
      logic [COMPLEXITY_W-1:0] ac_total;
      norm_tag <= satd_tag;
      norm_satd8 <= (TOTAL_W'(satd_sum[0]) + TOTAL_W'(satd_sum[1]) + TOTAL_W'(satd_sum[2]) +
          TOTAL_W'(satd_sum[3]) + TOTAL_W'(2)) >> 2;
      ac_total = '0;
      for (int part = 0; part < 4; part++) begin
        norm_satd4[part] <= (satd_sum[part] + SATD_W'(1)) >> 1;
        ac_total = ac_total + ((satd_sum[part] - satd_dc[part] + SATD_W'(1)) >> 1);
      end
      norm_ac <= ac_total;
    end
  end

  // COMPLEXITY AND 16X16 SUM
  logic norm_complexity;
  level_e norm_level;
  logic [1:0] norm_quadrant;
  logic [COMPLEXITY_W-1:0] complexity_total;
  logic [TOTAL_W-1:0] satd_16x16;

  assign norm_complexity = norm_tag[JOB_W];
  assign norm_level = level_e'(norm_tag[3:2]);
  assign norm_quadrant = norm_tag[1:0];

  always_ff @(posedge clk) begin
    if (at_count(0)) begin
      complexity_total <= '0;
      satd_16x16 <= '0;
    end else if (norm_valid && norm_complexity) begin
      complexity_total <= complexity_total + norm_ac;
    end else if (norm_valid && norm_level == LEVEL_16) begin
      satd_16x16 <= satd_16x16 + norm_satd8;
    end
  end

  // BLOCK COSTS
  // Bank p holds the 4x4 block 4q + p at word q and the 8x8 block 16 + p at word 4, so a 4x4 job
  // writes one word of every bank. The 16x16 sum stays in its register.
  localparam int COST_WORDS = QUADRANTS + 1;
  localparam int COST_ADDR_W = $clog2(COST_WORDS);

  logic cand_read;
  logic [BLOCK_ID_W-1:0] cand_read_block;
  logic [COST_ADDR_W-1:0] cand_read_word;
  logic [3:0][TOTAL_W-1:0] cost_bank_data;

  assign cand_read = in_counts(CAND_READ_COUNT, NUM_BLOCKS);
  assign cand_read_block = BLOCK_ID_W'(count - SLOT_COUNT_W'(CAND_READ_COUNT));
  assign cand_read_word = cand_read_block < BLOCK_ID_W'(BLOCK_8X8_BASE) ?
      COST_ADDR_W'(cand_read_block[3:2]) : COST_ADDR_W'(QUADRANTS);

  for (genvar bank = 0; bank < 4; bank++) begin : g_cost_bank
    logic bank_write;

    assign bank_write = norm_valid && !norm_complexity && (norm_level == LEVEL_4 ||
        (norm_level == LEVEL_8 && norm_quadrant == 2'(bank)));

    bly_sram_1r1w #(
        .DEPTH(COST_WORDS),
        .WIDTH(TOTAL_W)
    ) u_cost (
        .clk(clk),
        .rst_warn(rst_warn),
        .read_enable(cand_read),
        .read_address(cand_read_word),
        .read_data(cost_bank_data[bank]),
        .write_enable(bank_write),
        .write_address(norm_level == LEVEL_4 ? COST_ADDR_W'(norm_quadrant) : COST_ADDR_W'(QUADRANTS)),
        .write_data(norm_level == LEVEL_4 ? TOTAL_W'(norm_satd4[bank]) : norm_satd8)
    );
  end

  // CANDIDATE LISTS
  // Block b is read at CAND_READ_COUNT + b, its SATD picked in the next cycle and its cost added in
  // the one after, so the list leaves at CAND_WRITE_COUNT + b.
  logic [1:0] cand_valid_pipe;
  logic [1:0][BLOCK_ID_W-1:0] cand_block_pipe;
  logic [TOTAL_W-1:0] cand_satd;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_valid_pipe          <= '0;
      search_decide_cand_valid <= 1'b0;
    end else begin
      cand_valid_pipe          <= {cand_valid_pipe[0], cand_read};
      search_decide_cand_valid <= cand_valid_pipe[1];
    end
  end

  always_ff @(posedge clk) begin
    if (cand_read) cand_block_pipe[0] <= cand_read_block;
    if (cand_valid_pipe[0]) begin
      cand_block_pipe[1] <= cand_block_pipe[0];
      cand_satd <= cand_block_pipe[0] == BLOCK_ID_W'(BLOCK_16X16) ? satd_16x16 :
          cost_bank_data[cand_block_pipe[0][1:0]];
    end
    if (cand_valid_pipe[1]) begin
      search_decide_cand_block <= cand_block_pipe[1];
      search_decide_cand_list[0].mode <= LUMA_DC;
      search_decide_cand_list[0].cost <= COST_W'(cand_satd) + dc_bits_cost;
      for (int rank = 1; rank < CANDS_PER_BLOCK; rank++) begin
        search_decide_cand_list[rank].mode <= '0;
        search_decide_cand_list[rank].cost <= EMPTY_COST;
      end
    end
  end

  assign search_decide_cand_chroma = {CANDS_PER_BLOCK{CHROMA_DC}};

  // COMPLEXITY TO RATE CONTROL
  assign search_rc_complexity_valid = at_count(SEARCH_COMPLEXITY_COUNT);
  assign search_rc_complexity = complexity_total;

  // MIP TABLE COPY
  // The MIP lane is its only reader and is not instanced yet, so the copy is loaded but not read.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] mip_lane_weights;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_mip_table u_mip_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_warn           (rst_warn),
      .ctrl_mip_wr_prepare(ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid  (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr   (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data   (ctrl_mip_wr_data),
      .pred_table_read    (1'b0),
      .pred_table_row     ('0),
      .table_pred_weights (mip_lane_weights)
  );

endmodule
