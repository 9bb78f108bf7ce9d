// Two frame context entries, written on the input's start-of-frame request and freed by the sequencer.
module bly_frame_ctx
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic clk,
    input logic core_rst_n,

    input  bly_cfg_bank_t                      reg_ctx_bank,
    input  logic                               reg_ctx_bank_valid,
    input  logic          [FRAME_NUMBER_W-1:0] reg_ctx_frame_number,
    output logic          [               1:0] ctx_reg_used,

    input  logic              input_ctrl_sof_open,
    input  logic              input_ctrl_sof_ctx,
    input  logic [TIME_W-1:0] time_ns,
    output logic [       1:0] ctrl_input_ctx_used,

    input  logic [1:0] seq_ctrl_ctx_release,
    output logic [1:0] ctrl_seq_ctx_open,

    output bly_frame_ctx_t [1:0] ctrl_all_frame_ctx,
    output logic                 core_ctrl_busy
);

  // ENTRIES
  // The request names a free entry, which opens when the bank is in range. That is the same check
  // the input used for its grant in this cycle. The request comes one cycle after the
  // start-of-frame beat, so every free entry takes time_ns in each cycle in which it does not open,
  // and the opening keeps the time of the beat's cycle.
  bly_frame_ctx_t       latched;  // every field but the capture time
  logic           [1:0] used_q;
  logic           [1:0] open_q;
  logic           [1:0] open;

  always_comb begin
    latched              = '0;
    latched.width        = reg_ctx_bank.width;
    latched.height       = reg_ctx_bank.height;
    latched.ctu_cols     = CTU_COL_W'(ctu_count(reg_ctx_bank.width));
    latched.ctu_rows     = CTU_ROW_W'(ctu_count(reg_ctx_bank.height));
    latched.depth        = reg_ctx_bank.depth;
    latched.chroma_420   = reg_ctx_bank.chroma_420;
    latched.bpp16        = reg_ctx_bank.bpp16;
    latched.slot_offset  = reg_ctx_bank.slot_offset;
    latched.mip_en       = reg_ctx_bank.mip_en;
    latched.mts_en       = reg_ctx_bank.mts_en;
    latched.dq_en        = reg_ctx_bank.dq_en;
    latched.inter_row_en = reg_ctx_bank.inter_row_en;
    latched.base_qp      = reg_ctx_bank.base_qp;
    latched.frame_number = reg_ctx_frame_number;
  end

  bly_frame_ctx_t [1:0] written;

  for (genvar entry = 0; entry < 2; entry++) begin : g_open
    assign open[entry] = input_ctrl_sof_open && reg_ctx_bank_valid
        && (input_ctrl_sof_ctx == 1'(entry));

    always_comb begin
      written[entry]              = latched;
      written[entry].capture_time = ctrl_all_frame_ctx[entry].capture_time;
    end
  end

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      used_q             <= 2'b00;
      open_q             <= 2'b00;
      ctrl_all_frame_ctx <= '0;
    end else begin
      open_q <= open;
      for (int entry = 0; entry < 2; entry++) begin
        if (open[entry]) begin
          used_q[entry] <= 1'b1;
          ctrl_all_frame_ctx[entry] <= written[entry];
        end else if (!used_q[entry]) begin
          ctrl_all_frame_ctx[entry].capture_time <= time_ns;
        end else if (seq_ctrl_ctx_release[entry]) begin
          used_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign ctrl_seq_ctx_open   = open_q;
  assign ctx_reg_used        = used_q;
  assign ctrl_input_ctx_used = used_q;
  assign core_ctrl_busy      = (used_q != 2'b00);

endmodule
