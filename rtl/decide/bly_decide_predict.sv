// Reference runs, prediction requests and the prediction store of the decide stage.
module bly_decide_predict
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // Only the count, the busy flag and some token fields are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t       seq_decide_slot,
    input bly_depth_e      frame_depth,
    input bly_above_t      nbr_decide_above,

    input logic                  ctrl_mip_wr_prepare,
    input logic                  ctrl_mip_wr_valid,
    input logic [MIP_ADDR_W-1:0] ctrl_mip_wr_addr,
    input logic [          31:0] ctrl_mip_wr_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // reference run reads of the CTU copy
    output logic                               predict_copy_read,
    output bly_plane_addr_t                    predict_copy_addr,
    input  bly_sample_t     [PLANE_LANES-1:0]  copy_predict_samples,
    output logic                               predict_copy_left_read,
    output logic            [PLANE_ROW_W-1:0]  predict_copy_left_row,
    // Only the luma sample of the left column word is read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_sample_t     [1:0]              copy_predict_left,
    /* verilator lint_on UNUSEDSIGNAL */

    // candidate lists, one cycle after the read; the subset predicts the first candidate only
    output logic                         predict_cand_read,
    output logic        [BLOCK_ID_W-1:0] predict_cand_block,
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_cand_list_t               cand_predict_list,
    /* verilator lint_on UNUSEDSIGNAL */

    // mode of every block, final once its request is taken
    output bly_luma_mode_t [NUM_BLOCKS-1:0] predict_block_mode,

    // prediction store read side
    input  logic                                     residual_pred_read,
    input  logic           [BEAT_INDEX_W-1:0]        residual_pred_beat,
    output logic           [LANES-1:0][SAMPLE_W-1:0] pred_residual_samples,
    output logic           [BEAT_INDEX_W:0]          pred_beats_stored,

    output logic request_pending
);

  localparam int TUS = NUM_BLOCKS;

  logic [SLOT_COUNT_W-1:0] count;
  logic slot_active;

  assign count = seq_decide_slot.count;
  assign slot_active = seq_decide_slot.busy;

  function automatic logic at_count(input logic active, input logic [SLOT_COUNT_W-1:0] now,
                                    input int target);
    return active && int'(now) == target;
  endfunction

  // LEFT COLUMN
  // The original column left of the CTU shifts in one row per cycle, so row 0 ends in entry 0.
  bly_sample_t [CTU_SIZE-1:0] left_column;
  logic left_capture;

  assign predict_copy_left_read = slot_active && count <= SLOT_COUNT_W'(LEFT_READ_LAST_COUNT);
  assign predict_copy_left_row = PLANE_ROW_W'(count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_capture <= 1'b0;
    end else begin
      left_capture <= predict_copy_left_read;
    end
  end

  always_ff @(posedge clk) begin
    if (left_capture) left_column <= {copy_predict_left[0], left_column[CTU_SIZE-1:1]};
  end

  // REFERENCE RUNS
  // Rows 3, 7 and 11 are read at counts 0 to 2 and columns 3, 7 and 11 at counts 3 to 5.
  localparam int RUN_READS = 2 * REF_RUNS;

  bly_ref_runs_t run_rows;
  bly_ref_runs_t run_columns;
  logic [SLOT_COUNT_W-1:0] run_step;

  assign run_step = count - SLOT_COUNT_W'(RUN_READ_COUNT);
  assign predict_copy_read = slot_active && run_step < SLOT_COUNT_W'(RUN_READS);

  always_comb begin
    predict_copy_addr = '{shape: PLANE_ROW, y: '0, x: '0};
    if (run_step < SLOT_COUNT_W'(REF_RUNS)) begin
      predict_copy_addr.y = run_coordinate(int'(run_step));
    end else begin
      predict_copy_addr.shape = PLANE_COLUMN;
      predict_copy_addr.x = 4'(run_coordinate(int'(run_step) - REF_RUNS));
    end
  end

  always_ff @(posedge clk) begin
    for (int run = 0; run < REF_RUNS; run++) begin
      if (at_count(slot_active, count, RUN_READ_COUNT + PLANE_READ_LATENCY + run)) begin
        run_rows[run] <= copy_predict_samples;
      end
      if (at_count(slot_active, count, RUN_READ_COUNT + PLANE_READ_LATENCY + REF_RUNS + run)) begin
        run_columns[run] <= copy_predict_samples;
      end
    end
  end

  // PREDICTION REQUESTS
  // The list of the next block is read as the current request is taken, so its first mode reaches
  // the predictor with its references. Each request waits for its count of REQUEST_COUNT, which
  // leaves room for a MIP hold at every block before it.
  logic [WORK_ORDER_W-1:0] request_index;
  logic [BLOCK_ID_W-1:0] request_block;
  logic request_due;
  logic request_valid;
  logic request_accept;
  logic pred_ready;

  assign request_block = order_block(request_index);
  assign request_due = count >= REQUEST_COUNT[request_index];
  assign request_valid = request_pending && request_due;
  assign request_accept = request_valid && pred_ready;

  always_comb begin
    predict_cand_read  = 1'b0;
    predict_cand_block = order_block('0);
    if (at_count(slot_active, count, CAND_READ_COUNT)) begin
      predict_cand_read = 1'b1;
    end else if (request_accept && request_index != WORK_ORDER_W'(TUS - 1)) begin
      predict_cand_read  = 1'b1;
      predict_cand_block = order_block(request_index + 1'b1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_pending <= 1'b0;
      request_index   <= '0;
    end else if (at_count(slot_active, count, NBR_READY_COUNT)) begin
      request_pending <= 1'b1;
      request_index   <= '0;
    end else if (request_accept) begin
      request_index   <= request_index + 1'b1;
      request_pending <= request_index != WORK_ORDER_W'(TUS - 1);
    end
  end

  always_ff @(posedge clk) begin
    if (request_accept) predict_block_mode[request_block] <= cand_predict_list[0].mode;
  end

  // PREDICTOR
  logic pred_valid;
  bly_sample_t [LANES-1:0] pred_samples;

  /* verilator lint_off UNUSEDSIGNAL */
  logic pred_first;
  logic pred_last;
  /* verilator lint_on UNUSEDSIGNAL */
  logic pred_table_read;
  logic [MIP_ROW_ADDR_W-1:0] pred_table_row;
  logic [MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] table_pred_weights;

  bly_mip_table u_mip_table (
      .clk                (clk),
      .rst_n              (rst_n),
      .rst_warn           (rst_warn),
      .ctrl_mip_wr_prepare(ctrl_mip_wr_prepare),
      .ctrl_mip_wr_valid  (ctrl_mip_wr_valid),
      .ctrl_mip_wr_addr   (ctrl_mip_wr_addr),
      .ctrl_mip_wr_data   (ctrl_mip_wr_data),
      .pred_table_read    (pred_table_read),
      .pred_table_row     (pred_table_row),
      .table_pred_weights (table_pred_weights)
  );

  bly_block_pred u_block_pred (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_pred_valid  (request_valid),
      .stage_pred_block  (request_block),
      .stage_pred_mode   (cand_predict_list[0].mode),
      .stage_pred_depth  (frame_depth),
      .stage_pred_token  (seq_decide_slot.token),
      .stage_pred_ref    (run_reference(
          request_block, run_rows, run_columns, left_column, nbr_decide_above
      )),
      .pred_stage_ready  (pred_ready),
      .pred_table_read   (pred_table_read),
      .pred_table_row    (pred_table_row),
      .table_pred_weights(table_pred_weights),
      .pred_stage_valid  (pred_valid),
      .pred_stage_first  (pred_first),
      .pred_stage_last   (pred_last),
      .pred_stage_samples(pred_samples)
  );

  // PREDICTION STORE
  // Beats come back in the work order and are kept under their CTU beat number.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pred_beats_stored <= '0;
    end else if (seq_decide_slot.busy && seq_decide_slot.count == '0) begin
      pred_beats_stored <= '0;
    end else if (pred_valid) begin
      pred_beats_stored <= pred_beats_stored + 1'b1;
    end
  end

  bly_sram_1r1w #(
      .DEPTH(CTU_BEATS),
      .WIDTH(LANES * SAMPLE_W)
  ) u_pred_store (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (residual_pred_read),
      .read_address (residual_pred_beat),
      .read_data    (pred_residual_samples),
      .write_enable (pred_valid),
      .write_address(BEAT_INDEX_W'(pred_beats_stored)),
      .write_data   (pred_samples)
  );

endmodule
