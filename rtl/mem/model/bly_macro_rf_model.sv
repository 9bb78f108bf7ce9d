// Behavioural model of a one-read one-write fakeregfile macro for simulation only.
module bly_macro_rf_model #(
    parameter  int WORDS  = 64,
    parameter  int BITS   = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [  BITS-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [  BITS-1:0] wdata_in,
    input  logic [  BITS-1:0] wmask_in
);

  logic [BITS-1:0] storage[WORDS];

  always_ff @(posedge wclk) begin
    if (wen_in) storage[waddr_in] <= (wdata_in & wmask_in) | (storage[waddr_in] & ~wmask_in);
  end

  always_ff @(posedge rclk) begin
    if (ren_in) rdata_out <= storage[raddr_in];
  end

endmodule
