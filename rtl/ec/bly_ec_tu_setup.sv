// TU setup of the binarizer: geometry, group flags, readiness and coefficient group reads.
module bly_ec_tu_setup
  import bly_pkg::*;
  import bly_ec_pkg::*;
  import bly_ec_bin_pkg::*;
  import bly_ec_tables_pkg::*;
(
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             slot_start,
    input  logic                             active,
    input  logic                             recon_ec_tu_valid,
    // The TU size follows from the partition.
    /* verilator lint_off UNUSEDSIGNAL */
    input  bly_tu_desc_t                     recon_ec_tu,
    /* verilator lint_on UNUSEDSIGNAL */
    input  bly_comp_e                        tu_comp,
    input  logic         [              3:0] tu_block,
    input  logic         [              3:0] tu_last_group,
    input  logic         [              3:0] group,
    input  logic                             group_zero,
    input  logic                             sequencer_setup_wait,
    input  logic                             sequencer_setup_last,
    input  logic                             sequencer_setup_take,
    input  logic         [              1:0] cu_setup_tu_size,
    input  logic         [    RESERVE_W-1:0] cu_setup_reserve,
    input  logic         [  GROUPS_LUMA-1:0] coef_binarizer_luma_nonzero,
    input  logic         [GROUPS_CHROMA-1:0] coef_binarizer_cb_nonzero,
    input  logic         [GROUPS_CHROMA-1:0] coef_binarizer_cr_nonzero,
    output logic         [              1:0] tu_size,                      // log2 size less 2
    output logic         [              1:0] tu_group_x0,                  // TU origin in groups
    output logic         [              1:0] tu_group_y0,
    output logic         [    RESERVE_W-1:0] tu_reserve_q,
    output logic         [  GROUPS_LUMA-1:0] tu_group_nonzero,             // in scan order
    output logic                             setup_sequencer_ready,
    output logic                             setup_sequencer_cbf,
    output logic         [              3:0] setup_sequencer_last_group,
    output logic         [              1:0] binarizer_coef_group_x,
    output logic         [              1:0] binarizer_coef_group_y,
    output logic                             binarizer_coef_read,
    output logic         [              1:0] binarizer_coef_read_group_x,
    output logic         [              1:0] binarizer_coef_read_group_y,
    output logic                             binarizer_coef_tu_start,
    output logic                             binarizer_coef_take
);

  // CURRENT TU
  logic                 tu_chroma;
  logic [          3:0] tu_groups_m1;
  logic [RESERVE_W-1:0] group_reserve;

  assign tu_chroma = (tu_comp != COMP_Y);
  assign tu_size   = tu_chroma ? 2'd1 : cu_setup_tu_size;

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
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tu_reserve_q <= '0;
    end else begin
      tu_reserve_q <= cu_setup_reserve + group_reserve;
    end
  end

  // GROUP FLAGS AND LAST GROUP
  always_comb begin
    setup_sequencer_last_group = '0;
    setup_sequencer_cbf        = 1'b0;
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
        setup_sequencer_last_group = 4'(index);
        setup_sequencer_cbf        = 1'b1;
      end
    end
  end

  // WINDOW ADDRESS
  logic [3:0] window_group;
  logic [3:0] window_position;

  assign window_group           = sequencer_setup_last ? tu_last_group : group;
  assign window_position        = group_position(tu_size, window_group);
  assign binarizer_coef_group_x = tu_group_x0 + window_position[1:0];
  assign binarizer_coef_group_y = tu_group_y0 + window_position[3:2];

  // TU READINESS
  logic [BLOCKS-1:0] luma_ready;
  logic              cb_ready;
  logic              cr_ready;

  always_comb begin
    case (tu_comp)
      COMP_CB: setup_sequencer_ready = cb_ready;
      COMP_CR: setup_sequencer_ready = cr_ready;
      default: setup_sequencer_ready = luma_ready[tu_block];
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

  assign binarizer_coef_tu_start = active && sequencer_setup_wait && setup_sequencer_ready;
  assign binarizer_coef_take = active && sequencer_setup_take;
  assign binarizer_coef_read = (binarizer_coef_tu_start && setup_sequencer_cbf) ||
                               (binarizer_coef_take && !group_zero);
  assign read_group = sequencer_setup_wait ? setup_sequencer_last_group : group - 4'd1;
  assign read_position = group_position(tu_size, read_group);
  assign binarizer_coef_read_group_x = tu_group_x0 + read_position[1:0];
  assign binarizer_coef_read_group_y = tu_group_y0 + read_position[3:2];

endmodule
