// Small flop FIFO that absorbs the inverse transform's hold time between TUs.
module bly_decide_fifo #(
    parameter int WIDTH = 8,
    parameter int DEPTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic             stage_fifo_valid,
    input logic [WIDTH-1:0] stage_fifo_data,

    output logic             fifo_stage_valid,
    output logic [WIDTH-1:0] fifo_stage_data,
    input  logic             stage_fifo_ready,

    output logic [$clog2(DEPTH):0] fifo_fill
);

  localparam int POINTER_W = $clog2(DEPTH);

  logic [DEPTH-1:0][WIDTH-1:0] storage;
  logic [POINTER_W-1:0] write_pointer;
  logic [POINTER_W-1:0] read_pointer;
  logic push;
  logic pop;

  assign push = stage_fifo_valid;
  assign pop = fifo_stage_valid && stage_fifo_ready;
  assign fifo_stage_valid = fifo_fill != '0;
  assign fifo_stage_data = storage[read_pointer];

  // POINTERS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer <= '0;
      read_pointer  <= '0;
      fifo_fill     <= '0;
    end else begin
      if (push) write_pointer <= write_pointer + 1'b1;
      if (pop) read_pointer <= read_pointer + 1'b1;
      fifo_fill <= fifo_fill + (POINTER_W + 1)'(push) - (POINTER_W + 1)'(pop);
    end
  end

  // STORAGE
  always_ff @(posedge clk) begin
    if (push) storage[write_pointer] <= stage_fifo_data;
  end

endmodule
