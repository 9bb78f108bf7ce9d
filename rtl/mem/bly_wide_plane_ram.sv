// Sample planes split by row modulo 4 over four plane maps, so 64 lanes are one access.
module bly_wide_plane_ram
  import bly_pkg::*;
#(
    parameter int WIDTH = SAMPLE_W,
    parameter int PLANES = 2,
    parameter int ROWS = PLANE_ROWS,  // rows of one plane, a multiple of 4
    localparam int PLANE_W = (PLANES > 1) ? $clog2(PLANES) : 1,
    localparam int MAPS = 4,
    localparam int WIDE_LANES = MAPS * PLANE_LANES
) (
    input logic clk,
    input logic rst_warn,
    input logic write_enable,
    input logic [PLANE_W-1:0] write_plane,
    input bly_plane_addr_t write_addr,  // row, 4x4 block or 8x8 beat
    input logic [PLANE_LANES-1:0][WIDTH-1:0] write_data,
    input logic read_enable,
    input logic [PLANE_W-1:0] read_plane,
    input bly_plane_addr_t read_addr,
    output logic [WIDE_LANES-1:0][WIDTH-1:0] read_data  // PLANE_READ_LATENCY later
);

  localparam int MAP_ROWS = ROWS / MAPS;

  typedef logic [PLANE_LANES-1:0][WIDTH-1:0] map_lanes_t;

  // WRITE SPLIT
  // Every write shape becomes a masked row write in each map it touches.
  logic            [MAPS-1:0]                  map_write;
  bly_plane_addr_t [MAPS-1:0]                  map_write_addr;
  logic            [MAPS-1:0][PLANE_LANES-1:0] map_write_mask;
  map_lanes_t      [MAPS-1:0]                  map_write_data;

  always_comb begin
    for (int map = 0; map < MAPS; map++) begin
      map_write[map]      = 1'b0;
      map_write_addr[map] = '{shape: PLANE_ROW, y: write_addr.y >> 2, x: write_addr.x};
      map_write_mask[map] = '0;
      map_write_data[map] = '0;
      case (write_addr.shape)
        PLANE_ROW: begin
          map_write[map]      = write_addr.y[1:0] == 2'(map);
          map_write_mask[map] = '1;
          map_write_data[map] = write_data;
        end
        PLANE_BEAT8: begin
          map_write[map] = write_addr.y[1:0] == 2'(map) || write_addr.y[1:0] + 2'd1 == 2'(map);
          map_write_mask[map] = PLANE_LANES'(8'hff);
          for (int lane = 0; lane < 8; lane++) begin
            map_write_data[map][lane] = write_addr.y[1:0] == 2'(map) ?
                write_data[lane] : write_data[8+lane];
          end
        end
        PLANE_BLOCK4: begin
          map_write[map]      = 1'b1;
          map_write_mask[map] = PLANE_LANES'(4'hf);
          for (int lane = 0; lane < 4; lane++) begin
            map_write_data[map][lane] = write_data[4*map+lane];
          end
        end
        default: ;
      endcase
    end
  end

  // READ SPLIT
  // A strip reads one row of every map, four columns read a 4x4 block of every map and an 8x8
  // block reads one 8x8 beat of every map.
  bly_plane_addr_t map_read_addr;

  always_comb begin
    map_read_addr = '{shape: read_addr.shape, y: read_addr.y >> 2, x: read_addr.x};
    case (read_addr.shape)
      PLANE_ROW, PLANE_BLOCK4: map_read_addr.shape = PLANE_ROW;
      PLANE_COLUMN:            map_read_addr.shape = PLANE_BLOCK4;
      default:                 map_read_addr.shape = PLANE_BEAT8;
    endcase
  end

  // MAPS
  map_lanes_t [MAPS-1:0] map_read_data;

  for (genvar map = 0; map < MAPS; map++) begin : g_map
    bly_plane_ram #(
        .WIDTH (WIDTH),
        .PLANES(PLANES),
        .ROWS  (MAP_ROWS)
    ) u_map (
        .clk         (clk),
        .rst_warn    (rst_warn),
        .write_enable(write_enable && map_write[map]),
        .write_plane (write_plane),
        .write_addr  (map_write_addr[map]),
        .write_mask  (map_write_mask[map]),
        .write_data  (map_write_data[map]),
        .read_enable (read_enable),
        .read_plane  (read_plane),
        .read_addr   (map_read_addr),
        .read_data   (map_read_data[map])
    );
  end

  // LANE ORDER
  logic             read_enable_q1;
  bly_plane_shape_e read_shape_q1;
  bly_plane_shape_e read_shape_q2;

  always_ff @(posedge clk) begin
    read_enable_q1 <= read_enable;
    if (read_enable) read_shape_q1 <= read_addr.shape;
    if (read_enable_q1) read_shape_q2 <= read_shape_q1;
  end

  always_comb begin
    read_data = '0;
    for (int row = 0; row < MAPS; row++) begin
      for (int lane = 0; lane < PLANE_LANES; lane++) begin
        case (read_shape_q2)
          PLANE_ROW: read_data[PLANE_LANES*row+lane] = map_read_data[row][lane];
          PLANE_BLOCK4: read_data[PLANE_LANES*(lane/4)+4*row+lane%4] = map_read_data[row][lane];
          PLANE_COLUMN: read_data[PLANE_LANES*(lane%4)+4*(lane/4)+row] = map_read_data[row][lane];
          default:
          read_data[PLANE_LANES*(2*(lane/8)+(lane%8)/4)+4*row+lane%4] = map_read_data[row][lane];
        endcase
      end
    end
  end

endmodule
