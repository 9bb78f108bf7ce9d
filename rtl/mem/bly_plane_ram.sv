// Sample planes in 16 banks, so that a row, a column, a 4x4 block or an 8x8 beat is one access.
module bly_plane_ram
  import bly_pkg::*;
#(
    parameter  int WIDTH   = SAMPLE_W,
    parameter  int PLANES  = 4,
    parameter  int ROWS    = PLANE_ROWS,
    localparam int PLANE_W = (PLANES > 1) ? $clog2(PLANES) : 1,
    localparam int DEPTH   = PLANES * ROWS,
    localparam int ADDR_W  = $clog2(DEPTH)
) (
    input  logic                                   clk,
    input  logic                                   rst_warn,
    input  logic                                   write_enable,
    input  logic            [     PLANE_W-1:0]     write_plane,
    input  bly_plane_addr_t                        write_addr,
    input  logic            [ PLANE_LANES-1:0]     write_mask,
    input  logic            [ PLANE_LANES-1:0][WIDTH-1:0] write_data,
    input  logic                                   read_enable,
    input  logic            [     PLANE_W-1:0]     read_plane,
    input  bly_plane_addr_t                        read_addr,
    output logic            [ PLANE_LANES-1:0][WIDTH-1:0] read_data  // PLANE_READ_LATENCY after the read
);

  localparam int BANK_W = $clog2(PLANE_LANES);

  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ADDR_W-1:0] word_t;

  // Bank offset of a row: a permutation of 0 to 15 within every 16 rows.
  function automatic bank_t row_offset(input logic [PLANE_ROW_W-1:0] y);
    return bank_t'({y[0], 3'b000}) + bank_t'({y[1], 2'b00}) + bank_t'(y[PLANE_ROW_W-1:2]);
  endfunction

  function automatic logic [PLANE_ROW_W-1:0] lane_row(input bly_plane_shape_e shape,
                                                      input logic [PLANE_ROW_W-1:0] y, input int lane);
    case (shape)
      PLANE_ROW:    return y;
      PLANE_COLUMN: return y + PLANE_ROW_W'(lane);
      PLANE_BLOCK4: return y + PLANE_ROW_W'(lane / 4);
      default:      return y + PLANE_ROW_W'(lane / 8);
    endcase
  endfunction

  function automatic bank_t lane_column(input bly_plane_shape_e shape, input bank_t x, input int lane);
    case (shape)
      PLANE_ROW:    return x + bank_t'(lane);
      PLANE_COLUMN: return x;
      PLANE_BLOCK4: return x + bank_t'(lane % 4);
      default:      return x + bank_t'(lane % 8);
    endcase
  endfunction

  // LANE POSITIONS
  logic  [PLANE_LANES-1:0][    BANK_W-1:0] write_lane_bank;
  word_t [PLANE_LANES-1:0]                 write_lane_word;
  logic  [PLANE_LANES-1:0][    BANK_W-1:0] read_lane_bank;
  word_t [PLANE_LANES-1:0]                 read_lane_word;

  always_comb begin
    for (int lane = 0; lane < PLANE_LANES; lane++) begin
      logic [PLANE_ROW_W-1:0] write_row;
      logic [PLANE_ROW_W-1:0] read_row;
      write_row             = lane_row(write_addr.shape, write_addr.y, lane);
      read_row              = lane_row(read_addr.shape, read_addr.y, lane);
      write_lane_bank[lane] = lane_column(write_addr.shape, write_addr.x, lane) + row_offset(write_row);
      read_lane_bank[lane]  = lane_column(read_addr.shape, read_addr.x, lane) + row_offset(read_row);
      write_lane_word[lane] = word_t'(write_plane) * word_t'(ROWS) + word_t'(write_row);
      read_lane_word[lane]  = word_t'(read_plane) * word_t'(ROWS) + word_t'(read_row);
    end
  end

  // BANKS
  // Every legal shape puts its lanes in distinct banks, so each bank takes the one lane aimed at it.
  // The bank words of a read are registered in the cycle of the request. The banks are flop arrays
  // read directly in the next cycle, and the lanes are put in order in that same cycle, so the
  // requester's address logic never meets the bank select and every reader gets its beat from flops.
  logic  [PLANE_LANES-1:0][WIDTH-1:0] bank_read_data;
  word_t [PLANE_LANES-1:0]            bank_read_word;
  word_t [PLANE_LANES-1:0]            bank_read_word_q;
  logic                               read_enable_q;

  for (genvar bank = 0; bank < PLANE_LANES; bank++) begin : g_bank
    logic             bank_write;
    word_t            bank_write_word;
    logic [WIDTH-1:0] bank_write_data;

    always_comb begin
      bank_write           = 1'b0;
      bank_write_word      = '0;
      bank_write_data      = '0;
      bank_read_word[bank] = '0;
      for (int lane = 0; lane < PLANE_LANES; lane++) begin
        if (write_lane_bank[lane] == BANK_W'(bank)) begin
          bank_write      = bank_write | write_mask[lane];
          bank_write_word = bank_write_word | write_lane_word[lane];
          bank_write_data = bank_write_data | write_data[lane];
        end
        if (read_lane_bank[lane] == BANK_W'(bank)) begin
          bank_read_word[bank] = bank_read_word[bank] | read_lane_word[lane];
        end
      end
    end

    bly_sram_1r1w #(
        .DEPTH          (DEPTH),
        .WIDTH          (WIDTH),
        .REGISTERED_READ(1'b0)
    ) u_bank (
        .clk          (clk),
        .rst_warn     (rst_warn),
        .read_enable  (read_enable_q),
        .read_address (bank_read_word_q[bank]),
        .read_data    (bank_read_data[bank]),
        .write_enable (write_enable && bank_write),
        .write_address(bank_write_word),
        .write_data   (bank_write_data)
    );
  end

  // READ ADDRESS REGISTER
  logic [PLANE_LANES-1:0][BANK_W-1:0] read_lane_bank_q;

  always_ff @(posedge clk) begin
    read_enable_q <= read_enable;
    if (read_enable) begin
      bank_read_word_q <= bank_read_word;
      read_lane_bank_q <= read_lane_bank;
    end
  end

  // LANE ORDER
  // The capture follows the rule of the RAM enables, so the reset warning drops the read of the
  // cycle before it, whose beat would arrive in reset.
  always_ff @(posedge clk) begin
    if (read_enable_q && !rst_warn) begin
      for (int lane = 0; lane < PLANE_LANES; lane++) begin
        read_data[lane] <= bank_read_data[read_lane_bank_q[lane]];
      end
    end
  end

endmodule
