// Assertions of the plane RAM: legal shapes and one lane per bank.
module bly_plane_ram_checker
  import bly_pkg::*;
#(
    parameter  int ROWS   = PLANE_ROWS,
    localparam int BANK_W = $clog2(PLANE_LANES)
) (
    input logic                                          clk,
    input logic                                          write_enable,
    input bly_plane_addr_t                               write_addr,
    input logic            [PLANE_LANES-1:0]             write_mask,
    input logic                                          read_enable,
    input bly_plane_addr_t                               read_addr,
    input logic            [PLANE_LANES-1:0][BANK_W-1:0] write_lane_bank,
    input logic            [PLANE_LANES-1:0][BANK_W-1:0] read_lane_bank
);

  // Bank of sample (x, y) as the architecture gives it, computed here without the RTL's functions.
  function automatic int bank_of(input int x, input int y);
    return (x + 8 * (y % 2) + 4 * ((y / 2) % 2) + y / 4) % PLANE_LANES;
  endfunction

  function automatic void lane_position(input bly_plane_addr_t addr, input int lane, output int x,
                                        output int y);
    case (addr.shape)
      PLANE_ROW: begin
        x = (int'(addr.x) + lane) % PLANE_LANES;
        y = int'(addr.y);
      end
      PLANE_COLUMN: begin
        x = int'(addr.x);
        y = int'(addr.y) + lane;
      end
      PLANE_BLOCK4: begin
        x = int'(addr.x) + lane % 4;
        y = int'(addr.y) + lane / 4;
      end
      default: begin
        x = int'(addr.x) + lane % 8;
        y = int'(addr.y) + lane / 8;
      end
    endcase
  endfunction

  // A column starts on a multiple of four rows, a 4x4 block on the 4x4 grid and an 8x8 beat on
  // an even row of an 8-column half. Rows of a column may run past the plane, but only masked.
  function automatic logic shape_legal(input bly_plane_addr_t addr);
    if (int'(addr.y) >= ROWS) return 1'b0;
    case (addr.shape)
      PLANE_ROW:    return 1'b1;
      PLANE_COLUMN: return addr.y[1:0] == 2'd0;
      PLANE_BLOCK4: return addr.x[1:0] == 2'd0 && addr.y[1:0] == 2'd0 && int'(addr.y) + 4 <= ROWS;
      default:      return addr.x[2:0] == 3'd0 && addr.y[0] == 1'b0 && int'(addr.y) + 2 <= ROWS;
    endcase
  endfunction

  // Distinct banks are checked on the lanes as the RTL places them, lanes past the plane included,
  // because a bank takes the address of every lane aimed at it.
  function automatic logic banks_distinct(input logic [PLANE_LANES-1:0] mask,
                                          input logic [PLANE_LANES-1:0][BANK_W-1:0] lane_bank);
    logic [PLANE_LANES-1:0] used;
    used = '0;
    for (int lane = 0; lane < PLANE_LANES; lane++) begin
      if (mask[lane]) begin
        if (used[lane_bank[lane]]) return 1'b0;
        used[lane_bank[lane]] = 1'b1;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic [PLANE_LANES-1:0] in_plane(input bly_plane_addr_t addr);
    logic [PLANE_LANES-1:0] mask;
    for (int lane = 0; lane < PLANE_LANES; lane++) begin
      int x;
      int y;
      lane_position(addr, lane, x, y);
      mask[lane] = (y < ROWS) && (x < PLANE_LANES);
    end
    return mask;
  endfunction

  function automatic logic map_matches(input bly_plane_addr_t addr,
                                       input logic [PLANE_LANES-1:0] mask,
                                       input logic [PLANE_LANES-1:0][BANK_W-1:0] lane_bank);
    for (int lane = 0; lane < PLANE_LANES; lane++) begin
      int x;
      int y;
      lane_position(addr, lane, x, y);
      if (mask[lane] && int'(lane_bank[lane]) != bank_of(x, y)) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic logic lanes_in_plane(input bly_plane_addr_t addr,
                                          input logic [PLANE_LANES-1:0] mask);
    for (int lane = 0; lane < PLANE_LANES; lane++) begin
      int x;
      int y;
      lane_position(addr, lane, x, y);
      if (mask[lane] && (y >= ROWS || x >= PLANE_LANES)) return 1'b0;
    end
    return 1'b1;
  endfunction

  logic write_shape_legal;
  logic read_shape_legal;
  logic write_banks_distinct;
  logic read_banks_distinct;
  logic write_in_plane;

  assign write_shape_legal    = shape_legal(write_addr);
  assign read_shape_legal     = shape_legal(read_addr);
  assign write_banks_distinct = banks_distinct(write_mask, write_lane_bank);
  assign read_banks_distinct  = banks_distinct('1, read_lane_bank);
  assign write_in_plane       = lanes_in_plane(write_addr, write_mask);

  // SHAPES
  a_write_shape_legal :
  assert property (@(posedge clk) write_enable |-> write_shape_legal);

  a_read_shape_legal :
  assert property (@(posedge clk) read_enable |-> read_shape_legal);

  // A write past the last row would land in the next plane.
  a_write_in_plane :
  assert property (@(posedge clk) write_enable |-> write_in_plane);

  // BANKS
  a_write_bank_map :
  assert property (@(posedge clk) write_enable |-> map_matches(
      write_addr, write_mask, write_lane_bank
  ));

  a_read_bank_map :
  assert property (@(posedge clk) read_enable |-> map_matches(
      read_addr, in_plane(read_addr), read_lane_bank
  ));

  a_write_banks_distinct :
  assert property (@(posedge clk) write_enable && write_shape_legal |-> write_banks_distinct);

  a_read_banks_distinct :
  assert property (@(posedge clk) read_enable && read_shape_legal |-> read_banks_distinct);

endmodule

bind bly_plane_ram bly_plane_ram_checker #(
    .ROWS(ROWS)
) u_checker (
    .clk            (clk),
    .write_enable   (write_enable),
    .write_addr     (write_addr),
    .write_mask     (write_mask),
    .read_enable    (read_enable),
    .read_addr      (read_addr),
    .write_lane_bank(write_lane_bank),
    .read_lane_bank (read_lane_bank)
);
