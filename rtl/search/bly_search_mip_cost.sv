// Reduced-sample buffer, upsampling and Hadamard job issue of the search MIP lane.
module bly_search_mip_cost
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_search_pkg::*;
  import bly_tools_pkg::*;
#(
    localparam int MIP_LANES = 32
) (
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // Only the count and busy flag of the slot are read.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_slot_t stage_cost_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      stage_cost_mip_en,

    // originals: words 0 to 3 are the luma 8x8 regions, Cb and Cr are not written
    input logic                                       stage_cost_original_valid,
    input logic        [SEARCH_WORD_W-1:0]            stage_cost_original_word,
    input bly_sample_t [            3:0][       15:0] stage_cost_original,

    // substituted boundary of one block per cycle, the first N samples of each side
    input logic                                  stage_cost_boundary_valid,
    input logic        [BLOCK_ID_W-1:0]          stage_cost_boundary_block,
    input bly_sample_t [  CTU_SIZE-1:0]          stage_cost_boundary_top,
    input bly_sample_t [  CTU_SIZE-1:0]          stage_cost_boundary_left,

    input logic                         mip_cost_valid,
    input logic        [           1:0] mip_cost_size,
    input logic        [           5:0] mip_cost_output,
    input logic        [           3:0] mip_cost_matrix,
    input bly_sample_t [MIP_LANES-1:0]  mip_cost_samples,

    output logic                                   cost_satd_valid,
    output logic                                   cost_satd_size8,
    output bly_search_job_t                        cost_satd_job,
    output logic signed [3:0][15:0][  RESID_W-1:0] cost_satd_residual
);

  localparam int BANKS = 16;
  localparam int BANK_W = MIP_LANES * SAMPLE_W;
  localparam int JOBS = 8;
  localparam int WINDOW = 5;  // reduced samples of a quadrant plus the row and column before it
  localparam int ORIGINAL_BITS = 64 * SAMPLE_W;

  typedef bly_sample_t [WINDOW-1:0][WINDOW-1:0] window_t;  // [row][column]

  logic slot_start;

  assign slot_start = stage_cost_slot.busy && stage_cost_slot.count == '0;

  // GROUPS
  // A read group is one 16x16 or 8x8 matrix, or one 4x4 table row. Its last output starts its eight
  // jobs and hands its buffer word to them, and the next group fills the other word.
  logic group_last;
  logic write_word;

  always_comb begin
    case (mip_cost_size)
      SIZE_4:  group_last = mip_cost_output[3:0] == 4'd15;
      SIZE_8:  group_last = mip_cost_output[3:0] == 4'd14;
      default: group_last = mip_cost_output == 6'd56;
    endcase
    group_last = group_last && mip_cost_valid;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_word <= 1'b0;
    end else if (slot_start) begin
      write_word <= 1'b0;
    end else if (group_last) begin
      write_word <= !write_word;
    end
  end

  // REDUCED SAMPLE BUFFER
  // Bank b holds position b of every 4x4 reduced block. At 8x8 a bank word holds one output of the
  // eight predictions, and at 16x16 four outputs of a reduced row for both transposes, lane
  // 2 (x mod 4) + t of bank 2 y + x / 4.
  logic        [BANKS-1:0]                      bank_write;
  bly_sample_t [BANKS-1:0][MIP_LANES-1:0]       bank_write_data;
  bly_sample_t [BANKS-1:0][MIP_LANES-1:0]       bank_data;
  logic                                         job_active;
  logic                                         job_word;

  always_comb begin
    for (int bank = 0; bank < BANKS; bank++) begin
      bank_write_data[bank] = '0;
      case (mip_cost_size)
        SIZE_4: begin
          bank_write[bank] = mip_cost_output[3:0] == 4'(bank);
          bank_write_data[bank] = mip_cost_samples;
        end
        SIZE_8: begin
          bank_write[bank] = mip_cost_output[3:1] == 3'(bank / 2);
          for (int lane = 0; lane < 8; lane++) begin
            bank_write_data[bank][lane] = mip_cost_samples[8*(bank%2)+lane];
          end
        end
        default: begin
          bank_write[bank] = mip_cost_output[5:3] == 3'(bank / 2);
          for (int lane = 0; lane < 8; lane++) begin
            bank_write_data[bank][lane] = mip_cost_samples[8*(bank%2)+lane];
          end
        end
      endcase
      bank_write[bank] = bank_write[bank] && mip_cost_valid;
    end
  end

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    bly_sram_1r1w #(
        .DEPTH          (2),
        .WIDTH          (BANK_W),
        .REGISTERED_READ(1'b0)
    ) u_bank (
        .clk          (clk),
        .rst_warn     (rst_warn),
        .read_enable  (job_active),
        .read_address (job_word),
        .read_data    (bank_data[bank]),
        .write_enable (bank_write[bank]),
        .write_address(write_word),
        .write_data   (bank_write_data[bank])
    );
  end

  // BOUNDARIES
  // Blocks 16 to 20 keep their boundary for the upsampling. Rows are loaded at counts 27 to 31.
  bly_sample_t [CTU_SIZE-1:0] top16;
  bly_sample_t [CTU_SIZE-1:0] left16;
  bly_sample_t [QUADRANTS-1:0][7:0] top8;
  bly_sample_t [QUADRANTS-1:0][7:0] left8;

  always_ff @(posedge clk) begin
    if (stage_cost_boundary_valid) begin
      if (stage_cost_boundary_block == BLOCK_ID_W'(BLOCK_16X16)) begin
        top16  <= stage_cost_boundary_top;
        left16 <= stage_cost_boundary_left;
      end
      for (int block = 0; block < QUADRANTS; block++) begin
        if (stage_cost_boundary_block == BLOCK_ID_W'(BLOCK_8X8_BASE + block)) begin
          top8[block]  <= stage_cost_boundary_top[7:0];
          left8[block] <= stage_cost_boundary_left[7:0];
        end
      end
    end
  end

  // JOB ISSUE
  // Jobs take the plain transpose before the transposed one, and within each the quadrants or 8x8
  // blocks in order, so a list word is updated every four cycles.
  logic [      2:0] job_index;
  logic [      1:0] job_size;
  logic [      3:0] job_matrix;
  logic             job_transpose;
  logic [      1:0] job_part;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_active <= 1'b0;
      job_index  <= '0;
    end else if (group_last) begin
      job_active <= 1'b1;
      job_index  <= '0;
    end else if (job_active) begin
      job_active <= job_index != 3'(JOBS - 1);
      job_index  <= job_index + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (group_last) begin
      job_size   <= mip_cost_size;
      job_matrix <= mip_cost_matrix;
      job_word   <= write_word;
    end
  end

  assign job_transpose = job_index[2];
  assign job_part = job_index[1:0];

  // SELECTION
  // A transposed mode places output o = R y + x at (y, x), so the selection reads it back in
  // sample order.
  window_t select_window;
  bly_sample_t [3:0][15:0] select_block4;
  bly_sample_t [7:0] select_top;
  bly_sample_t [WINDOW-1:0] select_left;
  logic select_left_edge;
  logic select_top_edge;

  always_comb begin
    logic qx;
    logic qy;
    qx = job_part[0];
    qy = job_part[1];
    select_window = '0;
    select_block4 = '0;
    select_top = '0;
    select_left = '0;
    select_left_edge = 1'b1;
    select_top_edge = 1'b1;
    case (job_size)
      SIZE_4: begin
        for (int k = 0; k < 4; k++) begin
          for (int r = 0; r < 4; r++) begin
            for (int c = 0; c < 4; c++) begin
              int position;
              position = job_transpose ? 4 * c + r : 4 * r + c;
              select_block4[k][4*r+c] =
                  bank_data[position][2*(4*int'(job_part)+k)+int'(job_transpose)];
            end
          end
        end
      end
      SIZE_8: begin
        for (int b = 1; b < WINDOW; b++) begin
          for (int a = 1; a < WINDOW; a++) begin
            int position;
            position = job_transpose ? 4 * (a - 1) + b - 1 : 4 * (b - 1) + a - 1;
            select_window[b][a] = bank_data[position][2*int'(job_part)+int'(job_transpose)];
          end
        end
        select_top = top8[job_part];
        for (int b = 1; b < WINDOW; b++) select_left[b] = left8[job_part][2*b-1];
      end
      default: begin
        for (int b = 0; b < WINDOW; b++) begin
          for (int a = 0; a < WINDOW; a++) begin
            int x;
            int y;
            int position;
            x = 4 * int'(qx) + a - 1;
            y = 4 * int'(qy) + b - 1;
            position = job_transpose ? 8 * x + y : 8 * y + x;
            if (x >= 0 && y >= 0) begin
              select_window[b][a] =
                  bank_data[2*(position/8)+(position%8)/4][2*(position%4)+int'(job_transpose)];
            end
          end
        end
        for (int x = 0; x < 8; x++) select_top[x] = top16[8*int'(qx)+x];
        select_left[0] = qy ? left16[7] : '0;
        for (int b = 1; b < WINDOW; b++) select_left[b] = left16[8*int'(qy)+2*b-1];
        select_left_edge = !qx;
        select_top_edge = !qy;
      end
    endcase
  end

  logic a_valid;
  bly_search_job_t a_job;
  logic [1:0] a_size;
  window_t a_window;
  bly_sample_t [3:0][15:0] a_block4;
  bly_sample_t [7:0] a_top;
  bly_sample_t [WINDOW-1:0] a_left;
  logic a_left_edge;
  logic a_top_edge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) a_valid <= 1'b0;
    else a_valid <= job_active;
  end

  always_ff @(posedge clk) begin
    if (job_active) begin
      a_size <= job_size;
      a_window <= select_window;
      a_block4 <= select_block4;
      a_top <= select_top;
      a_left <= select_left;
      a_left_edge <= select_left_edge;
      a_top_edge <= select_top_edge;
      case (job_size)
        SIZE_4: begin
          a_job.level <= SEARCH_LEVEL_4;
          a_job.block <= BLOCK_ID_W'(4 * int'(job_part));
        end
        SIZE_8: begin
          a_job.level <= SEARCH_LEVEL_8;
          a_job.block <= BLOCK_ID_W'(BLOCK_8X8_BASE) + BLOCK_ID_W'(job_part);
        end
        default: begin
          a_job.level <= SEARCH_LEVEL_16;
          a_job.block <= BLOCK_ID_W'(BLOCK_16X16);
        end
      endcase
      for (int k = 0; k < 4; k++) begin
        a_job.mode[k] <= '{mip: 1'b1, transpose: job_transpose, index: {2'b00, job_matrix}};
        a_job.empty[k] <= !stage_cost_mip_en;
      end
      a_job.part <= job_part;
      a_job.predictor <= {1'b0, job_transpose};
    end
  end

  // UPSAMPLING
  // Odd rows first: a reduced sample sits at (2x + 1, 2y + 1) and the sample left of it is the
  // mean of its neighbours in the row. Even rows are then the mean of the rows above and below.
  // Row 0 of the window is the odd row above the quadrant, or the block's top boundary.
  function automatic bly_sample_t mean(input bly_sample_t first, input bly_sample_t second);
    logic [SAMPLE_W:0] sum;
    sum = (SAMPLE_W + 1)'(first) + (SAMPLE_W + 1)'(second) + (SAMPLE_W + 1)'(1);
    return bly_sample_t'(sum >> 1);
  endfunction

  bly_sample_t [WINDOW-1:0][8:0] odd_rows;  // [row][x + 1], x from -1 to 7
  bly_sample_t [7:0][7:0] upsampled;  // [y][x]
  bly_sample_t [3:0][15:0] prediction;

  always_comb begin
    for (int b = 0; b < WINDOW; b++) begin
      odd_rows[b][0] = a_left_edge ? a_left[b] : a_window[b][0];
      for (int a = 1; a < WINDOW; a++) begin
        odd_rows[b][2*a] = a_window[b][a];
        odd_rows[b][2*a-1] = mean(odd_rows[b][2*a-2], a_window[b][a]);
      end
    end
    if (a_top_edge) begin
      for (int x = 0; x < 8; x++) odd_rows[0][x+1] = a_top[x];
    end
    for (int y = 0; y < 4; y++) begin
      for (int x = 0; x < 8; x++) begin
        upsampled[2*y+1][x] = odd_rows[y+1][x+1];
        upsampled[2*y][x] = mean(odd_rows[y][x+1], odd_rows[y+1][x+1]);
      end
    end
    for (int k = 0; k < 4; k++) begin
      for (int r = 0; r < 4; r++) begin
        for (int c = 0; c < 4; c++) begin
          prediction[k][4*r+c] = a_size == SIZE_4 ? a_block4[k][4*r+c] :
              upsampled[4*(k/2)+r][4*(k%2)+c];
        end
      end
    end
  end

  logic b_valid;
  bly_search_job_t b_job;
  bly_sample_t [3:0][15:0] b_prediction;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) b_valid <= 1'b0;
    else b_valid <= a_valid;
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      b_job <= a_job;
      b_prediction <= prediction;
    end
  end

  // ORIGINAL STORE
  // A 16x16 job reads quadrant part, an 8x8 job block 16 + part and a 4x4 job quadrant part, so
  // the word is always the part.
  bly_sample_t [3:0][15:0] b_original;

  bly_sram_1r1w #(
      .DEPTH(QUADRANTS),
      .WIDTH(ORIGINAL_BITS)
  ) u_original (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (a_valid),
      .read_address (a_job.part),
      .read_data    (b_original),
      .write_enable (stage_cost_original_valid && !stage_cost_original_word[2]),
      .write_address(stage_cost_original_word[1:0]),
      .write_data   (stage_cost_original)
  );

  // RESIDUAL
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cost_satd_valid <= 1'b0;
    else cost_satd_valid <= b_valid;
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      cost_satd_job   <= b_job;
      cost_satd_size8 <= b_job.level != SEARCH_LEVEL_4;
      for (int k = 0; k < 4; k++) begin
        for (int index = 0; index < 16; index++) begin
          cost_satd_residual[k][index] <= $signed({1'b0, b_original[k][index]}) -
              $signed({1'b0, b_prediction[k][index]});
        end
      end
    end
  end

endmodule
