module bly_frame_ctx_sva
  import bly_pkg::*;
  import bly_ctrl_pkg::*;
(
    input logic                                clk,
    input logic                                core_rst_n,
    input logic                                core_rst_warn,
    input logic                                ctrl_core_enable,
    input bly_cfg_bank_t                       reg_ctx_bank,
    input logic                                reg_ctx_bank_valid,
    input logic           [FRAME_NUMBER_W-1:0] reg_ctx_frame_number,
    input logic                                input_ctrl_sof,
    input logic           [        TIME_W-1:0] time_ns,
    input logic                                ctx_reg_sof_numbered,
    input logic           [               1:0] ctx_reg_used,
    input logic                                ctrl_input_sof_grant,
    input logic                                ctrl_input_sof_ctx,
    input logic           [               1:0] seq_ctrl_ctx_release,
    input logic           [               1:0] ctrl_seq_ctx_open,
    input bly_frame_ctx_t [               1:0] ctrl_all_frame_ctx,
    input logic                                core_ctrl_busy,
    input logic                                ctx_ctrl_config_error,
    input logic                                ctx_ctrl_no_free_context
);

  // The checks start with the first core reset, because the state before it is random.
  logic reset_seen_q = 1'b0;
  logic checking;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) reset_seen_q <= 1'b1;
  end

  assign checking = core_rst_n && reset_seen_q;

  // REFERENCE OF ENTRY USE
  logic [1:0] model_used_q;
  logic       sof_taken;
  logic       expect_grant;
  logic       expect_index;
  logic [1:0] expect_open;

  assign sof_taken = input_ctrl_sof && ctrl_core_enable && !core_rst_warn;
  assign expect_grant = sof_taken && reg_ctx_bank_valid && (model_used_q != 2'b11);
  assign expect_index = model_used_q[0];
  assign expect_open = expect_grant ? (expect_index ? 2'b10 : 2'b01) : 2'b00;

  always_ff @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) model_used_q <= 2'b00;
    else model_used_q <= expect_open | (model_used_q & ~seq_ctrl_ctx_release);
  end

  // CONTENTS LATCHED AT A GRANT
  bly_frame_ctx_t latched;

  always_comb begin
    latched              = '0;
    latched.width        = reg_ctx_bank.width;
    latched.height       = reg_ctx_bank.height;
    latched.ctu_cols     = CTU_COL_W'(((PIXEL_W + 1)'(reg_ctx_bank.width) + 13'd15) >> 4);
    latched.ctu_rows     = CTU_ROW_W'(((PIXEL_W + 1)'(reg_ctx_bank.height) + 13'd15) >> 4);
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
    latched.capture_time = time_ns;
  end

  // START OF FRAME
  a_used :
  assert property (@(posedge clk) disable iff (!checking) ctx_reg_used == model_used_q)
  else $error("entry use differs from grants and releases");

  a_grant :
  assert property (@(posedge clk) disable iff (!checking) ctrl_input_sof_grant == expect_grant)
  else $error("start of frame granted or refused wrongly");

  a_grant_lower_free :
  assert property (@(posedge clk) disable iff (!checking)
      expect_grant |-> ctrl_input_sof_ctx == expect_index)
  else $error("grant not in the free entry with the lower index");

  a_open :
  assert property (@(posedge clk) disable iff (!checking) ctrl_seq_ctx_open == expect_open)
  else $error("opened entry differs from the grant");

  a_open_free :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_seq_ctx_open != 2'b00 |-> (ctrl_seq_ctx_open & ctx_reg_used) == 2'b00)
  else $error("entry granted while in use");

  a_open_one :
  assert property (@(posedge clk) disable iff (!checking)
      ctrl_seq_ctx_open[0] |-> !ctrl_seq_ctx_open[1])
  else $error("two entries granted in one cycle");

  a_numbered :
  assert property (@(posedge clk) disable iff (!checking) ctx_reg_sof_numbered == sof_taken)
  else $error("start of frame numbered wrongly");

  a_one_outcome :
  assert property (@(posedge clk) disable iff (!checking)
      sof_taken |-> 2'(ctrl_input_sof_grant) + 2'(ctx_ctrl_config_error)
      + 2'(ctx_ctrl_no_free_context) == 2'd1)
  else $error("start of frame without exactly one outcome");

  a_no_outcome :
  assert property (@(posedge clk) disable iff (!checking)
      !sof_taken |-> !(ctrl_input_sof_grant || ctx_ctrl_config_error || ctx_ctrl_no_free_context))
  else $error("outcome without a start of frame");

  a_busy :
  assert property (@(posedge clk) disable iff (!checking) core_ctrl_busy == (ctx_reg_used != 2'b00))
  else $error("busy differs from entry use");

  // ENTRIES
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry
    a_free_after_release :
    assert property (@(posedge clk) disable iff (!checking)
        ctx_reg_used[entry] && !seq_ctrl_ctx_release[entry] |=> ctx_reg_used[entry])
    else $error("entry freed without a release");

    a_entry_stable :
    assert property (@(posedge clk) disable iff (!checking) ctx_reg_used[entry] |=> $stable(
        ctrl_all_frame_ctx[entry]
    ))
    else $error("entry changed while in use");

    a_entry_latched :
    assert property (@(posedge clk) disable iff (!checking)
        ctrl_seq_ctx_open[entry] |=> ctrl_all_frame_ctx[entry] == $past(
        latched
    ))
    else $error("entry does not hold the bank, number and time of its start of frame");
  end

endmodule

bind bly_frame_ctx bly_frame_ctx_sva u_frame_ctx_sva (
    .clk                     (clk),
    .core_rst_n              (core_rst_n),
    .core_rst_warn           (core_rst_warn),
    .ctrl_core_enable        (ctrl_core_enable),
    .reg_ctx_bank            (reg_ctx_bank),
    .reg_ctx_bank_valid      (reg_ctx_bank_valid),
    .reg_ctx_frame_number    (reg_ctx_frame_number),
    .input_ctrl_sof          (input_ctrl_sof),
    .time_ns                 (time_ns),
    .ctx_reg_sof_numbered    (ctx_reg_sof_numbered),
    .ctx_reg_used            (ctx_reg_used),
    .ctrl_input_sof_grant    (ctrl_input_sof_grant),
    .ctrl_input_sof_ctx      (ctrl_input_sof_ctx),
    .seq_ctrl_ctx_release    (seq_ctrl_ctx_release),
    .ctrl_seq_ctx_open       (ctrl_seq_ctx_open),
    .ctrl_all_frame_ctx      (ctrl_all_frame_ctx),
    .core_ctrl_busy          (core_ctrl_busy),
    .ctx_ctrl_config_error   (ctx_ctrl_config_error),
    .ctx_ctrl_no_free_context(ctx_ctrl_no_free_context)
);
