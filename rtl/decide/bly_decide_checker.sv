// Assertions of the decide stage: work finished on schedule and a well-formed decision.
module bly_decide_checker
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic                                busy,
    input logic             [SLOT_COUNT_W-1:0] count,
    input logic                                request_pending,
    input logic                                request_valid,
    input logic                                pred_ready,
    input logic             [WORK_ORDER_W-1:0] request_index,
    input logic                                beat_reading,
    input logic                                beat_read,
    input logic             [BEAT_INDEX_W-1:0] read_beat,
    input logic                                fwd_take,
    input logic             [BEAT_INDEX_W-1:0] fwd_beat,
    // Only the MIP flag of the requested mode is checked.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_luma_mode_t                      request_mode,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                mip_en,
    input logic                                beats_pending,
    input logic             [  BLOCK_ID_W:0]   tus_rated,
    input logic             [  BLOCK_ID_W:0]   tus_measured,
    input logic                                predict_copy_read,
    input logic                                residual_copy_read,
    input logic                                cand_write,
    input logic             [BLOCK_ID_W-1:0]   cand_block,
    input logic                                cand_write_half,
    input logic                                cand_read_half,
    input logic                                error_valid,
    input logic             [ LANES-1:0][COEF_W:0] error_rows,
    input logic                                decision_valid,
    input bly_decision_t                       decision
);

  localparam int HANDOFF_COUNT = SLOT_CYCLES - 1;

  // SCHEDULE
  a_tus_done_before_costs :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && count == SLOT_COUNT_W'(COST_COUNT) |->
      !request_pending && !beats_pending && tus_rated == (BLOCK_ID_W + 1)'(NUM_BLOCKS) &&
      tus_measured == (BLOCK_ID_W + 1)'(NUM_BLOCKS));

  // FIXED COUNTS
  // Every request is taken at its count, whatever the mode before it, and every beat is read at
  // its count, which fails if its prediction is not yet stored.
  a_request_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_valid |-> busy && pred_ready && count == REQUEST_COUNT[request_index]);

  a_beat_read_at_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_read |-> busy && count == BEAT_READ_COUNT[read_beat]);

  a_beat_read_not_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      busy && beat_reading && count == BEAT_READ_COUNT[read_beat] |-> beat_read);

  a_beat_into_transform :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_take |-> busy && count == BEAT_READ_COUNT[fwd_beat] + SLOT_COUNT_W'(RESIDUAL_READ_LEAD));

  // CTU COPY PORT
  a_copy_one_reader :
  assert property (@(posedge clk) disable iff (!rst_n) !(predict_copy_read && residual_copy_read));

  // CANDIDATE BUFFER
  // Blocks arrive in order, one per cycle, and never in the half that decide is reading.
  a_cand_blocks_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_write && cand_block != '0 |->
      $past(cand_write) && $past(cand_block) == cand_block - 1'b1);

  a_cand_block_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_write |-> cand_block < BLOCK_ID_W'(NUM_BLOCKS));

  a_cand_other_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      cand_write && busy && count != '0 |-> cand_write_half != cand_read_half);

  // Search lists MIP modes only in a frame with MIP on.
  a_request_regular :
  assert property (@(posedge clk) disable iff (!rst_n)
      request_pending && !mip_en |-> !request_mode.mip);

  // COEFFICIENT ERROR
  // A nonzero dequantized coefficient has the sign of its forward coefficient, so every error
  // lies within 2^15 and its square within the distortion's 31 bits.
  function automatic logic errors_in_range(input logic [LANES-1:0][COEF_W:0] rows);
    for (int lane = 0; lane < LANES; lane++) begin
      if ($signed(rows[lane]) > $signed((COEF_W + 1)'(1 << (COEF_W - 1))) ||
          $signed(rows[lane]) < -$signed((COEF_W + 1)'(1 << (COEF_W - 1)))) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  a_error_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) error_valid |-> errors_in_range(error_rows));

  a_decision_at_handoff :
  assert property (@(posedge clk) disable iff (!rst_n)
      decision_valid |-> busy && count == SLOT_COUNT_W'(HANDOFF_COUNT));

  // DECISION RECORD
  // Every position that starts no CU holds zero in the mode and MTS fields.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic record_well_formed(input bly_decision_t record);
    logic [CTU_SIZE-1:0] starts;
    starts = '0;
    if (!record.split16) begin
      starts[0] = 1'b1;
      if (record.split8 != '0) return 1'b0;
    end else begin
      for (int quadrant = 0; quadrant < 4; quadrant++) begin
        starts[4*quadrant] = 1'b1;
        if (record.split8[quadrant]) starts[4*quadrant+:4] = 4'b1111;
      end
    end
    for (int position = 0; position < CTU_SIZE; position++) begin
      if (!starts[position] && (record.luma_mode[position] != '0 || record.mts[position] != '0)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  a_decision_well_formed :
  assert property (@(posedge clk) disable iff (!rst_n) decision_valid |-> record_well_formed(
      decision
  ));

endmodule

bind bly_decide_stage bly_decide_checker u_decide_checker (
    .clk(clk),
    .rst_n(rst_n),
    .busy(seq_decide_slot.busy),
    .count(seq_decide_slot.count),
    .request_pending(request_pending),
    .request_valid(u_predict.request_valid),
    .pred_ready(u_predict.pred_ready),
    .request_index(u_predict.request_index),
    .beat_reading(u_residual.reading),
    .beat_read(u_residual.read_issue),
    .read_beat(u_residual.read_beat),
    .fwd_take(u_residual.queue_pop),
    .fwd_beat(u_residual.queue_beat[0]),
    .request_mode(cand_list[0].mode),
    .mip_en(ctrl_all_frame_ctx[seq_decide_slot.token.ctx].mip_en),
    .beats_pending(beats_pending),
    .tus_rated(tus_rated),
    .tus_measured(tus_measured),
    .predict_copy_read(predict_copy_read),
    .residual_copy_read(residual_copy_read),
    .cand_write(search_decide_cand_valid),
    .cand_block(search_decide_cand_block),
    .cand_write_half(cand_write_half),
    .cand_read_half(cand_read_half),
    .error_valid(u_distortion.d2_valid),
    .error_rows(u_distortion.d2_error),
    .decision_valid (seq_decide_slot.busy && seq_decide_slot.count == SLOT_COUNT_W'(SLOT_CYCLES - 1)),
    .decision(decision)
);
