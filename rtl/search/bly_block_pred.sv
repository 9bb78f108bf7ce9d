// Luma predictor of one block of the work order, as decide requests it.
module bly_block_pred
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
#(
    parameter int SAMPLES_PER_CYCLE = LANES
) (
    input logic clk,
    input logic rst_n,

    input  logic                    stage_pred_valid,
    input  logic   [BLOCK_ID_W-1:0] stage_pred_block,
    input  bly_luma_mode_t          stage_pred_mode,
    input  bly_depth_e              stage_pred_depth,
    // Only the availability flags of the token are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_token_t              stage_pred_token,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bly_ref_t                stage_pred_ref,
    output logic                    pred_stage_ready,

    output logic                                       pred_table_read,
    output logic [MIP_ROW_ADDR_W-1:0]                  pred_table_row,
    input  logic [ MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] table_pred_weights,

    output logic                                pred_stage_valid,
    output logic                                pred_stage_first,
    output logic                                pred_stage_last,
    output bly_sample_t [SAMPLES_PER_CYCLE-1:0] pred_stage_samples
);

  // REQUEST
  bly_pred_req_t  request;
  bly_ref_avail_t avail;

  always_comb begin
    request              = '0;
    request.log2_size_m2 = block_geometry(stage_pred_block).log2_size_m2;
    request.chroma       = 1'b0;
    request.mode         = stage_pred_mode;
    request.depth        = stage_pred_depth;
  end

  assign avail = luma_availability(stage_pred_block, stage_pred_token);

  // PREDICTOR
  bly_pred #(
      .SAMPLES_PER_CYCLE(SAMPLES_PER_CYCLE)
  ) u_pred (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_pred_valid  (stage_pred_valid),
      .stage_pred_req    (request),
      .stage_pred_ref    (stage_pred_ref),
      .stage_pred_avail  (avail),
      .pred_stage_ready  (pred_stage_ready),
      .pred_table_read   (pred_table_read),
      .pred_table_row    (pred_table_row),
      .table_pred_weights(table_pred_weights),
      .pred_stage_valid  (pred_stage_valid),
      .pred_stage_first  (pred_stage_first),
      .pred_stage_last   (pred_stage_last),
      .pred_stage_samples(pred_stage_samples)
  );

endmodule
