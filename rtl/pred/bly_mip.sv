// Matrix-weighted intra prediction of one block into a full-size sample array.
module bly_mip
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int WEIGHTS_PER_CYCLE = 64
) (
    input logic clk,
    input logic rst_n,

    input logic                       pred_mip_valid,
    input logic        [         1:0] pred_mip_size,
    input logic                       pred_mip_transpose,
    input logic        [         5:0] pred_mip_matrix,
    input bly_depth_e                 pred_mip_depth,
    input bly_sample_t [REF_SIDE-1:0] pred_mip_above,      // substituted, unsmoothed
    input bly_sample_t [REF_SIDE-1:0] pred_mip_left,

    output logic                                           mip_table_read,
    output logic [   MIP_ROW_ADDR_W-1:0]                   mip_table_row,
    input  logic [WEIGHTS_PER_CYCLE-1:0][MIP_WEIGHT_W-1:0] table_mip_weights,

    output logic                               mip_pred_done,
    output bly_sample_t [CTU_LUMA_SAMPLES-1:0] mip_pred_block  // raster order, row stride 16
);

  if (WEIGHTS_PER_CYCLE != 64) begin : g_weights_check
    $error("bly_mip is built for 64 weights per cycle");
  end

  localparam int MAX_INPUTS = 8;
  localparam int MAX_REDUCED = 8;
  localparam int OUTPUTS_PER_READ_MAX = WEIGHTS_PER_CYCLE / 4;
  localparam int INPUT_W = SAMPLE_W + 1;
  localparam int MAC_W = INPUT_W + MIP_WEIGHT_W + 3;
  localparam int SIDE = CTU_SIZE;

  typedef logic signed [INPUT_W-1:0] input_t;
  typedef logic signed [MAC_W-1:0] mac_t;

  // SIZE CLASSES
  // 4x4 has 4 inputs and a 4x4 reduced block, 8x8 8 inputs and 4x4, 16x16 8 inputs and 8x8.
  function automatic logic [3:0] input_count(input logic [1:0] log2_size_m2);
    return (log2_size_m2 == SIZE_4) ? 4'd4 : 4'd8;
  endfunction

  function automatic logic [3:0] reduced_size(input logic [1:0] log2_size_m2);
    return (log2_size_m2 == SIZE_16) ? 4'd8 : 4'd4;
  endfunction

  function automatic logic [3:0] read_count(input logic [1:0] log2_size_m2);
    case (log2_size_m2)
      SIZE_4:  return 4'd1;
      SIZE_8:  return 4'd2;
      default: return 4'd8;
    endcase
  endfunction

  // First table row of a matrix: 16 rows of one per 4x4 matrix, then two per 8x8 matrix from row
  // 16, then eight per 16x16 matrix from row 32.
  function automatic logic [MIP_ROW_ADDR_W-1:0] matrix_row(input logic [1:0] log2_size_m2,
                                                           input logic [5:0] matrix);
    case (log2_size_m2)
      SIZE_4:  return MIP_ROW_ADDR_W'(matrix);
      SIZE_8:  return MIP_ROW_ADDR_W'(7'd16 + (7'(matrix) << 1));
      default: return MIP_ROW_ADDR_W'(7'd32 + (7'(matrix) << 3));
    endcase
  endfunction

  // BOUNDARY AVERAGING
  // Groups of g = 2N / inputs samples. The input vector is top then left, or left then top when
  // the block is transposed.
  bly_sample_t reduced_top[MAX_INPUTS/2];
  bly_sample_t reduced_left[MAX_INPUTS/2];
  bly_sample_t boundary[MAX_INPUTS];

  always_comb begin
    logic [2:0] log2_group;
    logic [3:0] half;
    log2_group = (pred_mip_size == SIZE_16) ? 3'd2 : 3'd1;
    half = input_count(pred_mip_size) >> 1;
    for (int index = 0; index < MAX_INPUTS / 2; index++) begin
      logic [SAMPLE_W+2:0] top_sum;
      logic [SAMPLE_W+2:0] left_sum;
      top_sum  = (SAMPLE_W + 3)'(1) << (log2_group - 3'd1);
      left_sum = top_sum;
      for (int member = 0; member < 4; member++) begin
        if (3'(member) < (3'd1 << log2_group)) begin
          top_sum  = top_sum + (SAMPLE_W + 3)'(pred_mip_above[(index<<log2_group)+member]);
          left_sum = left_sum + (SAMPLE_W + 3)'(pred_mip_left[(index<<log2_group)+member]);
        end
      end
      reduced_top[index]  = bly_sample_t'(top_sum >> log2_group);
      reduced_left[index] = bly_sample_t'(left_sum >> log2_group);
    end
    for (int index = 0; index < MAX_INPUTS; index++) boundary[index] = '0;
    for (int index = 0; index < MAX_INPUTS / 2; index++) begin
      if (4'(index) < half) begin
        boundary[index] = pred_mip_transpose ? reduced_left[index] : reduced_top[index];
        boundary[index+int'(half)] = pred_mip_transpose ? reduced_top[index] : reduced_left[index];
      end
    end
  end

  // INPUT VECTOR
  logic                       active;
  logic        [         3:0] reads_left;
  logic        [         3:0] read_index;
  logic        [         1:0] block_size;
  logic                       block_transpose;
  logic        [         5:0] block_matrix;
  bly_depth_e                 block_depth;
  bly_sample_t [REF_SIDE-1:0] block_above;
  bly_sample_t [REF_SIDE-1:0] block_left;
  input_t                     inputs          [MAX_INPUTS];
  bly_sample_t                anchor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      reads_left <= '0;
      read_index <= '0;
    end else if (pred_mip_valid) begin
      active     <= 1'b1;
      reads_left <= read_count(pred_mip_size) - 4'd1;
      read_index <= 4'd1;
    end else if (active) begin
      active     <= (reads_left != 4'd0);
      reads_left <= reads_left - 4'd1;
      read_index <= read_index + 4'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (pred_mip_valid) begin
      bly_sample_t middle;
      middle = bly_sample_t'(1) << (depth_bits(pred_mip_depth) - 4'd1);
      block_size <= pred_mip_size;
      block_transpose <= pred_mip_transpose;
      block_matrix <= pred_mip_matrix;
      block_depth <= pred_mip_depth;
      block_above <= pred_mip_above;
      block_left <= pred_mip_left;
      anchor <= boundary[0];
      inputs[0] <= input_t'($signed({1'b0, boundary[0]})) - input_t'($signed({1'b0, middle}));
      for (int index = 1; index < MAX_INPUTS; index++) begin
        inputs[index] <= input_t'($signed({1'b0, boundary[index]})) -
            input_t'($signed({1'b0, boundary[0]}));
      end
    end
  end

  // WEIGHT READS
  // The first read leaves with the request, the rest one a cycle while active.
  assign mip_table_read = pred_mip_valid || (active && reads_left != 4'd0);
  assign mip_table_row = pred_mip_valid ? matrix_row(
      pred_mip_size, pred_mip_matrix
  ) : matrix_row(
      block_size, block_matrix
  ) + MIP_ROW_ADDR_W'(read_index);

  logic       data_valid;
  logic [3:0] data_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
      data_index <= '0;
    end else begin
      data_valid <= mip_table_read;
      data_index <= pred_mip_valid ? 4'd0 : read_index;
    end
  end

  // PRODUCTS
  // A read brings 16 outputs of 4 inputs or 8 outputs of 8 inputs.
  mac_t       products       [OUTPUTS_PER_READ_MAX][MAX_INPUTS];
  logic       products_valid;
  logic [3:0] products_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) products_valid <= 1'b0;
    else products_valid <= data_valid;
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      products_index <= data_index;
      for (int output_slot = 0; output_slot < OUTPUTS_PER_READ_MAX; output_slot++) begin
        for (int term = 0; term < MAX_INPUTS; term++) begin
          int byte_index;
          if (block_size == SIZE_4) begin
            byte_index = output_slot * 4 + term;
            products[output_slot][term] <= (term < 4) ? mac_t'($signed(
                table_mip_weights[byte_index%WEIGHTS_PER_CYCLE]
            )) * mac_t'(inputs[term]) : '0;
          end else begin
            byte_index = output_slot * 8 + term;
            products[output_slot][term] <= (output_slot < 8) ? mac_t'($signed(
                table_mip_weights[byte_index%WEIGHTS_PER_CYCLE]
            )) * mac_t'(inputs[term]) : '0;
          end
        end
      end
    end
  end

  // REDUCED BLOCK
  // Output o of read r is o + r x 16 for 4x4 and o + r x 8 otherwise, placed at (o mod R, o / R)
  // or transposed.
  bly_sample_t reduced      [MAX_REDUCED][MAX_REDUCED];  // [y][x]
  logic        reduced_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reduced_done <= 1'b0;
    else reduced_done <= products_valid && (products_index + 4'd1 == read_count(block_size));
  end

  always_ff @(posedge clk) begin
    if (products_valid) begin
      logic [SAMPLE_W+1:0] top;
      top = (SAMPLE_W + 2)'((1 << depth_bits(block_depth)) - 1);
      for (int output_slot = 0; output_slot < OUTPUTS_PER_READ_MAX; output_slot++) begin
        mac_t sum;
        logic signed [MAC_W:0] value;
        logic [5:0] position;
        logic [2:0] column;
        logic [2:0] row;
        sum = mac_t'(32);
        for (int term = 0; term < MAX_INPUTS; term++) sum = sum + products[output_slot][term];
        value = (MAC_W + 1)'($signed({1'b0, anchor})) + (MAC_W + 1)'(sum >>> 6);
        if (block_size == SIZE_4) position = 6'(products_index * 16 + output_slot);
        else position = 6'(products_index * 8 + output_slot);
        if (reduced_size(block_size) == 4'd8) begin
          column = position[2:0];
          row = position[5:3];
        end else begin
          column = {1'b0, position[1:0]};
          row = position[4:2];
        end
        // a read of eight-input weights carries eight outputs only
        if (block_size == SIZE_4 || output_slot < 8) begin
          if (block_transpose) begin
            reduced[column][row] <= (value < 0) ? '0 :
                (value > (MAC_W + 1)'(top)) ? bly_sample_t'(top) : bly_sample_t'(value);
          end else begin
            reduced[row][column] <= (value < 0) ? '0 :
                (value > (MAC_W + 1)'(top)) ? bly_sample_t'(top) : bly_sample_t'(value);
          end
        end
      end
    end
  end

  // UPSAMPLING
  // Reduced sample (x, y) sits at (2x + 1, 2y + 1). Odd rows are completed from the left column,
  // then every column from the row above.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mip_pred_done <= 1'b0;
    else mip_pred_done <= reduced_done;
  end

  always_ff @(posedge clk) begin
    if (reduced_done) begin
      bly_sample_t odd_rows[MAX_REDUCED][SIDE];
      logic [4:0] size;
      size = 5'(5'd4 << block_size);
      for (int row = 0; row < MAX_REDUCED; row++) begin
        for (int column = 0; column < SIDE; column++) begin
          bly_sample_t left_value;
          bly_sample_t right_value;
          right_value = reduced[row][column/2];
          if (column == 0) left_value = block_left[2*row+1];
          else left_value = reduced[row][(column-1)/2];
          if (column % 2 == 1) odd_rows[row][column] = reduced[row][column/2];
          else
            odd_rows[row][column] = bly_sample_t'(((SAMPLE_W + 1)'(left_value) +
                                                      (SAMPLE_W + 1)'(right_value) + 1'b1) >> 1);
        end
      end
      for (int row = 0; row < SIDE; row++) begin
        for (int column = 0; column < SIDE; column++) begin
          bly_sample_t value;
          if (block_size == SIZE_4) begin
            value = (row < 4 && column < 4) ? reduced[row%MAX_REDUCED][column%MAX_REDUCED] : '0;
          end else if (5'(row) >= size || 5'(column) >= size) begin
            value = '0;
          end else if (row % 2 == 1) begin
            value = odd_rows[row/2][column];
          end else begin
            bly_sample_t above_value;
            above_value = (row == 0) ? block_above[column] : odd_rows[(row-1)/2][column];
            value = bly_sample_t'(((SAMPLE_W + 1)'(above_value) +
                                   (SAMPLE_W + 1)'(odd_rows[row/2][column]) + 1'b1) >> 1);
          end
          mip_pred_block[row*SIDE+column] <= value;
        end
      end
    end
  end

endmodule
