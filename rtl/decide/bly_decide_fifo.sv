// RAM-backed FIFO with a two-entry head, so a beat can leave in every cycle.
module bly_decide_fifo #(
    parameter  int WIDTH   = 8,
    parameter  int DEPTH   = 32,
    localparam int FILL_W  = $clog2(DEPTH) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    input logic             stage_fifo_valid,
    input logic [WIDTH-1:0] stage_fifo_data,

    output logic             fifo_stage_valid,
    output logic [WIDTH-1:0] fifo_stage_data,
    input  logic             stage_fifo_ready,

    output logic [FILL_W-1:0] fifo_fill  // entries in the RAM, in flight and at the head
);

  localparam int POINTER_W = $clog2(DEPTH);
  localparam int HEAD_ENTRIES = 2;

  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic [FILL_W-1:0] ram_count;
  logic read_in_flight;
  logic [1:0] head_count;
  logic [HEAD_ENTRIES-1:0][WIDTH-1:0] head_data;
  logic [WIDTH-1:0] ram_read_data;

  logic push;
  logic pop;
  logic bypass;
  logic ram_write;
  logic ram_read;
  logic [1:0] head_tail;

  assign pop = fifo_stage_valid && stage_fifo_ready;
  assign push = stage_fifo_valid;
  assign head_tail = head_count - 2'(pop);

  // A beat skips the RAM only when nothing older is in it or on its way out of it.
  assign bypass = push && ram_count == '0 && !read_in_flight && head_tail < 2'(HEAD_ENTRIES);
  assign ram_write = push && !bypass;
  assign ram_read = ram_count != '0 && head_tail + 2'(read_in_flight) < 2'(HEAD_ENTRIES);

  assign fifo_stage_valid = head_count != '0;
  assign fifo_stage_data = head_data[0];
  assign fifo_fill = ram_count + FILL_W'(read_in_flight) + FILL_W'(head_count);

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer  <= '0;
      read_pointer   <= '0;
      ram_count      <= '0;
      read_in_flight <= 1'b0;
      head_count     <= '0;
    end else begin
      if (ram_write) write_pointer <= write_pointer + 1'b1;
      if (ram_read) read_pointer <= read_pointer + 1'b1;
      ram_count      <= ram_count + FILL_W'(ram_write) - FILL_W'(ram_read);
      read_in_flight <= ram_read;
      head_count     <= head_tail + 2'(bypass) + 2'(read_in_flight);
    end
  end

  // HEAD
  // A RAM word and a bypassed beat never arrive in the same cycle.
  always_ff @(posedge clk) begin
    for (int entry = 0; entry < HEAD_ENTRIES; entry++) begin
      if ((bypass || read_in_flight) && head_tail == 2'(entry)) begin
        head_data[entry] <= read_in_flight ? ram_read_data : stage_fifo_data;
      end else if (pop && entry < HEAD_ENTRIES - 1) begin
        head_data[entry] <= head_data[entry+1];
      end
    end
  end

  // STORAGE
  bly_sram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_storage (
      .clk          (clk),
      .rst_warn     (rst_warn),
      .read_enable  (ram_read),
      .read_address (read_pointer),
      .read_data    (ram_read_data),
      .write_enable (ram_write),
      .write_address(write_pointer),
      .write_data   (stage_fifo_data)
  );

endmodule
