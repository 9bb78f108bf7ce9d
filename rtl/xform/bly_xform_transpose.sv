// Transpose store between the two passes of a transform, one TU per half.
module bly_xform_transpose
  import bly_pkg::*;
  import bly_xform_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                    pass_transpose_valid,
    input bly_xform_beat_t                         pass_transpose_beat,
    input logic signed     [LANES-1:0][COEF_W-1:0] pass_transpose_data,

    output logic                                    transpose_pass_valid,
    output bly_xform_beat_t                         transpose_pass_beat,
    output logic signed     [LANES-1:0][COEF_W-1:0] transpose_pass_data
);

  localparam int BANK_W = $clog2(LANES);
  localparam int DEPTH = 2 * LANES;

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [BANK_W-1:0] word_t;

  // BANK MAP
  // An 8x8 beat holds two rows or two columns, so its rows alternate between the two bank halves
  // and rotate within them. Every beat of either orientation then uses each bank exactly once.
  function automatic bank_t position_bank(input logic [1:0] log2_size_m2, input int row,
                                          input int column);
    case (log2_size_m2)
      SIZE_16: return bank_t'((row + column) % 16);
      SIZE_8:  return bank_t'(8 * (row % 2) + (row + column) % 8);
      default: return bank_t'(4 * row + column);
    endcase
  endfunction

  function automatic word_t position_word(input logic [1:0] log2_size_m2, input int row);
    case (log2_size_m2)
      SIZE_16: return word_t'(row);
      SIZE_8:  return word_t'(row / 2);
      default: return '0;
    endcase
  endfunction

  // Lane l of row beat b holds row b x (16 / N) + l / N, column l mod N.
  function automatic int beat_row(input logic [1:0] log2_size_m2, input int beat, input int lane);
    int size;
    size = 4 << log2_size_m2;
    return beat * (LANES / size) + lane / size;
  endfunction

  function automatic int beat_column(input logic [1:0] log2_size_m2, input int lane);
    return lane % (4 << log2_size_m2);
  endfunction

  // WRITE FRAMING
  logic [BANK_W-1:0] write_count;
  logic [BANK_W-1:0] write_beat;
  logic              write_half;
  logic              start;

  assign write_beat = pass_transpose_beat.first ? '0 : write_count;
  assign start = pass_transpose_valid && pass_transpose_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
      write_half  <= 1'b0;
    end else if (pass_transpose_valid) begin
      write_count <= pass_transpose_beat.last ? '0 : write_beat + 1'b1;
      if (pass_transpose_beat.last) write_half <= !write_half;
    end
  end

  // DRAIN
  // A TU drains from the cycle of its last beat, one transposed beat per cycle. The last beat is
  // not in the store yet, so its lanes come straight from the input in that cycle.
  logic                       draining;
  logic          [BANK_W-1:0] drain_count;
  logic                       drain_half;
  bly_xform_tu_t              drain_tu;
  logic          [BANK_W-1:0] read_beat;
  logic                       read_half;
  bly_xform_tu_t              read_tu;
  logic          [BANK_W-1:0] read_beats_m1;

  assign read_beat = start ? '0 : drain_count;
  assign read_half = start ? write_half : drain_half;
  assign read_tu = start ? pass_transpose_beat.tu : drain_tu;
  assign read_beats_m1 = BANK_W'(xform_beats(read_tu.log2_size_m2) - 5'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      draining    <= 1'b0;
      drain_count <= '0;
    end else if (start || draining) begin
      draining    <= (read_beat != read_beats_m1);
      drain_count <= read_beat + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      drain_half <= write_half;
      drain_tu   <= pass_transpose_beat.tu;
    end
  end

  // LANE POSITIONS
  bank_t [LANES-1:0] write_lane_bank;
  word_t [LANES-1:0] write_lane_word;
  bank_t [LANES-1:0] read_lane_bank;
  word_t [LANES-1:0] read_lane_word;
  logic  [LANES-1:0] bypass_lane;
  bank_t [LANES-1:0] bypass_source;

  always_comb begin
    logic [1:0] write_size;
    logic [1:0] read_size;
    write_size = pass_transpose_beat.tu.log2_size_m2;
    read_size  = read_tu.log2_size_m2;
    for (int lane = 0; lane < LANES; lane++) begin
      int row;
      int column;
      int size;
      int last_row;
      row = beat_row(write_size, int'(write_beat), lane);
      column = beat_column(write_size, lane);
      write_lane_bank[lane] = position_bank(write_size, row, column);
      write_lane_word[lane] = position_word(write_size, row);

      // Lane l of transposed beat j is element (l mod N, j x (16 / N) + l / N).
      size = 4 << read_size;
      row = beat_column(read_size, lane);
      column = beat_row(read_size, int'(read_beat), lane);
      read_lane_bank[lane] = position_bank(read_size, row, column);
      read_lane_word[lane] = position_word(read_size, row);
      last_row = size - LANES / size;
      bypass_lane[lane] = start && (row >= last_row);
      bypass_source[lane] = bank_t'((row - last_row) * size + column);
    end
  end

  // BANKS
  logic [LANES-1:0][COEF_W-1:0] bank_read_data;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    logic               bank_write;
    word_t              bank_write_word;
    word_t              bank_read_word;
    logic  [COEF_W-1:0] bank_write_data;

    always_comb begin
      bank_write      = 1'b0;
      bank_write_word = '0;
      bank_read_word  = '0;
      bank_write_data = '0;
      for (int lane = 0; lane < LANES; lane++) begin
        if (write_lane_bank[lane] == bank_t'(bank)) begin
          bank_write      = 1'b1;
          bank_write_word = bank_write_word | write_lane_word[lane];
          bank_write_data = bank_write_data | pass_transpose_data[lane];
        end
        if (read_lane_bank[lane] == bank_t'(bank)) begin
          bank_read_word = bank_read_word | read_lane_word[lane];
        end
      end
    end

    // The store holds data only and is never read across a reset, so the warning stays low.
    bly_sram_1r1w #(
        .DEPTH          (DEPTH),
        .WIDTH          (COEF_W),
        .REGISTERED_READ(1'b0)
    ) u_bank (
        .clk          (clk),
        .rst_warn     (1'b0),
        .read_enable  (1'b1),
        .read_address ({read_half, bank_read_word}),
        .read_data    (bank_read_data[bank]),
        .write_enable (pass_transpose_valid && bank_write),
        .write_address({write_half, bank_write_word}),
        .write_data   (bank_write_data)
    );
  end

  // LANE ORDER
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (bypass_lane[lane]) transpose_pass_data[lane] = pass_transpose_data[bypass_source[lane]];
      else transpose_pass_data[lane] = bank_read_data[read_lane_bank[lane]];
    end
  end

  assign transpose_pass_valid      = start || draining;
  assign transpose_pass_beat.first = (read_beat == '0);
  assign transpose_pass_beat.last  = (read_beat == read_beats_m1);
  assign transpose_pass_beat.tu    = read_tu;

endmodule
