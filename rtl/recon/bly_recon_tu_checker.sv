// Bound checker of the TU engine's original park.
module bly_recon_tu_checker
  import bly_recon_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        tu_check_request,     // TU enters the predictor
    input logic        tu_check_park_write,
    input beat_index_t tu_check_park_write_beat,
    input logic        tu_check_park_read,
    input beat_index_t tu_check_park_read_beat
);

  // BEATS WRITTEN FOR THE TU
  logic [(1<<BEAT_INDEX_W)-1:0] written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
    end else if (tu_check_request) begin
      written <= '0;
    end else if (tu_check_park_write) begin
      written[tu_check_park_write_beat] <= 1'b1;
    end
  end

  // A read in the cycle of its write gets the old word, so the beat must be written before.
  a_park_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
    tu_check_park_read |-> written[tu_check_park_read_beat]);

  a_park_write_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    tu_check_park_write |-> !written[tu_check_park_write_beat]);

endmodule

bind bly_recon_tu bly_recon_tu_checker u_tu_checker (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .tu_check_request        (request_s0),
    .tu_check_park_write     (original_park_write),
    .tu_check_park_write_beat(original_park_write_beat),
    .tu_check_park_read      (original_park_read),
    .tu_check_park_read_beat (original_park_read_beat)
);
