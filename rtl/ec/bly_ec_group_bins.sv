// Coefficient group binarization: one prepared 4x4 group walked as a bin list and its codes.
module bly_ec_group_bins
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
(
    input logic clk,
    input logic frame_dq_en,
    input bly_comp_e tu_comp,
    input logic [1:0] tu_size,
    input logic [1:0] tu_group_x0,
    input logic [1:0] tu_group_y0,
    input logic [GROUPS_LUMA-1:0] tu_group_nonzero,
    input logic group_last,
    input logic group_zero,
    input logic [3:0] group_start,
    input logic [3:0] group,
    input logic [1:0] dq_state,
    input logic bypass_mode,
    input logic [CTX_COUNT_W-1:0] ctx_bins,
    input logic [RESERVE_W-1:0] reserve,
    input logic [GROUPS_LUMA-1:0] luma_nonzero,
    input logic [GROUPS_CHROMA-1:0] cb_nonzero,
    input logic [GROUPS_CHROMA-1:0] cr_nonzero,
    input logic signed [WINDOW_SIZE-1:0][WINDOW_SIZE-1:0][LEVEL_W-1:0] window,
    input logic sequencer_groups_take,
    input logic [6:0] sequencer_groups_index,
    input logic [4:0] sequencer_groups_position,
    output logic groups_sequencer_middle,
    output logic groups_sequencer_coded,
    output logic groups_sequencer_flag_mode,
    output logic [1:0] groups_sequencer_state,
    output logic groups_sequencer_list_coded,
    output logic [6:0] groups_sequencer_list_left,
    output logic [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] groups_sequencer_ctx_id,
    output logic [UNIT_CTX_BINS-1:0] groups_sequencer_ctx_bin,
    output logic groups_sequencer_code_found,
    output logic [1:0] groups_sequencer_code_count,
    output code_t [1:0] groups_sequencer_code,
    output logic [4:0] groups_sequencer_code_next,
    output logic groups_sequencer_code_final
);

  // PREPARATION
  ec_group_prep_t prep;
  // The mode and state fields are used in the preparation cycle only.
  /* verilator lint_off UNUSEDSIGNAL */
  ec_group_prep_t cg;
  /* verilator lint_on UNUSEDSIGNAL */

  bly_ec_group_prep u_group_prep (
      .frame_dq_en     (frame_dq_en),
      .tu_comp         (tu_comp),
      .tu_size         (tu_size),
      .tu_group_x0     (tu_group_x0),
      .tu_group_y0     (tu_group_y0),
      .tu_group_nonzero(tu_group_nonzero),
      .group           (group),
      .group_last      (group_last),
      .group_zero      (group_zero),
      .group_start     (group_start),
      .dq_state        (dq_state),
      .bypass_mode     (bypass_mode),
      .ctx_bins        (ctx_bins),
      .reserve         (reserve),
      .luma_nonzero    (luma_nonzero),
      .cb_nonzero      (cb_nonzero),
      .cr_nonzero      (cr_nonzero),
      .window          (window),
      .prep            (prep)
  );

  assign groups_sequencer_middle    = prep.middle;
  assign groups_sequencer_coded     = prep.coded;
  assign groups_sequencer_flag_mode = prep.flag_mode;
  assign groups_sequencer_state     = prep.state_out;

  always_ff @(posedge clk) begin
    if (sequencer_groups_take) cg <= prep;
  end

  // BIN LIST
  // The group flag, then the flag-mode bins of every position, as one list.
  function automatic void group_bin(input logic [6:0] index, output logic [CTX_ID_W-1:0] id,
                                    output logic bin);
    id  = cg.flag_ctx;
    bin = cg.coded;
    for (int position = 0; position < GROUP_POSITIONS; position++) begin
      if (index >= cg.offset[position] && index < cg.offset[position] + 7'(cg.bin_count[position]))
      begin
        id  = cg.bin_ctx[position][2'(index-cg.offset[position])];
        bin = cg.bin_value[position][2'(index-cg.offset[position])];
      end
    end
  endfunction

  always_comb begin
    for (int bin = 0; bin < UNIT_CTX_BINS; bin++) begin
      group_bin(sequencer_groups_index + 7'(bin), groups_sequencer_ctx_id[bin],
                groups_sequencer_ctx_bin[bin]);
    end
  end

  assign groups_sequencer_list_coded = cg.coded;
  assign groups_sequencer_list_left  = cg.ctx_total - sequencer_groups_index;

  // CODE WALK
  // Codes in coding order, then the signs, two per cycle from the walk position.
  logic [GROUP_POSITIONS:0]      code_present;
  logic [              1:0]      code_found;
  logic [              1:0][4:0] code_slot;

  always_comb begin
    code_present = {cg.sign_count != '0, cg.has_code};
    code_found   = '0;
    code_slot    = '0;
    for (int entry = GROUP_POSITIONS; entry >= 0; entry--) begin
      if (code_present[entry] && 5'(entry) >= sequencer_groups_position) begin
        code_slot[1]  = code_slot[0];
        code_found[1] = code_found[0];
        code_slot[0]  = 5'(entry);
        code_found[0] = 1'b1;
      end
    end
  end

  // Every entry's code is formed from the register, so that only the selection follows the walk.
  code_t [GROUP_POSITIONS:0] entry_code;

  always_comb begin
    for (int entry = 0; entry < GROUP_POSITIONS; entry++) begin
      entry_code[entry] = rice_code(cg.code_value[entry], cg.code_rice[entry]);
    end
    entry_code[GROUP_POSITIONS] =
        fixed_code(cg.sign_bits >> (5'd16 - cg.sign_count), int'(cg.sign_count));
  end

  assign groups_sequencer_code_found = code_found[0];
  assign groups_sequencer_code_count = code_found[1] ? 2'd2 : {1'b0, code_found[0]};
  assign groups_sequencer_code[0]    = entry_code[code_slot[0]];
  assign groups_sequencer_code[1]    = entry_code[code_slot[1]];
  assign groups_sequencer_code_next  = (code_found[1] ? code_slot[1] : code_slot[0]) + 5'd1;
  assign groups_sequencer_code_final = !code_found[1] || code_slot[1] == 5'(GROUP_POSITIONS);

endmodule
