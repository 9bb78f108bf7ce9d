// Coefficient columns of five MTS pairs in, 4x4 groups out from the last of the scan down to 0.
module bly_mts_group_store
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_tools_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // column beats of all five pairs, lanes as the column pass gives them
    input logic                                                    pass_store_valid,
    input logic                                                    pass_store_first,
    input logic                                                    pass_store_last,
    input logic        [              1:0]                         pass_store_size,
    input bly_mts_tu_t                                             pass_store_tu,
    input logic signed [    MTS_PAIRS-1:0][LANES-1:0][COEF_W-1:0] pass_store_coef,

    output logic                  store_stage_valid,
    output logic                  store_stage_first,
    output logic                  store_stage_last,
    output logic            [3:0] store_stage_group,
    output bly_mts_tu_t           store_stage_tu,
    output bly_pair_group_t       store_stage_coef
);

  localparam int BANKS = GROUP_SAMPLES;
  localparam int BANK_W = $clog2(BANKS);
  localparam int WORD_W = 4;
  localparam int DEPTH = 2 * (1 << WORD_W);  // one TU per half

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [WORD_W-1:0] word_t;
  typedef logic [MTS_PAIRS-1:0][COEF_W-1:0] bank_word_t;  // one position of every pair

  // BANK MAP
  // Coefficient (x, y) is horizontal frequency x and vertical frequency y. Every column beat and
  // every 4x4 group of a size falls in 16 different banks.
  function automatic bank_t position_bank(input int size_code, input int x, input int y);
    case (size_code)
      2: return bank_t'((y + 4 * x) % 16);
      1: return bank_t'(8 * (x % 2) + (y + 4 * ((x / 2) % 2)) % 8);
      default: return bank_t'(4 * x + y);
    endcase
  endfunction

  function automatic word_t position_word(input int size_code, input int x);
    case (size_code)
      2: return word_t'(x);
      1: return word_t'(x / 2);
      default: return '0;
    endcase
  endfunction

  // Lane l of column beat j holds row l mod N of column j x (16 / N) + l / N.
  function automatic int beat_x(input int size_code, input int beat, input int lane);
    int size;
    size = 4 << size_code;
    return beat * (LANES / size) + lane / size;
  endfunction

  function automatic int beat_y(input int size_code, input int lane);
    return lane % (4 << size_code);
  endfunction

  // Cell i of the up-right diagonal scan of a side x side grid, x in bits 7:4 and y in bits 3:0.
  function automatic logic [7:0] scan_cell(input int side, input int index);
    int count;
    count = 0;
    for (int total = 0; total < 2 * side - 1; total++) begin
      for (int x = 0; x < side; x++) begin
        if (total - x >= 0 && total - x < side) begin
          if (count == index) return {4'(x), 4'(total - x)};
          count++;
        end
      end
    end
    return '0;
  endfunction

  // LANE MAPS
  typedef struct packed {
    bank_t [BANKS-1:0] lane;  // column lane that each bank writes
    word_t [BANKS-1:0] word;
  } write_map_t;

  typedef struct packed {
    bank_t [GROUP_SAMPLES-1:0] bank;  // bank of each scan position
    word_t [BANKS-1:0]         word;  // word that each bank reads
  } read_map_t;

  typedef write_map_t [2:0][LANES-1:0] write_table_t;
  typedef read_map_t [2:0][LANES-1:0] read_table_t;

  function automatic write_table_t build_write_maps();
    write_table_t maps;
    maps = '0;
    for (int size_code = 0; size_code < 3; size_code++) begin
      for (int beat = 0; beat < int'(xform_beats(2'(size_code))); beat++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          int x;
          bank_t bank;
          x = beat_x(size_code, beat, lane);
          bank = position_bank(size_code, x, beat_y(size_code, lane));
          maps[size_code][beat].lane[bank] = bank_t'(lane);
          maps[size_code][beat].word[bank] = position_word(size_code, x);
        end
      end
    end
    return maps;
  endfunction

  // Read r of a TU takes group G - 1 - r of the scan, G being the TU's groups.
  function automatic read_table_t build_read_maps();
    read_table_t maps;
    maps = '0;
    for (int size_code = 0; size_code < 3; size_code++) begin
      int groups;
      groups = int'(xform_beats(2'(size_code)));
      for (int read = 0; read < groups; read++) begin
        logic [7:0] group_cell;
        group_cell = scan_cell(1 << size_code, groups - 1 - read);
        for (int position = 0; position < GROUP_SAMPLES; position++) begin
          logic [7:0] inner_cell;
          int x;
          int y;
          bank_t bank;
          inner_cell = scan_cell(4, position);
          x = 4 * int'(group_cell[7:4]) + int'(inner_cell[7:4]);
          y = 4 * int'(group_cell[3:0]) + int'(inner_cell[3:0]);
          bank = position_bank(size_code, x, y);
          maps[size_code][read].bank[position] = bank;
          maps[size_code][read].word[bank] = position_word(size_code, x);
        end
      end
    end
    return maps;
  endfunction

  localparam write_table_t WRITE_MAPS = build_write_maps();
  localparam read_table_t READ_MAPS = build_read_maps();

  // WRITE FRAMING
  logic [BANK_W-1:0] write_count;
  logic [BANK_W-1:0] write_beat;
  logic              write_half;
  logic              complete;

  assign write_beat = pass_store_first ? '0 : write_count;
  assign complete   = pass_store_valid && pass_store_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_count <= '0;
      write_half  <= 1'b0;
    end else if (pass_store_valid) begin
      write_count <= pass_store_last ? '0 : write_beat + 1'b1;
      if (pass_store_last) write_half <= !write_half;
    end
  end

  // READOUT
  // A TU is read from the cycle after its last column, one group per cycle. The input spacing
  // lets the next TU complete no earlier than the last read of this one, and the TU after that
  // writes this half only once the reads are over.
  logic              reading;
  logic [BANK_W-1:0] read_count;
  logic [BANK_W-1:0] read_last;
  logic              read_half;
  logic [       1:0] read_size;
  bly_mts_tu_t       read_tu;

  assign read_last = BANK_W'(xform_beats(read_size) - 5'd1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reading    <= 1'b0;
      read_count <= '0;
    end else if (complete) begin
      reading    <= 1'b1;
      read_count <= '0;
    end else if (reading) begin
      reading    <= (read_count != read_last);
      read_count <= read_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      read_half <= write_half;
      read_size <= pass_store_size;
      read_tu   <= pass_store_tu;
    end
  end

  // BANKS
  write_map_t                 write_map;
  read_map_t                  read_map;
  bank_word_t [BANKS-1:0]     bank_read_data;

  assign write_map = WRITE_MAPS[pass_store_size][write_beat];
  assign read_map  = READ_MAPS[read_size][read_count];

  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    bank_word_t write_data;

    always_comb begin
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        write_data[pair] = pass_store_coef[pair][write_map.lane[bank]];
      end
    end

    // The store holds data only and is never read across a reset, so the warning stays low.
    bly_sram_1r1w #(
        .DEPTH          (DEPTH),
        .WIDTH          ($bits(bank_word_t)),
        .REGISTERED_READ(1'b0)
    ) u_bank (
        .clk          (clk),
        .rst_warn     (1'b0),
        .read_enable  (1'b1),
        .read_address ({read_half, read_map.word[bank]}),
        .read_data    (bank_read_data[bank]),
        .write_enable (pass_store_valid),
        .write_address({write_half, write_map.word[bank]}),
        .write_data   (write_data)
    );
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) store_stage_valid <= 1'b0;
    else store_stage_valid <= reading;
  end

  always_ff @(posedge clk) begin
    if (reading) begin
      store_stage_first <= (read_count == '0);
      store_stage_last  <= (read_count == read_last);
      store_stage_group <= 4'(read_last - read_count);
      store_stage_tu    <= read_tu;
      for (int pair = 0; pair < MTS_PAIRS; pair++) begin
        for (int position = 0; position < GROUP_SAMPLES; position++) begin
          store_stage_coef[pair][position] <= bank_read_data[read_map.bank[position]][pair];
        end
      end
    end
  end

endmodule
