// Assertions on the requests and the output framing of the intra predictor.
module bly_pred_checker
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       accept,
    input logic [1:0] stage_pred_size,
    input logic       stage_pred_chroma,
    input logic       stage_pred_mip,
    input logic [5:0] stage_pred_index,
    input logic       pred_stage_valid,
    input logic       pred_stage_last
);

  function automatic logic [5:0] mip_matrices(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      SIZE_4:  return 6'd16;
      SIZE_8:  return 6'd8;
      default: return 6'd6;
    endcase
  endfunction

  // REQUESTS
  a_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> stage_pred_size <= SIZE_16);

  a_chroma_size :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && stage_pred_chroma |-> stage_pred_size == SIZE_8);

  a_mode_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && !stage_pred_mip |-> stage_pred_index <= MODE_LAST);

  a_mip_luma :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && stage_pred_mip |-> !stage_pred_chroma);

  a_mip_matrix :
  assert property (@(posedge clk) disable iff (!rst_n)
    accept && stage_pred_mip |-> stage_pred_index < mip_matrices(
      stage_pred_size
  ));

  // OUTPUT
  a_block_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n)
    pred_stage_valid && !pred_stage_last |=> pred_stage_valid);

endmodule

bind bly_pred bly_pred_checker u_checker (
    .clk              (clk),
    .rst_n            (rst_n),
    .accept           (accept),
    .stage_pred_size  (stage_pred_req.log2_size_m2),
    .stage_pred_chroma(stage_pred_req.chroma),
    .stage_pred_mip   (stage_pred_req.mode.mip),
    .stage_pred_index (stage_pred_req.mode.index),
    .pred_stage_valid (pred_stage_valid),
    .pred_stage_last  (pred_stage_last)
);
