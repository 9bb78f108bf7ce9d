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
  logic [       1:0] write_size;  // size of the TU being written, from its first beat
  logic              start;

  assign write_beat = pass_transpose_beat.first ? '0 : write_count;
  assign start = pass_transpose_valid && pass_transpose_beat.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
      write_half  <= 1'b0;
      write_size  <= '0;
    end else if (pass_transpose_valid) begin
      write_count <= pass_transpose_beat.last ? '0 : write_beat + 1'b1;
      if (pass_transpose_beat.last) write_half <= !write_half;
      if (pass_transpose_beat.first) write_size <= pass_transpose_beat.tu.log2_size_m2;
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
  bly_xform_tu_t              read_tu;
  logic          [BANK_W-1:0] read_beats_m1;

  assign read_beat = start ? '0 : drain_count;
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

  // LANE MAPS
  // The maps are constant tables by size and beat, so no lane computes an index at run time.
  typedef struct packed {
    bank_t [LANES-1:0] lane;  // input lane that each bank writes
    word_t [LANES-1:0] word;
  } write_map_t;

  typedef struct packed {
    bank_t [LANES-1:0] bank;  // bank that each output lane reads
    word_t [LANES-1:0] word;  // word that each bank reads
  } read_map_t;

  typedef write_map_t [2:0][LANES-1:0] write_table_t;
  typedef read_map_t [2:0][LANES-1:0] read_table_t;

  typedef struct packed {
    logic [LANES-1:0]  bypass;  // output lanes taken from the input in the first drain cycle
    bank_t [LANES-1:0] source;
  } bypass_map_t;

  typedef bypass_map_t [2:0] bypass_table_t;

  function automatic write_table_t build_write_maps();
    write_table_t maps;
    maps = '0;
    for (int size_code = 0; size_code < 3; size_code++) begin
      for (int beat = 0; beat < int'(xform_beats(2'(size_code))); beat++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int row;
          bank_t bank;
          row = beat_row(2'(size_code), beat, lane);
          bank = position_bank(2'(size_code), row, beat_column(2'(size_code), lane));
          maps[size_code][beat].lane[bank] = bank_t'(lane);
          maps[size_code][beat].word[bank] = position_word(2'(size_code), row);
        end
      end
    end
    return maps;
  endfunction

  // Lane l of transposed beat j is element (l mod N, j x (16 / N) + l / N).
  function automatic read_table_t build_read_maps();
    read_table_t maps;
    maps = '0;
    for (int size_code = 0; size_code < 3; size_code++) begin
      for (int beat = 0; beat < int'(xform_beats(2'(size_code))); beat++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int row;
          bank_t bank;
          row = beat_column(2'(size_code), lane);
          bank = position_bank(2'(size_code), row, beat_row(2'(size_code), beat, lane));
          maps[size_code][beat].bank[lane] = bank;
          maps[size_code][beat].word[bank] = position_word(2'(size_code), row);
        end
      end
    end
    return maps;
  endfunction

  function automatic bypass_table_t build_bypass();
    bypass_table_t table_out;
    table_out = '0;
    for (int size_code = 0; size_code < 3; size_code++) begin
      int size;
      int last_row;
      size = 4 << size_code;
      last_row = size - LANES / size;
      for (int lane = 0; lane < LANES; lane++) begin
        int row;
        int column;
        row = beat_column(2'(size_code), lane);
        column = beat_row(2'(size_code), 0, lane);
        if (row >= last_row) begin
          table_out[size_code].bypass[lane] = 1'b1;
          table_out[size_code].source[lane] = bank_t'((row - last_row) * size + column);
        end
      end
    end
    return table_out;
  endfunction

  localparam write_table_t WRITE_MAPS = build_write_maps();
  localparam read_table_t READ_MAPS = build_read_maps();
  localparam bypass_table_t BYPASS = build_bypass();

  write_map_t  write_map;
  read_map_t   read_map;
  bypass_map_t bypass_map;

  // The banks are addressed from registers only, so no input port reaches a read address. A TU
  // never completes while another drains, so outside a drain the banks are set up for the first
  // beat of the TU being written. A 4x4 TU has no earlier beat to register its size, but its first
  // transposed beat comes wholly from the input.
  logic [BANK_W-1:0] bank_beat;
  logic              bank_half;
  logic [       1:0] bank_size;

  assign bank_beat = draining ? drain_count : '0;
  assign bank_half = draining ? drain_half : write_half;
  assign bank_size = draining ? drain_tu.log2_size_m2 : write_size;

  assign write_map  = WRITE_MAPS[pass_transpose_beat.tu.log2_size_m2][write_beat];
  assign read_map   = READ_MAPS[bank_size][bank_beat];
  assign bypass_map = BYPASS[read_tu.log2_size_m2];

  // BANKS
  logic [LANES-1:0][COEF_W-1:0] bank_read_data;

  for (genvar bank = 0; bank < LANES; bank++) begin : g_bank
    // The store holds data only and is never read across a reset, so the warning stays low.
    bly_sram_1r1w #(
        .DEPTH          (DEPTH),
        .WIDTH          (COEF_W),
        .REGISTERED_READ(1'b0)
    ) u_bank (
        .clk          (clk),
        .rst_warn     (1'b0),
        .read_enable  (1'b1),
        .read_address ({bank_half, read_map.word[bank]}),
        .read_data    (bank_read_data[bank]),
        .write_enable (pass_transpose_valid),
        .write_address({write_half, write_map.word[bank]}),
        .write_data   (pass_transpose_data[write_map.lane[bank]])
    );
  end

  // LANE ORDER
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      if (start && bypass_map.bypass[lane]) begin
        transpose_pass_data[lane] = pass_transpose_data[bypass_map.source[lane]];
      end else begin
        transpose_pass_data[lane] = bank_read_data[read_map.bank[lane]];
      end
    end
  end

  assign transpose_pass_valid      = start || draining;
  assign transpose_pass_beat.first = (read_beat == '0);
  assign transpose_pass_beat.last  = (read_beat == read_beats_m1);
  assign transpose_pass_beat.tu    = read_tu;

endmodule
