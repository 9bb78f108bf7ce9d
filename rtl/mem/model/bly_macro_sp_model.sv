// Behavioural model of a single-port fakeram macro for simulation only.
module bly_macro_sp_model #(
    parameter  int WORDS  = 256,
    parameter  int BITS   = 64,
    localparam int ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce_in,
    input  logic              we_in,
    input  logic [ADDR_W-1:0] addr_in,
    input  logic [  BITS-1:0] wd_in,
    output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] storage[WORDS];

  // Output holds between reads. The wrappers never rely on that, because the macro does not
  // promise it.
  always_ff @(posedge clk) begin
    if (ce_in && we_in) storage[addr_in] <= wd_in;
    if (ce_in && !we_in) rd_out <= storage[addr_in];
  end

endmodule
