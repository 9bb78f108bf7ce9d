// Two frame context entries, latched at start of frame and freed by the sequencer.
module bly_frame_ctx
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic clk,
    input logic core_rst_n,
    input logic core_rst_warn,

    input  logic                               ctrl_core_enable,
    input  bly_cfg_bank_t                      reg_ctx_bank,
    input  logic                               reg_ctx_bank_valid,
    input  logic          [FRAME_NUMBER_W-1:0] reg_ctx_frame_number,
    output logic                               ctx_reg_sof_numbered,
    output logic                               ctx_reg_bank_taken,
    output logic          [               1:0] ctx_reg_used,

    input  logic              input_ctrl_sof,
    input  logic [TIME_W-1:0] time_ns,
    output logic              ctrl_input_sof_grant,
    output logic              ctrl_input_sof_ctx,

    input  logic [1:0] seq_ctrl_ctx_release,
    output logic [1:0] ctrl_seq_ctx_open,

    output bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    output logic                 core_ctrl_busy,
    output logic                 ctx_ctrl_config_error,
    output logic                 ctx_ctrl_no_free_context
);

  logic [1:0] used_q;
  logic       sof;
  logic       any_free;
  logic       free_index;

  // START OF FRAME
  // A start of frame in the warning cycle of either reset is refused, so no entry latches a
  // register bank that is about to be reset and no frame is numbered by a core about to reset.
  assign sof = input_ctrl_sof & ctrl_core_enable & ~core_rst_warn;
  assign any_free = (used_q != 2'b11);
  assign free_index = used_q[0];

  assign ctrl_input_sof_grant = sof & reg_ctx_bank_valid & any_free;
  assign ctrl_input_sof_ctx = free_index;
  assign ctx_reg_sof_numbered = sof;
  assign ctx_reg_bank_taken = sof & (!reg_ctx_bank_valid | any_free);
  assign ctx_ctrl_config_error = sof & !reg_ctx_bank_valid;
  assign ctx_ctrl_no_free_context = sof & reg_ctx_bank_valid & !any_free;

  for (genvar entry = 0; entry < 2; entry++) begin : g_open
    assign ctrl_seq_ctx_open[entry] = ctrl_input_sof_grant && (free_index == 1'(entry));
  end

  // ENTRIES
  bly_frame_ctx_t latched;

  always_comb begin
    latched = '0;
    latched.width = reg_ctx_bank.width;
    latched.height = reg_ctx_bank.height;
    latched.ctu_cols = CTU_COL_W'(ctu_count(reg_ctx_bank.width));
    latched.ctu_rows = CTU_ROW_W'(ctu_count(reg_ctx_bank.height));
    latched.depth = reg_ctx_bank.depth;
    latched.chroma_420 = reg_ctx_bank.chroma_420;
    latched.bpp16 = reg_ctx_bank.bpp16;
    latched.slot_offset = reg_ctx_bank.slot_offset;
    latched.mip_en = reg_ctx_bank.mip_en;
    latched.mts_en = reg_ctx_bank.mts_en;
    latched.dq_en = reg_ctx_bank.dq_en;
    latched.inter_row_en = reg_ctx_bank.inter_row_en;
    latched.base_qp = reg_ctx_bank.base_qp;
    latched.frame_number = reg_ctx_frame_number;
    latched.capture_time = time_ns;
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      used_q <= 2'b00;
      ctrl_all_frame_ctx <= '0;
    end else begin
      for (int entry = 0; entry < 2; entry++) begin
        if (ctrl_seq_ctx_open[entry]) begin
          used_q[entry] <= 1'b1;
          ctrl_all_frame_ctx[entry] <= latched;
        end else if (seq_ctrl_ctx_release[entry]) begin
          used_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign ctx_reg_used   = used_q;
  assign core_ctrl_busy = (used_q != 2'b00);

endmodule
