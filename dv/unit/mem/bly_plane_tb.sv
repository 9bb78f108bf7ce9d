// Plane RAM and CTU buffer copy against reference arrays, with every legal shape.
module bly_plane_tb;
  import bly_pkg::*;

  localparam int PLANES = CTU_BUF_ENTRIES;
  localparam int RANDOM_CYCLES = 20000;
  localparam int COPY_CYCLES = 6000;

  typedef bly_sample_t [PLANE_LANES-1:0] lanes_t;
  typedef logic [PLANE_LANES-1:0] mask_t;

  typedef struct {
    int     due;
    lanes_t expected;
    mask_t  care;
    string  what;
  } pending_t;

  typedef struct {
    int                due;
    bly_sample_t [1:0] expected;
    string             what;
  } pending_left_t;

  logic clk = 1'b0;

  always #1 clk = ~clk;

  // PLANE RAM
  logic                  rst_warn;
  logic                  write_enable;
  logic            [1:0] write_plane;
  bly_plane_addr_t       write_addr;
  mask_t                 write_mask;
  lanes_t                write_data;
  logic                  read_enable;
  logic            [1:0] read_plane;
  bly_plane_addr_t       read_addr;
  lanes_t                read_data;

  bly_plane_ram #(
      .WIDTH (SAMPLE_W),
      .PLANES(PLANES),
      .ROWS  (PLANE_ROWS)
  ) u_plane (
      .clk         (clk),
      .rst_warn    (rst_warn),
      .write_enable(write_enable),
      .write_plane (write_plane),
      .write_addr  (write_addr),
      .write_mask  (write_mask),
      .write_data  (write_data),
      .read_enable (read_enable),
      .read_plane  (read_plane),
      .read_addr   (read_addr),
      .read_data   (read_data)
  );

  // CTU BUFFER COPY
  logic                              copy_rst_warn;
  logic                              row_valid;
  bly_ctu_row_t                      row;
  logic                              copy_read;
  logic            [            1:0] copy_read_entry;
  bly_plane_addr_t                   copy_read_addr;
  lanes_t                            copy_samples;
  logic                              left_read;
  logic            [            1:0] left_entry;
  logic            [PLANE_ROW_W-1:0] left_row;
  bly_sample_t     [            1:0] copy_left;

  bly_ctu_copy u_copy (
      .clk                  (clk),
      .rst_warn             (copy_rst_warn),
      .fetch_stage_row_valid(row_valid),
      .fetch_stage_row      (row),
      .stage_copy_read      (copy_read),
      .stage_copy_read_entry(copy_read_entry),
      .stage_copy_read_addr (copy_read_addr),
      .copy_stage_samples   (copy_samples),
      .stage_copy_left_read (left_read),
      .stage_copy_left_entry(left_entry),
      .stage_copy_left_row  (left_row),
      .copy_stage_left      (copy_left)
  );

  // REFERENCE
  bly_sample_t   plane_model        [PLANES] [PLANE_ROWS][PLANE_LANES];
  bly_sample_t   copy_model         [PLANES] [PLANE_ROWS][PLANE_LANES];
  bly_sample_t   left_model         [PLANES] [PLANE_ROWS][          2];
  pending_t      plane_pending      [     $];
  pending_t      copy_pending       [     $];
  pending_left_t left_pending       [     $];
  int            cycle = 0;
  int            errors = 0;
  int            reads_checked = 0;
  int            shapes_checked = 0;
  int            writes_blocked = 0;
  int            reads_dropped = 0;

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

  function automatic mask_t in_plane(input bly_plane_addr_t addr);
    mask_t mask;
    for (int lane = 0; lane < PLANE_LANES; lane++) begin
      int x;
      int y;
      lane_position(addr, lane, x, y);
      mask[lane] = (y < PLANE_ROWS);
    end
    return mask;
  endfunction

  function automatic bly_plane_addr_t address(input bly_plane_shape_e shape, input int x,
                                              input int y);
    bly_plane_addr_t addr;
    addr.shape = shape;
    addr.x     = 4'(x);
    addr.y     = PLANE_ROW_W'(y);
    return addr;
  endfunction

  // A random legal shape. Columns that run past the plane are kept only where the caller masks
  // the lanes beyond it.
  function automatic bly_plane_addr_t random_address(input logic allow_partial_column);
    case ($urandom_range(
        3
    ))
      0: return address(PLANE_ROW, $urandom_range(15), $urandom_range(PLANE_ROWS - 1));
      1: begin
        if (allow_partial_column)
          return address(PLANE_COLUMN, $urandom_range(15), 4 * $urandom_range(PLANE_ROWS / 4 - 1));
        return address(PLANE_COLUMN, $urandom_range(15), 4 * $urandom_range(2));
      end
      2:
      return address(PLANE_BLOCK4, 4 * $urandom_range(3), 4 * $urandom_range(PLANE_ROWS / 4 - 1));
      default:
      return address(PLANE_BEAT8, 8 * $urandom_range(1), 2 * $urandom_range(PLANE_ROWS / 2 - 1));
    endcase
  endfunction

  function automatic lanes_t random_lanes();
    lanes_t lanes;
    for (int lane = 0; lane < PLANE_LANES; lane++) lanes[lane] = SAMPLE_W'($urandom);
    return lanes;
  endfunction

  // CHECKS
  function automatic void check_lanes(input pending_t entry, input lanes_t actual);
    for (int lane = 0; lane < PLANE_LANES; lane++) begin
      if (entry.care[lane] && actual[lane] !== entry.expected[lane]) begin
        if (errors < 10) begin
          $display("BLY_TB ERROR cycle %0d %s lane %0d is %03h, expected %03h", cycle, entry.what,
                   lane, actual[lane], entry.expected[lane]);
        end
        errors++;
      end
    end
    reads_checked++;
  endfunction

  // The banks are read in the cycle after the request, so the warning also drops the read of the
  // cycle before it, whose data would arrive in reset.
  task automatic drop_read_before_warning(ref pending_t pending[$]);
    if (pending.size() != 0 && pending[$].due == cycle + 1) begin
      void'(pending.pop_back());
      reads_dropped++;
    end
  endtask

  always @(negedge clk) begin
    while (plane_pending.size() != 0 && plane_pending[0].due == cycle) begin
      check_lanes(plane_pending.pop_front(), read_data);
    end
    while (copy_pending.size() != 0 && copy_pending[0].due == cycle) begin
      check_lanes(copy_pending.pop_front(), copy_samples);
    end
    while (left_pending.size() != 0 && left_pending[0].due == cycle) begin
      pending_left_t entry;
      entry = left_pending.pop_front();
      if (copy_left !== entry.expected) begin
        if (errors < 10) begin
          $display("BLY_TB ERROR cycle %0d %s is %06h, expected %06h", cycle, entry.what,
                   copy_left, entry.expected);
        end
        errors++;
      end
      reads_checked++;
    end
  end

  always @(posedge clk) cycle <= cycle + 1;

  // PLANE RAM ACCESSES
  // Each call drives one cycle. The banks are read in the cycle after the request, so a read sees
  // the write of its own cycle and misses the write of the next.
  task automatic plane_cycle(input logic do_write, input int wplane, input bly_plane_addr_t waddr,
                             input mask_t wmask, input lanes_t wdata, input logic do_read,
                             input int rplane, input bly_plane_addr_t raddr, input mask_t rcare,
                             input logic warn);
    pending_t entry;
    @(negedge clk);
    rst_warn     = warn;
    write_enable = do_write;
    write_plane  = 2'(wplane);
    write_addr   = waddr;
    write_mask   = wmask;
    write_data   = wdata;
    read_enable  = do_read;
    read_plane   = 2'(rplane);
    read_addr    = raddr;
    if (warn) drop_read_before_warning(plane_pending);
    if (do_write) begin
      for (int lane = 0; lane < PLANE_LANES; lane++) begin
        int x;
        int y;
        lane_position(waddr, lane, x, y);
        if (wmask[lane]) begin
          if (warn) writes_blocked++;
          else plane_model[wplane][y][x] = wdata[lane];
        end
      end
    end
    if (do_read && !warn) begin
      entry.due = cycle + PLANE_READ_LATENCY;
      entry.care = rcare;
      entry.what =
          $sformatf("plane %0d shape %0d x %0d y %0d", rplane, raddr.shape, raddr.x, raddr.y);
      for (int lane = 0; lane < PLANE_LANES; lane++) begin
        int x;
        int y;
        lane_position(raddr, lane, x, y);
        entry.expected[lane] = rcare[lane] ? plane_model[rplane][y][x] : '0;
      end
      plane_pending.push_back(entry);
    end
  endtask

  task automatic plane_idle();
    plane_cycle(1'b0, 0, '0, '0, '0, 1'b0, 0, '0, '0, 1'b0);
  endtask

  task automatic plane_write(input int wplane, input bly_plane_addr_t waddr, input mask_t wmask,
                             input lanes_t wdata);
    plane_cycle(1'b1, wplane, waddr, wmask, wdata, 1'b0, 0, '0, '0, 1'b0);
  endtask

  task automatic plane_read(input int rplane, input bly_plane_addr_t raddr, input mask_t rcare);
    plane_cycle(1'b0, 0, '0, '0, '0, 1'b1, rplane, raddr, rcare, 1'b0);
  endtask

  task automatic plane_drain();
    repeat (PLANE_READ_LATENCY + 1) plane_idle();
  endtask

  // PLANE RAM TESTS
  task automatic test_fill();
    for (int plane = 0; plane < PLANES; plane++) begin
      for (int y = 0; y < PLANE_ROWS; y++) begin
        plane_write(plane, address(PLANE_ROW, 0, y), '1, random_lanes());
      end
    end
  endtask

  // Every legal position of every shape is written and read in each plane, so the bound checker
  // sees each of them.
  task automatic test_every_shape();
    bly_plane_addr_t addr;
    for (int plane = 0; plane < PLANES; plane++) begin
      for (int y = 0; y < PLANE_ROWS; y++) begin
        for (int x = 0; x < PLANE_LANES; x++) begin
          addr = address(PLANE_ROW, x, y);
          plane_write(plane, addr, mask_t'($urandom), random_lanes());
          plane_read(plane, addr, '1);
          shapes_checked++;
        end
      end
      for (int y = 0; y < PLANE_ROWS; y += 4) begin
        for (int x = 0; x < PLANE_LANES; x++) begin
          addr = address(PLANE_COLUMN, x, y);
          plane_write(plane, addr, mask_t'($urandom) & in_plane(addr), random_lanes());
          // Lanes past the last plane would read beyond the banks.
          if (in_plane(addr) == '1 || plane < PLANES - 1) plane_read(plane, addr, in_plane(addr));
          shapes_checked++;
        end
      end
      for (int y = 0; y < PLANE_ROWS; y += 4) begin
        for (int x = 0; x < PLANE_LANES; x += 4) begin
          addr = address(PLANE_BLOCK4, x, y);
          plane_write(plane, addr, mask_t'($urandom), random_lanes());
          plane_read(plane, addr, '1);
          shapes_checked++;
        end
      end
      for (int y = 0; y < PLANE_ROWS; y += 2) begin
        for (int x = 0; x < PLANE_LANES; x += 8) begin
          addr = address(PLANE_BEAT8, x, y);
          plane_write(plane, addr, mask_t'($urandom), random_lanes());
          plane_read(plane, addr, '1);
          shapes_checked++;
        end
      end
    end
    plane_drain();
  endtask

  // Every legal shape is written and read in one cycle, then written again while it is read once
  // more, so the first read must return the first write and the second read the second.
  task automatic test_read_write_order();
    bly_plane_addr_t shapes[$];
    for (int y = 0; y < PLANE_ROWS; y++) shapes.push_back(address(PLANE_ROW, $urandom_range(15), y));
    for (int y = 0; y < PLANE_ROWS; y += 4) begin
      for (int x = 0; x < PLANE_LANES; x++) shapes.push_back(address(PLANE_COLUMN, x, y));
    end
    for (int y = 0; y < PLANE_ROWS; y += 4) begin
      for (int x = 0; x < PLANE_LANES; x += 4) shapes.push_back(address(PLANE_BLOCK4, x, y));
    end
    for (int y = 0; y < PLANE_ROWS; y += 2) begin
      for (int x = 0; x < PLANE_LANES; x += 8) shapes.push_back(address(PLANE_BEAT8, x, y));
    end
    foreach (shapes[index]) begin
      int plane;
      plane = $urandom_range(PLANES - 2);
      plane_cycle(1'b1, plane, shapes[index], in_plane(shapes[index]), random_lanes(), 1'b1, plane,
                  shapes[index], in_plane(shapes[index]), 1'b0);
      plane_cycle(1'b1, plane, shapes[index], in_plane(shapes[index]), random_lanes(), 1'b1, plane,
                  shapes[index], in_plane(shapes[index]), 1'b0);
      shapes_checked++;
    end
    plane_drain();
  endtask

  // Random writes and reads in the same and in successive cycles, often to different planes.
  task automatic test_random_traffic();
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      logic            do_write;
      logic            do_read;
      int              wplane;
      int              rplane;
      bly_plane_addr_t waddr;
      bly_plane_addr_t raddr;
      mask_t           wmask;
      do_write = ($urandom_range(3) != 0);
      do_read = ($urandom_range(3) != 0);
      wplane = $urandom_range(PLANES - 1);
      rplane = ($urandom_range(1) != 0) ? (wplane + 1 + $urandom_range(PLANES - 2)) % PLANES :
          wplane;
      waddr = random_address(1'b1);
      raddr = random_address(1'b0);
      wmask = (($urandom_range(1) != 0) ? '1 : mask_t'($urandom)) & in_plane(waddr);
      plane_cycle(do_write, wplane, waddr, wmask, random_lanes(), do_read, rplane, raddr, '1, 1'b0);
    end
    plane_drain();
  endtask

  // Writes presented with the reset warning must leave the arrays as they were.
  task automatic test_reset_warning();
    for (int step = 0; step < 200; step++) begin
      bly_plane_addr_t waddr;
      waddr = random_address(1'b0);
      plane_cycle(1'b1, $urandom_range(PLANES - 1), waddr, '1, random_lanes(), 1'b1, $urandom_range(
                  PLANES - 1), random_address(1'b0), '1, 1'b1);
    end
    for (int plane = 0; plane < PLANES; plane++) begin
      for (int y = 0; y < PLANE_ROWS; y++) plane_read(plane, address(PLANE_ROW, 0, y), '1);
    end
    plane_drain();
  endtask

  // Shapes off their grid are flagged by the checker while no access is made.
  task automatic test_illegal_shapes();
    bly_plane_addr_t illegal[5];
    illegal[0] = address(PLANE_BLOCK4, 2, 4);
    illegal[1] = address(PLANE_BLOCK4, 4, 6);
    illegal[2] = address(PLANE_BEAT8, 4, 2);
    illegal[3] = address(PLANE_BEAT8, 8, 3);
    illegal[4] = address(PLANE_COLUMN, 3, 2);
    foreach (illegal[index]) begin
      @(negedge clk);
      read_enable  = 1'b0;
      write_enable = 1'b0;
      read_addr    = illegal[index];
      write_addr   = illegal[index];
      @(posedge clk);
      if (u_plane.u_checker.read_shape_legal || u_plane.u_checker.write_shape_legal) begin
        $display("BLY_TB ERROR shape %0d x %0d y %0d not flagged", illegal[index].shape,
                 illegal[index].x, illegal[index].y);
        errors++;
      end
    end
    @(negedge clk);
    read_addr = address(PLANE_BEAT8, 8, 22);
    @(posedge clk);
    if (!u_plane.u_checker.read_shape_legal || !u_plane.u_checker.read_banks_distinct) begin
      $display("BLY_TB ERROR legal 8x8 beat flagged");
      errors++;
    end
  endtask

  // CTU BUFFER COPY
  // Fetch writes whole rows with their left samples while the stage reads other entries.
  task automatic copy_cycle(input logic do_write, input int wentry, input int wrow,
                            input logic do_read, input int rentry, input bly_plane_addr_t raddr,
                            input logic do_left, input int lentry, input int lrow,
                            input logic warn);
    pending_t            entry;
    pending_left_t       left;
    lanes_t              samples;
    bly_sample_t   [1:0] left_samples;
    samples      = random_lanes();
    left_samples = {SAMPLE_W'($urandom), SAMPLE_W'($urandom)};
    @(negedge clk);
    copy_rst_warn   = warn;
    row_valid       = do_write;
    row.entry       = 2'(wentry);
    row.row         = PLANE_ROW_W'(wrow);
    row.samples     = samples;
    row.left        = left_samples;
    copy_read       = do_read;
    copy_read_entry = 2'(rentry);
    copy_read_addr  = raddr;
    left_read       = do_left;
    left_entry      = 2'(lentry);
    left_row        = PLANE_ROW_W'(lrow);
    if (warn) drop_read_before_warning(copy_pending);
    if (do_read && !warn) begin
      entry.due = cycle + PLANE_READ_LATENCY;
      entry.care = '1;
      entry.what =
          $sformatf("copy entry %0d shape %0d x %0d y %0d", rentry, raddr.shape, raddr.x, raddr.y);
      for (int lane = 0; lane < PLANE_LANES; lane++) begin
        int x;
        int y;
        lane_position(raddr, lane, x, y);
        entry.expected[lane] = (do_write && wentry == rentry && wrow == y) ? samples[x] :
            copy_model[rentry][y][x];
      end
      copy_pending.push_back(entry);
    end
    if (do_left && !warn && !(do_write && wentry == lentry && wrow == lrow)) begin
      left.due      = cycle + 1;
      left.expected = {left_model[lentry][lrow][1], left_model[lentry][lrow][0]};
      left.what     = $sformatf("left entry %0d row %0d", lentry, lrow);
      left_pending.push_back(left);
    end
    if (do_write && !warn) begin
      for (int x = 0; x < PLANE_LANES; x++) copy_model[wentry][wrow][x] = samples[x];
      left_model[wentry][wrow][0] = left_samples[0];
      left_model[wentry][wrow][1] = left_samples[1];
    end
  endtask

  task automatic test_copy();
    for (int entry = 0; entry < PLANES; entry++) begin
      for (int y = 0; y < PLANE_ROWS; y++) begin
        copy_cycle(1'b1, entry, y, 1'b0, 0, '0, 1'b0, 0, 0, 1'b0);
      end
    end
    // fetch fills one entry row by row while the stage reads the others
    for (int step = 0; step < COPY_CYCLES; step++) begin
      int fill;
      int other;
      fill  = (step / PLANE_ROWS) % PLANES;
      other = (fill + 1 + $urandom_range(PLANES - 2)) % PLANES;
      copy_cycle(1'b1, fill, step % PLANE_ROWS, $urandom_range(3) != 0, other, random_address(1'b0),
                 $urandom_range(1) != 0, other, $urandom_range(PLANE_ROWS - 1), 1'b0);
    end
    // reset warning blocks the row writes
    for (int step = 0; step < 48; step++) begin
      copy_cycle(1'b1, $urandom_range(PLANES - 1), $urandom_range(PLANE_ROWS - 1), 1'b0, 0, '0,
                 1'b0, 0, 0, 1'b1);
    end
    for (int entry = 0; entry < PLANES; entry++) begin
      for (int y = 0; y < PLANE_ROWS; y++) begin
        copy_cycle(1'b0, 0, 0, 1'b1, entry, address(PLANE_ROW, 0, y), 1'b1, entry, y, 1'b0);
      end
    end
    repeat (PLANE_READ_LATENCY + 1) copy_cycle(1'b0, 0, 0, 1'b0, 0, '0, 1'b0, 0, 0, 1'b0);
  endtask

  // SEQUENCE
  initial begin
    rst_warn      = 1'b0;
    write_enable  = 1'b0;
    read_enable   = 1'b0;
    copy_rst_warn = 1'b0;
    row_valid     = 1'b0;
    copy_read     = 1'b0;
    left_read     = 1'b0;
    test_fill();
    test_every_shape();
    test_read_write_order();
    test_random_traffic();
    test_reset_warning();
    test_illegal_shapes();
    test_copy();
    if (plane_pending.size() != 0 || copy_pending.size() != 0 || left_pending.size() != 0) begin
      $display("BLY_TB ERROR reads left unchecked");
      errors++;
    end
    $display({"BLY_TB INFO %0d reads checked, %0d shapes, %0d writes blocked and %0d reads ",
              "dropped by the reset warning"}, reads_checked, shapes_checked, writes_blocked,
             reads_dropped);
    if (errors == 0) $display("BLY_TB PASS plane");
    else $display("BLY_TB FAIL %0d errors", errors);
    $finish;
  end

endmodule
