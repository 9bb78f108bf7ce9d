// Quantized levels of the CTU in reconstruct, read one 4x4 group per access with its template.
module bly_ec_coef_buf
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_start,
    input logic recon_ec_level_valid,
    input bly_level_row_t recon_ec_level_row,
    input logic binarizer_coef_read,
    input bly_comp_e binarizer_coef_read_comp,
    input logic [1:0] binarizer_coef_read_group_x,
    input logic [1:0] binarizer_coef_read_group_y,
    input logic binarizer_coef_tu_start,
    input logic binarizer_coef_take,
    input bly_comp_e window_comp,
    input logic [1:0] window_group_x,
    input logic [1:0] window_group_y,
    output logic signed [WINDOW_SIZE-1:0][WINDOW_SIZE-1:0][LEVEL_W-1:0] window_level,
    output logic [3:0] window_last_pos,
    output logic [GROUPS_LUMA-1:0] luma_group_nonzero,
    output logic [GROUPS_CHROMA-1:0] cb_group_nonzero,
    output logic [GROUPS_CHROMA-1:0] cr_group_nonzero
);

  localparam int GROUP_SIDE = 4;
  localparam int CR_COLUMN = CTU_CHROMA_SIZE;

  typedef logic signed [LEVEL_W-1:0] level_t;
  typedef level_t [GROUP_SIDE-1:0] level_run_t;

  function automatic logic [3:0] scan_index(input logic [1:0] x, input logic [1:0] y);
    logic [3:0] index;
    index = '0;
    for (int position = 0; position < GROUP_POSITIONS; position++) begin
      if (SCAN4_X[position] == x && SCAN4_Y[position] == y) index = 4'(position);
    end
    return index;
  endfunction

  // LEVEL PLANE
  // Luma in rows 0 to 15, Cb and Cr side by side in rows 16 to 23, as in the CTU buffer.
  bly_plane_addr_t                                write_addr;
  logic            [PLANE_LANES-1:0]              write_mask;
  bly_plane_addr_t                                read_addr;
  logic            [PLANE_LANES-1:0][LEVEL_W-1:0] read_levels;
  logic            [            4:0]              row_lanes;

  assign row_lanes = 5'(4) << recon_ec_level_row.log2_size_m2;

  always_comb begin
    write_addr.shape = PLANE_ROW;
    write_addr.x     = recon_ec_level_row.x0;
    write_addr.y     = PLANE_ROW_W'(recon_ec_level_row.y);
    if (recon_ec_level_row.comp != COMP_Y) begin
      write_addr.y = PLANE_ROW_W'(PLANE_CHROMA_ROW) + PLANE_ROW_W'(recon_ec_level_row.y[2:0]);
    end
    if (recon_ec_level_row.comp == COMP_CR) write_addr.x = recon_ec_level_row.x0 + 4'(CR_COLUMN);
    for (int lane = 0; lane < PLANE_LANES; lane++) write_mask[lane] = (5'(lane) < row_lanes);
  end

  always_comb begin
    read_addr.shape = PLANE_BLOCK4;
    read_addr.x     = {binarizer_coef_read_group_x, 2'b00};
    read_addr.y     = PLANE_ROW_W'({binarizer_coef_read_group_y, 2'b00});
    if (binarizer_coef_read_comp != COMP_Y) begin
      read_addr.y = PLANE_ROW_W'(PLANE_CHROMA_ROW) + PLANE_ROW_W'({binarizer_coef_read_group_y[0], 2'b00});
    end
    if (binarizer_coef_read_comp == COMP_CR)
      read_addr.x = {binarizer_coef_read_group_x, 2'b00} + 4'(CR_COLUMN);
  end

  // The banks are flop register files, which a reset in mid-access cannot upset, so the reset
  // warning is not brought to the front end.
  bly_plane_ram #(
      .WIDTH (LEVEL_W),
      .PLANES(1),
      .ROWS  (PLANE_ROWS)
  ) u_levels (
      .clk         (clk),
      .rst_warn    (1'b0),
      .write_enable(recon_ec_level_valid),
      .write_plane (1'b0),
      .write_addr  (write_addr),
      .write_mask  (write_mask),
      .write_data  (recon_ec_level_row.level),
      .read_enable (binarizer_coef_read),
      .read_plane  (1'b0),
      .read_addr   (read_addr),
      .read_data   (read_levels)
  );

  // ROW IN PLANE COLUMNS
  level_t [CTU_SIZE-1:0] row_by_column;
  logic   [CTU_SIZE-1:0] row_nonzero;

  always_comb begin
    for (int column = 0; column < CTU_SIZE; column++) begin
      logic [3:0] lane;
      lane                  = 4'(column) - recon_ec_level_row.x0;
      row_by_column[column] = recon_ec_level_row.level[lane];
      row_nonzero[column]   = (5'(lane) < row_lanes) && (row_by_column[column] != '0);
      if (recon_ec_level_row.comp != COMP_Y && column >= CTU_CHROMA_SIZE)
        row_nonzero[column] = 1'b0;
    end
  end

  // GROUP FLAGS AND LAST POSITIONS
  // Both collect the rows written since the slot start, so a TU's are final with its last row.
  // Inside a row of a group the scan index grows with x, so the rightmost nonzero level of the row
  // gives the row's candidate for the last position.
  logic [  GROUPS_LUMA-1:0][3:0] luma_last_pos;
  logic [GROUPS_CHROMA-1:0][3:0] cb_last_pos;
  logic [GROUPS_CHROMA-1:0][3:0] cr_last_pos;
  logic [   GROUP_SIDE-1:0]      row_group_nonzero;
  logic [   GROUP_SIDE-1:0][3:0] row_group_last;

  always_comb begin
    for (int group = 0; group < GROUP_SIDE; group++) begin
      row_group_nonzero[group] = 1'b0;
      row_group_last[group]    = '0;
      for (int column = 0; column < GROUP_SIDE; column++) begin
        if (row_nonzero[GROUP_SIDE*group+column]) begin
          row_group_nonzero[group] = 1'b1;
          row_group_last[group]    = scan_index(2'(column), recon_ec_level_row.y[1:0]);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      luma_group_nonzero <= '0;
      cb_group_nonzero   <= '0;
      cr_group_nonzero   <= '0;
      luma_last_pos      <= '0;
      cb_last_pos        <= '0;
      cr_last_pos        <= '0;
    end else if (slot_start) begin
      luma_group_nonzero <= '0;
      cb_group_nonzero   <= '0;
      cr_group_nonzero   <= '0;
      luma_last_pos      <= '0;
      cb_last_pos        <= '0;
      cr_last_pos        <= '0;
    end else if (recon_ec_level_valid) begin
      for (int group_x = 0; group_x < GROUP_SIDE; group_x++) begin
        logic [3:0] luma_group;
        logic [1:0] chroma_group;
        luma_group   = {recon_ec_level_row.y[3:2], 2'(group_x)};
        chroma_group = {recon_ec_level_row.y[2], 1'(group_x)};
        if (row_group_nonzero[group_x]) begin
          case (recon_ec_level_row.comp)
            COMP_CB: begin
              if (group_x < 2) begin
                cb_group_nonzero[chroma_group] <= 1'b1;
                if (row_group_last[group_x] > cb_last_pos[chroma_group]) begin
                  cb_last_pos[chroma_group] <= row_group_last[group_x];
                end
              end
            end
            COMP_CR: begin
              if (group_x < 2) begin
                cr_group_nonzero[chroma_group] <= 1'b1;
                if (row_group_last[group_x] > cr_last_pos[chroma_group]) begin
                  cr_last_pos[chroma_group] <= row_group_last[group_x];
                end
              end
            end
            default: begin
              luma_group_nonzero[luma_group] <= 1'b1;
              if (row_group_last[group_x] > luma_last_pos[luma_group]) begin
                luma_last_pos[luma_group] <= row_group_last[group_x];
              end
            end
          endcase
        end
      end
    end
  end

  always_comb begin
    case (window_comp)
      COMP_CB: window_last_pos = cb_last_pos[{window_group_y[0], window_group_x[0]}];
      COMP_CR: window_last_pos = cr_last_pos[{window_group_y[0], window_group_x[0]}];
      default: window_last_pos = luma_last_pos[{window_group_y, window_group_x}];
    endcase
  end

  // TEMPLATE NEIGHBOURS
  // Groups are read in reverse diagonal scan, so the group to the right is always the last one
  // read in this group row and the group below the last one read in this group column. The
  // diagonal group is the one read before that in the row below. Cleared at each TU start,
  // the registers give zero for groups past the last one, whose levels are all zero.
  level_run_t [GROUP_SIDE-1:0] column_top_q;  // top row of the last group read in each group column
  level_run_t [GROUP_SIDE-1:0] row_left_q;  // left column of the last group read in each group row
  level_t [GROUP_SIDE-1:0] row_corner_q;  // top-left level of the group read before it
  level_run_t read_top;
  level_run_t read_left;

  always_comb begin
    for (int index = 0; index < GROUP_SIDE; index++) begin
      read_top[index]  = read_levels[index];
      read_left[index] = read_levels[GROUP_SIDE*index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      column_top_q <= '0;
      row_left_q   <= '0;
      row_corner_q <= '0;
    end else if (binarizer_coef_tu_start) begin
      column_top_q <= '0;
      row_left_q   <= '0;
      row_corner_q <= '0;
    end else if (binarizer_coef_take) begin
      column_top_q[window_group_x] <= read_top;
      row_left_q[window_group_y]   <= read_left;
      row_corner_q[window_group_y] <= row_left_q[window_group_y][0];
    end
  end

  // WINDOW
  // The group itself comes from the read, the template row and column from the registers.
  always_comb begin
    for (int row = 0; row < GROUP_SIDE; row++) begin
      for (int column = 0; column < GROUP_SIDE; column++) begin
        window_level[row][column] = read_levels[GROUP_SIDE*row+column];
      end
      window_level[row][GROUP_SIDE] = row_left_q[window_group_y][row];
      window_level[GROUP_SIDE][row] = column_top_q[window_group_x][row];
    end
    window_level[GROUP_SIDE][GROUP_SIDE] = (window_group_y == 2'd3) ? '0 :
        row_corner_q[window_group_y+2'd1];
  end

endmodule
