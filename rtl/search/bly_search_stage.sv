// Rough mode search of one CTU per slot, with the complexity for rate control.
module bly_search_stage
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only some fields of the slot and the frame contexts are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t              seq_search_slot,
    input bly_frame_ctx_t   [1:0] ctrl_all_frame_ctx,
    /* verilator lint_on UNUSEDSIGNAL */
    input bly_ctu_samples_t       ctubuf_search_entry,
    input bly_above_t             nbr_search_above,

    output logic          search_decide_cand_valid,
    output bly_cand_set_t search_decide_cand,

    output logic                    search_rc_complexity_valid,
    output logic [COMPLEXITY_W-1:0] search_rc_complexity
);

  localparam int COMPLEXITY_JOBS = 4;
  localparam int SATD_JOBS = 12;
  localparam int PRED_REQUESTS = NUM_BLOCKS;
  localparam int SATD_ISSUE_COUNT = 200;
  localparam int HANDOFF_COUNT = SLOT_CYCLES - 1;
  localparam int JOB_W = 4;
  localparam int SAMPLE_DIFF_W = RESID_W;
  localparam int SEARCH_SAMPLES_PER_CYCLE = LANES;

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

  // SEARCH WEIGHT OF THE DC MODE
  logic [SEARCH_LAMBDA_W-1:0] frame_search_lambda;
  logic [SEARCH_LAMBDA_W-1:0] search_lambda_s0;
  logic [COST_W-1:0] dc_bits_cost;

  assign frame_search_lambda = search_lambda(frame_ctx.base_qp);

  always_ff @(posedge clk) begin
    if (slot_active && count == SLOT_COUNT_W'(0)) begin
      search_lambda_s0 <= frame_search_lambda;
    end
    if (slot_active && count == SLOT_COUNT_W'(1)) begin
      dc_bits_cost <= COST_W'((search_lambda_s0 * SEARCH_LAMBDA_W'(MODE_BITS_DC)) >>
          SEARCH_LAMBDA_SHIFT);
    end
  end

  // PREDICTION REQUESTS
  // Requests go out in the work order so that the larger blocks finish first.
  logic [WORK_ORDER_W-1:0] request_index;
  logic request_pending;
  logic [1:0] request_size;
  bly_pred_req_t pred_request;
  logic pred_ready;

  assign request_size = block_geometry(order_block(request_index)).log2_size_m2;

  always_comb begin
    pred_request = '0;
    pred_request.log2_size_m2 = request_size;
    pred_request.chroma = 1'b0;
    pred_request.mode = LUMA_DC;
    pred_request.depth = frame_ctx.depth;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending <= 1'b0;
      request_index   <= '0;
    end else if (slot_active && count == SLOT_COUNT_W'(NBR_READY_COUNT)) begin
      request_pending <= 1'b1;
      request_index   <= '0;
    end else if (request_pending && pred_ready) begin
      request_index   <= request_index + 1'b1;
      request_pending <= request_index != WORK_ORDER_W'(PRED_REQUESTS - 1);
    end
  end

  // PREDICTOR
  logic pred_valid;
  logic pred_last;
  bly_sample_t [SEARCH_SAMPLES_PER_CYCLE-1:0] pred_samples;
  // The search runs DC only, so the predictor gets no MIP table copy yet.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MIP_ROW_ADDR_W-1:0] pred_table_row;
  logic pred_table_read;
  logic pred_first;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_pred #(
      .SAMPLES_PER_CYCLE(SEARCH_SAMPLES_PER_CYCLE)
  ) u_pred (
      .clk(clk),
      .rst_n(rst_n),
      .stage_pred_valid(request_pending),
      .stage_pred_req(pred_request),
      .stage_pred_ref(luma_reference(
          order_block(request_index), ctubuf_search_entry, nbr_search_above
      )),
      .stage_pred_avail(luma_availability(order_block(request_index), token)),
      .pred_stage_ready(pred_ready),
      .pred_table_read(pred_table_read),
      .pred_table_row(pred_table_row),
      .table_pred_weights('0),
      .pred_stage_valid(pred_valid),
      .pred_stage_first(pred_first),
      .pred_stage_last(pred_last),
      .pred_stage_samples(pred_samples)
  );

  // PREDICTED BEATS
  // Beats come back in the work order and are kept under their CTU beat number.
  logic [BEAT_INDEX_W-1:0] pred_beat;
  logic [CTU_BEATS-1:0][SEARCH_SAMPLES_PER_CYCLE-1:0][SAMPLE_W-1:0] pred_beats;
  logic [BLOCK_ID_W:0] blocks_predicted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_beat        <= '0;
      blocks_predicted <= '0;
    end else if (slot_active && count == SLOT_COUNT_W'(0)) begin
      pred_beat        <= '0;
      blocks_predicted <= '0;
    end else if (pred_valid) begin
      pred_beat <= pred_beat + 1'b1;
      if (pred_last) blocks_predicted <= blocks_predicted + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (pred_valid) pred_beats[pred_beat] <= pred_samples;
  end

  // HADAMARD JOBS
  // Counts 0..3 measure the complexity of the originals, then twelve jobs from
  // SATD_ISSUE_COUNT cover the quadrants of the 16x16, 8x8 and 4x4 levels.
  typedef logic [2:0][3:0][3:0][15:0][BEAT_INDEX_W+3:0] job_source_t;

  function automatic job_source_t build_job_sources();
    job_source_t sources;
    for (int level = 0; level < 3; level++) begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        for (int part = 0; part < 4; part++) begin
          for (int index = 0; index < 16; index++) begin
            sources[level][quadrant][part][index] = level_source(
                level,
                8 * (quadrant % 2) + 4 * (part % 2) + index % 4,
                8 * (quadrant / 2) + 4 * (part / 2) + index / 4
            );
          end
        end
      end
    end
    return sources;
  endfunction

  localparam job_source_t JOB_SOURCE = build_job_sources();

  typedef logic [3:0][3:0][15:0][7:0] job_position_t;

  function automatic job_position_t build_job_positions();
    job_position_t positions;
    for (int quadrant = 0; quadrant < 4; quadrant++) begin
      for (int part = 0; part < 4; part++) begin
        for (int index = 0; index < 16; index++) begin
          positions[quadrant][part][index] = 8'(
              (8 * (quadrant / 2) + 4 * (part / 2) + index / 4) * CTU_SIZE +
              8 * (quadrant % 2) + 4 * (part % 2) + index % 4);
        end
      end
    end
    return positions;
  endfunction

  localparam job_position_t JOB_POSITION = build_job_positions();

  logic job_valid;
  logic job_complexity;
  logic [JOB_W-1:0] job_index;
  level_e job_level;
  logic [1:0] job_quadrant;
  logic signed [3:0][15:0][SAMPLE_DIFF_W-1:0] job_residual;

  always_comb begin
    job_valid = 1'b0;
    job_complexity = 1'b0;
    job_index = '0;
    if (slot_active && count < SLOT_COUNT_W'(COMPLEXITY_JOBS)) begin
      job_valid = 1'b1;
      job_complexity = 1'b1;
      job_index = JOB_W'(count);
    end else if (slot_active && count >= SLOT_COUNT_W'(SATD_ISSUE_COUNT) &&
                 count < SLOT_COUNT_W'(SATD_ISSUE_COUNT + SATD_JOBS)) begin
      job_valid = 1'b1;
      job_index = JOB_W'(count - SLOT_COUNT_W'(SATD_ISSUE_COUNT));
    end
    job_quadrant = job_index[1:0];
    job_level = level_e'(job_index[3:2]);
  end

  // Each job reads fixed positions, so the residual of a sample is an AND-OR over the jobs.
  always_comb begin
    for (int part = 0; part < 4; part++) begin
      for (int index = 0; index < 16; index++) begin
        bly_sample_t original;
        bly_sample_t prediction;
        original   = '0;
        prediction = '0;
        for (int quadrant = 0; quadrant < 4; quadrant++) begin
          original = original | (job_quadrant == 2'(quadrant) ?
              ctubuf_search_entry.luma[JOB_POSITION[quadrant][part][index]] : '0);
          for (int level = 0; level < 3; level++) begin
            prediction = prediction | (job_quadrant == 2'(quadrant) && job_level == level_e'(level) ?
                pred_beats[JOB_SOURCE[level][quadrant][part][index][BEAT_INDEX_W+3:4]][
                    JOB_SOURCE[level][quadrant][part][index][3:0]] : '0);
          end
        end
        if (job_complexity) begin
          job_residual[part][index] = $signed({1'b0, original});
        end else begin
          job_residual[part][index] = $signed({1'b0, original}) - $signed({1'b0, prediction});
        end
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

  // BLOCK COSTS
  logic [NUM_BLOCKS-1:0][TOTAL_W-1:0] block_satd;
  logic [COMPLEXITY_W-1:0] complexity_total;

  always_ff @(posedge clk) begin
    if (slot_active && count == SLOT_COUNT_W'(0)) begin
      block_satd[BLOCK_16X16] <= '0;
      complexity_total <= '0;
    end else if (norm_valid) begin
      if (norm_tag[JOB_W]) begin
        complexity_total <= complexity_total + norm_ac;
      end else begin
        case (level_e'(norm_tag[3:2]))
          LEVEL_16: block_satd[BLOCK_16X16] <= block_satd[BLOCK_16X16] + norm_satd8;
          LEVEL_8:  block_satd[BLOCK_8X8_BASE+int'(norm_tag[1:0])] <= norm_satd8;
          default: begin
            for (int part = 0; part < 4; part++) begin
              block_satd[4*int'(norm_tag[1:0])+part] <= TOTAL_W'(norm_satd4[part]);
            end
          end
        endcase
      end
    end
  end

  // CANDIDATE SET
  always_ff @(posedge clk) begin
    if (slot_active && count == SLOT_COUNT_W'(HANDOFF_COUNT - 1)) begin
      for (int block = 0; block < NUM_BLOCKS; block++) begin
        search_decide_cand.luma[block][0].mode <= LUMA_DC;
        search_decide_cand.luma[block][0].cost <= COST_W'(block_satd[block]) + dc_bits_cost;
        for (int rank = 1; rank < CANDS_PER_BLOCK; rank++) begin
          search_decide_cand.luma[block][rank].mode <= '0;
          search_decide_cand.luma[block][rank].cost <= EMPTY_COST;
        end
      end
      for (int rank = 0; rank < CANDS_PER_BLOCK; rank++) begin
        search_decide_cand.chroma[rank] <= CHROMA_DC;
      end
      search_decide_cand.complexity <= complexity_total;
    end
  end

  assign search_decide_cand_valid = slot_active && count == SLOT_COUNT_W'(HANDOFF_COUNT);

  // COMPLEXITY TO RATE CONTROL
  assign search_rc_complexity_valid = slot_active &&
      count == SLOT_COUNT_W'(SEARCH_COMPLEXITY_COUNT);
  assign search_rc_complexity = complexity_total;

endmodule
