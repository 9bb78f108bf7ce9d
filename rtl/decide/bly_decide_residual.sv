// Residual beats, forward transform, quantizers and dequantizer of the decide stage.
module bly_decide_residual
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Only the count, the busy flag and the QP of the token are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t  seq_decide_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input bly_depth_e frame_depth,
    input logic       frame_dq_en,

    // original beats from the CTU copy
    output logic                              residual_copy_read,
    output bly_plane_addr_t                   residual_copy_addr,
    input  bly_sample_t     [PLANE_LANES-1:0] copy_residual_samples,

    // predicted beats from the prediction store
    input  logic           [BEAT_INDEX_W:0]          pred_beats_stored,
    output logic                                     residual_pred_read,
    output logic           [BEAT_INDEX_W-1:0]        residual_pred_beat,
    input  logic           [LANES-1:0][SAMPLE_W-1:0] pred_residual_samples,

    // coefficient beats to the trellis and the distortion
    output logic                                residual_coef_valid,
    output logic signed [LANES-1:0][COEF_W-1:0] residual_coef_rows,

    // trellis levels, used with dependent quantization
    input logic                                trellis_level_valid,
    input logic                                trellis_level_first,
    input logic                                trellis_level_last,
    input logic        [      1:0]             trellis_level_size,
    input logic signed [LANES-1:0][LEVEL_W-1:0] trellis_level_rows,
    input logic        [LANES-1:0]             trellis_level_q1,
    input logic        [LANES-1:0][      1:0]  trellis_level_group,

    // quantized levels of every TU in the work order
    output logic                                residual_level_valid,
    output logic                                residual_level_first,
    output logic                                residual_level_last,
    output logic        [      1:0]             residual_level_size,
    output logic signed [LANES-1:0][LEVEL_W-1:0] residual_level_rows,
    output logic        [LANES-1:0][      1:0]  residual_level_group,

    // dequantized coefficients of every TU in the work order
    output logic                                residual_dequant_valid,
    output logic                                residual_dequant_last,
    output logic signed [LANES-1:0][COEF_W-1:0] residual_dequant_rows,

    output logic beats_pending
);

  localparam int QUEUE_ENTRIES = 3;  // read latency plus one, for one beat per cycle
  localparam int QUEUE_COUNT_W = 2;

  logic [SLOT_COUNT_W-1:0] count;
  logic slot_active;
  logic slot_start;

  assign count = seq_decide_slot.count;
  assign slot_active = seq_decide_slot.busy;
  assign slot_start = slot_active && count == '0;

  // BEAT READS
  // Beat j is read from the copy and the prediction store together at its count of
  // BEAT_READ_COUNT, once its prediction is stored and the residual queue has room for it when it
  // lands two cycles later. The count is that of a MIP prediction, so the reads and everything
  // after them keep their counts whatever the modes.
  logic reading;
  logic [BEAT_INDEX_W-1:0] read_beat;
  logic read_issue;
  logic [1:0] issued;  // reads of the last two cycles
  logic [1:0][BEAT_INDEX_W-1:0] issued_beat;
  logic [QUEUE_COUNT_W-1:0] queue_count;
  logic queue_pop;
  logic [LANES-1:0][SAMPLE_W-1:0] landed_pred;

  assign read_issue = reading && count >= BEAT_READ_COUNT[read_beat] &&
      (BEAT_INDEX_W + 1)'(read_beat) < pred_beats_stored &&
      (QUEUE_COUNT_W + 1)'(queue_count) + (QUEUE_COUNT_W + 1)'(issued[0]) +
      (QUEUE_COUNT_W + 1)'(issued[1]) < (QUEUE_COUNT_W + 1)'(QUEUE_ENTRIES) +
      (QUEUE_COUNT_W + 1)'(queue_pop);

  assign residual_copy_read = read_issue;
  assign residual_copy_addr = BEAT_ADDRESS[read_beat];
  assign residual_pred_read = read_issue;
  assign residual_pred_beat = read_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      read_beat <= '0;
      issued    <= '0;
    end else begin
      issued <= {issued[0], read_issue};
      if (slot_start) begin
        reading   <= 1'b1;
        read_beat <= '0;
      end else if (read_issue) begin
        read_beat <= read_beat + 1'b1;
        reading   <= read_beat != BEAT_INDEX_W'(CTU_BEATS - 1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (read_issue) issued_beat[0] <= read_beat;
    if (issued[0]) begin
      issued_beat[1] <= issued_beat[0];
      landed_pred    <= pred_residual_samples;
    end
  end

  // RESIDUAL
  logic signed [LANES-1:0][RESID_W-1:0] landed_residual;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      landed_residual[lane] = $signed({1'b0, copy_residual_samples[lane]}) -
          $signed({1'b0, landed_pred[lane]});
    end
  end

  // RESIDUAL QUEUE
  // The head stays at entry 0, so the transform input is never selected by a pointer.
  logic [QUEUE_ENTRIES-1:0][BEAT_INDEX_W-1:0] queue_beat;
  logic signed [QUEUE_ENTRIES-1:0][LANES-1:0][RESID_W-1:0] queue_residual;
  logic fwd_ready;
  logic [QUEUE_COUNT_W-1:0] queue_tail;

  assign queue_pop  = queue_count != '0 && fwd_ready;
  assign queue_tail = queue_count - QUEUE_COUNT_W'(queue_pop);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_count <= '0;
    end else begin
      queue_count <= queue_tail + QUEUE_COUNT_W'(issued[1]);
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < QUEUE_ENTRIES; entry++) begin
      if (issued[1] && queue_tail == QUEUE_COUNT_W'(entry)) begin
        queue_beat[entry]     <= issued_beat[1];
        queue_residual[entry] <= landed_residual;
      end else if (queue_pop && entry < QUEUE_ENTRIES - 1) begin
        queue_beat[entry]     <= queue_beat[entry+1];
        queue_residual[entry] <= queue_residual[entry+1];
      end
    end
  end

  assign beats_pending = reading || issued != '0 || queue_count != '0;

  // FORWARD TRANSFORM AND QUANTIZER
  bly_xform_tu_t fwd_tu;

  always_comb begin
    fwd_tu = '0;
    fwd_tu.log2_size_m2 = block_geometry(order_block(beat_order(int'(queue_beat[0])))).log2_size_m2;
    fwd_tu.hor = KERNEL_DCT2;
    fwd_tu.ver = KERNEL_DCT2;
    fwd_tu.depth = frame_depth;
  end

  logic coef_valid;
  logic coef_first;
  logic coef_last;
  /* verilator lint_off UNUSEDSIGNAL */
  bly_xform_tu_t coef_tu;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [LANES-1:0][COEF_W-1:0] coef_rows;
  bly_quant_tu_t quant_tu;
  logic scalar_valid;
  logic scalar_first;
  logic scalar_last;
  logic signed [LANES-1:0][LEVEL_W-1:0] scalar_rows;

  // Decide has no inverse transform, so only the stores' own drain rule applies.
  bly_fwd_xform #(
      .SAMPLES_PER_CYCLE(LANES),
      .FEEDS_INVERSE    (1'b0)
  ) u_fwd_xform (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_fwd_valid   (queue_pop),
      .stage_fwd_first   (beat_in_block(int'(queue_beat[0])) == '0),
      .stage_fwd_tu      (fwd_tu),
      .stage_fwd_residual(queue_residual[0]),
      .fwd_stage_ready   (fwd_ready),
      .fwd_stage_valid   (coef_valid),
      .fwd_stage_first   (coef_first),
      .fwd_stage_last    (coef_last),
      .fwd_stage_tu      (coef_tu),
      .fwd_stage_coef    (coef_rows)
  );

  always_comb begin
    quant_tu = '0;
    quant_tu.log2_size_m2 = coef_tu.log2_size_m2;
    quant_tu.qp = seq_decide_slot.token.qp;
    quant_tu.depth = coef_tu.depth;
  end

  bly_quant #(
      .SAMPLES_PER_CYCLE(LANES)
  ) u_quant (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_quant_valid(coef_valid),
      .stage_quant_first(coef_first),
      .stage_quant_last (coef_last),
      .stage_quant_tu   (quant_tu),
      .stage_quant_coef (coef_rows),
      .quant_stage_valid(scalar_valid),
      .quant_stage_first(scalar_first),
      .quant_stage_last (scalar_last),
      .quant_stage_level(scalar_rows)
  );

  assign residual_coef_valid = coef_valid;
  assign residual_coef_rows  = coef_rows;

  // LEVEL SOURCE
  // The scalar quantizer returns no TU descriptor, so the level side counts TUs itself. The
  // switch selects every lane of the levels and the dequantizer, so it is taken from a register.
  // It changes only at a slot start, long before the first level beat of the slot.
  logic [WORK_ORDER_W-1:0] level_order;
  logic dq_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dq_en <= 1'b0;
    end else begin
      dq_en <= frame_dq_en;
    end
  end

  assign residual_level_valid = dq_en ? trellis_level_valid : scalar_valid;
  assign residual_level_first = dq_en ? trellis_level_first : scalar_first;
  assign residual_level_last  = dq_en ? trellis_level_last : scalar_last;
  assign residual_level_rows  = dq_en ? trellis_level_rows : scalar_rows;
  assign residual_level_group = dq_en ? trellis_level_group : '0;
  assign residual_level_size  = dq_en ? trellis_level_size :
      block_geometry(order_block(level_order)).log2_size_m2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_order <= '0;
    end else if (slot_start) begin
      level_order <= '0;
    end else if (residual_level_valid && residual_level_last) begin
      level_order <= level_order + 1'b1;
    end
  end

  // DEQUANTIZER
  bly_quant_tu_t dequant_tu;
  /* verilator lint_off UNUSEDSIGNAL */
  logic dequant_first;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    dequant_tu = '0;
    dequant_tu.log2_size_m2 = residual_level_size;
    dequant_tu.qp = seq_decide_slot.token.qp;
    dequant_tu.depth = frame_depth;
  end

  bly_dequant #(
      .SAMPLES_PER_CYCLE(LANES)
  ) u_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_dequant_valid(residual_level_valid),
      .stage_dequant_first(residual_level_first),
      .stage_dequant_last (residual_level_last),
      .stage_dequant_tu   (dequant_tu),
      .stage_dequant_dq_en(dq_en),
      .stage_dequant_q1   (dq_en ? trellis_level_q1 : '0),
      .stage_dequant_level(residual_level_rows),
      .dequant_stage_valid(residual_dequant_valid),
      .dequant_stage_first(dequant_first),
      .dequant_stage_last (residual_dequant_last),
      .dequant_stage_coef (residual_dequant_rows)
  );

endmodule
