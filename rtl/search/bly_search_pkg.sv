// Block geometry, reference assembly and search weights shared by search and decide.
package bly_search_pkg;

  import bly_pkg::*;
  import bly_xform_pkg::*;

  // BLOCK NUMBERING
  localparam int BLOCK_8X8_BASE = 16;
  localparam int BLOCK_16X16 = 20;
  localparam int QUADRANTS = 4;

  typedef struct packed {
    logic [3:0] x0;
    logic [3:0] y0;
    logic [1:0] log2_size_m2;
  } bly_block_geom_t;

  // Position of a z-order index along one axis: even bits give x, odd bits give y.
  function automatic bly_block_geom_t block_geometry(input logic [BLOCK_ID_W-1:0] block);
    bly_block_geom_t geometry;
    logic [3:0] z_index;
    if (block == BLOCK_ID_W'(BLOCK_16X16)) begin
      geometry.x0 = 4'd0;
      geometry.y0 = 4'd0;
      geometry.log2_size_m2 = SIZE_16;
    end else if (block >= BLOCK_ID_W'(BLOCK_8X8_BASE)) begin
      z_index = {block[1:0], 2'b00};
      geometry.x0 = {z_index[2], z_index[0], 2'b00};
      geometry.y0 = {z_index[3], z_index[1], 2'b00};
      geometry.log2_size_m2 = SIZE_8;
    end else begin
      z_index = block[3:0];
      geometry.x0 = {z_index[2], z_index[0], 2'b00};
      geometry.y0 = {z_index[3], z_index[1], 2'b00};
      geometry.log2_size_m2 = SIZE_4;
    end
    return geometry;
  endfunction

  // z-order index of the 4x4 unit at unit column x and unit row y of the CTU
  function automatic logic [3:0] unit_z_index(input logic [1:0] x, input logic [1:0] y);
    return {y[1], x[1], y[0], x[0]};
  endfunction

  // BEATS
  // A beat holds 16 samples of a block in raster order: four rows of a 4x4 block, two rows of
  // an 8x8 block or one row of a 16x16 block.
  function automatic int beat_x(input logic [1:0] log2_size_m2, input int lane);
    return lane & ((4 << log2_size_m2) - 1);
  endfunction

  // Size code 3 is not a block size and puts every lane in row 0.
  function automatic int beat_y(input logic [1:0] log2_size_m2, input logic [3:0] beat,
                                input int lane);
    if (log2_size_m2 == 2'd3) return 0;
    return ((int'(beat) << 2) >> log2_size_m2) + (lane >> (log2_size_m2 + 2));
  endfunction

  // WORK ORDER
  // Both stages work the blocks in the order 20, 16..19, 0..15, so the 48 beats of a CTU have
  // fixed numbers: 0..15 for the 16x16 block, 16..31 for the 8x8 blocks and 32..47 for the 4x4
  // blocks.
  localparam int CTU_BEATS = 48;
  localparam int BEAT_INDEX_W = 6;
  localparam int WORK_ORDER_W = BLOCK_ID_W;

  function automatic logic [BLOCK_ID_W-1:0] order_block(input logic [WORK_ORDER_W-1:0] order);
    if (order == '0) return BLOCK_ID_W'(BLOCK_16X16);
    if (order <= WORK_ORDER_W'(QUADRANTS)) return BLOCK_ID_W'(BLOCK_8X8_BASE) + order - 1'b1;
    return order - WORK_ORDER_W'(QUADRANTS + 1);
  endfunction

  function automatic logic [WORK_ORDER_W-1:0] beat_order(input int beat);
    if (beat < 16) return '0;
    if (beat < 32) return WORK_ORDER_W'(1 + ((beat - 16) >> 2));
    return WORK_ORDER_W'(QUADRANTS + 1 + beat - 32);
  endfunction

  function automatic logic [3:0] beat_in_block(input int beat);
    if (beat < 16) return 4'(beat);
    if (beat < 32) return 4'((beat - 16) & 3);
    return 4'd0;
  endfunction

  // Raster index inside the CTU of each lane of each beat.
  typedef logic [CTU_BEATS-1:0][15:0][7:0] bly_beat_map_t;

  function automatic bly_beat_map_t build_beat_map();
    bly_beat_map_t map;
    bly_block_geom_t geometry;
    int x;
    int y;
    for (int beat = 0; beat < CTU_BEATS; beat++) begin
      geometry = block_geometry(order_block(beat_order(beat)));
      for (int lane = 0; lane < 16; lane++) begin
        x = int'(geometry.x0) + beat_x(geometry.log2_size_m2, lane);
        y = int'(geometry.y0) + beat_y(geometry.log2_size_m2, beat_in_block(beat), lane);
        map[beat][lane] = 8'(y * 16 + x);
      end
    end
    return map;
  endfunction

  localparam bly_beat_map_t BEAT_POSITION = build_beat_map();

  // Original sample of one lane of a beat. Every beat term has a constant index, so this is an
  // AND-OR selection over the 48 beats rather than a multiplexer over the whole CTU.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bly_sample_t beat_original(
      input bly_ctu_samples_t ctu, input logic [BEAT_INDEX_W-1:0] beat, input int lane);
    bly_sample_t value;
    value = '0;
    for (int candidate = 0; candidate < CTU_BEATS; candidate++) begin
      value = value | (beat == BEAT_INDEX_W'(candidate) ?
          ctu.luma[BEAT_POSITION[candidate][lane]] : '0);
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Beat and lane that hold sample (x, y) of the CTU in the prediction of a level (0 for 16x16,
  // 1 for 8x8, 2 for 4x4).
  function automatic logic [BEAT_INDEX_W+3:0] level_source(input int level, input int x,
                                                           input int y);
    logic [BEAT_INDEX_W-1:0] beat;
    logic [3:0] lane;
    if (level == 0) begin
      beat = BEAT_INDEX_W'(y);
      lane = 4'(x);
    end else if (level == 1) begin
      beat = BEAT_INDEX_W'(16 + 4 * (2 * (y / 8) + x / 8) + (y % 8) / 2);
      lane = 4'(8 * (y % 2) + x % 8);
    end else begin
      beat = BEAT_INDEX_W'(32 + int'(unit_z_index(2'(x / 4), 2'(y / 4))));
      lane = 4'(4 * (y % 4) + x % 4);
    end
    return {beat, lane};
  endfunction

  // LUMA REFERENCES
  // Above the CTU the samples come from the reconstructed row, elsewhere from the originals. The
  // source of every reference sample of every block is a constant, so a reference is a
  // multiplexer over the 21 blocks.
  typedef enum logic [1:0] {
    SOURCE_NONE  = 2'd0,
    SOURCE_ABOVE = 2'd1,  // index into the row above, 15 is the above-left sample
    SOURCE_LEFT  = 2'd2,  // index into the original left column
    SOURCE_CTU   = 2'd3   // raster index inside the CTU
  } bly_ref_source_e;

  typedef struct packed {
    bly_ref_source_e kind;
    logic [7:0]      index;
  } bly_ref_source_t;

  // Reference sample 0 is the corner, 1..32 the above row and 33..64 the left column.
  localparam int REF_SAMPLES = 2 * REF_SIDE + 1;

  typedef bly_ref_source_t [NUM_BLOCKS-1:0][REF_SAMPLES-1:0] bly_ref_map_t;

  function automatic bly_ref_source_t sample_source(input int x, input int y);
    bly_ref_source_t source;
    if (y < 0) begin
      source.kind  = SOURCE_ABOVE;
      source.index = 8'(CTU_SIZE + x);
    end else if (x < 0) begin
      source.kind  = y < CTU_SIZE ? SOURCE_LEFT : SOURCE_NONE;
      source.index = 8'(y);
    end else if (x < CTU_SIZE && y < CTU_SIZE) begin
      source.kind  = SOURCE_CTU;
      source.index = 8'(y * CTU_SIZE + x);
    end else begin
      source.kind  = SOURCE_NONE;
      source.index = '0;
    end
    return source;
  endfunction

  function automatic bly_ref_map_t build_ref_map();
    bly_ref_map_t map;
    bly_block_geom_t geometry;
    int size;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      geometry = block_geometry(BLOCK_ID_W'(block));
      size = 4 << geometry.log2_size_m2;
      map[block][0] = sample_source(int'(geometry.x0) - 1, int'(geometry.y0) - 1);
      for (int index = 0; index < REF_SIDE; index++) begin
        if (index < 2 * size) begin
          map[block][1+index] = sample_source(int'(geometry.x0) + index, int'(geometry.y0) - 1);
          map[block][1+REF_SIDE+index] =
              sample_source(int'(geometry.x0) - 1, int'(geometry.y0) + index);
        end else begin
          map[block][1+index] = '0;
          map[block][1+REF_SIDE+index] = '0;
        end
      end
    end
    return map;
  endfunction

  localparam bly_ref_map_t REF_SOURCE = build_ref_map();

  // Only the luma parts of the CTU entry and the row above are read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bly_sample_t source_sample(
      input bly_ref_source_t source, input bly_ctu_samples_t ctu, input bly_above_t above);
    case (source.kind)
      SOURCE_ABOVE: return above.luma[source.index[5:0]];
      SOURCE_LEFT:  return ctu.left_luma[source.index[3:0]];
      SOURCE_CTU:   return ctu.luma[source.index];
      default:      return '0;
    endcase
  endfunction

  function automatic bly_ref_t luma_reference(input logic [BLOCK_ID_W-1:0] block,
                                              input bly_ctu_samples_t ctu, input bly_above_t above);
    bly_ref_t reference;
    reference.corner = source_sample(REF_SOURCE[block][0], ctu, above);
    for (int index = 0; index < REF_SIDE; index++) begin
      reference.above[index] = source_sample(REF_SOURCE[block][1+index], ctu, above);
      reference.left[index]  = source_sample(REF_SOURCE[block][1+REF_SIDE+index], ctu, above);
    end
    return reference;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // REFERENCE RUNS
  // Inside the CTU every reference run lies on row or column 3, 7 or 11, so run k covers
  // coordinate 4 k + 3 and the six runs are read once per CTU.
  localparam int REF_RUNS = 3;

  typedef bly_sample_t [REF_RUNS-1:0][CTU_SIZE-1:0] bly_ref_runs_t;

  function automatic logic [PLANE_ROW_W-1:0] run_coordinate(input int run);
    return PLANE_ROW_W'(4 * run + 3);
  endfunction

  // Only the luma part of the row above is read here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic bly_sample_t run_sample(
      input bly_ref_source_t source, input logic from_column, input bly_ref_runs_t rows,
      input bly_ref_runs_t columns, input bly_sample_t [CTU_SIZE-1:0] left,
      input bly_above_t above);
    case (source.kind)
      SOURCE_ABOVE: return above.luma[source.index[5:0]];
      SOURCE_LEFT:  return left[source.index[3:0]];
      SOURCE_CTU: begin
        if (from_column) return columns[source.index[3:2]][source.index[7:4]];
        return rows[source.index[7:6]][source.index[3:0]];
      end
      default:      return '0;
    endcase
  endfunction

  function automatic bly_ref_t run_reference(
      input logic [BLOCK_ID_W-1:0] block, input bly_ref_runs_t rows, input bly_ref_runs_t columns,
      input bly_sample_t [CTU_SIZE-1:0] left, input bly_above_t above);
    bly_ref_t reference;
    reference.corner = run_sample(REF_SOURCE[block][0], 1'b0, rows, columns, left, above);
    for (int index = 0; index < REF_SIDE; index++) begin
      reference.above[index] =
          run_sample(REF_SOURCE[block][1+index], 1'b0, rows, columns, left, above);
      reference.left[index] =
          run_sample(REF_SOURCE[block][1+REF_SIDE+index], 1'b1, rows, columns, left, above);
    end
    return reference;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // AVAILABILITY
  // Each run of four reference samples follows one rule. Inside the CTU a run is available when
  // it precedes the block in z-order; outside it the token's edge flags decide.
  typedef enum logic [2:0] {
    RULE_NEVER       = 3'd0,
    RULE_ALWAYS      = 3'd1,
    RULE_ABOVE       = 3'd2,
    RULE_ABOVE_RIGHT = 3'd3,
    RULE_LEFT        = 3'd4,
    RULE_ABOVE_LEFT  = 3'd5
  } bly_avail_rule_e;

  localparam int RULES = 2 * REF_UNITS + 1;

  typedef bly_avail_rule_e [NUM_BLOCKS-1:0][RULES-1:0] bly_rule_map_t;

  function automatic bly_avail_rule_e sample_rule(input int x, input int y, input int own_z);
    if (y < 0 && x < 0) return RULE_ABOVE_LEFT;
    if (y < 0) return x < CTU_SIZE ? RULE_ABOVE : RULE_ABOVE_RIGHT;
    if (x < 0) return y < CTU_SIZE ? RULE_LEFT : RULE_NEVER;
    if (x >= CTU_SIZE || y >= CTU_SIZE) return RULE_NEVER;
    return int'(unit_z_index(2'(x / 4), 2'(y / 4))) < own_z ? RULE_ALWAYS : RULE_NEVER;
  endfunction

  function automatic bly_rule_map_t build_rule_map();
    bly_rule_map_t map;
    bly_block_geom_t geometry;
    int size;
    int own_z;
    for (int block = 0; block < NUM_BLOCKS; block++) begin
      geometry = block_geometry(BLOCK_ID_W'(block));
      size = 4 << geometry.log2_size_m2;
      own_z = int'(unit_z_index(geometry.x0[3:2], geometry.y0[3:2]));
      map[block][0] = sample_rule(int'(geometry.x0) - 1, int'(geometry.y0) - 1, own_z);
      for (int unit = 0; unit < REF_UNITS; unit++) begin
        if (REF_UNIT * unit < 2 * size) begin
          map[block][1+unit] =
              sample_rule(int'(geometry.x0) + REF_UNIT * unit, int'(geometry.y0) - 1, own_z);
          map[block][1+REF_UNITS+unit] =
              sample_rule(int'(geometry.x0) - 1, int'(geometry.y0) + REF_UNIT * unit, own_z);
        end else begin
          map[block][1+unit] = RULE_NEVER;
          map[block][1+REF_UNITS+unit] = RULE_NEVER;
        end
      end
    end
    return map;
  endfunction

  localparam bly_rule_map_t AVAIL_RULE = build_rule_map();

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic rule_holds(input bly_avail_rule_e rule, input bly_token_t token);
    case (rule)
      RULE_ALWAYS:      return 1'b1;
      RULE_ABOVE:       return token.above_available;
      RULE_ABOVE_RIGHT: return token.above_available && !token.last_col;
      RULE_LEFT:        return token.left_available;
      RULE_ABOVE_LEFT:  return token.above_available && token.left_available;
      default:          return 1'b0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic bly_ref_avail_t luma_availability(input logic [BLOCK_ID_W-1:0] block,
                                                       input bly_token_t token);
    bly_ref_avail_t avail;
    avail.corner = rule_holds(AVAIL_RULE[block][0], token);
    for (int unit = 0; unit < REF_UNITS; unit++) begin
      avail.above[unit] = rule_holds(AVAIL_RULE[block][1+unit], token);
      avail.left[unit]  = rule_holds(AVAIL_RULE[block][1+REF_UNITS+unit], token);
    end
    return avail;
  endfunction

  // SEARCH LAMBDA
  // SQ[i] is sqrt(0.57) x 2^(i/6) x 256 rounded; the search weight of one bit is LS / 1024.
  localparam logic [8:0] SEARCH_LAMBDA_BASE[6] = '{9'd193, 9'd217, 9'd244, 9'd273, 9'd307, 9'd344};
  localparam int SEARCH_LAMBDA_W = 22;
  localparam int SEARCH_LAMBDA_SHIFT = 10;

  function automatic logic [SEARCH_LAMBDA_W-1:0] search_lambda(input logic [QP_W-1:0] qp);
    return SEARCH_LAMBDA_W'(SEARCH_LAMBDA_BASE[qp_mod6(qp)]) << qp_div6(qp);
  endfunction

  // MODE BIT ESTIMATES
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] block_mode_bits(input bly_luma_mode_t mode,
                                                 input logic [1:0] log2_size_m2);
    if (mode.mip) return log2_size_m2 == SIZE_4 ? 3'd6 : 3'd5;
    if (mode.index == MODE_PLANAR) return 3'd2;
    if (mode.index == MODE_DC) return 3'd3;
    return 3'd6;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [COST_W-1:0] EMPTY_COST = '1;

endpackage
