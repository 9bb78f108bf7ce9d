// Binarizer of the reconstruct slot: CTU syntax to a stream of context-coded and bypass bins.
module bly_ec_binarizer
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input bly_slot_t seq_recon_slot,
    input logic frame_chroma_420,
    input logic frame_mip_en,
    input logic frame_mts_en,
    input logic frame_dq_en,
    // The QP comes with the token, and the TU size follows from the partition.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_decision_t decide_recon_decision,
    input logic recon_ec_tu_valid,
    input bly_tu_desc_t recon_ec_tu,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic commit_binarizer_valid,
    input logic commit_binarizer_fallback,
    output bly_comp_e binarizer_coef_comp,
    output logic [1:0] binarizer_coef_group_x,
    output logic [1:0] binarizer_coef_group_y,
    output logic binarizer_coef_read,
    output logic [1:0] binarizer_coef_read_group_x,
    output logic [1:0] binarizer_coef_read_group_y,
    output logic binarizer_coef_tu_start,
    output logic binarizer_coef_take,
    input logic signed [WINDOW_SIZE-1:0][WINDOW_SIZE-1:0][LEVEL_W-1:0] coef_binarizer_window,
    input logic [3:0] coef_binarizer_last_pos,
    input logic [GROUPS_LUMA-1:0] coef_binarizer_luma_nonzero,
    input logic [GROUPS_CHROMA-1:0] coef_binarizer_cb_nonzero,
    input logic [GROUPS_CHROMA-1:0] coef_binarizer_cr_nonzero,
    output logic binarizer_grouper_valid,
    output ec_unit_t binarizer_grouper_unit,
    output logic binarizer_grouper_done,
    output logic [CTX_COUNT_W-1:0] binarizer_commit_ctx_bins
);

  typedef enum logic [4:0] {
    ST_IDLE,
    ST_HEAD,
    ST_QP_CODE,
    ST_SPLIT,
    ST_CU,
    ST_CU_CODE,
    ST_CHROMA,
    ST_CHROMA_CODE,
    ST_TU_WAIT,
    ST_TU_LAST,
    ST_TU_HEAD,
    ST_CG_PREP,
    ST_CG_BINS,
    ST_CG_CODES,
    ST_FINISH,
    ST_DONE
  } state_e;

  typedef logic [CTX_ID_W-1:0] ctx_id_t;

  localparam int ACC_COUNT_W = $clog2(BYPASS_ACC_W + 1);
  localparam int PUSH_LIMIT = BYPASS_ACC_W - 2 * CODE_W;

  // SLOT
  logic            slot_start;
  logic [QP_W-1:0] slot_qp;

  logic            active;  // binarization stops before the commit

  assign slot_start = seq_recon_slot.start && seq_recon_slot.busy;
  assign active = seq_recon_slot.busy && (seq_recon_slot.count < SLOT_COUNT_W'(COMMIT_COUNT - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_qp <= '0;
    end else if (slot_start) begin
      slot_qp <= seq_recon_slot.token.qp;
    end
  end

  // PARTITION
  logic                   split16;
  logic [       3:0]      split8;
  logic [BLOCKS-1:0]      cu_start;
  logic [BLOCKS-1:0][1:0] cu_size;  // log2 size less 2
  logic [BLOCKS-1:0][3:0] cu_cover;
  logic [BLOCKS-1:0][5:0] block_mode;

  assign split16 = decide_recon_decision.split16;
  assign split8  = decide_recon_decision.split8;

  always_comb begin
    for (int block = 0; block < BLOCKS; block++) begin
      if (!split16) begin
        cu_start[block] = (block == 0);
        cu_size[block]  = 2'd2;
        cu_cover[block] = 4'd0;
      end else if (!split8[block>>2]) begin
        cu_start[block] = (block[1:0] == 2'd0);
        cu_size[block]  = 2'd1;
        cu_cover[block] = 4'(block & 12);
      end else begin
        cu_start[block] = 1'b1;
        cu_size[block]  = 2'd0;
        cu_cover[block] = 4'(block);
      end
    end
    for (int block = 0; block < BLOCKS; block++) begin
      block_mode[block] = decide_recon_decision.luma_mode[cu_cover[block]].mip ? MODE_PLANAR :
          decide_recon_decision.luma_mode[cu_cover[block]].index;
    end
  end

  function automatic logic [RESERVE_W-1:0] tu_reserve(input logic [1:0] size);
    case (size)
      2'd0: return RESERVE_W'(RESERVE_LUMA4);
      2'd1: return RESERVE_W'(RESERVE_LUMA8);
      default: return RESERVE_W'(RESERVE_LUMA16);
    endcase
  endfunction

  // REGISTERS
  state_e                            state;
  logic      [        QP_W-1:0]      qp_pred;
  logic      [             3:0][5:0] left_modes;
  logic      [             3:0]      cu_block;
  bly_comp_e                         tu_comp;
  logic      [             3:0]      tu_block;
  logic                              tu_cbf;
  logic      [             3:0]      tu_last_group;
  logic      [             3:0]      tu_last_pos;
  logic      [             3:0]      tu_last_x;
  logic      [             3:0]      tu_last_y;
  logic      [             6:0]      walk_index;
  logic      [             3:0]      group;
  logic      [             1:0]      dq_state;
  logic                              bypass_mode;
  logic      [ CTX_COUNT_W-1:0]      ctx_bins;
  logic      [      BLOCKS-1:0]      luma_ready;
  logic                              cb_ready;
  logic                              cr_ready;
  logic      [BYPASS_ACC_W-1:0]      acc;
  logic      [ ACC_COUNT_W-1:0]      acc_count;

  logic      [             4:0]      walk_position;

  // CURRENT TU
  logic                              tu_chroma;
  logic      [             1:0]      tu_size;  // log2 size less 2
  logic      [             1:0]      tu_group_x0;  // TU origin in groups of the plane
  logic      [             1:0]      tu_group_y0;
  logic      [             3:0]      tu_groups_m1;
  logic      [             2:0]      prefix_max;
  logic      [    CTX_ID_W-1:0]      prefix_offset;
  logic                              prefix_shift;
  logic      [   RESERVE_W-1:0]      reserve_after;
  logic      [   RESERVE_W-1:0]      group_reserve;

  assign tu_chroma = (tu_comp != COMP_Y);
  assign tu_size   = tu_chroma ? 2'd1 : cu_size[tu_block];

  always_comb begin
    tu_group_x0 = tu_chroma ? 2'd0 : block_x(tu_block);
    tu_group_y0 = tu_chroma ? 2'd0 : block_y(tu_block);
    tu_groups_m1 = (tu_size == 2'd0) ? 4'd0 : (tu_size == 2'd1) ? 4'd3 : 4'd15;
    prefix_max = (tu_size == 2'd0) ? 3'd3 : (tu_size == 2'd1) ? 3'd5 : 3'd7;
    prefix_offset = tu_chroma ? CTX_ID_W'(10) : (tu_size == 2'd0) ? CTX_ID_W'(0) :
        (tu_size == 2'd1) ? CTX_ID_W'(3) : CTX_ID_W'(6);
    prefix_shift = (tu_size != 2'd0);
    group_reserve = tu_chroma ? RESERVE_W'(GROUP_RESERVE_CHROMA) :
        (tu_size == 2'd1) ? RESERVE_W'(GROUP_RESERVE_LUMA8) :
        (tu_size == 2'd2) ? RESERVE_W'(GROUP_RESERVE_LUMA16) : '0;
    reserve_after = (tu_comp == COMP_CB) ? RESERVE_W'(RESERVE_CHROMA) : '0;
    for (int block = 0; block < BLOCKS; block++) begin
      if (cu_start[block] && (tu_chroma || (4'(block) > tu_block))) begin
        reserve_after = reserve_after + tu_reserve(cu_size[block]);
      end
    end
  end


  // TU GROUP FLAGS AND LAST GROUP
  logic [GROUPS_LUMA-1:0] tu_group_nonzero;  // in scan order
  logic [            3:0] last_group_found;
  logic                   cbf_found;

  always_comb begin
    last_group_found = '0;
    cbf_found        = 1'b0;
    for (int index = 0; index < GROUPS_LUMA; index++) begin
      logic [3:0] position;
      position = group_position(tu_size, 4'(index));
      tu_group_nonzero[index] = (4'(index) <= tu_groups_m1) && group_nonzero(
        tu_comp,
        tu_group_x0 + position[1:0],
        tu_group_y0 + position[3:2],
        coef_binarizer_luma_nonzero,
        coef_binarizer_cb_nonzero,
        coef_binarizer_cr_nonzero
      );
      if (tu_group_nonzero[index]) begin
        last_group_found = 4'(index);
        cbf_found        = 1'b1;
      end
    end
  end

  // WINDOW ADDRESS
  logic [3:0] window_group;
  logic [3:0] window_position;

  assign window_group           = (state == ST_TU_LAST) ? tu_last_group : group;
  assign window_position        = group_position(tu_size, window_group);
  assign binarizer_coef_comp    = tu_comp;
  assign binarizer_coef_group_x = tu_group_x0 + window_position[1:0];
  assign binarizer_coef_group_y = tu_group_y0 + window_position[3:2];

  // LAST POSITION IN THE LAST GROUP
  logic [3:0] last_pos_found;

  assign last_pos_found = coef_binarizer_last_pos;

  // GROUP PREPARATION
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
      .tu_last_group   (tu_last_group),
      .tu_last_pos     (tu_last_pos),
      .group           (group),
      .dq_state        (dq_state),
      .bypass_mode     (bypass_mode),
      .ctx_bins        (ctx_bins),
      .reserve         (reserve_after + group_reserve),
      .luma_nonzero    (coef_binarizer_luma_nonzero),
      .cb_nonzero      (coef_binarizer_cb_nonzero),
      .cr_nonzero      (coef_binarizer_cr_nonzero),
      .window          (coef_binarizer_window),
      .prep            (prep)
  );

  // BIN EMISSION
  // Bypass bits wait in the accumulator; a context-coded bin may leave only once it is empty, so
  // the stream keeps the syntax order.
  state_e                      state_next;
  logic                        ctx_emit;
  logic    [              3:0] ctx_emit_count;
  ctx_id_t [UNIT_CTX_BINS-1:0] ctx_emit_id;
  logic    [UNIT_CTX_BINS-1:0] ctx_emit_bin;
  logic    [              1:0] push_count;
  code_t   [              1:0] push_code;
  logic                        acc_empty;
  logic                        push_room;
  logic    [              4:0] drain_count;
  logic                        drain_enable;
  logic                        ctx_final;  // last context-coded unit of a list
  logic                        acc_mine;  // the accumulator holds bits after the list

  assign acc_empty = (acc_count == '0);
  assign push_room = (acc_count <= ACC_COUNT_W'(PUSH_LIMIT));
  assign drain_count = !drain_enable ? 5'd0 :
      (acc_count > ACC_COUNT_W'(UNIT_BYPASS_BINS)) ? 5'(UNIT_BYPASS_BINS) : 5'(acc_count);
  assign drain_enable = !acc_empty && (!acc_mine || ctx_final);

  // TU head: the cbf, the MTS index and both last position prefixes as one list of bins.
  logic [2:0] mts_value;
  logic [2:0] prefix_x;
  logic [2:0] prefix_y;
  logic [2:0] mts_bins;
  logic [2:0] prefix_x_bins;
  logic [2:0] prefix_y_bins;
  logic [4:0] head_total;

  function automatic logic [2:0] unary_bins(input logic [2:0] value, input logic [2:0] maximum);
    return (value < maximum) ? value + 3'd1 : maximum;
  endfunction

  always_comb begin
    mts_value     = decide_recon_decision.mts[tu_block];
    prefix_x      = PREFIX_OF[tu_last_x];
    prefix_y      = PREFIX_OF[tu_last_y];
    mts_bins      = (tu_cbf && !tu_chroma && frame_mts_en) ? unary_bins(mts_value, 3'd4) : 3'd0;
    prefix_x_bins = tu_cbf ? unary_bins(prefix_x, prefix_max) : 3'd0;
    prefix_y_bins = tu_cbf ? unary_bins(prefix_y, prefix_max) : 3'd0;
    head_total    = 5'd1 + 5'(mts_bins) + 5'(prefix_x_bins) + 5'(prefix_y_bins);
  end

  function automatic void head_bin(input logic [4:0] index, output ctx_id_t id, output logic bin);
    logic [4:0] rest;
    rest = index - 5'd1;
    if (index == '0) begin
      id  = tu_chroma ? CTX_ID_W'(CTX_CBF_CHROMA) + CTX_ID_W'(tu_comp == COMP_CR) :
          CTX_ID_W'(CTX_CBF_LUMA) + CTX_ID_W'(tu_size);
      bin = tu_cbf;
    end else if (rest < 5'(mts_bins)) begin
      id  = CTX_ID_W'(CTX_MTS) + CTX_ID_W'(rest);
      bin = (rest < 5'(mts_value));
    end else if (rest - 5'(mts_bins) < 5'(prefix_x_bins)) begin
      rest = rest - 5'(mts_bins);
      id   = CTX_ID_W'(CTX_LAST_X) + prefix_offset + CTX_ID_W'(prefix_shift ? {1'b0, rest[4:1]} : rest);
      bin = (rest < 5'(prefix_x));
    end else begin
      rest = rest - 5'(mts_bins) - 5'(prefix_x_bins);
      id   = CTX_ID_W'(CTX_LAST_Y) + prefix_offset + CTX_ID_W'(prefix_shift ? {1'b0, rest[4:1]} : rest);
      bin = (rest < 5'(prefix_y));
    end
  endfunction

  // Coded group: its flag, then the flag-mode bins of every position, as one list.
  function automatic void group_bin(input logic [6:0] index, output ctx_id_t id, output logic bin);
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

  // Luma mode codes of the current CU.
  bly_luma_mode_t            cu_mode;
  logic           [5:0]      cu_left;
  logic           [5:0]      cu_above;
  logic           [2:0][5:0] cu_mpm;
  logic                      cu_in_mpm;
  logic           [1:0]      cu_mpm_index;
  logic           [5:0]      cu_remainder;
  logic           [3:0]      cu_next;
  logic                      cu_last;
  logic           [3:0]      tu_next_block;
  logic                      tu_last_luma;

  always_comb begin
    cu_mode = decide_recon_decision.luma_mode[cu_block];
    cu_left = (block_x(cu_block) != 2'd0) ? block_mode[
        block_at(block_x(cu_block)-2'd1, block_y(cu_block))] : left_modes[block_y(cu_block)];
    cu_above = (block_y(cu_block) != 2'd0) ?
        block_mode[block_at(block_x(cu_block), block_y(cu_block)-2'd1)] : MODE_DC;
    cu_mpm = mpm_list(cu_left, cu_above);
    cu_in_mpm = 1'b0;
    cu_mpm_index = '0;
    cu_remainder = cu_mode.index;
    for (int index = 2; index >= 0; index--) begin
      if (cu_mpm[index] == cu_mode.index) begin
        cu_in_mpm    = 1'b1;
        cu_mpm_index = 2'(index);
      end
      if (cu_mpm[index] < cu_mode.index) cu_remainder = cu_remainder - 6'd1;
    end
    cu_next = cu_block;
    cu_last = 1'b1;
    for (int block = BLOCKS - 1; block >= 0; block--) begin
      if (cu_start[block] && 4'(block) > cu_block) begin
        cu_next = 4'(block);
        cu_last = 1'b0;
      end
    end
    tu_next_block = tu_block;
    tu_last_luma  = 1'b1;
    for (int block = BLOCKS - 1; block >= 0; block--) begin
      if (cu_start[block] && 4'(block) > tu_block) begin
        tu_next_block = 4'(block);
        tu_last_luma  = 1'b0;
      end
    end
  end

  // Code walker over the prepared group: codes in coding order, then the signs.
  logic [GROUP_POSITIONS:0]      code_present;
  logic [              1:0]      code_found;
  logic [              1:0][4:0] code_slot;

  always_comb begin
    code_present = {cg.sign_count != '0, cg.has_code};
    code_found   = '0;
    code_slot    = '0;
    for (int entry = GROUP_POSITIONS; entry >= 0; entry--) begin
      if (code_present[entry] && 5'(entry) >= walk_position) begin
        code_slot[1]  = code_slot[0];
        code_found[1] = code_found[0];
        code_slot[0]  = 5'(entry);
        code_found[0] = 1'b1;
      end
    end
  end

  function automatic code_t group_code(input logic [4:0] entry);
    if (entry == 5'(GROUP_POSITIONS)) begin
      return fixed_code(cg.sign_bits >> (5'd16 - cg.sign_count), int'(cg.sign_count));
    end
    return rice_code(cg.code_value[entry[3:0]], cg.code_rice[entry[3:0]]);
  endfunction

  logic tu_ready;

  always_comb begin
    case (tu_comp)
      COMP_CB: tu_ready = cb_ready;
      COMP_CR: tu_ready = cr_ready;
      default: tu_ready = luma_ready[tu_block];
    endcase
  end

  // GROUP READS
  // A group's levels arrive two cycles after its read, so the last group is read as its TU
  // starts and every other group during the preparation of the one before it.
  logic [3:0] read_group;
  logic [3:0] read_position;

  assign binarizer_coef_tu_start = active && state == ST_TU_WAIT && tu_ready;
  assign binarizer_coef_take = active && state == ST_CG_PREP;
  assign binarizer_coef_read = (binarizer_coef_tu_start && cbf_found) ||
                               (binarizer_coef_take && group != '0);
  assign read_group = (state == ST_TU_WAIT) ? last_group_found : group - 4'd1;
  assign read_position = group_position(tu_size, read_group);
  assign binarizer_coef_read_group_x = tu_group_x0 + read_position[1:0];
  assign binarizer_coef_read_group_y = tu_group_y0 + read_position[3:2];

  // STEP
  logic [  QP_W:0] qp_delta;
  logic [QP_W-1:0] qp_magnitude;
  logic [     4:0] walk_position_next;
  logic [     6:0] walk_index_next;
  logic            walk_done;
  logic            group_done;
  logic [     3:0] suffix_bits;
  int              suffix_length;
  logic [     4:0] head_left;
  logic [     6:0] group_left;

  always_comb begin
    int length_x;
    int length_y;
    length_x = (prefix_x > 3'd3) ? int'(prefix_x[2:1]) - 1 : 0;
    length_y = (prefix_y > 3'd3) ? int'(prefix_y[2:1]) - 1 : 0;
    suffix_length = length_x + length_y;
    suffix_bits   = 4'(((tu_last_x - PREFIX_MIN[prefix_x]) << length_y) |
                       (tu_last_y - PREFIX_MIN[prefix_y]));
  end

  // Bins left to walk are computed outside the state machine. Locals of a case arm would hold
  // their value in every other arm, which elaborates as a combinational loop.
  assign head_left    = head_total - 5'(walk_index);
  assign group_left   = cg.ctx_total - walk_index;
  assign qp_delta     = {1'b0, slot_qp} - {1'b0, qp_pred};
  assign qp_magnitude = qp_delta[QP_W] ? QP_W'(-qp_delta) : QP_W'(qp_delta);

  always_comb begin
    state_next         = state;
    ctx_emit           = 1'b0;
    ctx_emit_count     = '0;
    ctx_emit_id        = '0;
    ctx_emit_bin       = '0;
    push_count         = '0;
    push_code          = '0;
    walk_position_next = walk_position;
    walk_index_next    = walk_index;
    walk_done          = 1'b0;
    group_done         = 1'b0;
    ctx_final          = 1'b0;

    case (state)
      ST_HEAD: begin
        if (acc_empty) begin
          ctx_emit        = 1'b1;
          ctx_emit_count  = 4'd2;
          ctx_emit_id[0]  = CTX_ID_W'(CTX_FALLBACK);
          ctx_emit_id[1]  = CTX_ID_W'(CTX_QP_DELTA);
          ctx_emit_bin[1] = (qp_delta != '0);
          state_next      = (qp_delta != '0) ? ST_QP_CODE : ST_SPLIT;
        end
      end

      ST_QP_CODE: begin
        if (push_room) begin
          push_count          = 2'd1;
          push_code[0]        = exp_golomb(16'(qp_magnitude) - 16'd1, 3'd0, 3'd0);
          push_code[0].bits   = {qp_delta[QP_W], push_code[0].bits[CODE_W-1:1]};
          push_code[0].length = push_code[0].length + CODE_LENGTH_W'(1);
          state_next          = ST_SPLIT;
        end
      end

      ST_SPLIT: begin
        if (acc_empty) begin
          ctx_emit          = 1'b1;
          ctx_emit_id       = {UNIT_CTX_BINS{CTX_ID_W'(CTX_SPLIT8)}};
          ctx_emit_id[0]    = CTX_ID_W'(CTX_SPLIT16);
          ctx_emit_bin[0]   = split16;
          ctx_emit_bin[4:1] = split8;
          ctx_emit_count    = split16 ? 4'd5 : 4'd1;
          state_next        = ST_CU;
        end
      end

      ST_CU: begin
        if (acc_empty) begin
          ctx_emit = 1'b1;
          if (frame_mip_en) begin
            ctx_emit_id[0]  = CTX_ID_W'(CTX_MIP) + CTX_ID_W'(cu_size[cu_block]);
            ctx_emit_bin[0] = cu_mode.mip;
            ctx_emit_id[1]  = CTX_ID_W'(CTX_MPM);
            ctx_emit_bin[1] = cu_in_mpm;
            ctx_emit_count  = cu_mode.mip ? 4'd1 : 4'd2;
          end else begin
            ctx_emit_id[0]  = CTX_ID_W'(CTX_MPM);
            ctx_emit_bin[0] = cu_in_mpm;
            ctx_emit_count  = 4'd1;
          end
          state_next = ST_CU_CODE;
        end
      end

      ST_CU_CODE: begin
        if (push_room) begin
          push_count = 2'd1;
          if (frame_mip_en && cu_mode.mip) begin
            case (cu_size[cu_block])
              2'd0: push_code[0] = fixed_code({11'd0, cu_mode.transpose, cu_mode.index[3:0]}, 5);
              2'd1: push_code[0] = fixed_code({12'd0, cu_mode.transpose, cu_mode.index[2:0]}, 4);
              default: begin
                if (cu_mode.index < 6'd2) begin
                  push_code[0] = fixed_code({13'd0, cu_mode.transpose, cu_mode.index[1:0]}, 3);
                end else begin
                  push_code[0] =
                      fixed_code({12'd0, cu_mode.transpose, 3'(cu_mode.index + 6'd2)}, 4);
                end
              end
            endcase
          end else if (cu_in_mpm) begin
            push_code[0] = (cu_mpm_index == 2'd0) ? fixed_code(16'd0, 1) :
                fixed_code({14'd0, 1'b1, cu_mpm_index[1]}, 2);
          end else begin
            push_code[0] = fixed_code(16'(cu_remainder), 5);
          end
          state_next = cu_last ? (frame_chroma_420 ? ST_CHROMA : ST_TU_WAIT) : ST_CU;
        end
      end

      ST_CHROMA: begin
        if (acc_empty) begin
          ctx_emit = 1'b1;
          ctx_emit_count = 4'd1;
          ctx_emit_id[0] = CTX_ID_W'(CTX_CHROMA_MODE);
          ctx_emit_bin[0] = (decide_recon_decision.chroma_mode != CHROMA_DM);
          state_next = (decide_recon_decision.chroma_mode != CHROMA_DM) ? ST_CHROMA_CODE : ST_TU_WAIT;
        end
      end

      ST_CHROMA_CODE: begin
        if (push_room) begin
          push_count   = 2'd1;
          push_code[0] = fixed_code(16'(decide_recon_decision.chroma_mode[1:0]), 2);
          state_next   = ST_TU_WAIT;
        end
      end

      ST_TU_WAIT: begin
        walk_index_next = '0;
        if (tu_ready) state_next = cbf_found ? ST_TU_LAST : ST_TU_HEAD;
      end

      ST_TU_LAST: begin
        state_next = ST_TU_HEAD;
      end

      ST_TU_HEAD: begin
        if (acc_empty || acc_mine) begin
          ctx_emit       = 1'b1;
          ctx_emit_count = (head_left > 5'(UNIT_CTX_BINS)) ? 4'(UNIT_CTX_BINS) : 4'(head_left);
          for (int bin = 0; bin < UNIT_CTX_BINS; bin++) begin
            head_bin(5'(walk_index) + 5'(bin), ctx_emit_id[bin], ctx_emit_bin[bin]);
          end
          walk_index_next = walk_index + 7'(ctx_emit_count);
          if (tu_cbf && walk_index == '0 && suffix_length != 0) begin
            push_count   = 2'd1;
            push_code[0] = fixed_code(16'(suffix_bits), suffix_length);
          end
          if (head_left <= 5'(UNIT_CTX_BINS)) begin
            ctx_final       = 1'b1;
            walk_index_next = '0;
            if (tu_cbf) state_next = ST_CG_PREP;
            else group_done = 1'b1;
          end
        end
      end

      ST_CG_PREP: begin
        walk_index_next    = '0;
        walk_position_next = '0;
        if (prep.middle || (prep.coded && prep.flag_mode)) state_next = ST_CG_BINS;
        else state_next = ST_CG_CODES;
      end

      ST_CG_BINS: begin
        if (acc_empty || acc_mine) begin
          ctx_emit       = 1'b1;
          ctx_emit_count = (group_left > 7'(UNIT_CTX_BINS)) ? 4'(UNIT_CTX_BINS) : 4'(group_left);
          for (int bin = 0; bin < UNIT_CTX_BINS; bin++) begin
            group_bin(walk_index + 7'(bin), ctx_emit_id[bin], ctx_emit_bin[bin]);
          end
          walk_index_next = walk_index + 7'(ctx_emit_count);
          if (cg.coded && code_found[0] && push_room) begin
            push_count = code_found[1] ? 2'd2 : 2'd1;
            push_code[0] = group_code(code_slot[0]);
            push_code[1] = group_code(code_slot[1]);
            walk_position_next = (code_found[1] ? code_slot[1] : code_slot[0]) + 5'd1;
          end
          if (group_left <= 7'(UNIT_CTX_BINS)) begin
            ctx_final       = 1'b1;
            walk_index_next = '0;
            if (!cg.coded) group_done = 1'b1;
            else state_next = ST_CG_CODES;
          end
        end
      end

      ST_CG_CODES: begin
        if (code_found[0] == 1'b0) begin
          group_done = 1'b1;
        end else if (push_room) begin
          push_count = code_found[1] ? 2'd2 : 2'd1;
          push_code[0] = group_code(code_slot[0]);
          push_code[1] = group_code(code_slot[1]);
          walk_position_next = (code_found[1] ? code_slot[1] : code_slot[0]) + 5'd1;
          if (!code_found[1] || code_slot[1] == 5'(GROUP_POSITIONS)) group_done = 1'b1;
        end
      end

      ST_FINISH: begin
        if (acc_empty) state_next = ST_DONE;
      end

      default: begin
      end
    endcase

    // next group of the TU, or the next TU once group 0 or a zero cbf is done
    if (group_done) begin
      if (group == '0 || !tu_cbf) begin
        walk_done = 1'b1;
        if (tu_comp == COMP_Y && tu_last_luma) state_next = ST_FINISH;
        else state_next = ST_TU_WAIT;
      end else begin
        state_next = ST_CG_PREP;
      end
    end
  end

  // SEQUENCING
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      cu_block      <= '0;
      tu_comp       <= COMP_Y;
      tu_block      <= '0;
      tu_cbf        <= 1'b0;
      tu_last_group <= '0;
      tu_last_pos   <= '0;
      tu_last_x     <= '0;
      tu_last_y     <= '0;
      walk_index    <= '0;
      walk_position <= '0;
      group         <= '0;
      dq_state      <= '0;
      bypass_mode   <= 1'b0;
      ctx_bins      <= '0;
    end else if (slot_start) begin
      state         <= ST_HEAD;
      cu_block      <= '0;
      tu_comp       <= frame_chroma_420 ? COMP_CB : COMP_Y;
      tu_block      <= '0;
      walk_index    <= '0;
      walk_position <= '0;
      bypass_mode   <= 1'b0;
      ctx_bins      <= '0;
    end else if (active) begin
      state         <= state_next;
      walk_index    <= walk_index_next;
      walk_position <= walk_position_next;
      if (ctx_emit) ctx_bins <= ctx_bins + CTX_COUNT_W'(ctx_emit_count);
      if (state == ST_CU_CODE && state_next != ST_CU_CODE) cu_block <= cu_next;
      if (state == ST_TU_WAIT && state_next != ST_TU_WAIT) begin
        tu_cbf        <= cbf_found;
        tu_last_group <= last_group_found;
        group         <= last_group_found;
        dq_state      <= '0;
      end
      if (state == ST_TU_LAST) begin
        logic [3:0] position;
        position = group_position(tu_size, tu_last_group);
        tu_last_pos <= last_pos_found;
        tu_last_x   <= {position[1:0], SCAN4_X[last_pos_found]};
        tu_last_y   <= {position[3:2], SCAN4_Y[last_pos_found]};
      end
      if (state == ST_CG_PREP) begin
        if (prep.coded && !prep.flag_mode) bypass_mode <= 1'b1;
        if (prep.coded) dq_state <= prep.state_out;
      end
      if (group_done && !walk_done) group <= group - 4'd1;
      if (walk_done) begin
        case (tu_comp)
          COMP_CB: begin
            tu_comp <= COMP_CR;
          end
          COMP_CR: begin
            tu_comp  <= COMP_Y;
            tu_block <= '0;
          end
          default: begin
            tu_block <= tu_next_block;
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == ST_CG_PREP) cg <= prep;
  end

  // BYPASS ACCUMULATOR
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc       <= '0;
      acc_count <= '0;
    end else if (slot_start) begin
      acc       <= '0;
      acc_count <= '0;
    end else begin
      logic [BYPASS_ACC_W-1:0] drained;
      logic [ ACC_COUNT_W-1:0] left;
      drained = acc << drain_count;
      left    = acc_count - ACC_COUNT_W'(drain_count);
      for (int slot = 0; slot < 2; slot++) begin
        if (active && 2'(slot) < push_count) begin
          drained = drained | (BYPASS_ACC_W'({push_code[slot].bits, (BYPASS_ACC_W - CODE_W)'(0)}) >>
                               left);
          left = left + ACC_COUNT_W'(push_code[slot].length);
        end
      end
      acc       <= drained;
      acc_count <= left;
    end
  end

  // TU READINESS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      luma_ready <= '0;
      cb_ready   <= 1'b0;
      cr_ready   <= 1'b0;
    end else if (slot_start) begin
      luma_ready <= '0;
      cb_ready   <= 1'b0;
      cr_ready   <= 1'b0;
    end else if (recon_ec_tu_valid) begin
      case (recon_ec_tu.comp)
        COMP_CB: cb_ready <= 1'b1;
        COMP_CR: cr_ready <= 1'b1;
        default: luma_ready[block_at(recon_ec_tu.x0[3:2], recon_ec_tu.y0[3:2])] <= 1'b1;
      endcase
    end
  end

  // PREDICTION STATE ACROSS CTUS
  logic [3:0][5:0] right_modes;

  always_comb begin
    for (int row = 0; row < 4; row++) right_modes[row] = block_mode[block_at(2'd3, 2'(row))];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qp_pred    <= QP_W'(QP_PRED_START);
      left_modes <= {4{MODE_DC}};
    end else if (slot_start && seq_recon_slot.token.first_col) begin
      qp_pred    <= QP_W'(QP_PRED_START);
      left_modes <= {4{MODE_DC}};
    end else if (commit_binarizer_valid) begin
      if (commit_binarizer_fallback) begin
        left_modes <= {4{MODE_DC}};
      end else begin
        qp_pred    <= slot_qp;
        left_modes <= right_modes;
      end
    end
  end

  // OUTPUT UNIT
  always_comb begin
    binarizer_grouper_unit = '0;
    binarizer_grouper_valid = active && (ctx_emit || drain_enable);
    binarizer_grouper_unit.bypass_count = drain_count;
    binarizer_grouper_unit.bypass_bins  = acc[BYPASS_ACC_W-1-:UNIT_BYPASS_BINS] &
        ~({UNIT_BYPASS_BINS{1'b1}} >> drain_count);
    if (ctx_emit) begin
      binarizer_grouper_unit.ctx_count = ctx_emit_count;
      binarizer_grouper_unit.ctx_id    = ctx_emit_id;
      binarizer_grouper_unit.ctx_bin   = ctx_emit_bin;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_mine <= 1'b0;
    end else if (slot_start) begin
      acc_mine <= 1'b0;
    end else if (active) begin
      if (ctx_final) acc_mine <= 1'b0;
      else if (push_count != '0 && (state == ST_CG_BINS || state == ST_TU_HEAD)) acc_mine <= 1'b1;
    end
  end

  assign binarizer_grouper_done    = (state == ST_DONE);
  assign binarizer_commit_ctx_bins = ctx_bins;

endmodule
