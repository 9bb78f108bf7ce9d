// TU engine of a reconstruct lane: predict, transform, quantize and rebuild one TU at a time.
module bly_recon_tu
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
#(
    parameter int PARK_BEATS    = LUMA_PARK_BEATS,  // beats of one TU
    parameter int TUS_IN_FLIGHT = 1,                // 2 in the chroma lane
    parameter bit ORIGINAL_PARK = 1'b0              // luma only, where MIP TUs occur
) (
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // issue
    input  logic                      lane_tu_issue,
    input  bly_recon_tu_t             lane_tu_tu,
    input  bly_ref_t                  lane_tu_ref,
    input  bly_ref_avail_t            lane_tu_avail,
    input  logic           [QP_W-1:0] lane_tu_qp,
    input  bly_depth_e                lane_tu_depth,
    input  logic                      lane_tu_dq_en,
    output logic                      tu_lane_busy,
    output logic                      tu_lane_done,

    // original beat read from the CTU copy, returned PLANE_READ_LATENCY cycles later
    output logic          tu_lane_original_read,
    output beat_index_t   tu_lane_original_beat,
    input  beat_samples_t lane_tu_original,

    // MIP table rows, weights in the cycle after the row address
    output logic                                       tu_lane_table_read,
    output logic [MIP_ROW_ADDR_W-1:0]                  tu_lane_table_row,
    input  logic [ MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] lane_tu_table_weights,

    // trellis
    input  bly_trellis_pkg::bly_trellis_rate_set_t lane_tu_rates,
    output logic                                   tu_lane_trellis_busy,

    // reconstruction
    output logic          tu_lane_recon_valid,
    output bly_recon_tu_t tu_lane_recon_tu,
    output beat_index_t   tu_lane_recon_beat,
    output beat_samples_t tu_lane_recon,

    // levels
    output logic                                          tu_lane_level_valid,
    output logic                                          tu_lane_level_last,
    output beat_index_t                                   tu_lane_level_beat,
    output bly_recon_tu_t                                 tu_lane_level_tu,
    output logic signed   [BEAT_SAMPLES-1:0][LEVEL_W-1:0] tu_lane_level,

    // stall of a unit that should never stall inside the schedule
    output logic tu_lane_stall
);

  localparam int PARK_DEPTH = PARK_BEATS * TUS_IN_FLIGHT;
  localparam int PARK_ADDR_W = $clog2(PARK_DEPTH);
  localparam int BEAT_ADDR_W = $clog2(PARK_BEATS);
  localparam int FLIGHT_W = $clog2(TUS_IN_FLIGHT + 1);

  // ISSUED TU
  bly_recon_tu_t             tu_s0;
  bly_ref_t                  ref_s0;
  bly_ref_avail_t            avail_s0;
  logic           [QP_W-1:0] qp_s0;
  bly_depth_e                depth_s0;
  logic                      dq_s0;
  logic                      request_s0;

  always_ff @(posedge clk) begin
    if (lane_tu_issue) begin
      tu_s0    <= lane_tu_tu;
      ref_s0   <= lane_tu_ref;
      avail_s0 <= lane_tu_avail;
      qp_s0    <= lane_tu_qp;
      depth_s0 <= lane_tu_depth;
      dq_s0    <= lane_tu_dq_en;
    end
  end

  // TUS IN FLIGHT
  // With two TUs in flight they share everything but their records and their halves of the park.
  // Every unit keeps the TUs in order, so each point of the pipeline tracks the TU it works on by
  // a parity that flips after the TU's last beat there. The two chroma TUs of a CTU have the same
  // size, QP, bit depth and kernel, so the shared records serve both.
  logic          [FLIGHT_W-1:0] in_flight;
  logic                         issue_parity;
  logic                         level_parity;
  logic                         park_write_parity;
  logic                         park_read_parity;
  bly_recon_tu_t                tu_record         [TUS_IN_FLIGHT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_s0 <= 1'b0;
      in_flight  <= '0;
    end else begin
      request_s0 <= lane_tu_issue;
      if (lane_tu_issue && !tu_lane_done) in_flight <= in_flight + 1'b1;
      else if (!lane_tu_issue && tu_lane_done) in_flight <= in_flight - 1'b1;
    end
  end

  assign tu_lane_busy = (in_flight != '0);

  always_ff @(posedge clk) begin
    if (lane_tu_issue) tu_record[int'(issue_parity)] <= lane_tu_tu;
  end

  // REQUEST RECORDS
  bly_pred_req_t pred_request;
  bly_xform_tu_t xform_tu;
  bly_quant_tu_t quant_tu;

  always_comb begin
    pred_request              = '0;
    pred_request.log2_size_m2 = tu_s0.log2_size_m2;
    pred_request.depth        = depth_s0;
    pred_request.chroma       = (tu_s0.comp != COMP_Y);
    pred_request.mode         = tu_s0.luma_mode;
    if (tu_s0.comp != COMP_Y) begin
      pred_request.mode.mip       = 1'b0;
      pred_request.mode.transpose = 1'b0;
      case (tu_s0.chroma_mode)
        CHROMA_PLANAR: pred_request.mode.index = MODE_PLANAR;
        CHROMA_HOR: pred_request.mode.index = MODE_HOR;
        CHROMA_VER: pred_request.mode.index = MODE_VER;
        CHROMA_DM:
        pred_request.mode.index = tu_s0.luma_mode.mip ? MODE_PLANAR : tu_s0.luma_mode.index;
        default: pred_request.mode.index = MODE_DC;
      endcase
    end
  end

  always_comb begin
    xform_tu              = '0;
    xform_tu.log2_size_m2 = tu_s0.log2_size_m2;
    xform_tu.hor          = (tu_s0.comp == COMP_Y) ? mts_hor(tu_s0.mts) : KERNEL_DCT2;
    xform_tu.ver          = (tu_s0.comp == COMP_Y) ? mts_ver(tu_s0.mts) : KERNEL_DCT2;
    xform_tu.depth        = depth_s0;
    quant_tu              = '0;
    quant_tu.log2_size_m2 = tu_s0.log2_size_m2;
    quant_tu.qp           = qp_s0;
    quant_tu.depth        = depth_s0;
  end

  // PREDICTION
  logic                           pred_ready;
  logic                           pred_valid;
  logic                           pred_first;
  logic                           pred_last;
  bly_sample_t [BEAT_SAMPLES-1:0] pred_samples;
  beat_index_t                    pred_beat_count;
  beat_index_t                    pred_beat;
  logic                           mip_tu;

  // Chroma resolves DM of a MIP CU to planar, so only the luma engine has MIP TUs.
  assign mip_tu = ORIGINAL_PARK && pred_request.mode.mip;

  bly_pred #(
      .SAMPLES_PER_CYCLE    (BEAT_SAMPLES),
      .MIP_WEIGHTS_PER_CYCLE(MIP_ROW_BYTES)
  ) u_pred (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_pred_valid  (request_s0),
      .stage_pred_req    (pred_request),
      .stage_pred_ref    (ref_s0),
      .stage_pred_avail  (avail_s0),
      .pred_stage_ready  (pred_ready),
      .pred_table_read   (tu_lane_table_read),
      .pred_table_row    (tu_lane_table_row),
      .table_pred_weights(lane_tu_table_weights),
      .pred_stage_valid  (pred_valid),
      .pred_stage_first  (pred_first),
      .pred_stage_last   (pred_last),
      .pred_stage_samples(pred_samples)
  );

  assign pred_beat = pred_first ? '0 : pred_beat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pred_beat_count <= '0;
    else if (pred_valid) pred_beat_count <= pred_beat + 1'b1;
  end

  // ORIGINAL READ
  // The original beat is read when its prediction appears, so the prediction waits for it in a
  // delay line of PLANE_READ_LATENCY beats. A MIP TU reads at the same counts from its own timer.

  logic          [PLANE_READ_LATENCY-1:0] delay_valid;
  logic          [PLANE_READ_LATENCY-1:0] delay_first;
  beat_index_t   [PLANE_READ_LATENCY-1:0] delay_beat;
  beat_samples_t [PLANE_READ_LATENCY-1:0] delay_pred;
  logic                                   aligned_valid;
  logic                                   aligned_first;
  beat_index_t                            aligned_beat;
  beat_samples_t                          aligned_pred;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid <= '0;
      delay_first <= '0;
    end else begin
      delay_valid <= {delay_valid[PLANE_READ_LATENCY-2:0], pred_valid};
      delay_first <= {delay_first[PLANE_READ_LATENCY-2:0], pred_valid && pred_first};
    end
  end

  always_ff @(posedge clk) begin
    if (pred_valid) begin
      delay_beat[0] <= pred_beat;
      delay_pred[0] <= pred_samples;
    end
    for (int stage = 1; stage < PLANE_READ_LATENCY; stage++) begin
      if (delay_valid[stage-1]) begin
        delay_beat[stage] <= delay_beat[stage-1];
        delay_pred[stage] <= delay_pred[stage-1];
      end
    end
  end

  assign aligned_valid = delay_valid[PLANE_READ_LATENCY-1];
  assign aligned_first = delay_first[PLANE_READ_LATENCY-1];
  assign aligned_beat  = delay_beat[PLANE_READ_LATENCY-1];
  assign aligned_pred  = delay_pred[PLANE_READ_LATENCY-1];

  // ORIGINAL PARK
  // A MIP prediction leaves the predictor one cycle per table row plus one later than the beat
  // timer below, so the original beats of a MIP TU are parked by beat until their prediction
  // arrives. Moving the reads instead would put them on top of the Cb reads.
  localparam int PRED_LATENCY = 7;  // request to first beat in every mode but MIP

  logic          mip_read;
  beat_index_t   mip_read_beat;
  logic          original_park_write;
  beat_index_t   original_park_write_beat;
  logic          original_park_read;
  beat_index_t   original_park_read_beat;
  beat_samples_t aligned_original;

  if (ORIGINAL_PARK) begin : g_original_park
    localparam int WAIT_W = $clog2(PRED_LATENCY);

    logic          [            WAIT_W-1:0] mip_wait;
    beat_index_t                            mip_last_beat;
    logic          [PLANE_READ_LATENCY-1:0] arrive_valid;
    beat_index_t   [PLANE_READ_LATENCY-1:0] arrive_beat;
    beat_samples_t                          parked_original;

    if (PLANE_READ_LATENCY < 2) begin : g_latency_check
      $error("the original park is read one cycle before the aligned beat");
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        mip_wait     <= '0;
        mip_read     <= 1'b0;
        arrive_valid <= '0;
      end else begin
        if (request_s0 && mip_tu) mip_wait <= WAIT_W'(PRED_LATENCY - 1);
        else if (mip_wait != '0) mip_wait <= mip_wait - 1'b1;
        if (mip_wait == WAIT_W'(1)) mip_read <= 1'b1;
        else if (mip_read && mip_read_beat == mip_last_beat) mip_read <= 1'b0;
        arrive_valid <= {arrive_valid[PLANE_READ_LATENCY-2:0], mip_read};
      end
    end

    always_ff @(posedge clk) begin
      if (request_s0) mip_last_beat <= last_beat(tu_s0.log2_size_m2);
      if (mip_wait == WAIT_W'(1)) mip_read_beat <= '0;
      else if (mip_read) mip_read_beat <= mip_read_beat + 1'b1;
      if (mip_read) arrive_beat[0] <= mip_read_beat;
      for (int stage = 1; stage < PLANE_READ_LATENCY; stage++) begin
        if (arrive_valid[stage-1]) arrive_beat[stage] <= arrive_beat[stage-1];
      end
    end

    assign original_park_write      = arrive_valid[PLANE_READ_LATENCY-1];
    assign original_park_write_beat = arrive_beat[PLANE_READ_LATENCY-1];
    assign original_park_read       = mip_tu && delay_valid[PLANE_READ_LATENCY-2];
    assign original_park_read_beat  = delay_beat[PLANE_READ_LATENCY-2];

    bly_sram_1r1w #(
        .DEPTH(PARK_BEATS),
        .WIDTH(BEAT_SAMPLES * SAMPLE_W)
    ) u_original_park (
        .clk          (clk),
        .rst_warn     (rst_warn),
        .read_enable  (original_park_read),
        .read_address (BEAT_ADDR_W'(original_park_read_beat)),
        .read_data    (parked_original),
        .write_enable (original_park_write),
        .write_address(BEAT_ADDR_W'(original_park_write_beat)),
        .write_data   (lane_tu_original)
    );

    assign aligned_original = mip_tu ? parked_original : lane_tu_original;
  end else begin : g_no_original_park
    assign mip_read                 = 1'b0;
    assign mip_read_beat            = '0;
    assign original_park_write      = 1'b0;
    assign original_park_write_beat = '0;
    assign original_park_read       = 1'b0;
    assign original_park_read_beat  = '0;
    assign aligned_original         = lane_tu_original;
  end

  assign tu_lane_original_read = mip_tu ? mip_read : pred_valid;
  assign tu_lane_original_beat = mip_tu ? mip_read_beat : pred_beat;

  // PREDICTION PARK
  // The prediction beats of each TU in flight wait here for their residual.
  logic                            park_read;
  beat_index_t                     park_read_beat;
  beat_samples_t                   park_read_data;
  logic          [PARK_ADDR_W-1:0] park_write_address;
  logic          [PARK_ADDR_W-1:0] park_read_address;

  if (TUS_IN_FLIGHT > 1) begin : g_park_halves
    assign park_write_address = {park_write_parity, BEAT_ADDR_W'(aligned_beat)};
    assign park_read_address  = {park_read_parity, BEAT_ADDR_W'(park_read_beat)};
  end else begin : g_park_whole
    assign park_write_address = PARK_ADDR_W'(aligned_beat);
    assign park_read_address  = PARK_ADDR_W'(park_read_beat);
  end

  bly_sram_1r1w #(
      .DEPTH(PARK_DEPTH),
      .WIDTH(BEAT_SAMPLES * SAMPLE_W)
  ) u_park (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (park_read),
      .read_address (park_read_address),
      .read_data    (park_read_data),
      .write_enable (aligned_valid),
      .write_address(park_write_address),
      .write_data   (aligned_pred)
  );

  // RESIDUAL
  logic                                        residual_valid_s1;
  logic                                        residual_first_s1;
  logic signed [BEAT_SAMPLES-1:0][RESID_W-1:0] residual_s1;
  logic                                        fwd_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      residual_valid_s1 <= 1'b0;
      residual_first_s1 <= 1'b0;
    end else begin
      residual_valid_s1 <= aligned_valid;
      residual_first_s1 <= aligned_valid && aligned_first;
    end
  end

  always_ff @(posedge clk) begin
    if (aligned_valid) begin
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        residual_s1[lane] <=
            RESID_W'($signed({1'b0, aligned_original[lane]}) - $signed({1'b0, aligned_pred[lane]}));
      end
    end
  end

  // FORWARD TRANSFORM
  logic                                         coef_valid;
  logic                                         coef_first;
  logic                                         coef_last;
  bly_xform_tu_t                                coef_tu;
  logic signed   [BEAT_SAMPLES-1:0][COEF_W-1:0] coef;

  bly_fwd_xform #(
      .SAMPLES_PER_CYCLE(BEAT_SAMPLES)
  ) u_fwd (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_fwd_valid   (residual_valid_s1),
      .stage_fwd_first   (residual_first_s1),
      .stage_fwd_tu      (xform_tu),
      .stage_fwd_residual(residual_s1),
      .fwd_stage_ready   (fwd_ready),
      .fwd_stage_valid   (coef_valid),
      .fwd_stage_first   (coef_first),
      .fwd_stage_last    (coef_last),
      .fwd_stage_tu      (coef_tu),
      .fwd_stage_coef    (coef)
  );

  // QUANTIZER
  logic                                        level_valid;
  logic                                        level_first;
  logic                                        level_last;
  logic signed [BEAT_SAMPLES-1:0][LEVEL_W-1:0] level;
  beat_index_t                                 level_beat_count;
  beat_index_t                                 level_beat;

  logic                                        scalar_valid;
  logic                                        scalar_first;
  logic                                        scalar_last;
  logic signed [BEAT_SAMPLES-1:0][LEVEL_W-1:0] scalar_level;

  bly_quant #(
      .SAMPLES_PER_CYCLE(BEAT_SAMPLES)
  ) u_quant (
      .clk              (clk),
      .rst_n            (rst_n),
      .stage_quant_valid(coef_valid && !dq_s0),
      .stage_quant_first(coef_first),
      .stage_quant_last (coef_last),
      .stage_quant_tu   (quant_tu),
      .stage_quant_coef (coef),
      .quant_stage_valid(scalar_valid),
      .quant_stage_first(scalar_first),
      .quant_stage_last (scalar_last),
      .quant_stage_level(scalar_level)
  );

  // TRELLIS
  bly_trellis_pkg::bly_trellis_tu_t                                 trellis_tu;
  logic                                                             trellis_valid;
  logic                                                             trellis_first;
  logic                                                             trellis_last;
  logic signed                      [BEAT_SAMPLES-1:0][LEVEL_W-1:0] trellis_level;
  logic                             [BEAT_SAMPLES-1:0]              trellis_q1;

  always_comb begin
    trellis_tu              = '0;
    trellis_tu.log2_size_m2 = tu_s0.log2_size_m2;
    trellis_tu.qp           = qp_s0;
    trellis_tu.depth        = depth_s0;
    if (tu_s0.comp != COMP_Y) trellis_tu.table_index = bly_trellis_pkg::TABLE_CHROMA8;
    else if (tu_s0.log2_size_m2 == SIZE_16) trellis_tu.table_index = bly_trellis_pkg::TABLE_LUMA16;
    else trellis_tu.table_index = bly_trellis_pkg::TABLE_LUMA8;
  end

  bly_recon_trellis_tu u_trellis (
      .clk              (clk),
      .rst_n            (rst_n),
      .rst_warn         (rst_warn),
      .rates_trellis_set(lane_tu_rates),
      .tu_trellis_valid (coef_valid && dq_s0),
      .tu_trellis_first (coef_first),
      .tu_trellis_last  (coef_last),
      .tu_trellis_tu    (trellis_tu),
      .tu_trellis_coef  (coef),
      .trellis_tu_valid (trellis_valid),
      .trellis_tu_first (trellis_first),
      .trellis_tu_last  (trellis_last),
      .trellis_tu_level (trellis_level),
      .trellis_tu_q1    (trellis_q1),
      .trellis_tu_busy  (tu_lane_trellis_busy)
  );

  // The scalar quantizer and the trellis never hold levels in the same cycle, because a lane's
  // TUs all share the frame's dq_en.
  assign level_valid = scalar_valid || trellis_valid;
  assign level_first = trellis_valid ? trellis_first : scalar_first;
  assign level_last  = trellis_valid ? trellis_last : scalar_last;
  assign level       = trellis_valid ? trellis_level : scalar_level;

  assign level_beat  = level_first ? '0 : level_beat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) level_beat_count <= '0;
    else if (level_valid) level_beat_count <= level_beat + 1'b1;
  end

  assign tu_lane_level_valid = level_valid;
  assign tu_lane_level_last  = level_last;
  assign tu_lane_level_beat  = level_beat;
  assign tu_lane_level_tu    = tu_record[int'(level_parity)];
  assign tu_lane_level       = level;

  // DEQUANTIZER
  logic                                       dequant_valid;
  logic                                       dequant_first;
  logic                                       dequant_last;
  logic signed [BEAT_SAMPLES-1:0][COEF_W-1:0] dequant_coef;

  bly_dequant #(
      .SAMPLES_PER_CYCLE(BEAT_SAMPLES)
  ) u_dequant (
      .clk                (clk),
      .rst_n              (rst_n),
      .stage_dequant_valid(level_valid),
      .stage_dequant_first(level_first),
      .stage_dequant_last (level_last),
      .stage_dequant_tu   (quant_tu),
      .stage_dequant_dq_en(trellis_valid),
      .stage_dequant_q1   (trellis_q1),
      .stage_dequant_level(level),
      .dequant_stage_valid(dequant_valid),
      .dequant_stage_first(dequant_first),
      .dequant_stage_last (dequant_last),
      .dequant_stage_coef (dequant_coef)
  );

  // INVERSE TRANSFORM
  logic                                          inv_ready;
  logic                                          inv_valid;
  logic                                          inv_first;
  logic                                          inv_last;
  bly_xform_tu_t                                 inv_tu;
  logic signed   [BEAT_SAMPLES-1:0][RESID_W-1:0] inv_residual;
  beat_index_t                                   inv_beat_count;
  beat_index_t                                   inv_beat;

  bly_inv_xform #(
      .SAMPLES_PER_CYCLE(BEAT_SAMPLES)
  ) u_inv (
      .clk               (clk),
      .rst_n             (rst_n),
      .stage_inv_valid   (dequant_valid),
      .stage_inv_first   (dequant_first),
      .stage_inv_tu      (xform_tu),
      .stage_inv_coef    (dequant_coef),
      .inv_stage_ready   (inv_ready),
      .inv_stage_valid   (inv_valid),
      .inv_stage_first   (inv_first),
      .inv_stage_last    (inv_last),
      .inv_stage_tu      (inv_tu),
      .inv_stage_residual(inv_residual)
  );

  assign inv_beat = inv_first ? '0 : inv_beat_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) inv_beat_count <= '0;
    else if (inv_valid) inv_beat_count <= inv_beat + 1'b1;
  end

  // RECONSTRUCTION
  // The parked beat is read with the residual and added in the cycle after.
  logic                                        add_valid;
  logic                                        add_last;
  logic                                        add_parity;
  logic                                        recon_parity;
  beat_index_t                                 add_beat;
  logic signed [BEAT_SAMPLES-1:0][RESID_W-1:0] add_residual;

  assign park_read      = inv_valid;
  assign park_read_beat = inv_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid <= 1'b0;
      add_last  <= 1'b0;
    end else begin
      add_valid <= inv_valid;
      add_last  <= inv_valid && inv_last;
    end
  end

  always_ff @(posedge clk) begin
    if (inv_valid) begin
      add_beat     <= inv_beat;
      add_residual <= inv_residual;
      add_parity   <= park_read_parity;
    end
  end

  // PARITIES
  logic [PLANE_READ_LATENCY-1:0] delay_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) delay_last <= '0;
    else delay_last <= {delay_last[PLANE_READ_LATENCY-2:0], pred_valid && pred_last};
  end

  if (TUS_IN_FLIGHT > 1) begin : g_parities
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        issue_parity      <= 1'b0;
        level_parity      <= 1'b0;
        park_write_parity <= 1'b0;
        park_read_parity  <= 1'b0;
      end else begin
        if (lane_tu_issue) issue_parity <= !issue_parity;
        if (level_valid && level_last) level_parity <= !level_parity;
        if (aligned_valid && delay_last[PLANE_READ_LATENCY-1])
          park_write_parity <= !park_write_parity;
        if (inv_valid && inv_last) park_read_parity <= !park_read_parity;
      end
    end
  end else begin : g_one_tu
    assign issue_parity      = 1'b0;
    assign level_parity      = 1'b0;
    assign park_write_parity = 1'b0;
    assign park_read_parity  = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (add_valid) begin
      for (int lane = 0; lane < BEAT_SAMPLES; lane++) begin
        logic signed [RESID_W+1:0] sum;
        sum = $signed({3'b0, park_read_data[lane]}) + (RESID_W + 2)'($signed(add_residual[lane]));
        if (sum < 0) tu_lane_recon[lane] <= '0;
        else if (sum > $signed({3'b0, depth_max(depth_s0)}))
          tu_lane_recon[lane] <= depth_max(depth_s0);
        else tu_lane_recon[lane] <= bly_sample_t'(sum);
      end
      tu_lane_recon_beat <= add_beat;
      recon_parity       <= add_parity;
    end
  end

  assign tu_lane_recon_tu = tu_record[int'(recon_parity)];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tu_lane_recon_valid <= 1'b0;
      tu_lane_done        <= 1'b0;
    end else begin
      tu_lane_recon_valid <= add_valid;
      tu_lane_done        <= add_valid && add_last;
    end
  end

  assign tu_lane_stall = (request_s0 && !pred_ready) || (residual_valid_s1 && !fwd_ready) ||
      (dequant_valid && !inv_ready);

  logic unused;
  assign unused = ^{coef_tu, inv_tu, dequant_last, aligned_beat,
                    park_read_beat, level_parity, park_write_parity, tu_s0, delay_last};

endmodule
