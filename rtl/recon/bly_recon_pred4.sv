// Prediction of one 4x4 block in every luma mode, from the lane's gather to cycle 2 of the loop.
module bly_recon_pred4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 loop_pred_issue,
    input  bly_depth_e                           loop_pred_depth,
    input  bly_loop4_prep_t                      loop_pred_prepared,  // issue to cycle 2
    input  bly_sample_t     [ 2*BLOCK4_SIZE-1:0] loop_pred_above,     // p(0, -1) first
    input  bly_sample_t     [ 2*BLOCK4_SIZE-1:0] loop_pred_left,      // p(-1, 0) first
    input  bly_sample_t                          loop_pred_corner,
    input  logic            [    LOOP4_RUNS-1:0] loop_pred_runs,      // below-left first
    output logic                                 pred_loop_valid,     // cycle 2
    output bly_sample_t     [BLOCK4_SAMPLES-1:0] pred_loop_samples
);

  localparam int DC_SUM_W = SAMPLE_W + 4;
  localparam int EDGE_W = SAMPLE_W + 1;
  localparam int PLANAR_SUM_W = SAMPLE_W + 4;
  localparam int ANGULAR_SUM_W = SAMPLE_W + 6;
  localparam int MIP_SUM_W = 24;
  localparam int FILTER_SUM_W = SAMPLE_W + 3;

  typedef bly_sample_t [LOOP4_LINE-1:0] line_t;
  typedef logic signed [MIP_SUM_W-1:0] mip_sum_t;

  // VALID CHAIN
  logic valid_s1;
  logic valid_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s1 <= loop_pred_issue;
      valid_s2 <= valid_s1;
    end
  end

  assign pred_loop_valid = valid_s2;

  // SUBSTITUTION
  // An unavailable run takes the last sample visited before it, and the runs ahead of the first
  // available one take its first sample.
  line_t raw_line;
  line_t line;

  function automatic int position_run(input int position);
    if (position < BLOCK4_SIZE) return 0;
    if (position < LOOP4_CORNER) return 1;
    if (position == LOOP4_CORNER) return 2;
    if (position <= LOOP4_CORNER + BLOCK4_SIZE) return 3;
    return 4;
  endfunction

  always_comb begin
    bly_sample_t first_found;
    bly_sample_t carried;
    line = '0;

    for (int i = 0; i < 2 * BLOCK4_SIZE; i++) begin
      raw_line[LOOP4_CORNER-1-i] = loop_pred_left[i];
      raw_line[LOOP4_CORNER+1+i] = loop_pred_above[i];
    end
    raw_line[LOOP4_CORNER] = loop_pred_corner;

    first_found = bly_sample_t'(1) << (depth_bits(loop_pred_depth) - 4'd1);
    for (int i = LOOP4_LINE - 1; i >= 0; i--) begin
      if (loop_pred_runs[position_run(i)]) first_found = raw_line[i];
    end

    carried = first_found;
    for (int run = 0; run < LOOP4_RUNS; run++) begin
      bly_sample_t run_last;
      run_last = carried;
      for (int i = 0; i < LOOP4_LINE; i++) begin
        if (position_run(i) == run) begin
          line[i]  = loop_pred_runs[run] ? raw_line[i] : carried;
          run_last = line[i];
        end
      end
      carried = run_last;
    end
  end

  // DC SUM, MIP BOUNDARY AND EDGE DIFFERENCES
  line_t                                          line_s1;
  bly_sample_t                                    dc_s1;
  bly_sample_t [LOOP4_MIP_INPUTS-1:0]             boundary_s1;
  logic signed [     BLOCK4_SIZE-1:0][EDGE_W-1:0] edge_s1;

  always_ff @(posedge clk) begin
    if (loop_pred_issue) begin
      logic [DC_SUM_W-1:0] dc_sum;
      bly_sample_t [1:0] top;
      bly_sample_t [1:0] left;

      dc_sum = DC_SUM_W'(BLOCK4_SIZE);
      for (int i = 0; i < BLOCK4_SIZE; i++) begin
        dc_sum = dc_sum + DC_SUM_W'(line[LOOP4_CORNER-1-i]) + DC_SUM_W'(line[LOOP4_CORNER+1+i]);
      end

      for (int i = 0; i < 2; i++) begin
        top[i] = bly_sample_t'((EDGE_W'(line[LOOP4_CORNER+1+2*i]) +
                                EDGE_W'(line[LOOP4_CORNER+2+2*i]) + EDGE_W'(1)) >> 1);
        left[i] = bly_sample_t'((EDGE_W'(line[LOOP4_CORNER-1-2*i]) +
                                 EDGE_W'(line[LOOP4_CORNER-2-2*i]) + EDGE_W'(1)) >> 1);
      end

      line_s1 <= line;
      dc_s1 <= bly_sample_t'(dc_sum >> 3);
      boundary_s1 <= loop_pred_prepared.transpose ? {top, left} : {left, top};
      for (int i = 0; i < BLOCK4_SIZE; i++) begin
        logic signed [EDGE_W-1:0] side;
        logic signed [EDGE_W-1:0] corner;
        side = loop_pred_prepared.vertical ? $signed({1'b0, line[LOOP4_CORNER-1-i]}) :
            $signed({1'b0, line[LOOP4_CORNER+1+i]});
        corner = $signed({1'b0, line[LOOP4_CORNER]});
        edge_s1[i] <= (side - corner) >>> 1;
      end
    end
  end

  // PREDICTION
  bly_sample_t [BLOCK4_SAMPLES-1:0] sample_s2;
  mip_sum_t    [BLOCK4_SAMPLES-1:0] mip_sum_s2;

  function automatic bly_sample_t clip_sample(input logic signed [FILTER_SUM_W-1:0] value,
                                              input bly_depth_e depth);
    if (value < 0) return '0;
    if (value > FILTER_SUM_W'(depth_max(depth))) return depth_max(depth);
    return bly_sample_t'(value);
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      for (int y = 0; y < BLOCK4_SIZE; y++) begin
        for (int x = 0; x < BLOCK4_SIZE; x++) begin
          int s;
          bly_sample_t dc_value;
          logic [PLANAR_SUM_W-1:0] planar;
          logic [ANGULAR_SUM_W-1:0] angular;
          logic [LOOP4_FRACTION_W:0] fraction;
          bly_sample_t filtered;
          bly_sample_t main_near;
          logic signed [FILTER_SUM_W-1:0] edge_sum;
          s = y * BLOCK4_SIZE + x;

          // DC with its first row and column filter
          if (x == 0 && y == 0) begin
            dc_value = bly_sample_t'((FILTER_SUM_W'(line_s1[LOOP4_CORNER-1]) +
                                      (FILTER_SUM_W'(dc_s1) << 1) +
                                      FILTER_SUM_W'(line_s1[LOOP4_CORNER+1]) +
                                      FILTER_SUM_W'(2)) >> 2);
          end else if (y == 0) begin
            dc_value = bly_sample_t'((FILTER_SUM_W'(line_s1[LOOP4_CORNER+1+x]) +
                                      FILTER_SUM_W'(dc_s1) * FILTER_SUM_W'(3) +
                                      FILTER_SUM_W'(2)) >> 2);
          end else if (x == 0) begin
            dc_value = bly_sample_t'((FILTER_SUM_W'(line_s1[LOOP4_CORNER-1-y]) +
                                      FILTER_SUM_W'(dc_s1) * FILTER_SUM_W'(3) +
                                      FILTER_SUM_W'(2)) >> 2);
          end else begin
            dc_value = dc_s1;
          end

          // planar
          planar = PLANAR_SUM_W'(3 - x) * PLANAR_SUM_W'(line_s1[LOOP4_CORNER-1-y]) +
              PLANAR_SUM_W'(x + 1) * PLANAR_SUM_W'(line_s1[LOOP4_CORNER+1+BLOCK4_SIZE]) +
              PLANAR_SUM_W'(3 - y) * PLANAR_SUM_W'(line_s1[LOOP4_CORNER+1+x]) +
              PLANAR_SUM_W'(y + 1) * PLANAR_SUM_W'(line_s1[LOOP4_CORNER-1-BLOCK4_SIZE]) +
              PLANAR_SUM_W'(4);

          // angular, then the first line of modes 10 and 26
          fraction = (LOOP4_FRACTION_W + 1)'(loop_pred_prepared.fraction[s]);
          angular = (ANGULAR_SUM_W'(6'd32) - ANGULAR_SUM_W'(fraction)) *
              ANGULAR_SUM_W'(line_s1[loop_pred_prepared.first[s]]) +
              ANGULAR_SUM_W'(fraction) * ANGULAR_SUM_W'(line_s1[loop_pred_prepared.second[s]]) +
              ANGULAR_SUM_W'(16);
          main_near = loop_pred_prepared.vertical ? line_s1[LOOP4_CORNER+1]
                                                  : line_s1[LOOP4_CORNER-1];
          edge_sum = $signed({3'b0, main_near}) +
              FILTER_SUM_W'($signed(edge_s1[loop_pred_prepared.vertical?y : x]));
          filtered = clip_sample(edge_sum, loop_pred_depth);

          case (loop_pred_prepared.kind)
            LOOP4_DC: sample_s2[s] <= dc_value;
            LOOP4_PLANAR: sample_s2[s] <= bly_sample_t'(planar >> 3);
            default: begin
              if (loop_pred_prepared.edge_filter &&
                  (loop_pred_prepared.vertical ? (x == 0) : (y == 0))) begin
                sample_s2[s] <= filtered;
              end else begin
                sample_s2[s] <= bly_sample_t'(angular >> 5);
              end
            end
          endcase

          // MIP products and sums
          mip_sum_s2[s] <= MIP_SUM_W'($signed(
              loop_pred_prepared.offset[s]
          )) + MIP_SUM_W'($signed(
              loop_pred_prepared.weight[s][0]
          )) * MIP_SUM_W'(boundary_s1[0]) + MIP_SUM_W'($signed(
              loop_pred_prepared.weight[s][1]
          )) * MIP_SUM_W'(boundary_s1[1]) + MIP_SUM_W'($signed(
              loop_pred_prepared.weight[s][2]
          )) * MIP_SUM_W'(boundary_s1[2]) + MIP_SUM_W'($signed(
              loop_pred_prepared.weight[s][3]
          )) * MIP_SUM_W'(boundary_s1[3]);
        end
      end
    end
  end

  // MIP SHIFT, CLIP AND PLACEMENT
  // The reduced block is written by output index, so a transposed matrix swaps x and y here.
  always_comb begin
    for (int y = 0; y < BLOCK4_SIZE; y++) begin
      for (int x = 0; x < BLOCK4_SIZE; x++) begin
        int output_index;
        mip_sum_t reduced;
        output_index = loop_pred_prepared.transpose ? x * BLOCK4_SIZE + y : y * BLOCK4_SIZE + x;
        reduced = $signed(mip_sum_s2[output_index]) >>> 6;
        if (loop_pred_prepared.kind != LOOP4_MIP) begin
          pred_loop_samples[y*BLOCK4_SIZE+x] = sample_s2[y*BLOCK4_SIZE+x];
        end else if (reduced < 0) begin
          pred_loop_samples[y*BLOCK4_SIZE+x] = '0;
        end else if (reduced > MIP_SUM_W'(depth_max(loop_pred_depth))) begin
          pred_loop_samples[y*BLOCK4_SIZE+x] = depth_max(loop_pred_depth);
        end else begin
          pred_loop_samples[y*BLOCK4_SIZE+x] = bly_sample_t'(reduced);
        end
      end
    end
  end

endmodule
