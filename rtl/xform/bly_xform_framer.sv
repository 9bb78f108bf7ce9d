// Beat framing and TU spacing at the input of a two-dimensional transform.
module bly_xform_framer
  import bly_pkg::*;
  import bly_xform_pkg::*;
#(
    parameter int SPACING_SHIFT = 1  // spacing in multiples of a TU's beats, as a power of two
) (
    input logic clk,
    input logic rst_n,

    input  logic            stage_framer_valid,
    input  logic            stage_framer_first,
    input  bly_xform_tu_t   stage_framer_tu,
    output logic            framer_stage_ready,
    output bly_xform_beat_t framer_pass_beat
);

  // BEAT FRAMING
  logic [4:0] count;
  logic [4:0] index;

  assign index = stage_framer_first ? 5'd0 : count;
  assign framer_pass_beat.first = stage_framer_first;
  assign framer_pass_beat.last = (index + 5'd1 == xform_beats(stage_framer_tu.log2_size_m2));
  assign framer_pass_beat.tu = stage_framer_tu;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (stage_framer_valid) begin
      count <= framer_pass_beat.last ? 5'd0 : index + 5'd1;
    end
  end

  // TU SPACING
  // A TU may start once both transpose stores have drained the previous TU by the time its own
  // last beat reaches them, which is 2B - B' cycles after the previous last beat.
  localparam int SPACING_W = 5 + SPACING_SHIFT;

  logic [SPACING_W-1:0] spacing;
  logic [SPACING_W-1:0] spacing_limit;

  assign spacing_limit = SPACING_W'(xform_beats(stage_framer_tu.log2_size_m2)) << SPACING_SHIFT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spacing <= '0;
    end else if (stage_framer_valid && framer_pass_beat.last) begin
      spacing <= spacing_limit;
    end else if (spacing != '0) begin
      spacing <= spacing - SPACING_W'(1);
    end
  end

  assign framer_stage_ready = (spacing <= spacing_limit);

endmodule
