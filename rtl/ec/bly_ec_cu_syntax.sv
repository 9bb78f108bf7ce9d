// Prediction syntax of the binarizer: partition, QP delta and luma mode codes of the CTU.
module bly_ec_cu_syntax
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic slot_start,
    input logic [QP_W-1:0] token_qp,
    input logic token_first_col,
    input logic frame_mip_en,
    // The chroma mode and QP are coded by the sequencer.
    /* verilator lint_off UNUSEDSIGNAL */
    input bly_decision_t decide_recon_decision,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic commit_binarizer_valid,
    input logic commit_binarizer_fallback,
    input logic [3:0] sequencer_cu_block,
    input bly_comp_e sequencer_cu_tu_comp,
    input logic [3:0] sequencer_cu_tu_block,
    output logic cu_sequencer_qp_coded,
    output code_t cu_sequencer_qp_code,
    output logic [3:0] cu_sequencer_mode_count,
    output logic [1:0][CTX_ID_W-1:0] cu_sequencer_mode_ctx_id,
    output logic [1:0] cu_sequencer_mode_ctx_bin,
    output code_t cu_sequencer_mode_code,
    output logic [3:0] cu_sequencer_next,
    output logic cu_sequencer_last,
    output logic [1:0] cu_sequencer_tu_size,  // of the luma TU, log2 less 2
    output logic [3:0] cu_sequencer_tu_next,
    output logic cu_sequencer_tu_last,
    output logic [RESERVE_W-1:0] cu_sequencer_reserve
);

  // PARTITION
  // The decision is stable from count 0 and its CUs are first read at count 3, so the partition
  // is decoded into registers.
  logic [BLOCKS-1:0]      cu_start;
  logic [BLOCKS-1:0][1:0] cu_size;  // log2 size less 2
  logic [BLOCKS-1:0][5:0] block_mode;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cu_start   <= '0;
      cu_size    <= '0;
      block_mode <= '0;
    end else begin
      for (int block = 0; block < BLOCKS; block++) begin
        logic [3:0] first_block;
        if (!decide_recon_decision.split16) begin
          cu_start[block] <= (block == 0);
          cu_size[block]  <= 2'd2;
          first_block = 4'd0;
        end else if (!decide_recon_decision.split8[block>>2]) begin
          cu_start[block] <= (block[1:0] == 2'd0);
          cu_size[block]  <= 2'd1;
          first_block = 4'(block & 12);
        end else begin
          cu_start[block] <= 1'b1;
          cu_size[block]  <= 2'd0;
          first_block = 4'(block);
        end
        block_mode[block] <= decide_recon_decision.luma_mode[first_block].mip ? MODE_PLANAR :
            decide_recon_decision.luma_mode[first_block].index;
      end
    end
  end

  assign cu_sequencer_tu_size = cu_size[sequencer_cu_tu_block];

  // RESERVE OF THE TUS AFTER THE CURRENT ONE
  function automatic logic [RESERVE_W-1:0] tu_reserve(input logic [1:0] size);
    case (size)
      2'd0: return RESERVE_W'(RESERVE_LUMA4);
      2'd1: return RESERVE_W'(RESERVE_LUMA8);
      default: return RESERVE_W'(RESERVE_LUMA16);
    endcase
  endfunction

  always_comb begin
    logic tu_chroma;
    tu_chroma = (sequencer_cu_tu_comp != COMP_Y);
    cu_sequencer_reserve = (sequencer_cu_tu_comp == COMP_CB) ? RESERVE_W'(RESERVE_CHROMA) : '0;
    for (int block = 0; block < BLOCKS; block++) begin
      if (cu_start[block] && (tu_chroma || (4'(block) > sequencer_cu_tu_block))) begin
        cu_sequencer_reserve = cu_sequencer_reserve + tu_reserve(cu_size[block]);
      end
    end
  end

  // QP DELTA
  logic [QP_W-1:0] slot_qp;
  logic [QP_W-1:0] qp_pred;
  logic [  QP_W:0] qp_delta;
  logic [QP_W-1:0] qp_magnitude;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_qp <= '0;
    end else if (slot_start) begin
      slot_qp <= token_qp;
    end
  end

  assign qp_delta              = {1'b0, slot_qp} - {1'b0, qp_pred};
  assign qp_magnitude          = qp_delta[QP_W] ? QP_W'(-qp_delta) : QP_W'(qp_delta);
  assign cu_sequencer_qp_coded = (qp_delta != '0);

  always_comb begin
    cu_sequencer_qp_code        = exp_golomb(16'(qp_magnitude) - 16'd1, 3'd0, 3'd0);
    cu_sequencer_qp_code.bits   = {qp_delta[QP_W], cu_sequencer_qp_code.bits[CODE_W-1:1]};
    cu_sequencer_qp_code.length = cu_sequencer_qp_code.length + CODE_LENGTH_W'(1);
  end

  // LUMA MODE OF THE CURRENT CU
  logic [3:0][5:0] left_modes;
  bly_luma_mode_t cu_mode;
  logic [5:0] cu_left;
  logic [5:0] cu_above;
  logic [2:0][5:0] cu_mpm;
  logic cu_in_mpm;
  logic [1:0] cu_mpm_index;
  logic [5:0] cu_remainder;

  always_comb begin
    cu_mode = decide_recon_decision.luma_mode[sequencer_cu_block];
    cu_left = (block_x(sequencer_cu_block) != 2'd0) ?
        block_mode[block_at(block_x(sequencer_cu_block)-2'd1, block_y(sequencer_cu_block))] :
        left_modes[block_y(sequencer_cu_block)];
    cu_above = (block_y(sequencer_cu_block) != 2'd0) ? block_mode[
        block_at(block_x(sequencer_cu_block), block_y(sequencer_cu_block)-2'd1)] : MODE_DC;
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
  end

  always_comb begin
    cu_sequencer_mode_ctx_id  = '0;
    cu_sequencer_mode_ctx_bin = '0;
    if (frame_mip_en) begin
      cu_sequencer_mode_ctx_id[0]  = CTX_ID_W'(CTX_MIP) + CTX_ID_W'(cu_size[sequencer_cu_block]);
      cu_sequencer_mode_ctx_bin[0] = cu_mode.mip;
      cu_sequencer_mode_ctx_id[1]  = CTX_ID_W'(CTX_MPM);
      cu_sequencer_mode_ctx_bin[1] = cu_in_mpm;
      cu_sequencer_mode_count      = cu_mode.mip ? 4'd1 : 4'd2;
    end else begin
      cu_sequencer_mode_ctx_id[0]  = CTX_ID_W'(CTX_MPM);
      cu_sequencer_mode_ctx_bin[0] = cu_in_mpm;
      cu_sequencer_mode_count      = 4'd1;
    end
  end

  always_comb begin
    if (frame_mip_en && cu_mode.mip) begin
      case (cu_size[sequencer_cu_block])
        2'd0:
        cu_sequencer_mode_code = fixed_code({11'd0, cu_mode.transpose, cu_mode.index[3:0]}, 5);
        2'd1:
        cu_sequencer_mode_code = fixed_code({12'd0, cu_mode.transpose, cu_mode.index[2:0]}, 4);
        default: begin
          if (cu_mode.index < 6'd2) begin
            cu_sequencer_mode_code = fixed_code({13'd0, cu_mode.transpose, cu_mode.index[1:0]}, 3);
          end else begin
            cu_sequencer_mode_code =
                fixed_code({12'd0, cu_mode.transpose, 3'(cu_mode.index + 6'd2)}, 4);
          end
        end
      endcase
    end else if (cu_in_mpm) begin
      cu_sequencer_mode_code = (cu_mpm_index == 2'd0) ? fixed_code(16'd0, 1) :
          fixed_code({14'd0, 1'b1, cu_mpm_index[1]}, 2);
    end else begin
      cu_sequencer_mode_code = fixed_code(16'(cu_remainder), 5);
    end
  end

  // NEXT CU AND NEXT LUMA TU
  always_comb begin
    cu_sequencer_next    = sequencer_cu_block;
    cu_sequencer_last    = 1'b1;
    cu_sequencer_tu_next = sequencer_cu_tu_block;
    cu_sequencer_tu_last = 1'b1;
    for (int block = BLOCKS - 1; block >= 0; block--) begin
      if (cu_start[block] && 4'(block) > sequencer_cu_block) begin
        cu_sequencer_next = 4'(block);
        cu_sequencer_last = 1'b0;
      end
      if (cu_start[block] && 4'(block) > sequencer_cu_tu_block) begin
        cu_sequencer_tu_next = 4'(block);
        cu_sequencer_tu_last = 1'b0;
      end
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
    end else if (slot_start && token_first_col) begin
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

endmodule
