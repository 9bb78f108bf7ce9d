module bly_tb_time_base (
    input  logic        clk,
    output logic [63:0] time_ns
);

  // 480 MHz is 25/12 ns per cycle, so the time is kept as a cycle count and scaled.
  longint unsigned cycles = 0;
  longint unsigned base_ns = 64'd1_000_000_000;

  always_ff @(posedge clk) cycles <= cycles + 1;

  assign time_ns = base_ns + (cycles * 25) / 12;

  task automatic jump(input longint unsigned delta_ns);
    base_ns += delta_ns;
  endtask

endmodule
