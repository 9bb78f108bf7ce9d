// Residual rate of luma TUs from their level beats and the quantizer state of every lane.
module bly_decide_rate
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_decide_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // costs of this CTU, stable while TUs flow
    input logic [DQ_STATE_GROUPS-1:0][LUMA_CLASSES-1:0][LEVEL_CLASSES-1:0][RHO_W-1:0] table_rate_rho0,
    input logic [LUMA_CLASSES-1:0][   BIN_COST_W-1:0]            table_rate_sig0,
    input logic [LUMA_CLASSES-1:0][   BIN_COST_W-1:0]            table_rate_sig1,
    input logic [             2:0][   BIN_COST_W-1:0]            table_rate_cbf0,
    input logic [             2:0][   BIN_COST_W-1:0]            table_rate_cbf1,
    input logic                                                  frame_mts_en,

    input logic                                 quant_rate_valid,
    input logic                                 quant_rate_first,
    input logic                                 quant_rate_last,
    input logic        [      1:0]              quant_rate_size,
    input logic signed [LANES-1:0][LEVEL_W-1:0] quant_rate_level,
    input logic        [LANES-1:0][        1:0] quant_rate_group,  // state group, 0 without DQ

    output logic              rate_stage_valid,
    output logic [RATE_W-1:0] rate_stage_rate
);

  localparam int BEAT_SUM_W = RHO_W + 5;
  localparam int TAIL_W = BIN_COST_W + SCAN_W + 3;

  // BEAT POSITION
  logic [3:0] beat_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_index <= '0;
    end else if (quant_rate_valid) begin
      beat_index <= quant_rate_last ? 4'd0 : (quant_rate_first ? 4'd1 : beat_index + 4'd1);
    end
  end

  logic [3:0] beat;
  assign beat = quant_rate_first ? 4'd0 : beat_index;

  // LANE POSITIONS
  // The scan index and position class of every lane depend only on the TU size and the beat, so
  // both are constant tables indexed by the two, and no lane divides by the TU width.
  localparam int SIZE_CODES = 4;
  localparam int BEATS = 16;

  typedef struct packed {
    logic [SCAN_W-1:0] scan;
    logic [1:0]        position_class;
  } lane_place_t;

  typedef lane_place_t [SIZE_CODES-1:0][BEATS-1:0][LANES-1:0] lane_place_table_t;

  function automatic lane_place_table_t build_lane_places();
    lane_place_table_t places;
    for (int size_code = 0; size_code < SIZE_CODES; size_code++) begin
      for (int beat_number = 0; beat_number < BEATS; beat_number++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int x;
          int y;
          x = beat_x(2'(size_code), lane);
          y = beat_y(2'(size_code), 4'(beat_number), lane);
          places[size_code][beat_number][lane] = '0;
          if (size_code < 3 && y < (4 << size_code)) begin
            places[size_code][beat_number][lane].scan = SCAN_INDEX[size_code][y][x];
            places[size_code][beat_number][lane].position_class = luma_position_class(x, y);
          end
        end
      end
    end
    return places;
  endfunction

  localparam lane_place_table_t LANE_PLACES = build_lane_places();

  // LANE TERMS
  logic s1_valid;
  logic s1_first;
  logic s1_last;
  logic [1:0] s1_size;
  logic [LANES-1:0][RHO_W+1:0] s1_rho;
  logic s1_any;
  logic [SCAN_W-1:0] s1_scan;
  logic [1:0] s1_class;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= quant_rate_valid;
    end
  end

  // The last nonzero position of a beat is found by a tree over the lanes.
  typedef struct packed {
    logic              nonzero;
    logic [SCAN_W-1:0] scan;
    logic [1:0]        position_class;
  } lane_position_t;

  function automatic lane_position_t latest_position(input lane_position_t [LANES-1:0] lanes);
    lane_position_t [LANES-1:0] level;
    level = lanes;
    for (int width = LANES / 2; width >= 1; width = width / 2) begin
      for (int index = 0; index < width; index++) begin
        if (level[2*index+1].nonzero &&
            (!level[2*index].nonzero || level[2*index+1].scan > level[2*index].scan)) begin
          level[index] = level[2*index+1];
        end else begin
          level[index] = level[2*index];
        end
      end
    end
    return level[0];
  endfunction

  always_ff @(posedge clk) begin
    if (quant_rate_valid) begin
      lane_position_t [LANES-1:0] lanes;
      lane_position_t latest;
      for (int lane = 0; lane < LANES; lane++) begin
        logic [LEVEL_W-2:0] magnitude;
        lane_place_t place;
        logic [1:0] position_class;
        logic [2:0] level_class;
        magnitude = quant_rate_level[lane][LEVEL_W-1] ? (LEVEL_W - 1)'(-quant_rate_level[lane]) :
            (LEVEL_W - 1)'(quant_rate_level[lane]);
        place = LANE_PLACES[quant_rate_size][beat][lane];
        position_class = place.position_class;
        if (magnitude >= (LEVEL_W - 1)'(4)) begin
          level_class = magnitude[0] ? 3'd5 : 3'd4;
        end else begin
          level_class = 3'(magnitude);
        end
        s1_rho[lane] <= (RHO_W + 2)'(table_rate_rho0[quant_rate_group[lane]][position_class][level_class]) +
            (level_class >= 3'd4 ? (RHO_W + 2)'({remainder_bins(
            magnitude
        ), 4'b0000}) : '0);
        lanes[lane].nonzero = magnitude != '0;
        lanes[lane].scan = place.scan;
        lanes[lane].position_class = position_class;
      end
      latest = latest_position(lanes);
      s1_any   <= latest.nonzero;
      s1_scan  <= latest.scan;
      s1_class <= latest.position_class;
      s1_first <= quant_rate_first;
      s1_last  <= quant_rate_last;
      s1_size  <= quant_rate_size;
    end
  end

  // BEAT SUM AND TU ACCUMULATION
  logic s2_valid;
  logic [RATE_W-1:0] s2_total;
  logic s2_any;
  logic [SCAN_W-1:0] s2_scan;
  logic [1:0] s2_class;
  logic [1:0] s2_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid && s1_last;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      logic [LANES-1:0][BEAT_SUM_W-1:0] partial;
      logic keep_any;
      for (int lane = 0; lane < LANES; lane++) begin
        partial[lane] = BEAT_SUM_W'(s1_rho[lane]);
      end
      // Balanced adder tree
      for (int width = LANES / 2; width >= 1; width = width / 2) begin
        for (int index = 0; index < width; index++) begin
          partial[index] = partial[2*index] + partial[2*index+1];
        end
      end
      keep_any = s2_any && !s1_first;
      s2_total <= (s1_first ? '0 : s2_total) + RATE_W'(partial[0]);
      if (s1_any && (!keep_any || s1_scan > s2_scan)) begin
        s2_scan  <= s1_scan;
        s2_class <= s1_class;
      end
      s2_any  <= keep_any || s1_any;
      s2_size <= s1_size;
    end
  end

  // TAIL OF ZEROS AFTER THE LAST POSITION
  logic s3_valid;
  logic s3_any;
  logic [RATE_W-1:0] s3_total;
  logic [LUMA_CLASSES-1:0][TAIL_W-1:0] s3_tail;
  logic [BIN_COST_W-1:0] s3_sig1;
  logic [1:0] s3_size;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      logic [LUMA_CLASSES-1:0][SCAN_W:0] counts;
      counts = tail_counts(s2_size, s2_scan);
      for (int position_class = 0; position_class < LUMA_CLASSES; position_class++) begin
        s3_tail[position_class] <= TAIL_W'(table_rate_sig0[position_class]) *
            TAIL_W'(counts[position_class]);
      end
      s3_sig1  <= table_rate_sig1[s2_class];
      s3_total <= s2_total;
      s3_any   <= s2_any;
      s3_size  <= s2_size;
    end
  end

  // TU RATE
  // With MTS enabled a TU with a nonzero level also carries 16 x mb(0) = 16 for its MTS index,
  // which sits in bit 4 beside the constant 32n, so it needs no adder of its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rate_stage_valid <= 1'b0;
    end else begin
      rate_stage_valid <= s3_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid) begin
      if (s3_any) begin
        logic [RATE_W-1:0] gained;
        logic [RATE_W-1:0] saved;
        gained = (RATE_W'(table_rate_cbf1[s3_size]) +
                  RATE_W'({3'(s3_size) + 3'd2, frame_mts_en, 4'b0000})) + s3_total;
        saved = (RATE_W'(s3_sig1) + RATE_W'(s3_tail[0])) +
            (RATE_W'(s3_tail[1]) + RATE_W'(s3_tail[2]));
        rate_stage_rate <= gained - saved;
      end else begin
        rate_stage_rate <= RATE_W'(table_rate_cbf0[s3_size]);
      end
    end
  end

endmodule
