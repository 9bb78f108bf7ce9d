// MIP lane of search: reduced blocks of every matrix and transpose for all 21 blocks of a CTU.
module bly_search_mip
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    localparam int OUTPUT_LANES = 32
) (
    input logic clk,
    input logic rst_n,

    input bly_depth_e search_mip_depth,

    // averaged boundary of one block per cycle, loaded before the pass
    input logic                         search_mip_boundary_valid,
    input logic        [BLOCK_ID_W-1:0] search_mip_block,
    input bly_sample_t [           3:0] search_mip_top,             // two used at 4x4
    input bly_sample_t [           3:0] search_mip_left,
    input logic                         search_mip_start,

    output logic                                                     mip_table_read,
    output logic [MIP_ROW_ADDR_W-1:0]                   mip_table_row,
    input  logic [ MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] table_mip_weights,

    output logic                                busy,
    output logic                                mip_search_valid,
    output logic        [                  1:0] mip_search_size,
    output logic        [                  5:0] mip_search_output,   // reduced sample of lane 0
    output logic        [                  3:0] mip_search_matrix,
    output bly_sample_t [OUTPUT_LANES-1:0] mip_search_samples
);

  localparam int UNITS = 16;
  localparam int TERMS = 8;  // multipliers per unit, two halves of four at 4x4
  localparam int INPUT_W = SAMPLE_W + 1;
  localparam int MAC_PRODUCT_W = INPUT_W + MIP_WEIGHT_W;
  localparam int HALF_W = MAC_PRODUCT_W + 2;
  localparam int DOT_W = MAC_PRODUCT_W + 3;
  localparam int PASS_CYCLES = 368;
  localparam int COUNT_W = $clog2(PASS_CYCLES);
  localparam int CYCLES_16X16 = 48;
  localparam int CYCLES_8X8 = 64;
  localparam int BLOCKS_4X4 = 16;
  localparam int BLOCKS_8X8 = 4;

  typedef logic signed [INPUT_W-1:0] input_t;
  typedef logic signed [MIP_WEIGHT_W-1:0] weight_t;
  typedef logic signed [MAC_PRODUCT_W-1:0] product_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [DOT_W-1:0] dot_t;

  typedef struct packed {
    logic [1:0] size;
    logic [5:0] output_index;
    logic [3:0] matrix;
    logic       first_use;  // the row was read for this cycle, later cycles reuse it
  } tag_t;

  // INPUT VECTORS
  // v[0] = u[0] - 2^(bd - 1) and v[i] = u[i] - u[0], for the plain and the transposed order.
  input_t      vector_4x4   [BLOCKS_4X4][2][4];
  input_t      vector_8x8   [BLOCKS_8X8][2][8];
  input_t      vector_16x16 [2][8];
  bly_sample_t anchor_4x4   [BLOCKS_4X4][2];
  bly_sample_t anchor_8x8   [BLOCKS_8X8][2];
  bly_sample_t anchor_16x16 [2];

  bly_sample_t middle;
  bly_sample_t boundary_plain[8];
  bly_sample_t boundary_transposed[8];
  logic        boundary_small;

  assign middle = bly_sample_t'(1) << (depth_bits(search_mip_depth) - 4'd1);
  assign boundary_small = search_mip_block < BLOCK_ID_W'(BLOCKS_4X4);

  always_comb begin
    for (int index = 0; index < 8; index++) begin
      boundary_plain[index] = '0;
      boundary_transposed[index] = '0;
    end
    if (boundary_small) begin
      for (int index = 0; index < 2; index++) begin
        boundary_plain[index] = search_mip_top[index];
        boundary_plain[index+2] = search_mip_left[index];
        boundary_transposed[index] = search_mip_left[index];
        boundary_transposed[index+2] = search_mip_top[index];
      end
    end else begin
      for (int index = 0; index < 4; index++) begin
        boundary_plain[index] = search_mip_top[index];
        boundary_plain[index+4] = search_mip_left[index];
        boundary_transposed[index] = search_mip_left[index];
        boundary_transposed[index+4] = search_mip_top[index];
      end
    end
  end

  function automatic input_t difference(input bly_sample_t minuend, input bly_sample_t subtrahend);
    return input_t'({1'b0, minuend}) - input_t'({1'b0, subtrahend});
  endfunction

  always_ff @(posedge clk) begin
    if (search_mip_boundary_valid) begin
      if (boundary_small) begin
        for (int index = 0; index < 4; index++) begin
          vector_4x4[search_mip_block[3:0]][0][index] <= (index == 0) ?
              difference(boundary_plain[0], middle) :
              difference(boundary_plain[index], boundary_plain[0]);
          vector_4x4[search_mip_block[3:0]][1][index] <= (index == 0) ?
              difference(boundary_transposed[0], middle) :
              difference(boundary_transposed[index], boundary_transposed[0]);
        end
        anchor_4x4[search_mip_block[3:0]][0] <= boundary_plain[0];
        anchor_4x4[search_mip_block[3:0]][1] <= boundary_transposed[0];
      end else if (search_mip_block < BLOCK_ID_W'(BLOCKS_4X4 + BLOCKS_8X8)) begin
        for (int index = 0; index < 8; index++) begin
          vector_8x8[search_mip_block[1:0]][0][index] <= (index == 0) ?
              difference(boundary_plain[0], middle) :
              difference(boundary_plain[index], boundary_plain[0]);
          vector_8x8[search_mip_block[1:0]][1][index] <= (index == 0) ?
              difference(boundary_transposed[0], middle) :
              difference(boundary_transposed[index], boundary_transposed[0]);
        end
        anchor_8x8[search_mip_block[1:0]][0] <= boundary_plain[0];
        anchor_8x8[search_mip_block[1:0]][1] <= boundary_transposed[0];
      end else begin
        for (int index = 0; index < 8; index++) begin
          vector_16x16[0][index] <= (index == 0) ? difference(boundary_plain[0], middle) :
              difference(boundary_plain[index], boundary_plain[0]);
          vector_16x16[1][index] <= (index == 0) ? difference(boundary_transposed[0], middle) :
              difference(boundary_transposed[index], boundary_transposed[0]);
        end
        anchor_16x16[0] <= boundary_plain[0];
        anchor_16x16[1] <= boundary_transposed[0];
      end
    end
  end

  // SEQUENCER
  // The table is read in its byte order, 16x16 first. A 16x16 row gives eight outputs of one
  // matrix and is used once, an 8x8 row eight outputs over four cycles, a 4x4 row a whole matrix
  // over sixteen cycles.
  logic [COUNT_W-1:0] count;
  tag_t               read_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      count <= '0;
    end else if (search_mip_start) begin
      busy  <= 1'b1;
      count <= '0;
    end else if (busy) begin
      busy  <= count != COUNT_W'(PASS_CYCLES - 1);
      count <= count + 1'b1;
    end
  end

  always_comb begin
    logic [COUNT_W-2:0] offset;
    read_tag = '0;
    offset = '0;
    if (count < COUNT_W'(CYCLES_16X16)) begin
      read_tag.size = SIZE_16;
      read_tag.matrix = 4'(count[5:3]);
      read_tag.output_index = {count[2:0], 3'b000};
      read_tag.first_use = 1'b1;
      mip_table_row = MIP_ROW_ADDR_W'(7'd32 + 7'(count));
    end else if (count < COUNT_W'(CYCLES_16X16 + CYCLES_8X8)) begin
      offset = (COUNT_W - 1)'(count - COUNT_W'(CYCLES_16X16));
      read_tag.size = SIZE_8;
      read_tag.matrix = {1'b0, offset[5:3]};
      read_tag.output_index = {2'b00, offset[2], offset[1:0], 1'b0};
      read_tag.first_use = offset[1:0] == 2'd0;
      mip_table_row = MIP_ROW_ADDR_W'(7'd16 + 7'(offset[5:2]));
    end else begin
      offset = (COUNT_W - 1)'(count - COUNT_W'(CYCLES_16X16 + CYCLES_8X8));
      read_tag.size = SIZE_4;
      read_tag.matrix = offset[7:4];
      read_tag.output_index = {2'b00, offset[3:0]};
      read_tag.first_use = offset[3:0] == 4'd0;
      mip_table_row = MIP_ROW_ADDR_W'(offset[7:4]);
    end
  end

  assign mip_table_read = busy && read_tag.first_use;

  // OPERANDS
  // A row is used in the cycle after its read and held for the cycles that reuse it.
  logic                                        operands_valid;
  tag_t                                        operands_tag;
  tag_t                                        select_tag;
  logic                                        select_valid;
  logic        [MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] held_row;
  logic        [MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] row;
  weight_t                                     weights        [UNITS][TERMS];
  input_t                                      operands       [UNITS][TERMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      select_valid   <= 1'b0;
      operands_valid <= 1'b0;
    end else begin
      select_valid   <= busy;
      operands_valid <= select_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (busy) select_tag <= read_tag;
  end

  assign row = select_tag.first_use ? table_mip_weights : held_row;

  always_ff @(posedge clk) begin
    if (select_valid && select_tag.first_use) held_row <= table_mip_weights;
  end

  always_ff @(posedge clk) begin
    if (select_valid) begin
      operands_tag <= select_tag;
      for (int unit = 0; unit < UNITS; unit++) begin
        for (int term = 0; term < TERMS; term++) begin
          case (select_tag.size)
            SIZE_4: begin
              weights[unit][term] <= weight_t'(row[4*int'(select_tag.output_index[3:0])+term%4]);
              operands[unit][term] <= vector_4x4[unit][term/4][term%4];
            end
            SIZE_8: begin
              weights[unit][term] <= weight_t'(
                  row[8*(int'(select_tag.output_index[2:0])+unit/8)+term]);
              operands[unit][term] <= vector_8x8[(unit%8)/2][unit%2][term];
            end
            default: begin
              weights[unit][term] <= weight_t'(row[8*(unit/2)+term]);
              operands[unit][term] <= vector_16x16[unit%2][term];
            end
          endcase
        end
      end
    end
  end

  // PRODUCTS
  logic     products_valid;
  tag_t     products_tag;
  product_t products       [UNITS][TERMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) products_valid <= 1'b0;
    else products_valid <= operands_valid;
  end

  always_ff @(posedge clk) begin
    if (operands_valid) begin
      products_tag <= operands_tag;
      for (int unit = 0; unit < UNITS; unit++)
        for (int term = 0; term < TERMS; term++)
          products[unit][term] <= weights[unit][term] * operands[unit][term];
    end
  end

  // HALF SUMS
  logic  halves_valid;
  tag_t  halves_tag;
  half_t halves       [UNITS][2];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) halves_valid <= 1'b0;
    else halves_valid <= products_valid;
  end

  always_ff @(posedge clk) begin
    if (products_valid) begin
      halves_tag <= products_tag;
      for (int unit = 0; unit < UNITS; unit++) begin
        for (int half = 0; half < 2; half++) begin
          halves[unit][half] <= half_t'(products[unit][4*half]) + half_t'(products[unit][4*half+1])
              + half_t'(products[unit][4*half+2]) + half_t'(products[unit][4*half+3]);
        end
      end
    end
  end

  // DOT PRODUCTS
  // A 4x4 lane is half a unit, every other lane a whole unit. The rounding offset joins here.
  localparam dot_t ROUNDING = dot_t'(32);

  logic dots_valid;
  // The reuse flag is not needed past the operands.
  /* verilator lint_off UNUSEDSIGNAL */
  tag_t dots_tag;
  /* verilator lint_on UNUSEDSIGNAL */
  dot_t dots       [OUTPUT_LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) dots_valid <= 1'b0;
    else dots_valid <= halves_valid;
  end

  always_ff @(posedge clk) begin
    if (halves_valid) begin
      dots_tag <= halves_tag;
      for (int lane = 0; lane < OUTPUT_LANES; lane++) begin
        if (halves_tag.size == SIZE_4) begin
          dots[lane] <= dot_t'(halves[lane/2][lane%2]) + ROUNDING;
        end else if (lane < UNITS) begin
          dots[lane] <= dot_t'(halves[lane][0]) + dot_t'(halves[lane][1]) + ROUNDING;
        end else begin
          dots[lane] <= '0;
        end
      end
    end
  end

  // REDUCED SAMPLES
  bly_sample_t anchors[OUTPUT_LANES];
  bly_sample_t top_value;

  assign top_value = (bly_sample_t'(1) << depth_bits(search_mip_depth)) - 1'b1;

  always_comb begin
    for (int lane = 0; lane < OUTPUT_LANES; lane++) begin
      case (dots_tag.size)
        SIZE_4: anchors[lane] = anchor_4x4[lane/2][lane%2];
        SIZE_8: anchors[lane] = (lane < UNITS) ? anchor_8x8[(lane%8)/2][lane%2] : '0;
        default: anchors[lane] = anchor_16x16[lane%2];
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mip_search_valid <= 1'b0;
    else mip_search_valid <= dots_valid;
  end

  always_ff @(posedge clk) begin
    if (dots_valid) begin
      mip_search_size   <= dots_tag.size;
      mip_search_output <= dots_tag.output_index;
      mip_search_matrix <= dots_tag.matrix;
      for (int lane = 0; lane < OUTPUT_LANES; lane++) begin
        logic signed [DOT_W:0] value;
        value = (DOT_W + 1)'(dots[lane] >>> 6) + (DOT_W + 1)'({1'b0, anchors[lane]});
        if (value < 0) mip_search_samples[lane] <= '0;
        else if (value > (DOT_W + 1)'({1'b0, top_value})) mip_search_samples[lane] <= top_value;
        else mip_search_samples[lane] <= bly_sample_t'(value);
      end
    end
  end

endmodule
