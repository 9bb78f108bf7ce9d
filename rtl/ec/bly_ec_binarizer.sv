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

  // SLOT
  // Binarization runs from count 0 to COMMIT_COUNT - 2. Past count 0 the flag comes from a register
  // that takes the next count's value, which holds because the slot counter steps by one. The bin
  // output sees only that register, so the slot input reaches the bypass accumulator through the
  // slot start alone, and every register there is cleared by the slot start at count 0.
  logic slot_start;
  logic active;  // binarization stops before the commit
  logic active_after_start;

  assign slot_start = seq_recon_slot.start && seq_recon_slot.busy;
  assign active = slot_start || active_after_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_after_start <= 1'b0;
    end else begin
      active_after_start <= seq_recon_slot.busy &&
          (seq_recon_slot.count < SLOT_COUNT_W'(COMMIT_COUNT - 2));
    end
  end

  // DECISION RECORD AND CODING FLAGS
  // The record and the frame's coding flags are stable from count 0, so they are registered at the
  // slot start and every syntax step reads the copies. The first read is at count 2, and only the
  // slot start itself takes the chroma format from the port.
  bly_decision_t decision;
  logic          chroma_420;
  logic          mip_en;
  logic          mts_en;
  logic          dq_en;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decision   <= '0;
      chroma_420 <= 1'b0;
      mip_en     <= 1'b0;
      mts_en     <= 1'b0;
      dq_en      <= 1'b0;
    end else if (slot_start) begin
      decision   <= decide_recon_decision;
      chroma_420 <= frame_chroma_420;
      mip_en     <= frame_mip_en;
      mts_en     <= frame_mts_en;
      dq_en      <= frame_dq_en;
    end
  end

  // REGISTERS
  state_e state;
  logic [3:0] cu_block;
  bly_comp_e tu_comp;
  logic [3:0] tu_block;
  logic tu_cbf;
  logic [3:0] tu_last_group;
  logic [3:0] group_start;  // scan position of the group's first level
  logic group_last;  // the group is the TU's last
  logic group_zero;
  logic [3:0] tu_last_x;
  logic [3:0] tu_last_y;
  logic [6:0] walk_index;
  logic [4:0] walk_position;
  logic [3:0] group;
  logic [1:0] dq_state;
  logic bypass_mode;
  logic [CTX_COUNT_W-1:0] ctx_bins;
  logic [BLOCKS-1:0] luma_ready;
  logic cb_ready;
  logic cr_ready;

  // PREDICTION SYNTAX
  logic cu_sequencer_qp_coded;
  code_t cu_sequencer_qp_code;
  logic [3:0] cu_sequencer_mode_count;
  logic [1:0][CTX_ID_W-1:0] cu_sequencer_mode_ctx_id;
  logic [1:0] cu_sequencer_mode_ctx_bin;
  code_t cu_sequencer_mode_code;
  logic [3:0] cu_sequencer_next;
  logic cu_sequencer_last;
  logic [1:0] cu_sequencer_tu_size;
  logic [3:0] cu_sequencer_tu_next;
  logic cu_sequencer_tu_last;
  logic [RESERVE_W-1:0] cu_sequencer_reserve;

  bly_ec_cu_syntax u_cu_syntax (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .slot_start               (slot_start),
      .token_qp                 (seq_recon_slot.token.qp),
      .token_first_col          (seq_recon_slot.token.first_col),
      .frame_mip_en             (mip_en),
      .decide_recon_decision    (decision),
      .commit_binarizer_valid   (commit_binarizer_valid),
      .commit_binarizer_fallback(commit_binarizer_fallback),
      .sequencer_cu_block       (cu_block),
      .sequencer_cu_tu_comp     (tu_comp),
      .sequencer_cu_tu_block    (tu_block),
      .cu_sequencer_qp_coded    (cu_sequencer_qp_coded),
      .cu_sequencer_qp_code     (cu_sequencer_qp_code),
      .cu_sequencer_mode_count  (cu_sequencer_mode_count),
      .cu_sequencer_mode_ctx_id (cu_sequencer_mode_ctx_id),
      .cu_sequencer_mode_ctx_bin(cu_sequencer_mode_ctx_bin),
      .cu_sequencer_mode_code   (cu_sequencer_mode_code),
      .cu_sequencer_next        (cu_sequencer_next),
      .cu_sequencer_last        (cu_sequencer_last),
      .cu_sequencer_tu_size     (cu_sequencer_tu_size),
      .cu_sequencer_tu_next     (cu_sequencer_tu_next),
      .cu_sequencer_tu_last     (cu_sequencer_tu_last),
      .cu_sequencer_reserve     (cu_sequencer_reserve)
  );

  // CURRENT TU
  logic                 tu_chroma;
  logic [          1:0] tu_size;  // log2 size less 2
  logic [          1:0] tu_group_x0;  // TU origin in groups of the plane
  logic [          1:0] tu_group_y0;
  logic [          3:0] tu_groups_m1;
  logic [RESERVE_W-1:0] group_reserve;

  assign tu_chroma = (tu_comp != COMP_Y);
  assign tu_size   = tu_chroma ? 2'd1 : cu_sequencer_tu_size;

  always_comb begin
    tu_group_x0 = tu_chroma ? 2'd0 : block_x(tu_block);
    tu_group_y0 = tu_chroma ? 2'd0 : block_y(tu_block);
    tu_groups_m1 = (tu_size == 2'd0) ? 4'd0 : (tu_size == 2'd1) ? 4'd3 : 4'd15;
    group_reserve = tu_chroma ? RESERVE_W'(GROUP_RESERVE_CHROMA) :
        (tu_size == 2'd1) ? RESERVE_W'(GROUP_RESERVE_LUMA8) :
        (tu_size == 2'd2) ? RESERVE_W'(GROUP_RESERVE_LUMA16) : '0;
  end

  // The reserve is taken from a register. A TU starts at least two cycles before its first group
  // is prepared, so the register always holds the reserve of the current TU by then.
  logic [RESERVE_W-1:0] tu_reserve_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tu_reserve_q <= '0;
    end else begin
      tu_reserve_q <= cu_sequencer_reserve + group_reserve;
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

  // TU HEAD
  logic  [              4:0]               head_sequencer_left;
  logic  [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] head_sequencer_ctx_id;
  logic  [UNIT_CTX_BINS-1:0]               head_sequencer_ctx_bin;
  logic                                    head_sequencer_suffix_valid;
  code_t                                   head_sequencer_suffix;

  bly_ec_tu_head u_tu_head (
      .tu_comp                    (tu_comp),
      .tu_size                    (tu_size),
      .tu_cbf                     (tu_cbf),
      .tu_last_x                  (tu_last_x),
      .tu_last_y                  (tu_last_y),
      .tu_mts                     (decision.mts[tu_block]),
      .frame_mts_en               (mts_en),
      .sequencer_head_index       (5'(walk_index)),
      .head_sequencer_left        (head_sequencer_left),
      .head_sequencer_ctx_id      (head_sequencer_ctx_id),
      .head_sequencer_ctx_bin     (head_sequencer_ctx_bin),
      .head_sequencer_suffix_valid(head_sequencer_suffix_valid),
      .head_sequencer_suffix      (head_sequencer_suffix)
  );

  // COEFFICIENT GROUPS
  logic                                    groups_sequencer_middle;
  logic                                    groups_sequencer_coded;
  logic                                    groups_sequencer_flag_mode;
  logic  [              1:0]               groups_sequencer_state;
  logic                                    groups_sequencer_list_coded;
  logic  [              6:0]               groups_sequencer_list_left;
  logic  [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] groups_sequencer_ctx_id;
  logic  [UNIT_CTX_BINS-1:0]               groups_sequencer_ctx_bin;
  logic                                    groups_sequencer_code_found;
  logic  [              1:0]               groups_sequencer_code_count;
  code_t [              1:0]               groups_sequencer_code;
  logic  [              4:0]               groups_sequencer_code_next;
  logic                                    groups_sequencer_code_final;

  bly_ec_group_bins u_group_bins (
      .clk                        (clk),
      .frame_dq_en                (dq_en),
      .tu_comp                    (tu_comp),
      .tu_size                    (tu_size),
      .tu_group_x0                (tu_group_x0),
      .tu_group_y0                (tu_group_y0),
      .tu_group_nonzero           (tu_group_nonzero),
      .group_last                 (group_last),
      .group_zero                 (group_zero),
      .group_start                (group_start),
      .group                      (group),
      .dq_state                   (dq_state),
      .bypass_mode                (bypass_mode),
      .ctx_bins                   (ctx_bins),
      .reserve                    (tu_reserve_q),
      .luma_nonzero               (coef_binarizer_luma_nonzero),
      .cb_nonzero                 (coef_binarizer_cb_nonzero),
      .cr_nonzero                 (coef_binarizer_cr_nonzero),
      .window                     (coef_binarizer_window),
      .sequencer_groups_take      (state == ST_CG_PREP),
      .sequencer_groups_index     (walk_index),
      .sequencer_groups_position  (walk_position),
      .groups_sequencer_middle    (groups_sequencer_middle),
      .groups_sequencer_coded     (groups_sequencer_coded),
      .groups_sequencer_flag_mode (groups_sequencer_flag_mode),
      .groups_sequencer_state     (groups_sequencer_state),
      .groups_sequencer_list_coded(groups_sequencer_list_coded),
      .groups_sequencer_list_left (groups_sequencer_list_left),
      .groups_sequencer_ctx_id    (groups_sequencer_ctx_id),
      .groups_sequencer_ctx_bin   (groups_sequencer_ctx_bin),
      .groups_sequencer_code_found(groups_sequencer_code_found),
      .groups_sequencer_code_count(groups_sequencer_code_count),
      .groups_sequencer_code      (groups_sequencer_code),
      .groups_sequencer_code_next (groups_sequencer_code_next),
      .groups_sequencer_code_final(groups_sequencer_code_final)
  );

  // TU READINESS
  logic tu_ready;

  always_comb begin
    case (tu_comp)
      COMP_CB: tu_ready = cb_ready;
      COMP_CR: tu_ready = cr_ready;
      default: tu_ready = luma_ready[tu_block];
    endcase
  end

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

  // GROUP READS
  // A group's levels arrive two cycles after its read, so the last group is read as its TU
  // starts and every other group during the preparation of the one before it.
  logic [3:0] read_group;
  logic [3:0] read_position;

  assign binarizer_coef_tu_start = active && state == ST_TU_WAIT && tu_ready;
  assign binarizer_coef_take = active && state == ST_CG_PREP;
  assign binarizer_coef_read = (binarizer_coef_tu_start && cbf_found) ||
                               (binarizer_coef_take && !group_zero);
  assign read_group = (state == ST_TU_WAIT) ? last_group_found : group - 4'd1;
  assign read_position = group_position(tu_size, read_group);
  assign binarizer_coef_read_group_x = tu_group_x0 + read_position[1:0];
  assign binarizer_coef_read_group_y = tu_group_y0 + read_position[3:2];

  // STEP
  logic                                     output_sequencer_empty;
  logic                                     output_sequencer_room;
  logic                                     output_sequencer_list_owned;
  state_e                                   state_next;
  logic                                     ctx_emit;
  logic   [              3:0]               ctx_emit_count;
  logic   [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] ctx_emit_id;
  logic   [UNIT_CTX_BINS-1:0]               ctx_emit_bin;
  logic   [              1:0]               push_count;
  code_t  [              1:0]               push_code;
  logic                                     ctx_final;  // last context-coded unit of a list
  logic   [              4:0]               walk_position_next;
  logic   [              6:0]               walk_index_next;
  logic                                     walk_done;
  logic                                     group_done;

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
        if (output_sequencer_empty) begin
          ctx_emit        = 1'b1;
          ctx_emit_count  = 4'd2;
          ctx_emit_id[0]  = CTX_ID_W'(CTX_FALLBACK);
          ctx_emit_id[1]  = CTX_ID_W'(CTX_QP_DELTA);
          ctx_emit_bin[1] = cu_sequencer_qp_coded;
          state_next      = cu_sequencer_qp_coded ? ST_QP_CODE : ST_SPLIT;
        end
      end

      ST_QP_CODE: begin
        if (output_sequencer_room) begin
          push_count   = 2'd1;
          push_code[0] = cu_sequencer_qp_code;
          state_next   = ST_SPLIT;
        end
      end

      ST_SPLIT: begin
        if (output_sequencer_empty) begin
          ctx_emit          = 1'b1;
          ctx_emit_id       = {UNIT_CTX_BINS{CTX_ID_W'(CTX_SPLIT8)}};
          ctx_emit_id[0]    = CTX_ID_W'(CTX_SPLIT16);
          ctx_emit_bin[0]   = decision.split16;
          ctx_emit_bin[4:1] = decision.split8;
          ctx_emit_count    = decision.split16 ? 4'd5 : 4'd1;
          state_next        = ST_CU;
        end
      end

      ST_CU: begin
        if (output_sequencer_empty) begin
          ctx_emit          = 1'b1;
          ctx_emit_count    = cu_sequencer_mode_count;
          ctx_emit_id[1:0]  = cu_sequencer_mode_ctx_id;
          ctx_emit_bin[1:0] = cu_sequencer_mode_ctx_bin;
          state_next        = ST_CU_CODE;
        end
      end

      ST_CU_CODE: begin
        if (output_sequencer_room) begin
          push_count   = 2'd1;
          push_code[0] = cu_sequencer_mode_code;
          state_next   = cu_sequencer_last ? (chroma_420 ? ST_CHROMA : ST_TU_WAIT) : ST_CU;
        end
      end

      ST_CHROMA: begin
        if (output_sequencer_empty) begin
          ctx_emit = 1'b1;
          ctx_emit_count = 4'd1;
          ctx_emit_id[0] = CTX_ID_W'(CTX_CHROMA_MODE);
          ctx_emit_bin[0] = (decision.chroma_mode != CHROMA_DM);
          state_next = (decision.chroma_mode != CHROMA_DM) ? ST_CHROMA_CODE : ST_TU_WAIT;
        end
      end

      ST_CHROMA_CODE: begin
        if (output_sequencer_room) begin
          push_count   = 2'd1;
          push_code[0] = fixed_code(16'(decision.chroma_mode[1:0]), 2);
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
        if (output_sequencer_empty || output_sequencer_list_owned) begin
          ctx_emit = 1'b1;
          ctx_emit_count = (head_sequencer_left > 5'(UNIT_CTX_BINS)) ? 4'(UNIT_CTX_BINS) :
              4'(head_sequencer_left);
          ctx_emit_id = head_sequencer_ctx_id;
          ctx_emit_bin = head_sequencer_ctx_bin;
          walk_index_next = walk_index + 7'(ctx_emit_count);
          if (head_sequencer_suffix_valid) begin
            push_count   = 2'd1;
            push_code[0] = head_sequencer_suffix;
          end
          if (head_sequencer_left <= 5'(UNIT_CTX_BINS)) begin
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
        if (groups_sequencer_middle || (groups_sequencer_coded && groups_sequencer_flag_mode)) begin
          state_next = ST_CG_BINS;
        end else begin
          state_next = ST_CG_CODES;
        end
      end

      ST_CG_BINS: begin
        if (output_sequencer_empty || output_sequencer_list_owned) begin
          ctx_emit = 1'b1;
          ctx_emit_count = (groups_sequencer_list_left > 7'(UNIT_CTX_BINS)) ? 4'(UNIT_CTX_BINS) :
              4'(groups_sequencer_list_left);
          ctx_emit_id = groups_sequencer_ctx_id;
          ctx_emit_bin = groups_sequencer_ctx_bin;
          walk_index_next = walk_index + 7'(ctx_emit_count);
          if (groups_sequencer_list_coded && groups_sequencer_code_found && output_sequencer_room)
          begin
            push_count         = groups_sequencer_code_count;
            push_code          = groups_sequencer_code;
            walk_position_next = groups_sequencer_code_next;
          end
          if (groups_sequencer_list_left <= 7'(UNIT_CTX_BINS)) begin
            ctx_final       = 1'b1;
            walk_index_next = '0;
            if (!groups_sequencer_list_coded) group_done = 1'b1;
            else state_next = ST_CG_CODES;
          end
        end
      end

      ST_CG_CODES: begin
        if (!groups_sequencer_code_found) begin
          group_done = 1'b1;
        end else if (output_sequencer_room) begin
          push_count         = groups_sequencer_code_count;
          push_code          = groups_sequencer_code;
          walk_position_next = groups_sequencer_code_next;
          if (groups_sequencer_code_final) group_done = 1'b1;
        end
      end

      ST_FINISH: begin
        if (output_sequencer_empty) state_next = ST_DONE;
      end

      default: begin
      end
    endcase

    // next group of the TU, or the next TU once group 0 or a zero cbf is done
    if (group_done) begin
      if (group_zero || !tu_cbf) begin
        walk_done = 1'b1;
        if (tu_comp == COMP_Y && cu_sequencer_tu_last) state_next = ST_FINISH;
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
      group_start   <= '0;
      group_last    <= 1'b0;
      group_zero    <= 1'b0;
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
      if (state == ST_CU_CODE && state_next != ST_CU_CODE) cu_block <= cu_sequencer_next;
      if (state == ST_TU_WAIT && state_next != ST_TU_WAIT) begin
        tu_cbf        <= cbf_found;
        tu_last_group <= last_group_found;
        group         <= last_group_found;
        group_last    <= 1'b1;
        group_zero    <= (last_group_found == '0);
        dq_state      <= '0;
      end
      if (state == ST_TU_LAST) begin
        logic [3:0] position;
        position = group_position(tu_size, tu_last_group);
        group_start <= coef_binarizer_last_pos;
        tu_last_x   <= {position[1:0], SCAN4_X[coef_binarizer_last_pos]};
        tu_last_y   <= {position[3:2], SCAN4_Y[coef_binarizer_last_pos]};
      end
      if (state == ST_CG_PREP) begin
        if (groups_sequencer_coded && !groups_sequencer_flag_mode) bypass_mode <= 1'b1;
        if (groups_sequencer_coded) dq_state <= groups_sequencer_state;
      end
      if (group_done && !walk_done) begin
        group       <= group - 4'd1;
        group_start <= 4'd15;
        group_last  <= 1'b0;
        group_zero  <= (group == 4'd1);
      end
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
            tu_block <= cu_sequencer_tu_next;
          end
        endcase
      end
    end
  end

  // BIN OUTPUT
  bly_ec_bin_output u_bin_output (
      .clk(clk),
      .rst_n(rst_n),
      .slot_start(slot_start),
      .active(active_after_start),
      .sequencer_output_ctx_valid(ctx_emit),
      .sequencer_output_ctx_count(ctx_emit_count),
      .sequencer_output_ctx_id(ctx_emit_id),
      .sequencer_output_ctx_bin(ctx_emit_bin),
      .sequencer_output_push_count(push_count),
      .sequencer_output_push_code(push_code),
      .sequencer_output_list_push(push_count != '0 && (state == ST_CG_BINS || state == ST_TU_HEAD)),
      .sequencer_output_list_final(ctx_final),
      .output_sequencer_empty(output_sequencer_empty),
      .output_sequencer_room(output_sequencer_room),
      .output_sequencer_list_owned(output_sequencer_list_owned),
      .binarizer_grouper_valid(binarizer_grouper_valid),
      .binarizer_grouper_unit(binarizer_grouper_unit)
  );

  assign binarizer_grouper_done    = (state == ST_DONE);
  assign binarizer_commit_ctx_bins = ctx_bins;

endmodule
