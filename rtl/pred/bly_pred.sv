// Intra predictor for DC, planar, angular and MIP blocks of 4x4 to 16x16.
module bly_pred
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int SAMPLES_PER_CYCLE = LANES,
    parameter int MIP_WEIGHTS_PER_CYCLE = 64
) (
    input logic clk,
    input logic rst_n,

    // request with raw references
    input  logic           stage_pred_valid,
    input  bly_pred_req_t  stage_pred_req,
    input  bly_ref_t       stage_pred_ref,
    input  bly_ref_avail_t stage_pred_avail,
    output logic           pred_stage_ready,

    // MIP weight rows, data one cycle after the row address
    output logic                                               pred_table_read,
    output logic [       MIP_ROW_ADDR_W-1:0]                   pred_table_row,
    input  logic [MIP_WEIGHTS_PER_CYCLE-1:0][MIP_WEIGHT_W-1:0] table_pred_weights,

    // predicted rows
    output logic                                pred_stage_valid,
    output logic                                pred_stage_first,
    output logic                                pred_stage_last,
    output bly_sample_t [SAMPLES_PER_CYCLE-1:0] pred_stage_samples
);

  if (SAMPLES_PER_CYCLE != 16 && SAMPLES_PER_CYCLE != 64) begin : g_lanes_check
    $error("bly_pred is built for 16 or 64 samples per cycle");
  end

  localparam int LOG2_LANES = $clog2(SAMPLES_PER_CYCLE);
  localparam int DC_SUM_W = SAMPLE_W + 6;  // 32 reference samples and the rounding term
  localparam int DC_GROUPS = 4;
  localparam int DC_GROUP_SAMPLES = 2 * CTU_SIZE / DC_GROUPS;

  // Rows per beat are min(N, lanes / N), so a 4x4 block is always one beat.
  function automatic logic [2:0] log2_rows(input logic [1:0] log2_size_m2);
    int log2_size;
    int rows;
    log2_size = 2 + int'(log2_size_m2);
    rows = LOG2_LANES - log2_size;
    return 3'((rows < log2_size) ? rows : log2_size);
  endfunction

  function automatic logic [4:0] block_beats(input logic [1:0] log2_size_m2);
    return 5'(1 << (2 * (2 + int'(log2_size_m2)) - int'(log2_rows(log2_size_m2)) -
                    (2 + int'(log2_size_m2))));
  endfunction

  localparam int MAIN_LOW = -CTU_SIZE;
  localparam int MAIN_HIGH = 2 * CTU_SIZE + 1;
  localparam int TERMS = 4;
  localparam int WEIGHT_W = 6;
  localparam int SUM_W = SAMPLE_W + WEIGHT_W + 2;
  localparam logic [5:0] MODE_DIAGONAL = 6'd18;

  function automatic logic signed [6:0] mode_angle(input logic [5:0] mode);
    case (mode)
      6'd2, 6'd34:  return 7'sd32;
      6'd3, 6'd33:  return 7'sd26;
      6'd4, 6'd32:  return 7'sd21;
      6'd5, 6'd31:  return 7'sd17;
      6'd6, 6'd30:  return 7'sd13;
      6'd7, 6'd29:  return 7'sd9;
      6'd8, 6'd28:  return 7'sd5;
      6'd9, 6'd27:  return 7'sd2;
      6'd11, 6'd25: return -7'sd2;
      6'd12, 6'd24: return -7'sd5;
      6'd13, 6'd23: return -7'sd9;
      6'd14, 6'd22: return -7'sd13;
      6'd15, 6'd21: return -7'sd17;
      6'd16, 6'd20: return -7'sd21;
      6'd17, 6'd19: return -7'sd26;
      6'd18:        return -7'sd32;
      default:      return 7'sd0;
    endcase
  endfunction

  function automatic logic signed [13:0] inverse_angle(input logic signed [6:0] angle);
    case (angle)
      -7'sd2:  return -14'sd4096;
      -7'sd5:  return -14'sd1638;
      -7'sd9:  return -14'sd910;
      -7'sd13: return -14'sd630;
      -7'sd17: return -14'sd482;
      -7'sd21: return -14'sd390;
      -7'sd26: return -14'sd315;
      default: return -14'sd256;
    endcase
  endfunction

  // A MIP block reaches the output one cycle per table row, plus one, later than the other modes,
  // so the request after it waits that much longer.
  function automatic logic [4:0] mip_rows(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      SIZE_4:  return 5'd1;
      SIZE_8:  return 5'd2;
      default: return 5'd8;
    endcase
  endfunction

  // ACCEPTANCE
  // Every request occupies the output for its beat count, so the next one may enter that many
  // cycles later and never waits inside the pipeline.
  logic [4:0] busy_count;
  logic       accept;

  assign pred_stage_ready = (busy_count == 5'd0);
  assign accept = stage_pred_valid && pred_stage_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_count <= '0;
    end else if (accept && stage_pred_req.mode.mip) begin
      busy_count <= block_beats(stage_pred_req.log2_size_m2) +
          mip_rows(stage_pred_req.log2_size_m2);
    end else if (accept) begin
      busy_count <= block_beats(stage_pred_req.log2_size_m2) - 5'd1;
    end else if (busy_count != 5'd0) begin
      busy_count <= busy_count - 5'd1;
    end
  end

  // REFERENCES
  logic          gather_valid;
  bly_pred_req_t gather_req;
  bly_ref_t      gather_ref;
  bly_ref_t      gather_ref_plain;

  bly_ref_gather u_gather (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pred_gather_valid    (accept),
      .pred_gather_req      (stage_pred_req),
      .pred_gather_ref      (stage_pred_ref),
      .pred_gather_avail    (stage_pred_avail),
      .gather_pred_valid    (gather_valid),
      .gather_pred_req      (gather_req),
      .gather_pred_ref      (gather_ref),
      .gather_pred_ref_plain(gather_ref_plain)
  );

  // MIP
  logic                                 mip_done;
  bly_sample_t   [CTU_LUMA_SAMPLES-1:0] mip_block;
  bly_pred_req_t                        mip_req;

  bly_mip #(
      .WEIGHTS_PER_CYCLE(MIP_WEIGHTS_PER_CYCLE)
  ) u_mip (
      .clk               (clk),
      .rst_n             (rst_n),
      .pred_mip_valid    (gather_valid && gather_req.mode.mip),
      .pred_mip_size     (gather_req.log2_size_m2),
      .pred_mip_transpose(gather_req.mode.transpose),
      .pred_mip_matrix   (gather_req.mode.index),
      .pred_mip_depth    (gather_req.depth),
      .pred_mip_above    (gather_ref_plain.above),
      .pred_mip_left     (gather_ref_plain.left),
      .mip_table_read    (pred_table_read),
      .mip_table_row     (pred_table_row),
      .table_mip_weights (table_pred_weights),
      .mip_pred_done     (mip_done),
      .mip_pred_block    (mip_block)
  );

  // Closely spaced MIP requests overlap by a cycle here, so their descriptors pass through a
  // two-entry queue.
  bly_pred_req_t mip_queue      [2];
  logic          mip_write_slot;
  logic          mip_read_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mip_write_slot <= 1'b0;
      mip_read_slot  <= 1'b0;
    end else begin
      if (gather_valid && gather_req.mode.mip) mip_write_slot <= !mip_write_slot;
      if (mip_done) mip_read_slot <= !mip_read_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (gather_valid && gather_req.mode.mip) mip_queue[mip_write_slot] <= gather_req;
  end

  assign mip_req = mip_queue[mip_read_slot];

  // DC PARTIAL SUMS
  // Four groups of eight samples, masked to the first N of each side.
  logic                         valid_s3;
  bly_pred_req_t                req_s3;
  bly_ref_t                     ref_s3;
  bly_ref_t                     plain_s3;
  logic          [DC_SUM_W-1:0] group_sum_s3[DC_GROUPS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s3 <= 1'b0;
    else valid_s3 <= gather_valid;
  end

  always_ff @(posedge clk) begin
    if (gather_valid) begin
      logic [4:0] size;
      size = 5'(5'd4 << gather_req.log2_size_m2);
      req_s3   <= gather_req;
      ref_s3   <= gather_ref;
      plain_s3 <= gather_ref_plain;
      for (int group = 0; group < DC_GROUPS; group++) begin
        logic [DC_SUM_W-1:0] sum;
        sum = '0;
        for (int sample = 0; sample < DC_GROUP_SAMPLES; sample ++) begin
          int position;
          position = (group % 2) * DC_GROUP_SAMPLES + sample;
          if (5'(position) < size) begin
            sum = sum + DC_SUM_W'(group < 2 ? gather_ref_plain.above[position]
                                            : gather_ref_plain.left[position]);
          end
        end
        group_sum_s3[group] <= sum;
      end
    end
  end

  // DC VALUE AND MAIN REFERENCE
  // Angular modes read one main reference, the above row for vertical modes and the left column
  // for horizontal ones. Negative angles extend it below index 0 by projecting the other side
  // with the inverse angle.
  logic                         valid_s4;
  bly_pred_req_t                req_s4;
  bly_sample_t   [REF_SIDE-1:0] above_s4;
  bly_sample_t   [REF_SIDE-1:0] left_s4;
  bly_ref_t                     plain_s4;
  bly_sample_t                  dc_s4;
  bly_sample_t                  main_ref_s4 [MAIN_LOW:MAIN_HIGH];
  logic                         vertical_s4;
  logic signed   [         6:0] angle_s4;

  logic                         vertical_s3;
  logic signed   [         6:0] angle_s3;
  logic signed   [        13:0] inverse_s3;

  always_comb begin
    vertical_s3 = (req_s3.mode.index >= MODE_DIAGONAL);
    angle_s3 = mode_angle(req_s3.mode.index);
    inverse_s3 = inverse_angle(angle_s3);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_s4 <= 1'b0;
    else valid_s4 <= valid_s3;
  end

  always_ff @(posedge clk) begin
    if (valid_s3) begin
      logic [DC_SUM_W-1:0] total;
      total = group_sum_s3[0] + group_sum_s3[1] + group_sum_s3[2] + group_sum_s3[3] +
              DC_SUM_W'(5'd4 << req_s3.log2_size_m2);
      req_s4      <= req_s3;
      above_s4    <= ref_s3.above;
      left_s4     <= ref_s3.left;
      plain_s4    <= plain_s3;
      dc_s4       <= bly_sample_t'(total >> (3 + int'(req_s3.log2_size_m2)));
      vertical_s4 <= vertical_s3;
      angle_s4    <= angle_s3;
      for (int index = MAIN_LOW; index <= MAIN_HIGH; index++) begin
        if (index == 0) begin
          main_ref_s4[index] <= ref_s3.corner;
        end else if (index > 0) begin
          main_ref_s4[index] <= vertical_s3 ? ref_s3.above[(index-1)%REF_SIDE]
                                            : ref_s3.left[(index-1)%REF_SIDE];
        end else begin
          logic [4:0] side;
          side = 5'(((index * inverse_s3 + 128) >>> 8) - 1);
          main_ref_s4[index] <= vertical_s3 ? ref_s3.left[side] : ref_s3.above[side];
        end
      end
    end
  end

  // OUTPUT BEATS
  // The block in the output registers streams one beat a cycle. Acceptance spacing guarantees
  // that the next block arrives only after the last beat of this one.
  logic                         streaming;
  logic          [         4:0] beat;
  bly_pred_req_t                block_req;
  bly_sample_t   [REF_SIDE-1:0] block_above;
  bly_sample_t   [REF_SIDE-1:0] block_left;
  bly_ref_t                     block_plain;
  bly_sample_t                  block_dc;
  bly_sample_t                  block_main     [MAIN_LOW:MAIN_HIGH];
  logic                         block_vertical;
  logic signed   [         6:0] block_angle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming <= 1'b0;
      beat <= '0;
    end else if ((valid_s4 && !req_s4.mode.mip) || mip_done) begin
      streaming <= 1'b1;
      beat <= '0;
    end else if (streaming) begin
      streaming <= (beat + 5'd1 != block_beats(block_req.log2_size_m2));
      beat <= beat + 5'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (mip_done) begin
      block_req <= mip_req;
    end else if (valid_s4 && !req_s4.mode.mip) begin
      block_req      <= req_s4;
      block_above    <= above_s4;
      block_left     <= left_s4;
      block_plain    <= plain_s4;
      block_dc       <= dc_s4;
      block_main     <= main_ref_s4;
      block_vertical <= vertical_s4;
      block_angle    <= angle_s4;
    end
  end

  function automatic bly_sample_t main_tap(input logic signed [7:0] tap);
    if (tap < 8'(MAIN_LOW) || tap > 8'(MAIN_HIGH)) return '0;
    return block_main[int'(tap)];
  endfunction

  // Planar reads the smoothed references, which the main reference holds only for one side, so
  // the block keeps both sides here.
  function automatic bly_sample_t block_main_side(input logic above, input logic [4:0] index);
    return above ? block_above[index] : block_left[index];
  endfunction

  // TERMS
  // Every mode reduces to (sum of four weight x sample terms + rounding) >> shift, except the
  // edge lines of the pure horizontal and vertical modes, which carry their own value.
  logic                                     terms_valid;
  logic                                     terms_first;
  logic                                     terms_last;
  logic        [   TERMS-1:0][WEIGHT_W-1:0] terms_weight    [SAMPLES_PER_CYCLE];
  bly_sample_t [   TERMS-1:0]               terms_sample    [SAMPLES_PER_CYCLE];
  logic        [         3:0]               terms_shift;
  logic                                     terms_edge      [SAMPLES_PER_CYCLE];
  logic signed [SAMPLE_W+1:0]               terms_edge_value[SAMPLES_PER_CYCLE];
  bly_depth_e                               terms_depth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) terms_valid <= 1'b0;
    else terms_valid <= streaming;
  end

  always_ff @(posedge clk) begin
    if (streaming) begin
      logic [1:0] log2_size_m2;
      logic [4:0] size;
      log2_size_m2 = block_req.log2_size_m2;
      size = 5'(5'd4 << log2_size_m2);
      terms_first <= (beat == 5'd0);
      terms_last <= (beat + 5'd1 == block_beats(log2_size_m2));
      terms_depth <= block_req.depth;
      terms_shift <= block_req.mode.mip ? 4'd2
                   : (block_req.mode.index == MODE_PLANAR) ? 4'(3 + int'(log2_size_m2))
                   : (block_req.mode.index == MODE_DC) ? 4'd2 : 4'd5;
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        logic [5:0] row;
        logic [3:0] x;
        logic [3:0] y;
        row = 6'((int'(beat) << log2_rows(log2_size_m2)) + (lane >> (2 + int'(log2_size_m2))));
        x   = 4'(lane & ((4 << log2_size_m2) - 1));
        y   = 4'(row);
        terms_weight[lane] <= '0;
        terms_sample[lane] <= '0;
        terms_edge[lane] <= 1'b0;
        terms_edge_value[lane] <= '0;
        if (row < 6'(size)) begin
          if (block_req.mode.mip) begin
            terms_weight[lane][0] <= WEIGHT_W'(4);
            terms_sample[lane][0] <= mip_block[int'(y)*CTU_SIZE+int'(x)];
          end else if (block_req.mode.index == MODE_PLANAR) begin
            terms_weight[lane][0] <= WEIGHT_W'(size - 5'd1 - 5'(x));
            terms_weight[lane][1] <= WEIGHT_W'(5'(x) + 5'd1);
            terms_weight[lane][2] <= WEIGHT_W'(size - 5'd1 - 5'(y));
            terms_weight[lane][3] <= WEIGHT_W'(5'(y) + 5'd1);
            terms_sample[lane][0] <= block_main_side(1'b0, 5'(y));
            terms_sample[lane][1] <= block_main_side(1'b1, size);
            terms_sample[lane][2] <= block_main_side(1'b1, 5'(x));
            terms_sample[lane][3] <= block_main_side(1'b0, size);
          end else if (block_req.mode.index == MODE_DC) begin
            // first row and column of luma pull towards the references
            if (block_req.chroma || (x != 4'd0 && y != 4'd0)) begin
              terms_weight[lane][0] <= WEIGHT_W'(4);
            end else if (x == 4'd0 && y == 4'd0) begin
              terms_weight[lane][0] <= WEIGHT_W'(2);
              terms_weight[lane][1] <= WEIGHT_W'(1);
              terms_weight[lane][2] <= WEIGHT_W'(1);
            end else begin
              terms_weight[lane][0] <= WEIGHT_W'(3);
              terms_weight[lane][1] <= WEIGHT_W'(1);
            end
            terms_sample[lane][0] <= block_dc;
            terms_sample[lane][1] <= (y == 4'd0) ? block_plain.above[x] : block_plain.left[y];
            terms_sample[lane][2] <= block_plain.left[0];
          end else begin
            logic [3:0] along;
            logic [3:0] across;
            logic signed [10:0] travel;
            logic signed [6:0] offset;
            logic [4:0] fraction;
            logic signed [7:0] tap;
            along = block_vertical ? x : y;
            across = block_vertical ? y : x;
            travel = (11'($signed({1'b0, across})) + 11'sd1) * 11'(block_angle);
            offset = 7'(travel >>> 5);
            fraction = 5'(travel);
            tap = 8'($signed({1'b0, along})) + 8'(offset) + 8'sd1;
            terms_weight[lane][0] <= WEIGHT_W'(6'd32 - 6'(fraction));
            terms_weight[lane][1] <= WEIGHT_W'(fraction);
            terms_sample[lane][0] <= main_tap(tap);
            terms_sample[lane][1] <= main_tap(tap + 8'sd1);
            if (!block_req.chroma && block_req.mode.index == MODE_VER && x == 4'd0) begin
              terms_edge[lane] <= 1'b1;
              terms_edge_value[lane] <= (SAMPLE_W + 2)'($signed(
                  {2'b0, block_plain.above[0]}
              )) + ((SAMPLE_W + 2)'($signed(
                  {2'b0, block_plain.left[y]}
              )) - (SAMPLE_W + 2)'($signed(
                  {2'b0, block_plain.corner}
              )) >>> 1);
            end
            if (!block_req.chroma && block_req.mode.index == MODE_HOR && y == 4'd0) begin
              terms_edge[lane] <= 1'b1;
              terms_edge_value[lane] <= (SAMPLE_W + 2)'($signed(
                  {2'b0, block_plain.left[0]}
              )) + ((SAMPLE_W + 2)'($signed(
                  {2'b0, block_plain.above[x]}
              )) - (SAMPLE_W + 2)'($signed(
                  {2'b0, block_plain.corner}
              )) >>> 1);
            end
          end
        end
      end
    end
  end

  // WEIGHTED SUM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) pred_stage_valid <= 1'b0;
    else pred_stage_valid <= terms_valid;
  end

  always_ff @(posedge clk) begin
    if (terms_valid) begin
      logic [SAMPLE_W+1:0] top;
      top = (SAMPLE_W + 2)'((1 << depth_bits(terms_depth)) - 1);
      pred_stage_first <= terms_first;
      pred_stage_last  <= terms_last;
      for (int lane = 0; lane < SAMPLES_PER_CYCLE; lane++) begin
        logic [SUM_W-1:0] sum;
        sum = SUM_W'(1) << (terms_shift - 4'd1);
        for (int term = 0; term < TERMS; term++) begin
          sum = sum + SUM_W'(terms_weight[lane][term]) * SUM_W'(terms_sample[lane][term]);
        end
        if (!terms_edge[lane]) pred_stage_samples[lane] <= bly_sample_t'(sum >> terms_shift);
        else if (terms_edge_value[lane] < 0) pred_stage_samples[lane] <= '0;
        else if (terms_edge_value[lane] > $signed(top))
          pred_stage_samples[lane] <= bly_sample_t'(top);
        else pred_stage_samples[lane] <= bly_sample_t'(terms_edge_value[lane]);
      end
    end
  end

endmodule
