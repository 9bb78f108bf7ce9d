// Every write and read shape of the four-map plane RAM against a plain array.
module tb_bly_wide_plane_ram;
  import bly_pkg::*;

  localparam int PLANES = 2;
  localparam int ROWS = PLANE_ROWS;
  localparam int WIDE_LANES = 4 * PLANE_LANES;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  logic                                            write_enable;
  logic                                            write_plane;
  bly_plane_addr_t                                 write_addr;
  logic            [PLANE_LANES-1:0][SAMPLE_W-1:0] write_data;
  logic                                            read_enable;
  logic                                            read_plane;
  bly_plane_addr_t                                 read_addr;
  logic            [ WIDE_LANES-1:0][SAMPLE_W-1:0] read_data;

  bly_wide_plane_ram #(
      .WIDTH (SAMPLE_W),
      .PLANES(PLANES),
      .ROWS  (ROWS)
  ) dut (
      .clk         (clk),
      .rst_warn    (1'b0),
      .write_enable(write_enable),
      .write_plane (write_plane),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .read_enable (read_enable),
      .read_plane  (read_plane),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  logic [SAMPLE_W-1:0] expected_plane[PLANES][ROWS][CTU_SIZE];
  int errors = 0;
  int reads = 0;

  // Position of lane l of a 16-lane write.
  function automatic void write_position(input bly_plane_addr_t addr, input int lane, output int x,
                                         output int y);
    case (addr.shape)
      PLANE_ROW: begin
        x = (int'(addr.x) + lane) % CTU_SIZE;
        y = int'(addr.y);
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

  // Position of lane l of a 64-lane read.
  function automatic void read_position(input bly_plane_addr_t addr, input int lane, output int x,
                                        output int y);
    int group;
    int offset;
    group  = lane / 16;
    offset = lane % 16;
    case (addr.shape)
      PLANE_ROW: begin
        x = (int'(addr.x) + offset) % CTU_SIZE;
        y = int'(addr.y) + group;
      end
      PLANE_BLOCK4: begin
        x = (int'(addr.x) + 4 * group + offset % 4) % CTU_SIZE;
        y = int'(addr.y) + offset / 4;
      end
      PLANE_COLUMN: begin
        x = int'(addr.x) + group;
        y = int'(addr.y) + offset;
      end
      default: begin
        x = int'(addr.x) + 4 * (group % 2) + offset % 4;
        y = int'(addr.y) + 4 * (group / 2) + offset / 4;
      end
    endcase
  endfunction

  function automatic bly_plane_addr_t random_write_addr();
    bly_plane_addr_t addr;
    case ($urandom % 3)
      0: addr = '{shape: PLANE_ROW, y: PLANE_ROW_W'($urandom % ROWS), x: 4'($urandom)};
      1:
      addr = '{
          shape: PLANE_BLOCK4,
          y: PLANE_ROW_W'(4 * ($urandom % (ROWS / 4))),
          x: 4'(4 * ($urandom % 4))
      };
      default:
      addr = '{
          shape: PLANE_BEAT8,
          y: PLANE_ROW_W'(2 * ($urandom % (ROWS / 2))),
          x: 4'(8 * ($urandom % 2))
      };
    endcase
    return addr;
  endfunction

  function automatic bly_plane_addr_t random_read_addr();
    bly_plane_addr_t addr;
    case ($urandom % 4)
      0:
      addr = '{shape: PLANE_ROW, y: PLANE_ROW_W'(4 * ($urandom % (ROWS / 4))), x: 4'($urandom)};
      1:
      addr = '{
          shape: PLANE_BLOCK4,
          y: PLANE_ROW_W'(4 * ($urandom % (ROWS / 4))),
          x: 4'(4 * ($urandom % 4))
      };
      2: addr = '{shape: PLANE_COLUMN, y: '0, x: 4'(4 * ($urandom % 4))};
      default:
      addr = '{
          shape: PLANE_BEAT8,
          y: PLANE_ROW_W'(8 * ($urandom % (ROWS / 8))),
          x: 4'(8 * ($urandom % 2))
      };
    endcase
    return addr;
  endfunction

  task automatic write_beat(input bit plane, input bly_plane_addr_t addr);
    @(negedge clk);
    write_enable = 1'b1;
    write_plane  = plane;
    write_addr   = addr;
    for (int lane = 0; lane < PLANE_LANES; lane++) begin
      int x;
      int y;
      write_data[lane] = SAMPLE_W'($urandom);
      write_position(addr, lane, x, y);
      expected_plane[plane][y][x] = write_data[lane];
    end
    @(negedge clk);
    write_enable = 1'b0;
  endtask

  // Reads go out back to back and are checked as they land two cycles later.
  bly_plane_addr_t read_queue [$];
  bit              plane_queue[$];

  always @(posedge clk) begin
    if (read_enable) begin
      read_queue.push_back(read_addr);
      plane_queue.push_back(read_plane);
    end
  end

  task automatic check_read(input bly_plane_addr_t addr, input bit plane);
    for (int lane = 0; lane < WIDE_LANES; lane++) begin
      int x;
      int y;
      read_position(addr, lane, x, y);
      if (read_data[lane] !== expected_plane[plane][y][x]) begin
        errors++;
        if (errors < 10) begin
          $display("shape %0d y %0d x %0d lane %0d: %h, expected %h at (%0d, %0d)", addr.shape,
                   addr.y, addr.x, lane, read_data[lane], expected_plane[plane][y][x], x, y);
        end
      end
    end
    reads++;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    write_plane = 1'b0;
    read_plane = 1'b0;

    // Fill both planes by rows, then overwrite with random shapes.
    for (int plane = 0; plane < PLANES; plane++) begin
      for (int y = 0; y < ROWS; y++) begin
        write_beat(plane[0], '{shape: PLANE_ROW, y: PLANE_ROW_W'(y), x: 4'd0});
      end
    end
    for (int i = 0; i < 400; i++) write_beat(1'($urandom), random_write_addr());

    for (int i = 0; i < 600; i++) begin
      @(negedge clk);
      read_enable = 1'b1;
      read_plane  = 1'($urandom);
      read_addr   = random_read_addr();
      if (read_queue.size() == 2) check_read(read_queue.pop_front(), plane_queue.pop_front());
    end
    @(negedge clk);
    read_enable = 1'b0;
    while (read_queue.size() > 0) begin
      check_read(read_queue.pop_front(), plane_queue.pop_front());
      @(negedge clk);
    end

    $display("%0d reads, %0d errors", reads, errors);
    if (errors == 0) $display("PASS");
    else $display("FAIL");
    $finish;
  end

endmodule
