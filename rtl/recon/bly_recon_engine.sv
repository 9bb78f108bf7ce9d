// TU engine of a reconstruct lane with the record of its TU and its reads of the CTU copy.
module bly_recon_engine
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
#(
    parameter int PARK_BEATS    = LUMA_PARK_BEATS,
    parameter int TUS_IN_FLIGHT = 1,
    parameter bit ORIGINAL_PARK = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic rst_warn,

    // issue
    input  logic                      lane_engine_issue,
    input  bly_recon_tu_t             lane_engine_tu,
    input  bly_ref_t                  lane_engine_ref,
    input  bly_ref_avail_t            lane_engine_avail,
    input  logic           [QP_W-1:0] lane_engine_qp,
    input  bly_depth_e                lane_engine_depth,
    input  logic                      lane_engine_dq_en,
    output logic                      engine_lane_busy,

    // trellis
    input  bly_trellis_pkg::bly_trellis_rate_set_t lane_engine_rates,
    output logic                                   engine_lane_trellis_busy,

    // original beats from the CTU copy
    output logic            engine_lane_read,
    output bly_plane_addr_t engine_lane_addr,
    input  beat_samples_t   lane_engine_original,

    // MIP table rows
    output logic                                       engine_lane_table_read,
    output logic [MIP_ROW_ADDR_W-1:0]                  engine_lane_table_row,
    input  logic [ MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] lane_engine_table_weights,

    // reconstruction
    output logic          engine_lane_recon_valid,
    output bly_recon_tu_t engine_lane_recon_tu,
    output beat_index_t   engine_lane_recon_beat,
    output beat_samples_t engine_lane_recon,

    // levels
    output logic                                          engine_lane_level_valid,
    output logic                                          engine_lane_level_last,
    output beat_index_t                                   engine_lane_level_beat,
    output bly_recon_tu_t                                 engine_lane_level_tu,
    output logic signed   [BEAT_SAMPLES-1:0][LEVEL_W-1:0] engine_lane_level,

    output logic engine_lane_stall
);

  // TU OF THE ORIGINAL READS
  bly_recon_tu_t current_tu;

  always_ff @(posedge clk) begin
    if (lane_engine_issue) current_tu <= lane_engine_tu;
  end

  // TU ENGINE
  logic        original_read;
  beat_index_t original_beat;
  logic        done;

  bly_recon_tu #(
      .PARK_BEATS   (PARK_BEATS),
      .TUS_IN_FLIGHT(TUS_IN_FLIGHT),
      .ORIGINAL_PARK(ORIGINAL_PARK)
  ) u_tu (
      .clk                  (clk),
      .rst_n                (rst_n),
      .rst_warn             (rst_warn),
      .lane_tu_issue        (lane_engine_issue),
      .lane_tu_tu           (lane_engine_tu),
      .lane_tu_ref          (lane_engine_ref),
      .lane_tu_avail        (lane_engine_avail),
      .lane_tu_qp           (lane_engine_qp),
      .lane_tu_depth        (lane_engine_depth),
      .lane_tu_dq_en        (lane_engine_dq_en),
      .tu_lane_busy         (engine_lane_busy),
      .lane_tu_rates        (lane_engine_rates),
      .tu_lane_trellis_busy (engine_lane_trellis_busy),
      .tu_lane_done         (done),
      .tu_lane_original_read(original_read),
      .tu_lane_original_beat(original_beat),
      .lane_tu_original     (lane_engine_original),
      .tu_lane_table_read   (engine_lane_table_read),
      .tu_lane_table_row    (engine_lane_table_row),
      .lane_tu_table_weights(lane_engine_table_weights),
      .tu_lane_recon_valid  (engine_lane_recon_valid),
      .tu_lane_recon_tu     (engine_lane_recon_tu),
      .tu_lane_recon_beat   (engine_lane_recon_beat),
      .tu_lane_recon        (engine_lane_recon),
      .tu_lane_level_valid  (engine_lane_level_valid),
      .tu_lane_level_last   (engine_lane_level_last),
      .tu_lane_level_beat   (engine_lane_level_beat),
      .tu_lane_level_tu     (engine_lane_level_tu),
      .tu_lane_level        (engine_lane_level),
      .tu_lane_stall        (engine_lane_stall)
  );

  // ORIGINAL READS
  // A 16x16 beat is one plane row. An 8x8 beat is two rows of eight, and chroma sits below the
  // luma rows with Cb at x 0 and Cr at x 8.
  assign engine_lane_read = original_read;

  always_comb begin
    engine_lane_addr = '{shape: PLANE_ROW, y: PLANE_ROW_W'(original_beat), x: 4'd0};
    if (current_tu.log2_size_m2 == SIZE_8) begin
      engine_lane_addr.shape = PLANE_BEAT8;
      engine_lane_addr.x = current_tu.x0;
      engine_lane_addr.y = PLANE_ROW_W'(current_tu.y0) + PLANE_ROW_W'({original_beat, 1'b0});
      if (current_tu.comp != COMP_Y) begin
        engine_lane_addr.x = (current_tu.comp == COMP_CR) ? 4'd8 : 4'd0;
        engine_lane_addr.y = PLANE_ROW_W'(PLANE_CHROMA_ROW) +
            PLANE_ROW_W'({original_beat[1:0], 1'b0});
      end
    end
  end

  logic unused;
  assign unused = ^{done, current_tu};

endmodule
