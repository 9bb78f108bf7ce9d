// Mode decode and MIP weight fold of the next 4x4 block, in the three cycles before its issue.
module bly_recon_prep4
  import bly_pkg::*;
  import bly_xform_pkg::*;
  import bly_recon_pkg::*;
(
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    input  logic                                                   loop_prep_valid,
    input  bly_luma_mode_t                                         loop_prep_mode,
    input  bly_depth_e                                             loop_prep_depth,
    output logic                                                   prep_table_read,
    output logic            [MIP_ROW_ADDR_W-1:0]                   prep_table_row,
    input  logic            [ MIP_ROW_BYTES-1:0][MIP_WEIGHT_W-1:0] table_prep_weights,
    output logic                                                   prep_loop_valid,
    output bly_loop4_prep_t                                        prep_loop_prepared
);

  localparam int ANGLE_W = 7;
  localparam int INVERSE_W = 14;
  localparam int POSITION_W = 9;  // (y + 1) A
  localparam int PROJECTION_W = 18;  // i B + 128
  localparam int REF_W = 5;  // ref index -4 to 9
  localparam logic [5:0] MODE_HORIZONTAL = 6'd10;
  localparam logic [5:0] MODE_VERTICAL = 6'd26;
  localparam logic [5:0] MODE_FIRST_VERTICAL = 6'd18;

  typedef logic signed [ANGLE_W-1:0] angle_t;
  typedef logic signed [INVERSE_W-1:0] inverse_t;
  typedef logic signed [REF_W-1:0] ref_t;

  function automatic angle_t mode_angle(input logic [5:0] mode);
    case (mode)
      6'd2, 6'd34: return angle_t'(32);
      6'd3, 6'd33: return angle_t'(26);
      6'd4, 6'd32: return angle_t'(21);
      6'd5, 6'd31: return angle_t'(17);
      6'd6, 6'd30: return angle_t'(13);
      6'd7, 6'd29: return angle_t'(9);
      6'd8, 6'd28: return angle_t'(5);
      6'd9, 6'd27: return angle_t'(2);
      6'd11, 6'd25: return -angle_t'(2);
      6'd12, 6'd24: return -angle_t'(5);
      6'd13, 6'd23: return -angle_t'(9);
      6'd14, 6'd22: return -angle_t'(13);
      6'd15, 6'd21: return -angle_t'(17);
      6'd16, 6'd20: return -angle_t'(21);
      6'd17, 6'd19: return -angle_t'(26);
      6'd18: return -angle_t'(32);
      default: return '0;
    endcase
  endfunction

  function automatic inverse_t inverse_angle(input angle_t angle);
    case (angle)
      -angle_t'(2): return -inverse_t'(4096);
      -angle_t'(5): return -inverse_t'(1638);
      -angle_t'(9): return -inverse_t'(910);
      -angle_t'(13): return -inverse_t'(630);
      -angle_t'(17): return -inverse_t'(482);
      -angle_t'(21): return -inverse_t'(390);
      -angle_t'(26): return -inverse_t'(315);
      -angle_t'(32): return -inverse_t'(256);
      default: return '0;
    endcase
  endfunction

  // FOLLOWING RECORD AND TABLE REQUEST
  logic           valid_s1;
  logic           valid_s2;
  bly_luma_mode_t mode_s1;
  bly_depth_e     depth_s1;

  assign prep_table_read = loop_prep_valid && loop_prep_mode.mip;
  assign prep_table_row  = MIP_ROW_ADDR_W'(loop_prep_mode.index[3:0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1        <= 1'b0;
      valid_s2        <= 1'b0;
      prep_loop_valid <= 1'b0;
    end else begin
      valid_s1        <= loop_prep_valid;
      valid_s2        <= valid_s1;
      prep_loop_valid <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (loop_prep_valid) begin
      mode_s1  <= loop_prep_mode;
      depth_s1 <= loop_prep_depth;
    end
  end

  // ANGLE STEPS AND PROJECTIONS
  bly_luma_mode_t                                           mode_s2;
  bly_depth_e                                               depth_s2;
  logic           [MIP_ROW_BYTES-1:0][    MIP_WEIGHT_W-1:0] weights_s2;
  logic                                                     vertical_s2;
  logic signed    [  BLOCK4_SIZE-1:0][           REF_W-1:0] whole_s2;  // per line
  logic           [  BLOCK4_SIZE-1:0][LOOP4_FRACTION_W-1:0] fraction_s2;
  logic signed    [  BLOCK4_SIZE-1:0][           REF_W-1:0] projected_s2;  // ref -1 - i

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      angle_t   angle;
      inverse_t inverse;
      angle   = mode_angle(mode_s1.index);
      inverse = inverse_angle(angle);
      mode_s2     <= mode_s1;
      depth_s2    <= depth_s1;
      vertical_s2 <= (mode_s1.index >= MODE_FIRST_VERTICAL);
      if (mode_s1.mip) weights_s2 <= table_prep_weights;
      for (int line = 0; line < BLOCK4_SIZE; line++) begin
        logic signed [POSITION_W-1:0] position;
        position = POSITION_W'(line + 1) * POSITION_W'(angle);
        whole_s2[line]    <= REF_W'(position >>> 5);
        fraction_s2[line] <= LOOP4_FRACTION_W'(position);
      end
      for (int i = 0; i < BLOCK4_SIZE; i++) begin
        logic signed [PROJECTION_W-1:0] projection;
        projection = -(PROJECTION_W'(i + 1) * PROJECTION_W'(inverse)) + PROJECTION_W'(128);
        projected_s2[i] <= REF_W'((projection >>> 8) - PROJECTION_W'(1));
      end
    end
  end

  // OPERAND INDICES AND WEIGHT FOLD
  // An operand past ref[8] only occurs with a zero fraction, so it is pointed back at the first.
  function automatic loop4_index_t line_index(
      input logic vertical, input ref_t reference,
      input logic signed [BLOCK4_SIZE-1:0][REF_W-1:0] projected);
    ref_t offset;
    if (reference >= 0) offset = reference;
    else offset = -(projected[-int'(reference)-1] + ref_t'(1));
    return vertical ? loop4_index_t'(LOOP4_CORNER + int'(offset))
                    : loop4_index_t'(LOOP4_CORNER - int'(offset));
  endfunction

  always_ff @(posedge clk) begin
    if (valid_s2) begin
      logic [4:0] shift;
      shift = 5'(depth_bits(depth_s2)) - 5'd1;

      if (mode_s2.mip) prep_loop_prepared.kind <= LOOP4_MIP;
      else if (mode_s2.index == MODE_PLANAR) prep_loop_prepared.kind <= LOOP4_PLANAR;
      else if (mode_s2.index == MODE_DC) prep_loop_prepared.kind <= LOOP4_DC;
      else prep_loop_prepared.kind <= LOOP4_ANGULAR;
      prep_loop_prepared.vertical <= vertical_s2;
      prep_loop_prepared.edge_filter <= !mode_s2.mip &&
          (mode_s2.index == MODE_HORIZONTAL || mode_s2.index == MODE_VERTICAL);
      prep_loop_prepared.transpose <= mode_s2.mip && mode_s2.transpose;

      for (int y = 0; y < BLOCK4_SIZE; y++) begin
        for (int x = 0; x < BLOCK4_SIZE; x++) begin
          int   lane;
          int   line;
          ref_t reference;
          ref_t next;
          lane      = vertical_s2 ? x : y;
          line      = vertical_s2 ? y : x;
          reference = ref_t'(lane + 1) + whole_s2[line];
          next      = (reference == ref_t'(2 * BLOCK4_SIZE)) ? reference : reference + ref_t'(1);
          prep_loop_prepared.first[y*BLOCK4_SIZE+x] <= line_index(
              vertical_s2, reference, projected_s2
          );
          prep_loop_prepared.second[y*BLOCK4_SIZE+x] <= line_index(vertical_s2, next, projected_s2);
          prep_loop_prepared.fraction[y*BLOCK4_SIZE+x] <= fraction_s2[line];
        end
      end

      for (int o = 0; o < BLOCK4_SAMPLES; o++) begin
        logic signed [LOOP4_WEIGHT_W-1:0] w0, w1, w2, w3;
        w0 = LOOP4_WEIGHT_W'($signed(weights_s2[o*LOOP4_MIP_INPUTS]));
        w1 = LOOP4_WEIGHT_W'($signed(weights_s2[o*LOOP4_MIP_INPUTS+1]));
        w2 = LOOP4_WEIGHT_W'($signed(weights_s2[o*LOOP4_MIP_INPUTS+2]));
        w3 = LOOP4_WEIGHT_W'($signed(weights_s2[o*LOOP4_MIP_INPUTS+3]));
        prep_loop_prepared.weight[o][0] <= LOOP4_WEIGHT_W'(64) + w0 - w1 - w2 - w3;
        prep_loop_prepared.weight[o][1] <= w1;
        prep_loop_prepared.weight[o][2] <= w2;
        prep_loop_prepared.weight[o][3] <= w3;
        prep_loop_prepared.offset[o] <= LOOP4_OFFSET_W'(32) - (LOOP4_OFFSET_W'($signed(
            weights_s2[o*LOOP4_MIP_INPUTS]
        )) <<< shift);
      end
    end
  end

endmodule
