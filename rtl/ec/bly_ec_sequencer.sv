// Syntax sequencer of the binarizer: the step through prediction syntax, TUs and coefficient groups.
module bly_ec_sequencer
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_start,
    input logic active,
    input logic frame_chroma_420,
    input logic chroma_420,
    // Only the partition and the chroma mode are coded from here.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_decision_t decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic cu_sequencer_qp_coded,
    input code_t cu_sequencer_qp_code,
    input logic [3:0] cu_sequencer_mode_count,
    input logic [1:0][CTX_ID_W-1:0] cu_sequencer_mode_ctx_id,
    input logic [1:0] cu_sequencer_mode_ctx_bin,
    input code_t cu_sequencer_mode_code,
    input logic [3:0] cu_sequencer_next,
    input logic cu_sequencer_last,
    input logic [3:0] cu_sequencer_tu_next,
    input logic cu_sequencer_tu_last,
    input logic [1:0] tu_size,
    input logic setup_sequencer_ready,
    input logic setup_sequencer_cbf,
    input logic [3:0] setup_sequencer_last_group,
    input logic [3:0] coef_binarizer_last_pos,
    input logic [4:0] head_sequencer_left,
    input logic [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] head_sequencer_ctx_id,
    input logic [UNIT_CTX_BINS-1:0] head_sequencer_ctx_bin,
    input logic head_sequencer_suffix_valid,
    input code_t head_sequencer_suffix,
    input logic groups_sequencer_middle,
    input logic groups_sequencer_coded,
    input logic groups_sequencer_flag_mode,
    input logic [1:0] groups_sequencer_state,
    input logic groups_sequencer_list_coded,
    input logic [6:0] groups_sequencer_list_left,
    input logic [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] groups_sequencer_ctx_id,
    input logic [UNIT_CTX_BINS-1:0] groups_sequencer_ctx_bin,
    input logic groups_sequencer_code_found,
    input logic [1:0] groups_sequencer_code_count,
    input code_t [1:0] groups_sequencer_code,
    input logic [4:0] groups_sequencer_code_next,
    input logic groups_sequencer_code_final,
    input logic output_sequencer_empty,
    input logic output_sequencer_room,
    input logic output_sequencer_list_owned,
    output logic sequencer_setup_wait,  // waiting for the TU
    output logic sequencer_setup_last,  // reading the TU's last position
    output logic sequencer_setup_take,  // preparing a group
    output logic [3:0] cu_block,
    output bly_comp_e tu_comp,
    output logic [3:0] tu_block,
    output logic tu_cbf,
    output logic [3:0] tu_last_group,
    output logic [3:0] group_start,  // scan position of the group's first level
    output logic group_last,  // the group is the TU's last
    output logic group_zero,
    output logic [3:0] tu_last_x,
    output logic [3:0] tu_last_y,
    output logic [6:0] walk_index,
    output logic [4:0] walk_position,
    output logic [3:0] group,
    output logic [1:0] dq_state,
    output logic bypass_mode,
    output logic [CTX_COUNT_W-1:0] ctx_bins,
    output logic sequencer_output_ctx_valid,
    output logic [3:0] sequencer_output_ctx_count,
    output logic [UNIT_CTX_BINS-1:0][CTX_ID_W-1:0] sequencer_output_ctx_id,
    output logic [UNIT_CTX_BINS-1:0] sequencer_output_ctx_bin,
    output logic [1:0] sequencer_output_push_count,
    output code_t [1:0] sequencer_output_push_code,
    output logic sequencer_output_list_push,
    output logic sequencer_output_list_final,
    output logic sequencer_done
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

  state_e                                   state;

  // STEP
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
        if (setup_sequencer_ready) state_next = setup_sequencer_cbf ? ST_TU_LAST : ST_TU_HEAD;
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
        tu_cbf        <= setup_sequencer_cbf;
        tu_last_group <= setup_sequencer_last_group;
        group         <= setup_sequencer_last_group;
        group_last    <= 1'b1;
        group_zero    <= (setup_sequencer_last_group == '0);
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

  // OUTPUTS
  assign sequencer_setup_wait = (state == ST_TU_WAIT);
  assign sequencer_setup_last = (state == ST_TU_LAST);
  assign sequencer_setup_take = (state == ST_CG_PREP);
  assign sequencer_output_ctx_valid = ctx_emit;
  assign sequencer_output_ctx_count = ctx_emit_count;
  assign sequencer_output_ctx_id = ctx_emit_id;
  assign sequencer_output_ctx_bin = ctx_emit_bin;
  assign sequencer_output_push_count = push_count;
  assign sequencer_output_push_code = push_code;
  assign sequencer_output_list_push  = push_count != '0 && (state == ST_CG_BINS || state == ST_TU_HEAD);
  assign sequencer_output_list_final = ctx_final;
  assign sequencer_done = (state == ST_DONE);

endmodule
