// Coefficient queue of the decide stage under random pushes and random stalls.
module bly_decide_fifo_tb;

  localparam int WIDTH = 258;  // the decide queue's width, so the RAM is built from macros
  localparam int DEPTH = 32;
  localparam int CYCLES = 20000;
  localparam int FILL_W = $clog2(DEPTH) + 1;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  logic push;
  logic [WIDTH-1:0] push_data;
  logic out_valid;
  logic [WIDTH-1:0] out_data;
  logic out_ready;
  logic [FILL_W-1:0] fill;

  bly_decide_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk             (clk),
      .rst_n           (rst_n),
      .rst_warn        (1'b0),
      .stage_fifo_valid(push),
      .stage_fifo_data (push_data),
      .fifo_stage_valid(out_valid),
      .fifo_stage_data (out_data),
      .stage_fifo_ready(out_ready),
      .fifo_fill       (fill)
  );

  // MODEL
  logic [WIDTH-1:0] expected[$];
  int errors;
  int popped;
  int max_fill;
  int seed;

  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid && out_ready) begin
        if (expected.size() == 0) begin
          $display("BLY_TB ERROR pop from an empty queue");
          errors++;
        end else begin
          if (out_data != expected[0]) begin
            $display("BLY_TB ERROR popped %h expected %h", out_data, expected[0]);
            errors++;
          end
          void'(expected.pop_front());
          popped++;
        end
      end
      if (push) expected.push_back(push_data);
      if (int'(fill) > max_fill) max_fill = int'(fill);
    end
  end

  // STIMULUS
  // Phases of long stalls fill the RAM, phases of free flow drain it through the head.
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    popped = 0;
    max_fill = 0;
    push = 1'b0;
    push_data = '0;
    out_ready = 1'b0;
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int phase;
      int room;
      #1;
      phase = (cycle / 500) % 3;
      case (phase)
        0: out_ready = $urandom_range(0, 9) == 0;
        1: out_ready = $urandom_range(0, 1) == 0;
        default: out_ready = 1'b1;
      endcase
      room = DEPTH - int'(fill) + (out_valid && out_ready ? 1 : 0);
      push = room > 0 && ($urandom_range(0, 3) != 0);
      for (int word = 0; word < (WIDTH + 31) / 32; word++) begin
        push_data = WIDTH'({push_data, $urandom});
      end
      @(posedge clk);
    end
    #1;
    push = 1'b0;
    out_ready = 1'b1;
    repeat (DEPTH + 8) @(posedge clk);
    if (expected.size() != 0) begin
      $display("BLY_TB ERROR %0d entries left", expected.size());
      errors++;
    end
    if (max_fill < DEPTH) begin
      $display("BLY_TB ERROR fill reached %0d of %0d", max_fill, DEPTH);
      errors++;
    end
    if (errors == 0) $display("BLY_TB PASS %0d entries, fill up to %0d", popped, max_fill);
    else $display("BLY_TB FAIL %0d errors", errors);
    $finish;
  end

endmodule
