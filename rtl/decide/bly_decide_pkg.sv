// Scan, position classes, rate-term helpers and lambda of the decide stage.
package bly_decide_pkg;

  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;

  // WIDTHS
  localparam int RATE_W = 20;  // sixteenths of a bit
  localparam int BIN_COST_W = 8;
  localparam int RHO_W = 10;
  localparam int DIST_W = 39;  // Dt of a 16x16 TU
  localparam int LAMBDA_W = 29;
  localparam int LAMBDA_FRAC = 8;
  localparam int BLOCK_COST_W = 64;
  localparam int SCAN_W = 8;

  // POSITION CLASSES
  localparam int LUMA_CLASSES = 3;

  // Level classes of rho0: 0, 1, 2, 3, then 4 or more by parity.
  localparam int LEVEL_CLASSES = 6;

  // Quantizer states {0, 1}, 2 and 3 have different contexts.
  localparam int DQ_STATE_GROUPS = 3;

  function automatic logic [1:0] luma_position_class(input int x, input int y);
    if (x + y < 2) return 2'd0;
    if (x + y < 5) return 2'd1;
    return 2'd2;
  endfunction

  // UP-RIGHT DIAGONAL SCAN
  // Position on diagonal d of an n x n grid, taken in increasing x.
  function automatic int diagonal_index(input int side, input int x, input int y);
    int index;
    index = 0;
    for (int diagonal = 0; diagonal < 2 * side - 1; diagonal++) begin
      for (int column = 0; column < side; column++) begin
        if (diagonal - column >= 0 && diagonal - column < side) begin
          if (column == x && diagonal - column == y) return index;
          index++;
        end
      end
    end
    return index;
  endfunction

  function automatic int scan_position(input int groups, input int x, input int y);
    return 16 * diagonal_index(groups, x / 4, y / 4) + diagonal_index(4, x % 4, y % 4);
  endfunction

  typedef logic [2:0][15:0][15:0][SCAN_W-1:0] bly_scan_table_t;

  function automatic bly_scan_table_t build_scan_table();
    bly_scan_table_t entries;
    int side;
    entries = '0;
    for (int size_code = 0; size_code < 3; size_code++) begin
      side = 1 << size_code;
      for (int y = 0; y < (4 << size_code); y++) begin
        for (int x = 0; x < (4 << size_code); x++) begin
          entries[size_code][y][x] = SCAN_W'(scan_position(side, x, y));
        end
      end
    end
    return entries;
  endfunction

  localparam bly_scan_table_t SCAN_INDEX = build_scan_table();

  // Number of luma positions of each class that lie after scan index last. Class 0 holds scan
  // indices 0..2 and class 1 holds 3..12 of the first group plus (0, 4) at 16 and (4, 0) at 32.
  function automatic logic [LUMA_CLASSES-1:0][SCAN_W:0] tail_counts(input logic [1:0] size_code,
                                                                    input logic [SCAN_W-1:0] last);
    logic [LUMA_CLASSES-1:0][SCAN_W:0] counts;
    logic [SCAN_W:0] after;
    after = (SCAN_W + 1)'((16 << (2 * size_code)) - 1) - (SCAN_W + 1)'(last);
    counts[0] = last < SCAN_W'(2) ? (SCAN_W + 1)'(2 - last) : '0;
    if (last < SCAN_W'(3)) counts[1] = (SCAN_W + 1)'(10);
    else if (last < SCAN_W'(12)) counts[1] = (SCAN_W + 1)'(12 - last);
    else counts[1] = '0;
    if (size_code != SIZE_4) begin
      counts[1] = counts[1] + (SCAN_W + 1)'(last < SCAN_W'(16)) + (SCAN_W + 1)'(last < SCAN_W'(32));
    end
    counts[2] = after - counts[0] - counts[1];
    return counts;
  endfunction

  // BIN COST
  function automatic logic [BIN_COST_W-1:0] bin_cost(input logic [CTX_STATE_W-1:0] state,
                                                     input logic bin);
    logic mps;
    logic [5:0] lps_index;
    mps = state >= CTX_STATE_W'(64);
    lps_index = mps ? 6'(7'd127 - state) : 6'(state);
    return BIN_COST_W'(bly_ec_tables_pkg::BOUND16[lps_index][bin!=mps]);
  endfunction

  // Bins of the remainder (l - 4) >> 1 at Rice parameter 0 for a level of 4 or more.
  function automatic logic [5:0] remainder_bins(input logic [LEVEL_W-2:0] magnitude);
    logic [LEVEL_W-2:0] value;
    logic [LEVEL_W-2:0] shifted;
    int top;
    value = (magnitude - (LEVEL_W - 1)'(4)) >> 1;
    if (value < (LEVEL_W - 1)'(4)) return 6'(value) + 6'd1;
    shifted = value - (LEVEL_W - 1)'(2);
    top = 0;
    for (int bit_index = 0; bit_index < LEVEL_W - 1; bit_index++) begin
      if (shifted[bit_index]) top = bit_index;
    end
    return 6'(4 + 2 * top);
  endfunction

  // SCHEDULE
  localparam int LEFT_READ_LAST_COUNT = CTU_SIZE - 1;
  localparam int RUN_READ_COUNT = 0;
  localparam int CAND_READ_COUNT = NBR_READY_COUNT - 1;

  // PREDICTION REQUESTS
  // bly_pred gives the first beat of a regular mode PRED_LATENCY counts after it takes the
  // request, and that of a MIP mode one count per table row plus one later. It holds the next
  // request for the same extra counts. Every request sits at the count a MIP request needs at its
  // block, so no mode of any block moves a later count.
  localparam int REQUEST_FIRST_COUNT = NBR_READY_COUNT + 1;
  localparam int PRED_LATENCY = 7;
  localparam int RESIDUAL_READ_LEAD = 3;  // beat read to the forward transform input

  // Rows of 64 weights that a MIP block of each size reads.
  function automatic int mip_table_rows(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      SIZE_4:  return 1;
      SIZE_8:  return 2;
      default: return 8;
    endcase
  endfunction

  function automatic logic [1:0] order_size(input logic [WORK_ORDER_W-1:0] order);
    return block_geometry(order_block(order)).log2_size_m2;
  endfunction

  typedef logic [NUM_BLOCKS-1:0][SLOT_COUNT_W-1:0] bly_request_table_t;

  function automatic bly_request_table_t build_request_counts();
    bly_request_table_t counts;
    int at;
    at = REQUEST_FIRST_COUNT;
    for (int order = 0; order < NUM_BLOCKS; order++) begin
      counts[order] = SLOT_COUNT_W'(at);
      at += int'(xform_beats(order_size(WORK_ORDER_W'(order)))) +
          mip_table_rows(order_size(WORK_ORDER_W'(order))) + 1;
    end
    return counts;
  endfunction

  localparam bly_request_table_t REQUEST_COUNT = build_request_counts();

  // BEAT READ COUNTS
  // Beat j is read in the count after a MIP prediction of it would be stored, one count after
  // beat j - 1, and late enough that the forward transform's spacing rule of 2B - B' takes the
  // first beat of a TU three counts later.
  typedef logic [CTU_BEATS-1:0][SLOT_COUNT_W-1:0] bly_beat_count_table_t;

  function automatic int mip_stored_count(input int beat);
    logic [1:0] size;
    size = order_size(beat_order(beat));
    return int'(REQUEST_COUNT[beat_order(beat)]) + PRED_LATENCY + mip_table_rows(size) + 1 +
        int'(beat_in_block(beat));
  endfunction

  function automatic bly_beat_count_table_t build_beat_reads();
    bly_beat_count_table_t counts;
    int read;
    int previous;
    int beats;
    int previous_beats;
    previous = 0;
    previous_beats = 0;
    for (int beat = 0; beat < CTU_BEATS; beat++) begin
      beats = int'(xform_beats(order_size(beat_order(beat))));
      read = mip_stored_count(beat) + 1;
      if (beat > 0 && read < previous + 1) read = previous + 1;
      if (beat > 0 && beat_in_block(beat) == '0 &&
          read < previous + 2 * previous_beats - 2 * beats + 1) begin
        read = previous + 2 * previous_beats - 2 * beats + 1;
      end
      counts[beat] = SLOT_COUNT_W'(read);
      previous = read;
      previous_beats = beats;
    end
    return counts;
  endfunction

  localparam bly_beat_count_table_t BEAT_READ_COUNT = build_beat_reads();

  // Last beat of a TU into the forward transform, and its last coefficient beat.
  function automatic int last_residual_count(input int order);
    int last;
    last = 0;
    for (int beat = 0; beat < CTU_BEATS; beat++) begin
      if (int'(beat_order(beat)) == order) begin
        last = int'(BEAT_READ_COUNT[beat]) + RESIDUAL_READ_LEAD;
      end
    end
    return last;
  endfunction

  // Coefficient beat j leaves the forward transform after the last residual beat of its TU.
  function automatic int coefficient_count(input int beat);
    int order;
    order = int'(beat_order(beat));
    return last_residual_count(order) + fwd_xform_latency(order_size(WORK_ORDER_W'(order))) +
        int'(beat_in_block(beat));
  endfunction

  function automatic int last_coefficient_count(input int order);
    return last_residual_count(order) + fwd_xform_latency(order_size(WORK_ORDER_W'(order))) +
        int'(xform_beats(order_size(WORK_ORDER_W'(order)))) - 1;
  endfunction

  // BEAT READS
  // Plane read of the original samples of each beat, in the lane order of the beat.
  typedef bly_plane_addr_t [CTU_BEATS-1:0] bly_beat_addr_table_t;

  function automatic bly_beat_addr_table_t build_beat_addresses();
    bly_beat_addr_table_t table_entries;
    bly_block_geom_t geometry;
    for (int beat = 0; beat < CTU_BEATS; beat++) begin
      geometry = block_geometry(order_block(beat_order(beat)));
      table_entries[beat].x = geometry.x0;
      case (geometry.log2_size_m2)
        SIZE_16: begin
          table_entries[beat].shape = PLANE_ROW;
          table_entries[beat].y = PLANE_ROW_W'(beat_in_block(beat));
        end
        SIZE_8: begin
          table_entries[beat].shape = PLANE_BEAT8;
          table_entries[beat].y =
              PLANE_ROW_W'(geometry.y0) + PLANE_ROW_W'(2 * int'(beat_in_block(beat)));
        end
        default: begin
          table_entries[beat].shape = PLANE_BLOCK4;
          table_entries[beat].y = PLANE_ROW_W'(geometry.y0);
        end
      endcase
    end
    return table_entries;
  endfunction

  localparam bly_beat_addr_table_t BEAT_ADDRESS = build_beat_addresses();

  // TRELLIS GEOMETRY
  // Index along the up-right diagonal scan of an n x n grid, as x and y.
  function automatic int diagonal_x(input int side, input int index);
    int count;
    count = 0;
    for (int diagonal = 0; diagonal < 2 * side - 1; diagonal++) begin
      for (int column = 0; column < side; column++) begin
        if (diagonal - column >= 0 && diagonal - column < side) begin
          if (count == index) return column;
          count++;
        end
      end
    end
    return 0;
  endfunction

  function automatic int diagonal_y(input int side, input int index);
    int count;
    count = 0;
    for (int diagonal = 0; diagonal < 2 * side - 1; diagonal++) begin
      for (int column = 0; column < side; column++) begin
        if (diagonal - column >= 0 && diagonal - column < side) begin
          if (count == index) return diagonal - column;
          count++;
        end
      end
    end
    return 0;
  endfunction

  // Group g of a TU sits at GROUP_X, GROUP_Y in units of four samples, by size code.
  typedef logic [2:0][15:0][1:0] bly_group_axis_t;

  function automatic bly_group_axis_t build_group_axis(input logic vertical);
    bly_group_axis_t entries;
    entries = '0;
    for (int size_code = 0; size_code < 3; size_code++) begin
      for (int group = 0; group < (1 << (2 * size_code)); group++) begin
        entries[size_code][group] = vertical ? 2'(diagonal_y(1 << size_code, group)) :
            2'(diagonal_x(1 << size_code, group));
      end
    end
    return entries;
  endfunction

  localparam bly_group_axis_t GROUP_X = build_group_axis(1'b0);
  localparam bly_group_axis_t GROUP_Y = build_group_axis(1'b1);

  // Raster lane of a 4x4 group that holds scan index i of the group.
  typedef logic [15:0][3:0] bly_group_lanes_t;

  function automatic bly_group_lanes_t build_group_lanes();
    bly_group_lanes_t lanes;
    for (int index = 0; index < 16; index++) begin
      lanes[index] = 4'(4 * diagonal_y(4, index) + diagonal_x(4, index));
    end
    return lanes;
  endfunction

  localparam bly_group_lanes_t GROUP_LANE = build_group_lanes();

  // Plane of each partition level in the coefficient and sign stores.
  function automatic logic [1:0] level_plane(input logic [1:0] log2_size_m2);
    return 2'd2 - log2_size_m2;
  endfunction

  // TRELLIS SCHEDULE
  // Feed f drives slot f mod 2 of engine f / 2. Its TUs are the work orders first_order and up,
  // one every period counts, and the group reads of TU i start at first_read + i x period.
  localparam int TRELLIS_ENGINES = 2;
  localparam int TRELLIS_FEEDS = 4;
  localparam int FEED_READ_LEAD = 3;  // group read to its first quad

  typedef struct packed {
    logic [SLOT_COUNT_W-1:0] first_read;
    logic [7:0]              period;
    logic [4:0]              tus;
    logic [WORK_ORDER_W-1:0] first_order;
    logic [1:0]              log2_size_m2;
  } bly_trellis_feed_t;

  // A feed reads the first group of TU i no earlier than the count after its last coefficient
  // beat, at period x i after its first read. Slot 0 presents at odd counts and slot 1 at even
  // counts, so the first read of slot 0 is even and that of slot 1 odd.
  localparam int LARGE_QUADS = 64;
  localparam int LARGE_DRAIN = 53;  // last quad to last level group, as unit-trellis measures

  function automatic bly_trellis_feed_t trellis_feed_plan(input int feed, input int first_order,
                                                          input int tus, input int period);
    bly_trellis_feed_t plan;
    int earliest;
    earliest = 0;
    for (int tu = 0; tu < tus; tu++) begin
      if (last_coefficient_count(first_order + tu) + 1 - period * tu > earliest) begin
        earliest = last_coefficient_count(first_order + tu) + 1 - period * tu;
      end
    end
    if (earliest % 2 != feed % 2) earliest++;
    plan.first_read = SLOT_COUNT_W'(earliest);
    plan.period = 8'(period);
    plan.tus = 5'(tus);
    plan.first_order = WORK_ORDER_W'(first_order);
    plan.log2_size_m2 = order_size(WORK_ORDER_W'(first_order));
    return plan;
  endfunction

  localparam bly_trellis_feed_t [TRELLIS_FEEDS-1:0] TRELLIS_FEED = '{
      trellis_feed_plan(3, 13, 8, 16),
      trellis_feed_plan(2, 5, 8, 16),
      trellis_feed_plan(1, 1, 4, 32),
      trellis_feed_plan(0, 0, 1, 128)
  };

  localparam int LARGE_FIRST_READ = int'(TRELLIS_FEED[0].first_read);

  // Beat j of the levels is read at this count + j, once the 16x16 TU is stored.
  localparam int LEVEL_READ_COUNT = LARGE_FIRST_READ + FEED_READ_LEAD + 2 * (LARGE_QUADS - 1) +
      LARGE_DRAIN + 1;
  localparam int LEVEL_READ_LEAD = 3;  // level read to the dequantizer

  // COST SCHEDULE
  // The last level beat of the trellis path is the latest beat into the dequantizer in every
  // mode, so the cost counts follow LEVEL_READ_COUNT.
  localparam int DEQUANT_LATENCY = 4;
  localparam int DISTORTION_LATENCY = 8;  // dequantized beat to the TU distortion
  localparam int LAST_MEASURE_COUNT = LEVEL_READ_COUNT + CTU_BEATS - 1 + LEVEL_READ_LEAD +
      DEQUANT_LATENCY + DISTORTION_LATENCY;
  localparam int COST_MARGIN = 15;
  localparam int COST_COUNT = LAST_MEASURE_COUNT + COST_MARGIN;
  localparam int PARTITION_COUNT = COST_COUNT + NUM_BLOCKS + 6;
  localparam int DECISION_COUNT = PARTITION_COUNT + 8;

  // Left shift 12 + K of the transform-domain distortion, K = 2 (bd + n - 15). The 12 are the
  // fraction of lambda and the sixteenths of the rate.
  localparam int DIST_SHIFT_W = 4;

  function automatic logic [DIST_SHIFT_W-1:0] distortion_shift(input bly_depth_e depth,
                                                               input logic [1:0] log2_size_m2);
    return DIST_SHIFT_W'(LAMBDA_FRAC + 4 +
                         2 * (int'(depth_bits(depth)) + int'(log2_size_m2) + 2 - 15));
  endfunction

  // LAMBDA
  // Lambda with 8 fractional bits by QP', as the Decoding process tabulates it.
  localparam int LAMBDA_TABLE_SIZE = 76;
  localparam logic [28:0] LAMBDA_TABLE[LAMBDA_TABLE_SIZE] = '{
      29'd9,
      29'd11,
      29'd14,
      29'd18,
      29'd23,
      29'd29,
      29'd36,
      29'd46,
      29'd58,
      29'd73,
      29'd92,
      29'd116,
      29'd146,
      29'd184,
      29'd232,
      29'd292,
      29'd368,
      29'd463,
      29'd584,
      29'd735,
      29'd927,
      29'd1167,
      29'd1471,
      29'd1853,
      29'd2335,
      29'd2942,
      29'd3706,
      29'd4669,
      29'd5883,
      29'd7412,
      29'd9339,
      29'd11766,
      29'd14825,
      29'd18678,
      29'd23533,
      29'd29649,
      29'd37356,
      29'd47065,
      29'd59298,
      29'd74711,
      29'd94130,
      29'd118596,
      29'd149422,
      29'd188260,
      29'd237193,
      29'd298844,
      29'd376520,
      29'd474386,
      29'd597688,
      29'd753040,
      29'd948771,
      29'd1195377,
      29'd1506080,
      29'd1897542,
      29'd2390753,
      29'd3012160,
      29'd3795084,
      29'd4781507,
      29'd6024321,
      29'd7590169,
      29'd9563013,
      29'd12048642,
      29'd15180337,
      29'd19126026,
      29'd24097283,
      29'd30360674,
      29'd38252052,
      29'd48194566,
      29'd60721348,
      29'd76504105,
      29'd96389132,
      29'd121442697,
      29'd153008210,
      29'd192778264,
      29'd242885393,
      29'd306016420
  };

  function automatic logic [LAMBDA_W-1:0] decide_lambda(input logic [QP_W-1:0] qp);
    if (qp >= QP_W'(LAMBDA_TABLE_SIZE)) return LAMBDA_W'(LAMBDA_TABLE[LAMBDA_TABLE_SIZE-1]);
    return LAMBDA_W'(LAMBDA_TABLE[qp]);
  endfunction

endpackage
