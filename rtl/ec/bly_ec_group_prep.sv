// Group preparation of the binarizer: template sums, quantizer states, contexts and codes.
module bly_ec_group_prep
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input logic frame_dq_en,
    input bly_comp_e tu_comp,
    input logic [1:0] tu_size,
    input logic [1:0] tu_group_x0,
    input logic [1:0] tu_group_y0,
    input logic [GROUPS_LUMA-1:0] tu_group_nonzero,
    input logic [3:0] group,
    input logic group_last,
    input logic group_zero,
    input logic [3:0] group_start,  // scan position of its first level
    input logic [1:0] dq_state,
    input logic bypass_mode,
    input logic [CTX_COUNT_W-1:0] ctx_bins,
    input logic [RESERVE_W-1:0] reserve,
    input logic [GROUPS_LUMA-1:0] luma_nonzero,
    input logic [GROUPS_CHROMA-1:0] cb_nonzero,
    input logic [GROUPS_CHROMA-1:0] cr_nonzero,
    input logic signed [WINDOW_SIZE-1:0][WINDOW_SIZE-1:0][LEVEL_W-1:0] window,
    output ec_group_prep_t prep
);

  typedef logic [CTX_ID_W-1:0] ctx_id_t;
  typedef logic [LEVEL_W-1:0] magnitude_t;

  localparam int TEMPLATE_W = 7;
  localparam int TEMPLATE_MAX = 127;  // every Rice threshold lies below it

  logic                   tu_chroma;
  logic [            1:0] tu_side_m1;
  logic [CTX_COUNT_W+1:0] need;

  assign tu_chroma  = (tu_comp != COMP_Y);
  assign tu_side_m1 = (tu_size == 2'd0) ? 2'd0 : (tu_size == 2'd1) ? 2'd1 : 2'd3;

  always_comb begin
    logic [1:0] position_state;
    logic [3:0] start_position;
    logic       right_nonzero;
    logic       below_nonzero;
    logic [3:0] group_xy;

    group_xy = group_position(tu_size, group);
    prep.middle = !group_last && !group_zero;
    prep.coded = !prep.middle || tu_group_nonzero[group];
    start_position = group_start;
    prep.positions = 5'(start_position) + 5'd1;
    right_nonzero = (group_xy[1:0] < tu_side_m1) && group_nonzero(
      tu_comp,
      tu_group_x0 + group_xy[1:0] + 2'd1,
      tu_group_y0 + group_xy[3:2],
      luma_nonzero,
      cb_nonzero,
      cr_nonzero
    );
    below_nonzero = (group_xy[3:2] < tu_side_m1) && group_nonzero(
      tu_comp,
      tu_group_x0 + group_xy[1:0],
      tu_group_y0 + group_xy[3:2] + 2'd1,
      luma_nonzero,
      cb_nonzero,
      cr_nonzero
    );
    prep.flag_ctx = CTX_ID_W'(CTX_CSBF) + (tu_chroma ? CTX_ID_W'(2) : '0) +
        CTX_ID_W'(right_nonzero || below_nonzero);

    // context-coded bin limit for this group
    need = (CTX_COUNT_W + 2)'(ctx_bins) + (CTX_COUNT_W + 2)'(prep.middle) +
        (CTX_COUNT_W + 2)'({prep.positions, 2'b00}) + (CTX_COUNT_W + 2)'(reserve);
    prep.flag_mode = !bypass_mode && (need <= (CTX_COUNT_W + 2)'(CTX_BIN_LIMIT));

    position_state = dq_state;
    prep.sign_bits = '0;
    prep.sign_count = '0;
    for (int step = 0; step < GROUP_POSITIONS; step++) begin
      logic       [           3:0] position;
      logic       [           1:0] x;
      logic       [           1:0] y;
      logic       [           4:0] tu_x;
      logic       [           4:0] tu_y;
      logic                        valid;
      logic                        last_here;
      magnitude_t                  magnitude;
      magnitude_t [           2:0] neighbour;
      logic       [           3:0] partial_sum;
      logic       [           1:0] neighbour_nonzero;
      logic       [TEMPLATE_W-1:0] magnitude_sum;
      logic       [           1:0] sig_class;
      logic       [           1:0] flag_class;
      logic       [           1:0] position_class;
      logic       [           1:0] set_sig;
      logic       [           1:0] set_flag;
      logic       [           4:0] tu_extent;
      logic                        level_negative;

      position = start_position - 4'(step);
      x = SCAN4_X[position];
      y = SCAN4_Y[position];
      tu_x = 5'({group_xy[1:0], 2'b00}) + 5'(x);
      tu_y = 5'({group_xy[3:2], 2'b00}) + 5'(y);
      tu_extent = 5'(4) << tu_size;
      valid = (5'(step) < prep.positions);
      last_here = group_last && (step == 0);
      level_negative = window[y][x][LEVEL_W-1];
      magnitude = level_negative ? magnitude_t'(-window[y][x]) : magnitude_t'(window[y][x]);

      neighbour[0] = (tu_x + 5'd1 < tu_extent) ? magnitude_t'(window[int'(y)][int'(x)+1]) : '0;
      neighbour[1] = (tu_y + 5'd1 < tu_extent) ? magnitude_t'(window[int'(y)+1][int'(x)]) : '0;
      neighbour[2] = (tu_x + 5'd1 < tu_extent && tu_y + 5'd1 < tu_extent) ?
          magnitude_t'(window[int'(y)+1][int'(x)+1]) : '0;
      partial_sum = '0;
      neighbour_nonzero = '0;
      magnitude_sum = '0;
      for (int index = 0; index < 3; index++) begin
        magnitude_t value;
        value = neighbour[index][LEVEL_W-1] ? magnitude_t'(-neighbour[index]) : neighbour[index];
        partial_sum = partial_sum + 4'(partial_level(value));
        neighbour_nonzero = neighbour_nonzero + 2'(value != '0);
        begin
          logic [TEMPLATE_W:0] total;
          total = (TEMPLATE_W + 1)'(magnitude_sum) +
              ((value > magnitude_t'(TEMPLATE_MAX)) ? (TEMPLATE_W + 1)'(TEMPLATE_MAX) :
                                                      (TEMPLATE_W + 1)'(value));
          magnitude_sum = (total > (TEMPLATE_W + 1)'(TEMPLATE_MAX)) ? TEMPLATE_W'(TEMPLATE_MAX) :
              TEMPLATE_W'(total);
        end
      end
      sig_class = ((5'(partial_sum) + 5'd1) >> 1) > 5'd2 ? 2'd2 : 2'((5'(partial_sum) + 5'd1) >> 1);
      flag_class = (partial_sum - 4'(neighbour_nonzero)) > 4'd3 ? 2'd3 :
          2'(partial_sum - 4'(neighbour_nonzero));
      if (tu_chroma) position_class = (tu_x + tu_y < 5'd2) ? 2'd0 : 2'd1;
      else position_class = (tu_x + tu_y < 5'd2) ? 2'd0 : (tu_x + tu_y < 5'd5) ? 2'd1 : 2'd2;
      set_sig = (frame_dq_en && position_state != 2'd0) ? position_state - 2'd1 : 2'd0;
      set_flag = frame_dq_en ? {1'b0, position_state[1]} : 2'd0;

      // flag mode bins: significance, greater than 1, parity, greater than 3
      prep.bin_count[step] = '0;
      prep.bin_ctx[step] = '0;
      prep.bin_value[step] = '0;
      begin
        ctx_id_t [3:0] ids;
        logic    [3:0] values;
        int            count;
        if (tu_chroma) begin
          ids[0] = CTX_ID_W'(CTX_SIG_CHROMA) + CTX_ID_W'(6 * set_sig) + CTX_ID_W'(3 * position_class) +
              CTX_ID_W'(sig_class);
          ids[1] = CTX_ID_W'(CTX_GT1_CHROMA) + CTX_ID_W'(2 * set_flag) + CTX_ID_W'(flag_class != 2'd0);
          ids[2] = CTX_ID_W'(CTX_PAR_CHROMA) + CTX_ID_W'(flag_class != 2'd0);
          ids[3] = CTX_ID_W'(CTX_GT3_CHROMA) + CTX_ID_W'(flag_class != 2'd0);
        end else begin
          ids[0] = CTX_ID_W'(CTX_SIG_LUMA) + CTX_ID_W'(9 * set_sig) + CTX_ID_W'(3 * position_class) +
              CTX_ID_W'(sig_class);
          ids[1] = CTX_ID_W'(CTX_GT1_LUMA) + CTX_ID_W'(4 * set_flag) + CTX_ID_W'(flag_class);
          ids[2] = CTX_ID_W'(CTX_PAR_LUMA) + CTX_ID_W'(flag_class);
          ids[3] = CTX_ID_W'(CTX_GT3_LUMA) + CTX_ID_W'(flag_class);
        end
        values[0] = (magnitude != '0);
        values[1] = (magnitude > magnitude_t'(1));
        values[2] = magnitude[0];
        values[3] = (magnitude > magnitude_t'(3));
        count = 0;
        if (!last_here) begin
          prep.bin_ctx[step][count]   = ids[0];
          prep.bin_value[step][count] = values[0];
          count++;
        end
        if (values[0]) begin
          prep.bin_ctx[step][count]   = ids[1];
          prep.bin_value[step][count] = values[1];
          count++;
          if (values[1]) begin
            prep.bin_ctx[step][count]     = ids[2];
            prep.bin_value[step][count]   = values[2];
            prep.bin_ctx[step][count+1]   = ids[3];
            prep.bin_value[step][count+1] = values[3];
            count += 2;
          end
        end
        prep.bin_count[step] = valid ? 3'(count) : 3'd0;
      end

      // remainder in flag mode, whole level in bypass mode
      if (prep.flag_mode) begin
        prep.has_code[step]   = valid && (magnitude > magnitude_t'(3));
        prep.code_value[step] = 16'((magnitude - magnitude_t'(4)) >> 1);
        prep.code_rice[step]  = rice_flag_mode(magnitude_sum);
      end else begin
        prep.has_code[step]   = valid;
        prep.code_value[step] = 16'(magnitude - magnitude_t'(last_here));
        prep.code_rice[step]  = rice_bypass_mode(magnitude_sum);
      end

      if (valid && magnitude != '0) begin
        prep.sign_bits[15-prep.sign_count] = level_negative;
        prep.sign_count = prep.sign_count + 5'd1;
      end
      if (valid) position_state = next_state(position_state, magnitude[0]);
    end
    prep.state_out = position_state;

    // offsets of each position's bins in the group's list, after the group flag
    begin
      logic [6:0] offset;
      offset = 7'(prep.middle);
      for (int step = 0; step < GROUP_POSITIONS; step++) begin
        prep.offset[step] = offset;
        offset = offset + 7'(prep.bin_count[step]);
      end
      prep.ctx_total = (prep.coded && prep.flag_mode) ? offset : 7'(prep.middle);
    end
  end


endmodule
