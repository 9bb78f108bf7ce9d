// Valid and sideband delay line of a transform pass, one register per stage.
module bly_xform_delay #(
    parameter int STAGES = 3,
    parameter int WIDTH  = 8
) (
    input logic clk,
    input logic rst_n,

    input logic             pass_delay_valid,
    input logic [WIDTH-1:0] pass_delay_sideband,

    output logic             delay_pass_valid   [STAGES],
    output logic [WIDTH-1:0] delay_pass_sideband[STAGES]
);

  // VALID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) delay_pass_valid[stage] <= 1'b0;
    end else begin
      delay_pass_valid[0] <= pass_delay_valid;
      for (int stage = 1; stage < STAGES; stage++) begin
        delay_pass_valid[stage] <= delay_pass_valid[stage-1];
      end
    end
  end

  // SIDEBAND
  // A stage loads only behind a valid beat, so an idle pass keeps the last TU's sideband.
  always_ff @(posedge clk) begin
    if (pass_delay_valid) delay_pass_sideband[0] <= pass_delay_sideband;
    for (int stage = 1; stage < STAGES; stage++) begin
      if (delay_pass_valid[stage-1]) delay_pass_sideband[stage] <= delay_pass_sideband[stage-1];
    end
  end

endmodule
