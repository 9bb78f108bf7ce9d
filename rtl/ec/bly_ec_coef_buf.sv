// Quantized levels of the CTU in reconstruct, with the nonzero flag of every 4x4 group.
module bly_ec_coef_buf
  import bly_pkg::*;
  import bly_ec_pkg::*;
(
    input  logic                                                             clk,
    input  logic                                                             rst_n,
    input  logic                                                             slot_start,
    input  logic                                                             recon_ec_level_valid,
    input  bly_level_row_t                                                   recon_ec_level_row,
    input  bly_comp_e                                                        window_comp,
    input  logic           [              1:0]                               window_group_x,
    input  logic           [              1:0]                               window_group_y,
    output logic signed    [  WINDOW_SIZE-1:0][WINDOW_SIZE-1:0][LEVEL_W-1:0] window_level,
    output logic           [  GROUPS_LUMA-1:0]                               luma_group_nonzero,
    output logic           [GROUPS_CHROMA-1:0]                               cb_group_nonzero,
    output logic           [GROUPS_CHROMA-1:0]                               cr_group_nonzero
);

  typedef logic signed [LEVEL_W-1:0] level_t;

  // PLANES
  level_t [       CTU_SIZE-1:0][       CTU_SIZE-1:0] luma;  // [y][x]
  level_t [CTU_CHROMA_SIZE-1:0][CTU_CHROMA_SIZE-1:0] cb;
  level_t [CTU_CHROMA_SIZE-1:0][CTU_CHROMA_SIZE-1:0] cr;

  always_ff @(posedge clk) begin
    if (recon_ec_level_valid) begin
      for (int lane = 0; lane < CTU_SIZE; lane++) begin
        int column;
        column = int'(recon_ec_level_row.x0) + lane;
        if (lane < (4 << recon_ec_level_row.log2_size_m2)) begin
          case (recon_ec_level_row.comp)
            COMP_CB: begin
              if (column < CTU_CHROMA_SIZE) begin
                cb[recon_ec_level_row.y[2:0]][column] <= recon_ec_level_row.level[lane];
              end
            end
            COMP_CR: begin
              if (column < CTU_CHROMA_SIZE) begin
                cr[recon_ec_level_row.y[2:0]][column] <= recon_ec_level_row.level[lane];
              end
            end
            default: begin
              if (column < CTU_SIZE)
                luma[recon_ec_level_row.y][column] <= recon_ec_level_row.level[lane];
            end
          endcase
        end
      end
    end
  end

  // GROUP FLAGS
  // A flag collects the rows written since the slot start, so a TU's flags are final with its
  // last row.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      luma_group_nonzero <= '0;
      cb_group_nonzero   <= '0;
      cr_group_nonzero   <= '0;
    end else if (slot_start) begin
      luma_group_nonzero <= '0;
      cb_group_nonzero   <= '0;
      cr_group_nonzero   <= '0;
    end else if (recon_ec_level_valid) begin
      for (int lane = 0; lane < CTU_SIZE; lane++) begin
        int column;
        logic [3:0] group;
        column = int'(recon_ec_level_row.x0) + lane;
        if ((lane < (4 << recon_ec_level_row.log2_size_m2)) &&
            (recon_ec_level_row.level[lane] != '0)) begin
          case (recon_ec_level_row.comp)
            COMP_CB: begin
              group = {2'b00, recon_ec_level_row.y[2], column[2]};
              if (column < CTU_CHROMA_SIZE) cb_group_nonzero[group[1:0]] <= 1'b1;
            end
            COMP_CR: begin
              group = {2'b00, recon_ec_level_row.y[2], column[2]};
              if (column < CTU_CHROMA_SIZE) cr_group_nonzero[group[1:0]] <= 1'b1;
            end
            default: begin
              group = {recon_ec_level_row.y[3:2], column[3:2]};
              if (column < CTU_SIZE) luma_group_nonzero[group] <= 1'b1;
            end
          endcase
        end
      end
    end
  end

  // WINDOW
  // Five by five levels from a group origin, the extra row and column feeding the templates.
  always_comb begin
    for (int row = 0; row < WINDOW_SIZE; row++) begin
      for (int column = 0; column < WINDOW_SIZE; column++) begin
        int plane_x;
        int plane_y;
        plane_x = 4 * int'(window_group_x) + column;
        plane_y = 4 * int'(window_group_y) + row;
        window_level[row][column] = '0;
        case (window_comp)
          COMP_CB: begin
            if (plane_x < CTU_CHROMA_SIZE && plane_y < CTU_CHROMA_SIZE) begin
              window_level[row][column] = cb[plane_y][plane_x];
            end
          end
          COMP_CR: begin
            if (plane_x < CTU_CHROMA_SIZE && plane_y < CTU_CHROMA_SIZE) begin
              window_level[row][column] = cr[plane_y][plane_x];
            end
          end
          default: begin
            if (plane_x < CTU_SIZE && plane_y < CTU_SIZE)
              window_level[row][column] = luma[plane_y][plane_x];
          end
        endcase
      end
    end
  end

endmodule
